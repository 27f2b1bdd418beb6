// Capture pulse check testbench

module tb_fdm_capture;
  import sc_pkg::*;
  import sc_lbist_pkg::RESET_CYCLES_WIDTH;

  localparam int unsigned RULE_SEED = 32'd4711;
  localparam int unsigned RULE_ROUNDS = 6;
  localparam int unsigned OCC_SEED = 32'd2718;
  localparam int unsigned OCC_SESSIONS = 1500;
  localparam int unsigned INJECTIONS = 200;
  localparam int unsigned ERROR_WAIT = 60;
  localparam int unsigned STUCK_LIMIT = 5000;

  typedef enum int {
    CLOSE_RISE,
    CLOSE_QUIESCE,
    CLOSE_CUT_RESET,
    CLOSE_CORE_RESET
  } close_e;

  typedef enum int {
    FAULT_NONE,
    FAULT_SECOND_PULSE,
    FAULT_EXTRA_CAPTURE
  } fault_e;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic        rst_n;
  int unsigned errors = 0;

  task automatic fail(string message);
    $display("ERROR at %0t: %s", $time, message);
    errors++;
    if (errors > 10) $fatal(1, "TEST FAILED: too many errors");
  endtask

  // ---------------------------------------------------------------------
  // Checker driven at its pins

  logic rule_gate_en;
  logic rule_scan_en;
  logic rule_quiesce_req;
  logic rule_cut_rst_n;
  logic rule_lbist;
  logic rule_mbist = 1'b0;
  logic rule_double;
  len_t rule_chain_len;
  logic rule_error;

  sc_fdm_capture u_rules (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_gate_en        (rule_gate_en),
      .i_scan_en        (rule_scan_en),
      .i_quiesce_req    (rule_quiesce_req),
      .i_cut_rst_n      (rule_cut_rst_n),
      .i_lbist          (rule_lbist),
      .i_mbist          (rule_mbist),
      .i_double_pulse   (rule_double),
      .i_lbist_chain_len(rule_chain_len),
      .o_error          (rule_error)
  );

  int unsigned rule_windows = 0;
  int unsigned rule_errors_expected = 0;

  // Verdict of a capture window, from the rules of the specification
  function automatic bit window_legal(bit lbist, bit double_pulse, int pulses, bit by_rise,
                                      int shifts, int chain_len);
    int expected;
    expected = double_pulse ? 2 : 1;
    if (pulses == expected) return !lbist || shifts >= chain_len;
    if (pulses == 0) return !(lbist && by_rise);
    return 1'b0;
  endfunction

  // One cycle at the pins; the error of the cycle is visible after its closing edge
  task automatic pins(bit gate_en, bit scan_en, bit quiesce_req, bit cut_rst_n, bit error_wanted);
    rule_gate_en     = gate_en;
    rule_scan_en     = scan_en;
    rule_quiesce_req = quiesce_req;
    rule_cut_rst_n   = cut_rst_n;
    @(posedge clk);
    #1;
    if (rst_n && rule_error !== error_wanted)
      fail($sformatf("error output %b, expected %b", rule_error, error_wanted));
  endtask

  task automatic rule_reset();
    rst_n = 1'b0;
    repeat (3) pins(1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
    rst_n = 1'b1;
  endtask

  // Functional mode and the CUT reset after a core reset, with the clock running
  task automatic functional(int cycles);
    repeat (cycles) pins(1'b1, 1'b0, 1'b0, 1'b1, 1'b0);
  endtask

  // Take the path: quiesce wait with the clock running, then scan enable up and settled
  task automatic take_path(int rise_settle);
    repeat ($urandom_range(1, 4)) pins(1'b1, 1'b0, 1'b1, 1'b1, 1'b0);
    repeat (rise_settle) pins(1'b0, 1'b1, 1'b1, 1'b1, 1'b0);
  endtask

  task automatic shifts(int count);
    repeat (count) begin
      pins(1'b1, 1'b1, 1'b1, 1'b1, 1'b0);
      repeat ($urandom_range(1, 2)) pins(1'b0, 1'b1, 1'b1, 1'b1, 1'b0);
    end
  endtask

  // One window: fall settle, pulses, settle, then the closing cycle. The
  // configuration changes inside the window, which must not count.
  task automatic window(bit lbist, bit double_pulse, int pulses, close_e close, int shift_count,
                        int chain_len);
    bit legal;
    rule_lbist = lbist;
    rule_double = double_pulse;
    rule_chain_len = len_t'(chain_len);
    legal = window_legal(lbist, double_pulse, pulses, close == CLOSE_RISE, shift_count, chain_len);
    rule_windows++;

    repeat ($urandom_range(1, 4)) pins(1'b0, 1'b0, 1'b1, 1'b1, 1'b0);
    for (int p = 0; p < pulses; p++) begin
      pins(1'b1, 1'b0, 1'b1, 1'b1, 1'b0);
      if ($urandom_range(0, 3) == 0) pins(1'b0, 1'b0, 1'b1, 1'b1, 1'b0);
    end
    rule_lbist     = $urandom_range(0, 1);
    rule_double    = $urandom_range(0, 1);
    rule_chain_len = len_t'($urandom_range(1, 20));
    repeat ($urandom_range(0, 4)) pins(1'b0, 1'b0, 1'b1, 1'b1, 1'b0);

    if (!legal) rule_errors_expected++;
    unique case (close)
      CLOSE_RISE: pins(1'b0, 1'b1, 1'b1, 1'b1, !legal);
      CLOSE_QUIESCE: begin
        pins(1'b1, 1'b0, 1'b0, 1'b1, !legal);
        functional($urandom_range(1, 4));
      end
      CLOSE_CUT_RESET: begin
        pins(1'b1, 1'b0, 1'b1, 1'b0, !legal);
        repeat ($urandom_range(1, 20)) pins(1'b1, 1'b0, 1'b1, 1'b0, 1'b0);
        pins(1'b1, 1'b0, 1'b1, 1'b1, 1'b0);
        functional($urandom_range(1, 4));
      end
      default: begin
        // A core reset forgets the window without a verdict
        rst_n = 1'b0;
        repeat ($urandom_range(1, 3)) pins(1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
        rst_n = 1'b1;
        if (!legal) rule_errors_expected--;
        functional($urandom_range(1, 4));
      end
    endcase
  endtask

  // Every pulse count, owner, configuration and close, with loads around the chain length
  task automatic check_rules();
    int chain_len;
    int shift_count;
    bit lbist;
    bit double_pulse;
    close_e close;
    void'($urandom(RULE_SEED));
    rule_lbist     = 1'b0;
    rule_double    = 1'b0;
    rule_chain_len = len_t'(1);
    rule_reset();
    functional(20);
    for (int round = 0; round < RULE_ROUNDS; round++) begin
      for (int owner = 0; owner < 2; owner++) begin
        for (int mode = 0; mode < 2; mode++) begin
          for (int pulses = 0; pulses <= 3; pulses++) begin
            for (int load = -1; load <= 1; load++) begin
              for (int close_index = 0; close_index < 4; close_index++) begin
                lbist        = owner[0];
                double_pulse = mode[0];
                close        = close_e'(close_index);
                chain_len    = $urandom_range(1, 12);
                shift_count  = chain_len + load;
                take_path($urandom_range(1, 4));

                // A legal window or two ahead of the one under test
                for (int lead = $urandom_range(0, 2); lead > 0; lead--) begin
                  shifts(chain_len);
                  window(lbist, double_pulse, double_pulse ? 2 : 1, CLOSE_RISE, chain_len,
                         chain_len);
                  repeat ($urandom_range(0, 3)) pins(1'b0, 1'b1, 1'b1, 1'b1, 1'b0);
                end

                shifts(shift_count);
                window(lbist, double_pulse, pulses, close, shift_count, chain_len);

                // Release the path after a window that closed by scan enable
                if (close == CLOSE_RISE) begin
                  repeat ($urandom_range(0, 3)) pins(1'b0, 1'b1, 1'b1, 1'b1, 1'b0);
                  window(lbist, double_pulse, 0, lbist ? CLOSE_CUT_RESET : CLOSE_QUIESCE, 0,
                         chain_len);
                end
                functional($urandom_range(0, 6));
              end
            end
          end
        end
      end
    end
    // A load longer than the shift count holds, with the longest chain length
    take_path(4);
    shifts(2100);
    window(1'b1, 1'b1, 2, CLOSE_RISE, 2100, 1200);
    window(1'b1, 1'b1, 0, CLOSE_CUT_RESET, 0, 1200);

    $display("rules: %0d windows, %0d errors expected and seen", rule_windows,
             rule_errors_expected);
  endtask

  // The memory BIST holds the path with the clock passing and scan enable
  // low, which is legal for any length. Scan enable high under it is an
  // error in every cycle, where the same pins under the tester are shifts.
  // A core reset clears the windows that the fault opens.
  task automatic check_mbist_rules();
    int unsigned errors_seen;
    rule_reset();
    functional(20);
    for (int hold = 0; hold < 20; hold++) begin
      repeat ($urandom_range(1, 4)) pins(1'b1, 1'b0, 1'b1, 1'b1, 1'b0);
      rule_mbist = 1'b1;
      repeat ($urandom_range(1, 600)) pins(1'b1, 1'b0, 1'b1, 1'b1, 1'b0);
      pins(1'b1, 1'b0, 1'b1, 1'b1, 1'b0);
      rule_mbist = 1'b0;
      functional($urandom_range(1, 6));
    end
    errors_seen = 0;
    for (int hold = 0; hold < 20; hold++) begin
      repeat ($urandom_range(1, 4)) pins(1'b1, 1'b0, 1'b1, 1'b1, 1'b0);
      rule_mbist = 1'b1;
      repeat ($urandom_range(0, 50)) pins(1'b1, 1'b0, 1'b1, 1'b1, 1'b0);
      repeat ($urandom_range(
          1, 3
      )) begin
        pins($urandom_range(0, 1), 1'b1, 1'b1, 1'b1, 1'b1);
        errors_seen++;
      end
      rule_mbist = 1'b0;
      rule_reset();
      functional($urandom_range(1, 6));
    end
    $display("memory BIST rules: 20 holds without an error, %0d cycles of scan enable flagged",
             errors_seen);
  endtask

  // ---------------------------------------------------------------------
  // Checker behind the clock controller

  logic                                  ate_req;
  logic                                  lbist_req;
  logic                                  quiesce_ack;
  capture_cfg_t                          cfg;
  logic         [RESET_CYCLES_WIDTH-1:0] reset_cycles_cfg;
  logic                                  slice_valid;
  logic                                  capture_start;
  logic                                  capture_decide;
  logic                                  capture_take;
  len_t                                  lbist_chain_len;

  owner_e                                owner;
  owner_e                                holder;
  logic                                  path_ready;
  logic                                  quiesce_req;
  logic                                  shift_pulse;
  logic                                  capture_done;
  logic                                  cut_clk;
  logic                                  scan_en;
  logic                                  cut_rst_n;
  logic                                  gate_en;
  logic                                  occ_error;

  sc_occ u_occ (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ate_req       (ate_req),
      .i_lbist_req     (lbist_req),
      .i_mbist_req     (1'b0),
      .o_mbist_grant   (),
      .o_mbist_held    (),
      .o_mbist_refused (),
      .o_owner         (owner),
      .o_holder        (holder),
      .o_path_ready    (path_ready),
      .o_path_drop     (),
      .o_refused       (),
      .o_lbist_refused (),
      .o_idle          (),
      .o_quiesce_req   (quiesce_req),
      .i_quiesce_ack   (quiesce_ack),
      .i_capture_cfg   (cfg),
      .i_reset_cycles  (reset_cycles_cfg),
      .i_slice_valid   (slice_valid),
      .o_shift_pulse   (shift_pulse),
      .i_capture_start (capture_start),
      .i_capture_decide(capture_decide),
      .i_capture_take  (capture_take),
      .i_capture_owed  (1'b0),
      .o_capture_pulsed(),
      .o_capture_done  (capture_done),
      .o_cut_clk       (cut_clk),
      .o_scan_en       (scan_en),
      .o_cut_rst_n     (cut_rst_n),
      .o_fdm_state     (),
      .o_gate_en       (gate_en)
  );

  sc_fdm_capture u_check (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_gate_en        (gate_en),
      .i_scan_en        (scan_en),
      .i_quiesce_req    (quiesce_req),
      .i_cut_rst_n      (cut_rst_n),
      .i_lbist          (holder == OWNER_LBIST),
      .i_mbist          (holder == OWNER_MBIST),
      .i_double_pulse   (cfg.double_pulse),
      .i_lbist_chain_len(lbist_chain_len),
      .o_error          (occ_error)
  );

  // Functional side: acknowledge after a delay, or withdraw it on purpose
  bit ack_force_low = 1'b0;

  always @(posedge clk) begin
    if (ack_force_low || !rst_n || !quiesce_req) quiesce_ack <= 1'b0;
    else if ($urandom_range(0, 2) == 0) quiesce_ack <= 1'b1;
  end

  // Windows seen at the pins, for the coverage summary and the time of the close
  bit          pin_scan_en;
  bit          pin_window;
  int          pin_pulses;
  bit          pin_lbist;
  int unsigned window_count        [2][3];
  int unsigned release_pairs = 0;
  int unsigned reset_in_window = 0;

  // Follow the windows of the cycle just sampled; returns 1 in a closing cycle
  function automatic bit observe();
    bit closing;
    closing = 1'b0;
    if (!rst_n) begin
      if (pin_window) reset_in_window++;
      pin_window = 1'b0;
    end else if (pin_window && (scan_en || !quiesce_req || !cut_rst_n)) begin
      window_count[pin_lbist][pin_pulses>2?2 : pin_pulses]++;
      if (!scan_en && pin_pulses != 0) release_pairs++;
      pin_window = 1'b0;
      closing    = 1'b1;
    end else if (!pin_window && pin_scan_en && !scan_en && quiesce_req && cut_rst_n) begin
      pin_window = 1'b1;
      pin_pulses = 0;
      pin_lbist  = holder == OWNER_LBIST;
    end
    if (pin_window && gate_en) pin_pulses++;
    pin_scan_en = rst_n && scan_en;
    return closing;
  endfunction

  // Stimulus of the two owners: the LBIST manager captures every pattern
  // after its load with decide and take at once, the tester decides later
  // and may suppress the capture
  typedef enum int {
    ST_GAP,
    ST_REQUEST,
    ST_LOAD,
    ST_CAPTURE,
    ST_WAIT_DONE,
    ST_END
  } stim_e;

  stim_e       stim;
  int          stim_cycles;
  bit          session_lbist;
  int          sessions_left;
  int          patterns_left;
  int          slices_left;
  int          session_length;
  bit          flushing;
  int          decide_delay;
  bit          start_sent;
  int          abort_at;
  int          abort_kind;
  int          gap_cycles;
  int          reset_left;
  int unsigned session_count;
  fault_e      fault;
  bit          fault_armed;
  bit          fault_done;
  bit          capture_pulse_last;

  task automatic set_request(bit value);
    if (session_lbist) lbist_req <= value;
    else ate_req <= value;
  endtask

  task automatic new_lbist_session();
    session_length = $urandom_range(1, 6);
    lbist_chain_len  <= len_t'(session_length);
    cfg.double_pulse <= 1'($urandom_range(0, 1));
    patterns_left = $urandom_range(1, 3);
    flushing = 1'b0;
  endtask

  task automatic new_pattern();
    slices_left = session_lbist ? session_length : $urandom_range(1, 6);
    start_sent  = 1'b0;
  endtask

  task automatic new_run();
    cfg.fall_settle <= 4'($urandom_range(0, 3) == 0 ? $urandom_range(1, 15) : $urandom_range(1, 4));
    cfg.rise_settle <= 4'($urandom_range(0, 3) == 0 ? $urandom_range(1, 15) : $urandom_range(1, 4));
    cfg.double_pulse <= 1'($urandom_range(0, 1));
    reset_cycles_cfg <= RESET_CYCLES_WIDTH'($urandom_range(1, 24));
    session_lbist = (fault == FAULT_EXTRA_CAPTURE) ? 1'b1 : 1'($urandom_range(0, 1));
    sessions_left = session_lbist ? $urandom_range(1, 2) : 1;
    patterns_left = $urandom_range(1, 4);
    if (session_lbist) new_lbist_session();
    abort_kind = (fault != FAULT_NONE) ? 0 : $urandom_range(0, 4);
    abort_at   = $urandom_range(0, 80);
    session_count++;
  endtask

  // Release, acknowledge drop or core reset at a random point of the run
  task automatic disturb();
    unique case (abort_kind)
      1, 2: begin
        set_request(1'b0);
        stim = ST_END;
      end
      3: begin
        ack_force_low = 1'b1;
        stim = ST_END;
      end
      4: begin
        rst_n <= 1'b0;
        reset_left = $urandom_range(1, 4);
        stim = ST_END;
      end
      default: ;
    endcase
    abort_kind = 0;
  endtask

  task automatic load_step();
    slice_valid <= 1'b1;
    if (slice_valid && shift_pulse) begin
      slices_left--;
      if (slices_left == 0) begin
        slice_valid <= 1'b0;
        if (flushing) begin
          sessions_left--;
          if (sessions_left == 0) begin
            set_request(1'b0);
            stim = ST_END;
          end else begin
            new_lbist_session();
            new_pattern();
          end
        end else begin
          stim = ST_CAPTURE;
          decide_delay = session_lbist ? 0 : $urandom_range(0, 12);
        end
      end
    end
  endtask

  task automatic stimulus_step();
    stim_cycles++;
    if (stim_cycles > STUCK_LIMIT)
      $fatal(
          1,
          "TEST FAILED: stimulus stuck in %s (rst_n %b, reset %0d, quiesce %b, CUT reset %b)",
          stim.name(),
          rst_n,
          reset_left,
          quiesce_req,
          cut_rst_n
      );
    capture_start  <= 1'b0;
    capture_decide <= 1'b0;
    capture_take   <= 1'b0;

    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
    end
    if (abort_kind != 0 && stim inside {ST_LOAD, ST_CAPTURE, ST_WAIT_DONE}) begin
      if (abort_at == 0) disturb();
      else abort_at--;
    end
    if (stim inside {ST_LOAD, ST_CAPTURE, ST_WAIT_DONE} && !path_ready && !capture_done) begin
      stim = ST_END;
    end

    unique case (stim)
      ST_GAP: begin
        slice_valid <= 1'b0;
        if (gap_cycles > 0) begin
          gap_cycles--;
        end else if (!quiesce_req && cut_rst_n && reset_left == 0 && rst_n) begin
          new_run();
          set_request(1'b1);
          stim_cycles = 0;
          stim = ST_REQUEST;
        end
      end

      ST_REQUEST: begin
        if (path_ready) begin
          new_pattern();
          stim = ST_LOAD;
        end
      end

      ST_LOAD: load_step();

      ST_CAPTURE: begin
        slice_valid <= 1'b0;
        if (!start_sent) begin
          capture_start <= 1'b1;
          start_sent = 1'b1;
        end
        if (decide_delay == 0) begin
          capture_decide <= 1'b1;
          capture_take   <= session_lbist ? 1'b1 : 1'($urandom_range(0, 3) != 0);
          stim = ST_WAIT_DONE;
        end else begin
          decide_delay--;
        end
      end

      ST_WAIT_DONE: begin
        if (capture_done) begin
          // An upset of the sequencer's start flop asks for a second window at once
          if (fault_armed && fault == FAULT_EXTRA_CAPTURE) begin
            capture_start  <= 1'b1;
            capture_decide <= 1'b1;
            capture_take   <= 1'b1;
            fault_armed = 1'b0;
            fault_done  = 1'b1;
          end
          patterns_left--;
          if (patterns_left == 0 && session_lbist) begin
            flushing = 1'b1;
            new_pattern();
            stim = ST_LOAD;
          end else if (patterns_left == 0) begin
            set_request(1'b0);
            stim = ST_END;
          end else begin
            new_pattern();
            stim = ST_LOAD;
          end
        end
      end

      ST_END: begin
        slice_valid <= 1'b0;
        set_request(1'b0);
        if (!quiesce_req && reset_left == 0) begin
          ack_force_low = 1'b0;
          gap_cycles = $urandom_range(0, 4);
          stim = ST_GAP;
        end
      end

      default: stim = ST_GAP;
    endcase
  endtask

  // Flip the second-pulse flop at the first capture pulse, as an upset would
  always @(negedge clk) begin
    if (fault_armed && fault == FAULT_SECOND_PULSE && u_occ.capture_pulse_r &&
        !capture_pulse_last) begin
      u_occ.second_pulse_r = !u_occ.second_pulse_r;
      fault_armed = 1'b0;
      fault_done = 1'b1;
    end
    capture_pulse_last = u_occ.capture_pulse_r;
  end

  // Run legal sessions, or one fault per run until count faults were checked
  task automatic run_occ(fault_e kind, int unsigned count);
    int unsigned done_count;
    int waited;
    bit expect_error;
    fault         = kind;
    fault_armed   = 1'b0;
    fault_done    = 1'b0;
    done_count    = 0;
    session_count = 0;
    stim          = ST_END;
    gap_cycles    = 0;
    waited        = 0;
    ate_req       = 1'b0;
    lbist_req     = 1'b0;
    slice_valid   = 1'b0;
    rst_n         = 1'b0;
    reset_left    = 3;
    expect_error  = 1'b0;
    while ((kind == FAULT_NONE) ? session_count < count : done_count < count) begin
      @(posedge clk);
      #2;
      if (occ_error !== expect_error)
        fail($sformatf(
             "%s: capture error %b in run %0d, expected %b",
             kind.name(),
             occ_error,
             session_count,
             expect_error
             ));
      if (expect_error) begin
        // Clear the alarm path with a core reset and start again
        expect_error = 1'b0;
        done_count++;
        rst_n <= 1'b0;
        reset_left = 3;
        fault_done = 1'b0;
        stim       = ST_END;
      end
      if (observe() && fault_done) expect_error = 1'b1;
      if (kind != FAULT_NONE && !fault_done && !fault_armed && stim == ST_LOAD) begin
        fault_armed = 1'b1;
        waited      = 0;
      end
      if (fault_done && ++waited > ERROR_WAIT)
        $fatal(
            1,
            "TEST FAILED: %s: no window closed %0d cycles after the fault",
            kind.name(),
            ERROR_WAIT
        );
      stimulus_step();
    end
  endtask

  // ---------------------------------------------------------------------

  initial begin
    int unsigned legal_windows;
    $display("tb_fdm_capture: rule seed %0d, controller seed %0d", RULE_SEED, OCC_SEED);
    rst_n            = 1'b0;
    ate_req          = 1'b0;
    lbist_req        = 1'b0;
    cfg              = '{rise_settle: 4'd4, fall_settle: 4'd4, double_pulse: 1'b1};
    reset_cycles_cfg = RESET_CYCLES_WIDTH'(16);
    slice_valid      = 1'b0;
    capture_start    = 1'b0;
    capture_decide   = 1'b0;
    capture_take     = 1'b0;
    lbist_chain_len  = len_t'(1);

    // Pin-level rules
    check_rules();
    check_mbist_rules();

    // Legal sessions of both owners behind the clock controller
    void'($urandom(OCC_SEED));
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
    $display("controller: %0d legal runs", OCC_SESSIONS);
    run_occ(FAULT_NONE, OCC_SESSIONS);
    foreach (window_count[lbist, pulses])
    $display(
        "  %s windows with %0d%s pulses: %0d",
        lbist ? "LBIST " : "tester",
        pulses,
        pulses == 2 ? " or more" : "",
        window_count[lbist][pulses]
    );
    $display("  windows ended by a release after their pulses: %0d, by a core reset: %0d",
             release_pairs, reset_in_window);
    legal_windows = 0;
    foreach (window_count[lbist, pulses]) legal_windows += window_count[lbist][pulses];
    if (window_count[0][0] == 0 || window_count[0][1] == 0 || window_count[0][2] == 0 ||
        window_count[1][0] == 0 || window_count[1][1] == 0 || window_count[1][2] == 0 ||
        release_pairs == 0 || reset_in_window == 0)
      fail("a kind of capture window was never seen");

    $display("controller: %0d flips of the second-pulse flop", INJECTIONS);
    run_occ(FAULT_SECOND_PULSE, INJECTIONS);
    $display("controller: %0d extra LBIST capture requests", INJECTIONS);
    run_occ(FAULT_EXTRA_CAPTURE, INJECTIONS);

    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
