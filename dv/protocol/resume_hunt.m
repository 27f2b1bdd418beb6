-- RESUME recognition in resume wait

const
  IDLES : 12;
  TAIL : 12;
  RESUME_FIELDS : 10;

type
  Nibble : enum { IDLE, RESUME_HEADER, OTHER };
  Phase : enum { WAIT, PARSE, ACCEPTED };
  Sent : 0..IDLES + 1 + RESUME_FIELDS;

var
  -- Dropped nibbles of frames in flight ahead of the tester's RESUME
  tail_left : 0..TAIL;
  tail_open : boolean;

  -- Tester: IDLES IDLE nibbles, then the RESUME header and its fields
  sent : Sent;

  -- Receiver
  phase : Phase;
  idle_run : 0..2;
  field : 0..RESUME_FIELDS;
  own : boolean;

procedure receive(nibble : Nibble; real_header : boolean);
begin
  switch phase
  case WAIT:
    if nibble = RESUME_HEADER & idle_run = 2 then
      phase := PARSE;
      field := 0;
      own := real_header;
      cover "RESUME header found in a dropped payload" !real_header;
    elsif nibble = IDLE then
      if idle_run < 2 then
        idle_run := idle_run + 1;
      end;
    else
      idle_run := 0;
    end;
  case PARSE:
    field := field + 1;
    if field = RESUME_FIELDS then
      -- A RESUME built from dropped payload fails its CRC or its counts
      if own then
        phase := ACCEPTED;
      else
        phase := WAIT;
        idle_run := 0;
        cover "false RESUME refused inside the tester's IDLE nibbles" sent > 0;
      end;
      undefine field;
      undefine own;
    end;
  case ACCEPTED:
    error "nibble after the RESUME reached the check";
  else
    error "unexpected receiver phase";
  end;
end;

ruleset nibble : Nibble do
  rule "dropped nibble of a frame in flight"
    tail_open & tail_left > 0
  ==>
  begin
    receive(nibble, false);
    tail_left := tail_left - 1;
  end;
end;

rule "tester starts its IDLE nibbles"
  tail_open
==>
begin
  tail_open := false;
end;

rule "send IDLE"
  !tail_open & sent < IDLES
==>
begin
  receive(IDLE, false);
  sent := sent + 1;
end;

rule "send RESUME header"
  !tail_open & sent = IDLES
==>
begin
  receive(RESUME_HEADER, true);
  sent := sent + 1;
end;

-- Count and CRC nibbles can take any value
ruleset nibble : Nibble do
  rule "send RESUME field"
    !tail_open & sent > IDLES & sent < IDLES + 1 + RESUME_FIELDS
  ==>
  begin
    receive(nibble, false);
    sent := sent + 1;
  end;
end;

rule "finished"
  sent = IDLES + 1 + RESUME_FIELDS
==>
begin
end;

startstate "error just detected"
begin
  tail_left := TAIL;
  tail_open := true;
  sent := 0;
  phase := WAIT;
  idle_run := 0;
  undefine field;
  undefine own;
end;

invariant "tester's RESUME is recognized"
  sent = IDLES + 1 + RESUME_FIELDS -> phase = ACCEPTED;
