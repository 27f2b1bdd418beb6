-- Frame, CRC and RESUME exchange

const
  PATTERNS : 3;
  CONTROLS : 2;
  ITEMS : 5;
  FLIGHT : 2;
  ERRORS : 2;

  -- Receiver rules that the variant runs turn off one at a time
  ZERO_SLICE_FINISH : true;
  KEEP_UNLOAD_OUTSIDE_LOAD : true;
  RESUME_CHECKS_COMMITS : true;
  RESUME_WAITS_FOR_COMMIT : true;

type
  Item : 0..ITEMS - 1;
  Position : 0..ITEMS;
  Captures : 0..PATTERNS;
  Commits : 0..CONTROLS;
  Chain : 0..PATTERNS;
  Slot : 0..FLIGHT - 1;
  Fill : 0..FLIGHT;

  -- A CODEWORD frame here carries two chain loads
  Kind : enum { LINEAR, CODEWORD, CONTROL, RESUME };

  -- Where an error meets a pattern frame
  Place : enum { FIRST_LOAD, BETWEEN_LOADS, SECOND_LOAD };

  Frame : record
    kind : Kind;
    item : Item;
    captures : Captures;
    commits : Commits;
  end;

var
  -- Tester
  next_item : Position;
  recovering : boolean;
  read_captures : Captures;
  read_commits : Commits;

  -- Link and TAP
  link : array [Slot] of Frame;
  link_fill : Fill;
  tap_unseen : boolean;
  errors : 0..ERRORS;

  -- Receiver
  waiting : boolean;
  captures : Captures;
  commits : Commits;
  response : boolean;

  -- CONTROL frame whose CRC matched and whose effects are still being applied
  applying : boolean;
  applying_item : Item;

  -- Chain and MISR contents, seen only by the checks
  chain : Chain;
  misr_low : Captures;
  misr_high : Captures;

-- Stream P0 P1 C0 P2 C1
function is_control(i : Item) : boolean;
begin
  return i = 2 | i = 4;
end;

function patterns_before(p : Position) : Captures;
var n : Captures;
begin
  n := 0;
  for i : Item do
    if i < p & !is_control(i) then
      n := n + 1;
    end;
  end;
  return n;
end;

function controls_before(p : Position) : Commits;
var n : Commits;
begin
  n := 0;
  for i : Item do
    if i < p & is_control(i) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- C0 compares and then resets the MISR, C1 compares
function resets_misr(i : Item) : boolean;
begin
  return i = 2;
end;

-- Responses compacted before a CONTROL frame, the latest one still in the chains
function responses_before(i : Item) : Captures;
begin
  if patterns_before(i) = 0 then
    return 0;
  end;
  return patterns_before(i) - 1;
end;

function expected_low(i : Item) : Captures;
var low : Captures;
begin
  low := 0;
  for j : Item do
    if j < i & is_control(j) & resets_misr(j) then
      low := responses_before(j);
    end;
  end;
  return low;
end;

function can_pack(i : Position) : boolean;
begin
  return i + 1 < ITEMS & !is_control(i) & !is_control(i + 1);
end;

function done() : boolean;
begin
  return next_item = ITEMS & link_fill = 0 & !waiting & !tap_unseen & !recovering &
    !applying;
end;

-- Link FIFO
procedure push(kind : Kind; item : Item; read_c : Captures; read_cc : Commits);
begin
  assert link_fill < FLIGHT "link full";
  link[link_fill].kind := kind;
  if kind = RESUME then
    link[link_fill].captures := read_c;
    link[link_fill].commits := read_cc;
  else
    link[link_fill].item := item;
  end;
  link_fill := link_fill + 1;
end;

procedure pop();
begin
  for s : Slot do
    if s + 1 < link_fill then
      link[s] := link[s + 1];
    end;
  end;
  link_fill := link_fill - 1;
  undefine link[link_fill];
end;

procedure flush();
begin
  undefine link;
  link_fill := 0;
