// Memory BIST register-access TDR testbench

module tb_mbist_tdr;
  import sc_mbist_regs_pkg::mb_access_req_t;
  import sc_mbist_regs_pkg::mb_access_rsp_t;

  timeunit 1ns; timeprecision 1ps;

  localparam logic [63:0] STIMULUS_SEED = 64'h7d12_0000_5eed_4b1d;
  localparam int unsigned RANDOM_SCANS = 3000;
  localparam int unsigned MISALIGNED_SCANS = 300;
  localparam int unsigned TDR_BITS = 48;
  localparam int unsigned PAYLOAD_BITS = 40;

  // Clock setups: core and TCK half periods in ns, of unrelated ratios
  localparam int unsigned SETUPS = 3;
  localparam real CORE_HALF[SETUPS] = '{6.25, 15.7, 6.25};
  localparam real TCK_HALF[SETUPS] = '{24.9, 9.85, 61.3};

  // The register file model refuses every word from 6'h30 up
  localparam logic [5:0] REFUSED_FROM = 6'h30;

  typedef logic [TDR_BITS-1:0] scan_t;
  typedef logic [PAYLOAD_BITS-1:0] payload_t;
  typedef logic [31:0] data_t;

  // Clocks, resets and DUT ports
  logic           tck = 1'b0;
  logic           clk = 1'b0;
  logic           tap_reset;
  logic           rst_n;
  logic           select;
  logic           capture;
  logic           shift;
  logic           update;
  logic           si;
  logic           so;
  logic           req_valid;
  mb_access_req_t req;
  logic           rsp_valid;
  mb_access_rsp_t rsp;

  real            tck_half = TCK_HALF[0];
  real            core_half = CORE_HALF[0];

  initial forever #(tck_half * 1ns) tck = ~tck;
  initial forever #(core_half * 1ns) clk = ~clk;

  sc_mbist_tdr u_dut (
      .i_tck      (tck),
      .i_tap_reset(tap_reset),
      .i_select   (select),
      .i_capture  (capture),
      .i_shift    (shift),
      .i_update   (update),
      .i_si       (si),
      .o_so       (so),
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .o_req_valid(req_valid),
      .o_req      (req),
      .i_rsp_valid(rsp_valid),
      .i_rsp      (rsp)
  );

  // Stimulus generator
  logic [63:0] rng_state = STIMULUS_SEED;

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return (rand64() % 1000) < per_mille;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + int'(rand64() % (high - low + 1));
  endfunction

  task automatic fail_test(string message);
    $display("tb_mbist_tdr: FAIL at %0t: %s", $time, message);
    $fatal(1, "%s", message);
  endtask

  // Register file model on the core side: answers each request after a
  // chosen number of cycles, or loses it to a core reset
  data_t          regs            [64];
  mb_access_req_t received        [ $];
  int unsigned    answer_delay;
  bit             answer_due;
  int unsigned    answer_left;
  mb_access_rsp_t answer;
  realtime        answered_at;
  realtime        core_reset_at;
  realtime        core_release_at;
  realtime        tap_release_at;
  int unsigned    core_requests;

  function automatic mb_access_rsp_t model_access(mb_access_req_t r);
    mb_access_rsp_t result;
    result = '0;
    if (r.word >= REFUSED_FROM) begin
      result.error = 1'b1;
    end else if (r.write) begin
      regs[r.word] = r.wdata;
    end else begin
      result.rdata = regs[r.word];
    end
    return result;
  endfunction

  initial begin
    rsp_valid = 1'b0;
    rsp = '0;
    answer_due = 1'b0;
    forever begin
      @(posedge clk);
      #0.1ns;
      rsp_valid = 1'b0;
      rsp = mb_access_rsp_t'(33'(rand64()));
      if (!rst_n) begin
        answer_due = 1'b0;
      end else begin
        if (answer_due) begin
          if (answer_left == 0) begin
            rsp_valid   = 1'b1;
            rsp         = answer;
            answer_due  = 1'b0;
            answered_at = $realtime;
          end else begin
            answer_left--;
          end
        end
        if (req_valid) begin
          if (answer_due) fail_test("request while the previous one is unanswered");
          received.push_back(req);
          core_requests++;
          answer      = model_access(req);
          answer_due  = 1'b1;
          answer_left = answer_delay;
        end
      end
    end
  end

  // Scan model of the network: Capture-DR, Shift-DR for 48 bits, Exit1-DR,
  // Update-DR and Run-Test/Idle, with the enables changing after the rising
  // edge of TCK
  task automatic tck_cycle();
    @(posedge tck);
    #1ns;
  endtask

  function automatic logic [7:0] word_check(payload_t payload);
    return tb_crc8_pkg::crc8(64'(payload), PAYLOAD_BITS / 8);
  endfunction

  // Check values of the CRC-8/AUTOSAR specification
  task automatic check_crc_reference();
    if (!tb_crc8_pkg::crc8_reference_ok()) begin
      fail_test("testbench CRC differs from the CRC-8/AUTOSAR check values");
    end
  endtask

  realtime update_at;
  bit      rst_at_update;
  realtime capture_at;
  bit      rst_at_capture;

  task automatic scan(scan_t in, bit selected, output scan_t out);
    scan_bits(in, TDR_BITS, selected, out);
  endtask

  // Scan of any length from the TDI side: the first bit shifted in is in[0]
  task automatic scan_bits(logic [127:0] in, int unsigned shifts, bit selected, output scan_t out);
    select         = selected;
    capture        = 1'b1;
    capture_at     = $realtime;
    rst_at_capture = rst_n;
    tck_cycle();
    capture = 1'b0;
    shift   = 1'b1;
    out     = '0;
    for (int b = 0; b < shifts; b++) begin
      si = in[b];
      if (b < TDR_BITS) out[b] = so;
      tck_cycle();
    end
    shift = 1'b0;
    si    = 1'b0;
    tck_cycle();
    update = 1'b1;
    update_at = $realtime;
    rst_at_update = rst_n;
    tck_cycle();
    update = 1'b0;
    tck_cycle();
    select = 1'b0;
  endtask

  // Five TMS high from Shift-DR after the given shifts: the edge that leaves
  // Shift-DR is the last shift, then Exit1-DR, Update-DR, Select-DR-Scan,
  // Select-IR-Scan and Test-Logic-Reset
  task automatic scan_tms_reset(scan_t in, int unsigned shifts);
    select  = 1'b1;
    capture = 1'b1;
    tck_cycle();
    capture = 1'b0;
    shift   = 1'b1;
    for (int b = 0; b < shifts; b++) begin
      si = in[b];
      tck_cycle();
    end
    shift = 1'b0;
    si    = 1'b0;
    tck_cycle();
    update = 1'b1;
    tck_cycle();
    update = 1'b0;
    repeat (2) tck_cycle();
    select = 1'b0;
    pulse_tap_reset(1);
  endtask

  function automatic scan_t access_word(bit tag, bit write, logic [5:0] word, data_t data);
    payload_t payload;
    payload = {tag, write, word, data};
    return {word_check(payload), payload};
  endfunction

  // Progress counters
  int unsigned    scans = 0;
  int unsigned    issued = 0;
  int unsigned    repeats = 0;
  int unsigned    dropped_busy = 0;
  int unsigned    dropped_reset = 0;
  int unsigned    closed_scans = 0;
  int unsigned    tap_resets = 0;
  int unsigned    core_resets = 0;
  int unsigned    checked_reads = 0;
  int unsigned    refused_seen = 0;
  int unsigned    lost_requests = 0;
  int unsigned    dropped_either = 0;
  int unsigned    retried = 0;
  int unsigned    rejected_partial = 0;
  int unsigned    rejected_reset = 0;
  int unsigned    rejected_check = 0;
  int unsigned    rejected_misaligned = 0;
  int unsigned    misaligned_taken = 0;
  bit             core_reset_running = 1'b0;

  // State of the TDR as the testbench expects it
  bit             accepted_tag;
  bit             last_valid;
  mb_access_rsp_t last_answer;
  realtime        last_issue_at;

  function automatic realtime margin();
    return 10 * 2 * tck_half * 1ns + 10 * 2 * core_half * 1ns;
  endfunction

  function automatic realtime ready_time();
    return 40 * 2 * tck_half * 1ns;
  endfunction

  // A core reset since the last access may have lost it or its answer
  function automatic bit reset_since_issue();
    return core_reset_at + margin() > last_issue_at;
  endfunction

  // Look at the captured result with a scan that keeps the accepted tag
  task automatic look(output scan_t captured);
    scan({8'h0, accepted_tag, 39'h0}, 1'b1, captured);
    scans++;
  endtask

  // Check one captured word against the expected state. A done of 0 is
  // allowed only while the response of the last access may still be on its
  // way: the core has not answered, or answered within the margin.
  task automatic check_capture(scan_t captured, string what);
    if (captured[47:40] !== 8'h0 || captured[38:36] !== 3'b000)
      fail_test($sformatf("%s: bits 47:40 %h, 38:36 %b", what, captured[47:40], captured[38:36]));
    if (captured[39] !== accepted_tag) begin
      fail_test($sformatf("%s: tag %b, expected %b", what, captured[39], accepted_tag));
    end
    if (captured[32]) begin
      if (!last_valid) fail_test($sformatf("%s: done without an access", what));
      if (captured[33] !== last_answer.error || captured[31:0] !== last_answer.rdata) begin
        fail_test($sformatf(
                  "%s: result %b %h, expected %b %h",
                  what,
                  captured[33],
                  captured[31:0],
                  last_answer.error,
                  last_answer.rdata
                  ));
      end
      if (!last_answer.error && captured[31:0] != 0) checked_reads++;
      if (captured[33]) refused_seen++;
    end else if (last_valid && answered_at + margin() < capture_at &&
                 answered_at > last_issue_at && !reset_since_issue()) begin
      fail_test($sformatf("%s: done low long after the core answered", what));
    end
    if (rst_at_capture && core_release_at + ready_time() < capture_at &&
        tap_release_at + ready_time() < capture_at && !captured[34]) begin
      fail_test($sformatf("%s: core ready low with the core running", what));
    end
    if (!rst_at_capture && core_reset_at + 4 * 2 * tck_half * 1ns < capture_at && captured[34]) begin
      fail_test($sformatf("%s: core ready high with the core in reset", what));
    end
  endtask

  // One access as a retargeter applies it: the access word is scanned until
  // a capture shows its tag accepted. Each scan after the first captures the
  // outcome of the previous Update-DR, and its own Update-DR repeats nothing
  // once the tag is accepted, or tries again after a drop.
  task automatic access (bit flip, bit write, logic [5:0] word, data_t data, bit closed,
                         output scan_t result);
    scan_t   applied;
    scan_t   captured;
    bit      tag;
    int      prior;
    int      attempts;
    bit      answered;
    bit      maybe_busy;
    bit      surely_busy;
    bit      maybe_down;
    bit      surely_down;
    realtime attempt_at;

    tag = flip ? !accepted_tag : accepted_tag;
    applied = access_word(tag, write, word, data);
    prior = received.size();
    scan(applied, !closed, captured);
    scans++;
    if (!closed) check_capture(captured, "capture before the access");

    // A closed segment or a repeated tag issues nothing
    if (closed || tag == accepted_tag) begin
      if (closed) closed_scans++;
      else repeats++;
      look(result);
      repeat (20) @(posedge clk);
      if (received.size() != prior) fail_test("a request reached the core without a new tag");
      if (result[35]) fail_test("dropped flag without a new tag");
      check_capture(result, "capture after a scan without an access");
      return;
    end

    attempts = 0;
    forever begin
      // Work out whether the last Update-DR may drop the access, and whether
      // it must: an access in flight, or a core in reset or just out of it.
      // Events within the crossing margin of Update-DR may go either way.
      attempt_at = update_at;
      answered = answered_at > last_issue_at;
      maybe_busy = last_valid && !(answered && answered_at + margin() < attempt_at);
      surely_busy = last_valid && !answered && !reset_since_issue();
      maybe_down = !rst_at_update || core_reset_at + margin() > attempt_at ||
          core_release_at + ready_time() > attempt_at || tap_release_at + ready_time() > attempt_at;
      surely_down = !rst_at_update && core_reset_at + 4 * 2 * tck_half * 1ns < attempt_at;

      repeat (pick(0, 3)) tck_cycle();
      scan(applied, 1'b1, result);
      scans++;
      if (result[35]) begin
        if (!maybe_busy && !maybe_down) fail_test("access dropped with nothing in flight");
        if (result[39] !== accepted_tag) fail_test("dropped access changed the tag");
        if (surely_busy) dropped_busy++;
        else if (surely_down) dropped_reset++;
        else dropped_either++;
        attempts++;
        if (attempts > 1000) fail_test("access never accepted");
        continue;
      end
      if (result[39] !== tag) fail_test("new tag neither accepted nor dropped");
      if (surely_busy) fail_test("access issued while the previous one was in flight");
      if (surely_down) fail_test("access issued with the core in reset");
      break;
    end
    accepted_tag  = tag;
    last_valid    = 1'b1;
    last_issue_at = attempt_at;
    issued++;
    if (attempts > 0) retried++;

    // The core sees exactly the accepted access, with its fields
    begin
      int unsigned wait_cycles;
      wait_cycles = 0;
      while (received.size() == prior && wait_cycles < 400) begin
        @(posedge clk);
        wait_cycles++;
      end
      if (received.size() == prior && reset_since_issue()) begin
        lost_requests++;
      end else if (received.size() != prior + 1) begin
        fail_test("accepted access did not reach the core once");
      end else if (received[prior].write !== write || received[prior].word !== word ||
                   received[prior].wdata !== data) begin
        fail_test(
            $sformatf(
            "core request %h, expected write %b word %h data %h", received[prior], write, word, data
            ));
      end else begin
        last_answer = expected_answer(write, word, data);
      end
    end
    check_capture(result, "capture after the access");
  endtask

  // Expected answer of an access, from the register file model before it
  data_t shadow[64];

  function automatic mb_access_rsp_t expected_answer(bit write, logic [5:0] word, data_t data);
    mb_access_rsp_t result;
    result = '0;
    if (word >= REFUSED_FROM) begin
      result.error = 1'b1;
    end else if (write) begin
      shadow[word] = data;
    end else begin
      result.rdata = shadow[word];
    end
    return result;
  endfunction

  // Wait until the last access has been answered and its response has crossed
  task automatic settle();
    int unsigned cycles;
    cycles = 0;
    while (answer_due && cycles < 100000) begin
      @(posedge clk);
      cycles++;
    end
    repeat (12) tck_cycle();
  endtask

  task automatic pulse_tap_reset(int unsigned cycles);
    tap_reset = 1'b1;
    repeat (cycles) tck_cycle();
    tap_reset = 1'b0;
    tap_release_at = $realtime;
    accepted_tag = 1'b0;
    last_valid = 1'b0;
    tap_resets++;
  endtask

  task automatic core_reset(int unsigned cycles);
    core_reset_running = 1'b1;
    @(posedge clk);
    #0.2ns;
    rst_n = 1'b0;
    core_reset_at = $realtime;
    repeat (cycles) @(posedge clk);
    #0.2ns;
    rst_n = 1'b1;
    core_release_at = $realtime;
    core_resets++;
    core_reset_running = 1'b0;
  endtask

  // Wait for the core to count as ready again on the TCK side
  task automatic wait_ready();
    repeat (40) tck_cycle();
  endtask

  initial begin
    scan_t result;
    scan_t captured;
    scan_t shifted;
    int    prior;

    tap_reset = 1'b1;
    rst_n = 1'b0;
    select = 1'b0;
    capture = 1'b0;
    shift = 1'b0;
    update = 1'b0;
    si = 1'b0;
    answer_delay = 1;
    answered_at = 0;
    core_reset_at = 0;
    core_release_at = 0;
    tap_release_at = 0;
    core_requests = 0;
    accepted_tag = 1'b0;
    last_valid = 1'b0;
    last_issue_at = 0;
    for (int w = 0; w < 64; w++) begin
      regs[w]   = '0;
      shadow[w] = '0;
    end

    check_crc_reference();
    $display("tb_mbist_tdr: resets from random state");
    repeat (3) tck_cycle();
    repeat (4) @(posedge clk);
    #0.2ns;
    rst_n = 1'b1;
    core_release_at = $realtime;
    repeat (2) tck_cycle();
    tap_reset = 1'b0;
    tap_release_at = $realtime;
    wait_ready();

    for (int setup = 0; setup < SETUPS; setup++) begin
      tck_half  = TCK_HALF[setup];
      core_half = CORE_HALF[setup];
      $display("tb_mbist_tdr: clock setup %0d, TCK %0.2f ns, core %0.2f ns", setup, 2 * tck_half,
               2 * core_half);
      wait_ready();
      directed(setup);
      rejections(setup);
      random_scans();
    end

    $display("tb_mbist_tdr: %0d scans, %0d accesses issued, %0d repeated scans, %0d closed scans",
             scans, issued, repeats, closed_scans);
    $display(
        "tb_mbist_tdr: %0d dropped in flight, %0d around a reset, %0d near either, %0d accesses retried",
        dropped_busy, dropped_reset, dropped_either, retried);
    $display(
        "tb_mbist_tdr: %0d read values checked, %0d refusals seen, %0d TAP resets, %0d core resets",
        checked_reads, refused_seen, tap_resets, core_resets);
    $display("tb_mbist_tdr: %0d requests lost to a core reset", lost_requests);
    $display(
        "tb_mbist_tdr: rejected %0d short scans, %0d TMS resets, %0d flipped bits, %0d misaligned",
        rejected_partial, rejected_reset, rejected_check, rejected_misaligned);
    $display("tb_mbist_tdr: %0d misaligned words matched their check and were taken",
             misaligned_taken);
    if (issued != core_requests + lost_requests) begin
      fail_test("accesses issued and core requests differ");
    end
    if (issued < 3000 || repeats < 1000 || closed_scans < 300 || dropped_busy < 100 ||
        dropped_reset < 20 || checked_reads < 1000 || refused_seen < 100 || tap_resets < 30 ||
        core_resets < 30 || rejected_partial < 3 * (TDR_BITS - 1) ||
        rejected_reset < 3 * (TDR_BITS - 1) || rejected_check < 3 * (TDR_BITS - 1) ||
        rejected_misaligned < MISALIGNED_SCANS) begin
      fail_test("too few cases");
    end
    $display("TEST PASSED");
    $finish;
  end

  // Let the last access complete and read its result
  task automatic finish(output scan_t result);
    settle();
    look(result);
    check_capture(result, "capture after the access completed");
  endtask

  // Directed cases with explicit values
  task automatic directed(int setup);
    scan_t result;
    scan_t shifted;
    int prior;
    realtime issue_at;

    $display("tb_mbist_tdr: write and read back through the TDR");
    answer_delay = 1;
    access (1'b1, 1'b1, 6'h04, 32'h0012_3456 + setup, 1'b0, result);
    finish(result);
    if (result[39] !== accepted_tag || !result[32] || result[33] || !result[34] || result[35]) begin
      fail_test($sformatf("write result %h", result));
    end
    access (1'b1, 1'b0, 6'h04, 32'hffff_ffff, 1'b0, result);
    finish(result);
    if (result[31:0] !== 32'h0012_3456 + setup || !result[32] || result[33]) begin
      fail_test($sformatf("read result %h", result));
    end
    access (1'b1, 1'b1, 6'h31, 32'h1, 1'b0, result);
    finish(result);
    if (!result[33] || !result[32]) fail_test("refused write without the error bit");

    $display("tb_mbist_tdr: a repeated scan with the same tag issues nothing");
    prior = received.size();
    for (int n = 0; n < 20; n++) begin
      scan(result, 1'b1, shifted);
      scans++;
      repeats++;
      if (shifted !== result) begin
        fail_test($sformatf("repeated scan captured %h, then %h", result, shifted));
      end
      result = shifted;
    end
    repeat (50) @(posedge clk);
    if (received.size() != prior) fail_test("a repeated scan reached the core");

    $display("tb_mbist_tdr: a flipped tag issues exactly one access");
    scan(access_word(!accepted_tag, 1'b1, 6'h05, 32'h0000_abcd), 1'b1, shifted);
    scans++;
    issue_at = update_at;
    scan(access_word(!accepted_tag, 1'b1, 6'h05, 32'h0000_abcd), 1'b1, shifted);
    scans++;
    if (shifted[39] === accepted_tag || shifted[35]) fail_test("flipped tag not accepted");
    accepted_tag = !accepted_tag;
    last_valid = 1'b1;
    last_issue_at = issue_at;
    issued++;
    repeat (400) @(posedge clk);
    if (received.size() != prior + 1) fail_test("flipped tag did not give exactly one request");
    if (received[prior].word !== 6'h05 || received[prior].wdata !== 32'h0000_abcd) begin
      fail_test("flipped tag request fields");
    end
    last_answer = expected_answer(1'b1, 6'h05, 32'h0000_abcd);
    finish(result);

    $display("tb_mbist_tdr: scans with the segment closed change nothing");
    prior = received.size();
    for (int n = 0; n < 10; n++) begin
      scan(access_word(!accepted_tag, 1'b1, 6'h02, 32'h1), 1'b0, shifted);
      scans++;
      closed_scans++;
    end
    look(shifted);
    check_capture(shifted, "capture after closed scans");
    if (shifted !== result) fail_test("closed scans changed the TDR");
    if (received.size() != prior) fail_test("a closed scan reached the core");

    $display("tb_mbist_tdr: an access while the previous one is in flight is dropped");
    answer_delay = 2000;
    access (1'b1, 1'b1, 6'h06, 32'h600d_f00d, 1'b0, result);
    prior = received.size();
    scan(access_word(!accepted_tag, 1'b1, 6'h07, 32'hbad0_0bad), 1'b1, shifted);
    scans++;
    look(result);
    if (!result[35] || result[32])
      fail_test($sformatf("access in flight did not drop the next one: %h", result));
    dropped_busy++;
    look(result);
    if (result[35]) fail_test("dropped flag kept after its capture");
    settle();
    if (received.size() != prior) fail_test("dropped access reached the core");
    answer_delay = 1;
    finish(result);
    access (1'b1, 1'b0, 6'h06, 32'h0, 1'b0, result);
    finish(result);
    if (result[31:0] !== 32'h600d_f00d) fail_test("read after the dropped access");
    access (1'b1, 1'b0, 6'h07, 32'h0, 1'b0, result);
    finish(result);
    if (result[31:0] === 32'hbad0_0bad) fail_test("dropped write reached the register");

    $display("tb_mbist_tdr: an access with the core in reset is dropped");
    prior = received.size();
    fork
      core_reset(int'(120.0 * tck_half / core_half));
      begin
        repeat (6) tck_cycle();
        scan(access_word(!accepted_tag, 1'b1, 6'h08, 32'h1), 1'b1, shifted);
        scans++;
        look(result);
        if (!result[35] || result[34])
          fail_test($sformatf("access with the core in reset: %h", result));
        dropped_reset++;
      end
    join
    wait_ready();
    if (received.size() != prior) fail_test("access in reset reached the core");
    access (1'b1, 1'b1, 6'h08, 32'h2, 1'b0, result);
    finish(result);
    if (result[35] || !result[34] || !result[32]) fail_test("access after the core reset");

    $display("tb_mbist_tdr: TAP reset clears the TDR and the accepted tag");
    pulse_tap_reset(3);
    wait_ready();
    look(shifted);
    if (shifted !== scan_t'(48'h0004_0000_0000)) begin
      fail_test($sformatf("capture after the TAP reset %h", shifted));
    end
    prior = received.size();
    scan(access_word(1'b0, 1'b1, 6'h09, 32'h9), 1'b1, shifted);
    scans++;
    repeat (50) @(posedge clk);
    if (received.size() != prior) fail_test("tag 0 issued an access after the TAP reset");
    access (1'b1, 1'b0, 6'h08, 32'h0, 1'b0, result);
    finish(result);
    if (result[39] !== 1'b1 || result[31:0] !== 32'h2)
      fail_test("first access after the TAP reset");

    $display("tb_mbist_tdr: TAP reset with an access in flight");
    answer_delay = 300;
    access (1'b1, 1'b1, 6'h0a, 32'ha, 1'b0, result);
    pulse_tap_reset(2);
    settle();
    answer_delay = 1;
    wait_ready();
    look(result);
    if (result !== scan_t'(48'h0004_0000_0000))
      fail_test($sformatf("late answer after a TAP reset: %h", result));
    access (1'b1, 1'b0, 6'h0a, 32'h0, 1'b0, result);
    finish(result);
    if (result[31:0] !== 32'ha) fail_test("write taken by the core lost after the TAP reset");
  endtask

  // Shifted bits that leave the TDR, after the given count of shifts from the
  // capture, holding a word with a new tag and, from 8 shifts on, a matching
  // check field. Only the short count can then reject it.
  function automatic scan_t partial_input(scan_t captured, int count, output scan_t final_word);
    scan_t       in;
    logic  [7:0] check;
    in = scan_t'({rand64(), rand64()});
    for (int p = 0; p < TDR_BITS; p++) begin
      final_word[p] = (p >= TDR_BITS - count) ? in[p-TDR_BITS+count] : captured[p+count];
    end
    if (39 >= TDR_BITS - count) begin
      in[39-TDR_BITS+count] = !accepted_tag;
      final_word[39]        = !accepted_tag;
    end
    check = word_check(final_word[PAYLOAD_BITS-1:0]);
    for (int p = PAYLOAD_BITS; p < TDR_BITS; p++) begin
      if (p >= TDR_BITS - count) begin
        in[p-TDR_BITS+count] = check[p-PAYLOAD_BITS];
        final_word[p]        = in[p-TDR_BITS+count];
      end
    end
    return in;
  endfunction

  // Give the TDR the accepted tag 1, so that the zeros captured above it
  // reach the tag cell as a new tag
  task automatic accept_tag_one(int setup);
    scan_t result;
    if (accepted_tag) return;
    access (1'b1, 1'b1, 6'h0b, 32'h0b0b_0000 + setup, 1'b0, result);
    finish(result);
  endtask

  // A scan whose Update-DR must be rejected or silent: no request, the tag
  // kept, and the rejected flag in the next capture only when the tag was new
  task automatic expect_no_access(int prior, bit new_tag, string what);
    scan_t result;
    look(result);
    repeat (20) @(posedge clk);
    if (received.size() != prior) fail_test($sformatf("%s reached the core", what));
    if (result[39] !== accepted_tag || result[35] || result[36] !== new_tag) begin
      fail_test($sformatf(
                "%s: captured %h, tag %b expected, rejected %b", what, result, accepted_tag, new_tag
                ));
    end
    look(result);
    if (result[36]) fail_test($sformatf("%s: rejected flag kept after its capture", what));
  endtask

  // Words that must never become an access: every short count of shifts,
  // five TMS high from Shift-DR at every count, corrupted check fields, and
  // the misaligned tail of a longer scan unless its check happens to match
  task automatic rejections(int setup);
    scan_t captured;
    scan_t result;
    scan_t in;
    scan_t final_word;
    scan_t word;
    int    prior;
    int    valid_short;

    answer_delay = 1;
    settle();

    $display("tb_mbist_tdr: every count of 0 to %0d shifts, then Update-DR", TDR_BITS - 1);
    valid_short = 0;
    for (int count = 0; count < TDR_BITS; count++) begin
      accept_tag_one(setup);
      look(captured);
      check_capture(captured, "capture before a short scan");
      captured[36:35] = 2'b00;
      in = partial_input(captured, count, final_word);
      prior = received.size();
      scan_bits(128'(in), count, 1'b1, result);
      scans++;
      if (u_dut.shift_r !== final_word) begin
        fail_test($sformatf(
                  "short scan of %0d left %h, planned %h", count, u_dut.shift_r, final_word));
      end
      if (final_word[39] != accepted_tag && final_word[47:40] == word_check(final_word[39:0])) begin
        valid_short++;
      end
      expect_no_access(prior, final_word[39] != accepted_tag, $sformatf(
                       "a scan of %0d shifts", count));
      if (final_word[39] != accepted_tag) rejected_partial++;
    end
    if (valid_short < TDR_BITS - 8) fail_test("too few short scans with a matching check field");

    $display("tb_mbist_tdr: five TMS high from Shift-DR after 0 to %0d shifts", TDR_BITS - 1);
    for (int count = 0; count < TDR_BITS; count++) begin
      accept_tag_one(setup);
      look(captured);
      check_capture(captured, "capture before a TMS reset");
      captured[36:35] = 2'b00;
      in = partial_input(captured, count, final_word);
      if (final_word[39] != accepted_tag) rejected_reset++;
      prior = received.size();
      scan_tms_reset(in, count);
      scans++;
      repeat (50) @(posedge clk);
      if (received.size() != prior) begin
        fail_test($sformatf("five TMS high after %0d shifts reached the core", count));
      end
      wait_ready();
      look(result);
      if (result !== scan_t'(48'h0004_0000_0000)) begin
        fail_test($sformatf("capture after five TMS high at %0d shifts: %h", count, result));
      end
    end

    $display("tb_mbist_tdr: a single flipped bit outside the tag");
    accept_tag_one(setup);
    for (int flip = 0; flip < TDR_BITS; flip++) begin
      if (flip == 39) continue;
      word = access_word(!accepted_tag, 1'b1, 6'h0c, 32'(rand64()));
      word[flip] = !word[flip];
      prior = received.size();
      scan(word, 1'b1, result);
      scans++;
      expect_no_access(prior, 1'b1, $sformatf("a word with bit %0d flipped", flip));
      rejected_check++;
    end

    $display("tb_mbist_tdr: %0d longer scans that end a word misaligned", MISALIGNED_SCANS);
    for (int n = 0; n < MISALIGNED_SCANS; n++) begin
      logic [127:0] stream;
      int unsigned extra;
      extra = pick(1, 16);
      word = access_word(!accepted_tag, chance(500), 6'(pick(0, 15)), 32'(rand64()));
      stream = {rand64(), rand64()};
      stream[TDR_BITS-1:0] = word;
      final_word = stream[extra+:TDR_BITS];
      prior = received.size();
      scan_bits(stream, TDR_BITS + extra, 1'b1, result);
      scans++;
      if (final_word[39] == accepted_tag) begin
        expect_no_access(prior, 1'b0, "a misaligned word with the accepted tag");
      end else if (final_word[47:40] != word_check(final_word[39:0])) begin
        expect_no_access(prior, 1'b1, "a misaligned word");
        rejected_misaligned++;
      end else begin
        // The check field matches by chance, so the word is a proper access
        misaligned_taken++;
        accepted_tag  = final_word[39];
        last_valid    = 1'b1;
        last_issue_at = update_at;
        issued++;
        repeat (400) @(posedge clk);
        if (received.size() != prior + 1 || received[prior].write !== final_word[38] ||
            received[prior].word !== final_word[37:32] ||
            received[prior].wdata !== final_word[31:0]) begin
          fail_test("a misaligned word with a matching check did not give its one access");
        end
        last_answer = expected_answer(final_word[38], final_word[37:32], final_word[31:0]);
        finish(result);
      end
    end
  endtask

  // Random scans: new and repeated tags, closed segments, slow answers and
  // resets of either side
  task automatic random_scans();
    scan_t result;
    $display("tb_mbist_tdr: %0d random scans", RANDOM_SCANS);
    for (int n = 0; n < RANDOM_SCANS; n++) begin
      logic [5:0] word;
      word = chance(100) ? 6'(pick(48, 63)) : 6'(pick(0, 15));
      answer_delay = chance(200) ? pick(100, 1500) : pick(0, 3);
      // The register file answers in two cycles, so a stale answer is out
      // before any access after a TAP reset; the slow answers here must be too
      if (chance(8)) begin
        pulse_tap_reset(pick(1, 4));
        if (answer_due) settle();
        if (chance(500)) wait_ready();
      end
      if (chance(8) && !core_reset_running) begin
        int unsigned length;
        length = pick(1, 300);
        fork
          core_reset(length);
        join_none
      end
      access (chance(700), chance(500), word, 32'(rand64()), chance(100), result);
      if (chance(300)) repeat (pick(1, 200)) @(posedge clk);
      if (!rst_n) wait (rst_n);
    end
    wait (rst_n);
    settle();
    wait_ready();
  endtask

endmodule