end;

-- Unload the chains during a full load
procedure unload();
begin
  if response then
    assert chain != PATTERNS "compacted unload without a captured response";
    assert chain = misr_high "MISR takes responses out of capture order";
    misr_high := misr_high + 1;
  else
    assert chain = PATTERNS "captured response masked and lost";
  end;
end;

procedure capture(i : Item);
begin
  assert patterns_before(i) = captures "pattern captured out of order or twice";
  assert controls_before(i) = commits "pattern captured before a CONTROL frame ahead of it";
  unload();
  chain := patterns_before(i);
  response := true;
  captures := captures + 1;
end;

procedure commit(i : Item);
begin
  assert controls_before(i) = commits "CONTROL frame committed out of order or twice";
  assert patterns_before(i) = captures "CONTROL frame committed out of order with the patterns";

  -- Compare
  assert misr_low = expected_low(i) & misr_high = responses_before(i)
    "compare sees the wrong responses";
  cover "compare after a MISR reset" misr_low > 0;

  -- Reset
  if resets_misr(i) then
    misr_low := misr_high;
  end;
  commits := commits + 1;
end;

-- Fail one load of a pattern frame, cut short or at its CRC
procedure fail_load(cut : boolean);
begin
  if !cut | ZERO_SLICE_FINISH then
    unload();
  end;
  chain := PATTERNS;
  response := false;
end;

-- Error in a pattern frame, then resume wait
procedure pattern_error(head : Frame; place : Place; cut : boolean);
begin
  if place != FIRST_LOAD then
    capture(head.item);
    cover "error after the first load of a CODEWORD frame was captured" true;
  end;
  if place = BETWEEN_LOADS then
    if !KEEP_UNLOAD_OUTSIDE_LOAD then
      response := false;
    end;
  else
    fail_load(cut);
  end;
  waiting := true;
end;

function place_fits(head : Frame; place : Place) : boolean;
begin
  return place = FIRST_LOAD | head.kind = CODEWORD;
end;

procedure resume_check(c : Captures; cc : Commits);
begin
  if c = captures & (cc = commits | !RESUME_CHECKS_COMMITS) then
    cover "RESUME accepted outside resume wait" !waiting;
    waiting := false;
  else
    cover "RESUME refused" true;
    waiting := true;
  end;
end;

-- Tester

ruleset pack : boolean do
  rule "send next frame"
    !recovering & next_item < ITEMS & link_fill < FLIGHT & (!pack | can_pack(next_item))
  ==>
  begin
    -- Data shifted while CWDATA is deselected by a TAP reset is lost
    if !tap_unseen then
      if is_control(next_item) then
        push(CONTROL, next_item, 0, 0);
      elsif pack then
        push(CODEWORD, next_item, 0, 0);
      else
        push(LINEAR, next_item, 0, 0);
      end;
    end;
    if pack then
      next_item := next_item + 2;
    else
      next_item := next_item + 1;
    end;
  end;
end;

-- The tester may see resume wait while its own RESUME is still in flight
rule "notice error and read counts"
  !recovering & (waiting | tap_unseen)
==>
begin
  recovering := true;
  tap_unseen := false;
  read_captures := captures;
  read_commits := commits;
end;

rule "send RESUME and rewind"
  recovering & link_fill < FLIGHT
==>
begin
  push(RESUME, 0, read_captures, read_commits);
  next_item := read_captures + read_commits;
  recovering := false;
  undefine read_captures;
  undefine read_commits;
end;

rule "apply CONTROL effects"
  applying
==>
begin
  commit(applying_item);
  applying := false;
  undefine applying_item;
end;

rule "finished"
  done()
==>
begin
end;

-- Receiver

-- Frames behind a CONTROL frame wait until its effects are applied
function can_take(head : Frame) : boolean;
begin
  if !applying then
    return true;
  end;
  if head.kind = RESUME then
    return !RESUME_WAITS_FOR_COMMIT;
  end;
  return waiting;
end;

rule "take frame"
  link_fill > 0 & can_take(link[0])
==>
var head : Frame;
begin
  head := link[0];
  pop();
  if waiting & head.kind != RESUME then
    cover "frame dropped in resume wait" true;
  else
    switch head.kind
    case LINEAR:
      capture(head.item);
      cover "pattern captured after an error" errors > 0;
    case CODEWORD:
      capture(head.item);
      capture(head.item + 1);
    case CONTROL:
      applying := true;
      applying_item := head.item;
    case RESUME:
      resume_check(head.captures, head.commits);
    else
      error "unexpected frame";
    end;
  end;
end;

-- CRC mismatch, missing CRC codeword, illegal codeword or FIFO overflow
ruleset place : Place; cut : boolean do
  rule "load error in a pattern frame"
    link_fill > 0 & !waiting & !applying & errors < ERRORS & link[0].kind != CONTROL &
    link[0].kind != RESUME & place_fits(link[0], place)
  ==>
  var head : Frame;
  begin
    head := link[0];
    pop();
    pattern_error(head, place, cut);
    cover "load error with a frame in flight behind it" link_fill > 0;
    errors := errors + 1;
  end;
end;

rule "CRC error in a CONTROL frame"
  link_fill > 0 & !waiting & !applying & errors < ERRORS & link[0].kind = CONTROL
==>
begin
  pop();
  waiting := true;
  errors := errors + 1;
end;

-- A bad header, or a corrupted IDLE before it, is a frame error
rule "frame error at the head"
  link_fill > 0 & !waiting & errors < ERRORS
==>
begin
  pop();
  waiting := true;
  errors := errors + 1;
end;

rule "frame error between frames"
  !waiting & errors < ERRORS
==>
begin
  waiting := true;
  errors := errors + 1;
end;

-- In resume wait a RESUME with a bad header is not recognized and dropped
rule "corrupted RESUME in resume wait"
  link_fill > 0 & waiting & errors < ERRORS & link[0].kind = RESUME
==>
begin
  pop();
  errors := errors + 1;
end;

rule "FIFO overflow in a CONTROL or RESUME frame"
  link_fill > 0 & !waiting & errors < ERRORS & can_take(link[0]) &
  (link[0].kind = CONTROL | link[0].kind = RESUME)
==>
begin
  pop();
  if !KEEP_UNLOAD_OUTSIDE_LOAD then
    response := false;
  end;
  waiting := true;
  errors := errors + 1;
end;

-- A TAP reset drops the FIFO and every nibble up to the next CWDATA selection
ruleset place : Place; cut : boolean do
  rule "TAP reset in a frame"
    link_fill > 0 & errors < ERRORS & can_take(link[0]) & place_fits(link[0], place)
  ==>
  var head : Frame;
  begin
    head := link[0];
    if !waiting then
      if head.kind = CONTROL | head.kind = RESUME then
        waiting := true;
      else
        pattern_error(head, place, cut);
      end;
    end;
    flush();
    tap_unseen := true;
    errors := errors + 1;
  end;
end;

rule "TAP reset between frames"
  errors < ERRORS
==>
begin
  flush();
  tap_unseen := true;
  errors := errors + 1;
end;

startstate "path taken, stream not started"
begin
  next_item := 0;
  recovering := false;
  undefine read_captures;
  undefine read_commits;
  undefine link;
  link_fill := 0;
  tap_unseen := false;
  errors := 0;
  waiting := false;
  captures := 0;
  commits := 0;
  response := false;
  applying := false;
  undefine applying_item;
  chain := PATTERNS;
  misr_low := 0;
  misr_high := 0;
end;

invariant "taken frames are a prefix of the stream"
  patterns_before(captures + commits) = captures;

invariant "finished stream is complete"
  done() -> (captures = PATTERNS & commits = CONTROLS);

cover "tester finishes after the last error"
  done() & errors = ERRORS;

liveness "tester finishes"
  done();
