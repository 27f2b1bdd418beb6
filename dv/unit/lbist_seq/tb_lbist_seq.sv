// LBIST sequencer testbench

module tb_lbist_seq;
  import sc_pkg::*;
  import sc_lbist_pkg::*;
  import tb_lbist_seq_ref_pkg::*;

  typedef len_t chain_lengths_t[NUM_CHAINS];

  function automatic chain_lengths_t make_chain_lengths();
    chain_lengths_t lengths;
    for (int c = 0; c < NUM_CHAINS; c++) lengths[c] = len_t'(chain_cells(c));
    return lengths;
  endfunction

  localparam chain_lengths_t CHAIN_LENGTHS = make_chain_lengths();
  localparam int RUN_TIMEOUT = 1000000;
  localparam int NEVER = -1;
  localparam defect_t NO_DEFECT = '{
      active: 0,
      chain: 0,
      position: 0,
      value: 0,
      first: 0,
      last: 0,
      run_mask: 0
  };

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // Stop a hung test. A passing test takes about 640,000 cycles.
  localparam int unsigned CYCLE_LIMIT = 2000000;
  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "TEST FAILED: cycle watchdog, no end after %0d cycles", CYCLE_LIMIT);
  end

  // Register file side
  logic                                start = 1'b0;
  logic                                stop = 1'b0;
  lbist_session_t                      sessions             [NUM_SESSIONS];
  lbist_timing_t                       timing;
  logic           [ TIMEOUT_WIDTH-1:0] quiesce_timeout;
  logic           [WATCHDOG_WIDTH-1:0] watchdog;
  logic                                diag_en = 1'b0;
  logic                                table_valid = 1'b0;
  session_index_t                      table_session = '0;
  logic                                busy;
  logic                                started;
  logic                                done;
  logic                                report_write;
  session_index_t                      report_session;
  lbist_report_t                       report;
  logic                                rerun;
  session_index_t                      session;
  lbist_state_e                        state;
  logic           [ PATTERN_WIDTH-1:0] progress_patterns;
  window_t                             progress_window;

  // Functional side
  logic                                lbist_start = 1'b0;
  logic                                wake_req = 1'b0;
  logic                                alarm = 1'b0;
  logic                                quiesce_req;
  logic                                quiesce_ack;
  logic                                ate_req = 1'b0;
  logic                                ack_drop = 1'b0;
  int                                  ack_first = 4;
  int                                  ack_last = NEVER;
  int                                  quiesce_edges;

  // Wake, stop and tester request placed by the cycles of the run's request
  logic                                wake_pin;
  logic                                stop_pin;
  logic                                ate_pin;
  bit                                  abort_placed = 1'b0;
  int                                  abort_cycle = 0;
  bit                                  abort_by_stop = 1'b0;
  logic                                abort_now;
  logic                                abort_held = 1'b0;
  bit                                  tie_placed = 1'b0;
  int                                  tie_offset = 0;
  logic                                tie_now;
  logic                                tie_held = 1'b0;
  int                                  request_cycles = 0;

  // Clock controller
  logic                                lbist_req;
  capture_cfg_t                        capture_cfg;
  logic           [               7:0] reset_cycles;
  logic                                path_ready;
  owner_e                              owner;
  owner_e                              holder;
  logic                                occ_refused;
  logic                                occ_check_error;
  logic                                lbist_refused;
  logic                                occ_idle;
  logic                                slice_valid;
  logic                                shift_pulse;
  logic                                capture_start;
  logic                                capture_decide;
  logic                                capture_take;
  logic                                capture_pulsed;
  logic                                capture_done;
  logic                                cut_clk;
  logic                                scan_en;
  logic                                cut_rst_n;

  // Ring, chains, unload and MISR
  logic                                seed_load;
  word_t                               seed;
  logic                                ring_step;
  slice_t                              ring_slice;
  slice_t                              chain_si;
  slice_t                              chain_so;
  len_t                                unload_index;
  logic                                unload_has_response;
  logic                                unload_last;
  logic                                mask_write;
  mask_t                               mask_value;
  logic                                misr_clear_signature;
  logic                                checkpoint_en;
  word_t                               misr_signature;
  logic                                misr_unload_done;
  logic                                checkpoint_valid;
  word_t                               checkpoint;
  logic                                ram_en;
  window_t                             ram_addr;
  word_t                               ram_rdata;
  logic                                xm_valid;
  slice_t                              xm_data;
  logic                                xm_has_response;
  logic                                xm_last;
  logic                                cmp_valid;
  logic           [     CMP_WIDTH-1:0] cmp_data;
  logic                                cmp_has_response;
  logic                                cmp_last;

  sc_lbist_seq u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_start               (start),
      .i_stop                (stop_pin),
      .i_sessions            (sessions),
      .i_timing              (timing),
      .i_quiesce_timeout     (quiesce_timeout),
      .i_watchdog            (watchdog),
      .i_diag_en             (diag_en),
      .i_table_valid         (table_valid),
      .i_table_session       (table_session),
      .o_busy                (busy),
      .o_started             (started),
      .o_done                (done),
      .o_report_write        (report_write),
      .o_report_session      (report_session),
      .o_report              (report),
      .o_rerun               (rerun),
      .o_session             (session),
      .o_state               (state),
      .o_progress_patterns   (progress_patterns),
      .o_progress_window     (progress_window),
      .i_lbist_start         (lbist_start),
      .i_wake_req            (wake_pin),
      .i_quiesce_ack         (quiesce_ack),
      .i_alarm               (alarm),
      .o_lbist_req           (lbist_req),
      .o_capture_cfg         (capture_cfg),
      .o_reset_cycles        (reset_cycles),
      .i_path_ready          (path_ready),
      .i_owner               (owner),
      .i_holder              (holder),
      .i_lbist_refused       (lbist_refused),
      .i_occ_idle            (occ_idle),
      .o_slice_valid         (slice_valid),
      .i_shift_pulse         (shift_pulse),
      .o_capture_start       (capture_start),
      .o_capture_decide      (capture_decide),
      .o_capture_take        (capture_take),
      .i_capture_pulsed      (capture_pulsed),
      .i_capture_done        (capture_done),
      .o_ring_seed_load      (seed_load),
      .o_ring_seed           (seed),
      .o_ring_step           (ring_step),
      .i_ring_slice          (ring_slice),
      .o_chain_si            (chain_si),
      .o_unload_index        (unload_index),
      .o_unload_has_response (unload_has_response),
      .o_unload_last         (unload_last),
      .o_mask_write          (mask_write),
      .o_mask_value          (mask_value),
      .o_misr_clear_signature(misr_clear_signature),
      .o_checkpoint_en       (checkpoint_en),
      .i_misr_signature      (misr_signature),
      .i_misr_unload_done    (misr_unload_done),
      .i_checkpoint_valid    (checkpoint_valid),
      .i_checkpoint          (checkpoint),
      .o_ram_en              (ram_en),
      .o_ram_addr            (ram_addr),
      .i_ram_rdata           (ram_rdata)
  );

  sc_occ u_occ (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ate_req       (ate_pin),
      .i_lbist_req     (lbist_req),
      .i_mbist_req     (1'b0),
      .o_mbist_grant   (),
      .o_mbist_held    (),
      .o_mbist_refused (),
      .o_owner         (owner),
      .o_holder        (holder),
      .o_path_ready    (path_ready),
      .o_refused       (occ_refused),
      .o_lbist_refused (lbist_refused),
      .o_idle          (occ_idle),
      .o_quiesce_req   (quiesce_req),
      .i_quiesce_ack   (quiesce_ack),
      .i_capture_cfg   (capture_cfg),
      .i_reset_cycles  (reset_cycles),
      .i_slice_valid   (slice_valid),
      .o_shift_pulse   (shift_pulse),
      .i_capture_start (capture_start),
      .i_capture_decide(capture_decide),
      .i_capture_take  (capture_take),
      .i_capture_owed  (1'b0),
      .o_capture_pulsed(capture_pulsed),
      .o_capture_done  (capture_done),
      .o_cut_clk       (cut_clk),
      .o_scan_en       (scan_en),
      .o_cut_rst_n     (cut_rst_n),
      .o_fdm_state     (),
      .o_check_error   (occ_check_error)
  );
  sc_ring u_ring (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_clear    (1'b0),
      .i_seed_load(seed_load),
      .i_seed     (seed),
      .i_step     (ring_step),
      .i_inject   ('0),
      .o_state    (),
      .o_slice    (ring_slice),
      .o_mask_bits()
  );

  sc_xmask #(
      .CHAIN_LENGTHS(CHAIN_LENGTHS)
  ) u_xmask (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_mask_write  (mask_write),
      .i_mask_value  (mask_value),
      .o_mask        (),
      .i_sample      (shift_pulse),
      .i_so          (chain_so),
      .i_index       (unload_index),
      .i_has_response(unload_has_response),
      .i_last        (unload_last),
      .o_valid       (xm_valid),
      .o_data        (xm_data),
      .o_has_response(xm_has_response),
      .o_last        (xm_last),
      .o_parity_error()
  );

  sc_cmp u_cmp (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_valid       (xm_valid),
      .i_data        (xm_data),
      .i_has_response(xm_has_response),
      .i_last        (xm_last),
      .i_diag_sel0   (3'd0),
      .i_diag_sel1   (3'd1),
      .o_valid       (cmp_valid),
      .o_data        (cmp_data),
      .o_has_response(cmp_has_response),
      .o_last        (cmp_last),
      .o_diag        ()
  );

  sc_misr u_misr (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_clear           (1'b0),
      .i_clear_signature (misr_clear_signature),
      .i_valid           (cmp_valid),
      .i_data            (cmp_data),
      .i_has_response    (cmp_has_response),
      .i_last            (cmp_last),
      .i_compare         (1'b0),
      .i_expected        ('0),
      .o_signature       (misr_signature),
      .o_compare_done    (),
      .o_fail            (),
      .o_first_fail_index(),
      .o_mismatch_count  (),
      .o_response_count  (),
      .i_checkpoint_en   (checkpoint_en),
      .o_unload_done     (misr_unload_done),
      .o_checkpoint_valid(checkpoint_valid),
      .o_checkpoint      (checkpoint)
  );
  // Checkpoint table, read data one cycle after the enable
  word_t table_ram[TABLE_DEPTH];

  always_ff @(posedge clk) begin
    if (ram_en) ram_rdata <= table_ram[ram_addr];
  end

  // Functional side. The edges at which o_quiesce_req is high are numbered
  // from 1, and the acknowledge is high at edges ack_first to ack_last.
  always_ff @(posedge clk) begin
    if (!rst_n || !quiesce_req) quiesce_edges <= 0;
    else quiesce_edges <= quiesce_edges + 1;
  end

  always_comb begin
    quiesce_ack = quiesce_req && !ack_drop && ack_first != NEVER &&
        quiesce_edges + 1 >= ack_first && (ack_last == NEVER || quiesce_edges + 1 <= ack_last);
  end

  // Request cycle k of o_quiesce_req ends with edge k + 1. Cycle -1 is the
  // cycle before o_quiesce_req rises, with the run's request already up. A
  // placed wake stays high until the next test, a placed stop lasts one cycle.
  always_comb begin
    abort_now = 1'b0;
    if (!abort_placed || abort_held) abort_now = 1'b0;
    else if (abort_cycle < 0) abort_now = u_dut.request_r && !quiesce_req;
    else abort_now = quiesce_req && quiesce_edges == abort_cycle;
    wake_pin = wake_req || (!abort_by_stop && (abort_now || abort_held));
    stop_pin = stop || (abort_by_stop && abort_now);
  end

  // The tester asks for the path tie_offset cycles after the first cycle of
  // the run's request and keeps asking until the next test
  always_comb begin
    tie_now = 1'b0;
    if (!tie_placed || tie_held) tie_now = 1'b0;
    else if (tie_offset < 0) tie_now = state == LB_ST_QUIESCE && !lbist_req;
    else tie_now = lbist_req && request_cycles == tie_offset;
    ate_pin = ate_req || tie_now || tie_held;
  end

  always @(posedge clk) begin
    if (abort_now) abort_held <= 1'b1;
    if (tie_now) tie_held <= 1'b1;
    if (started) request_cycles <= 0;
    else if (lbist_req) request_cycles <= request_cycles + 1;
  end

  // Circuit under test, clocked by the CUT clock. The scan inputs are taken
  // in the low phase and the CUT acts just after the edge, as a flop would.
  cut_state_t cut_cells;
  int         cut_len = MAX_CELLS;
  int         cut_pattern;
  int         cut_run;
  int         cut_session;
  defect_t    defect = NO_DEFECT;
  int         defect_session = 0;
  logic       scan_en_half;
  slice_t     chain_si_half;
  int         capture_pulses = 0;
  logic       capture_window = 1'b0;
  int         window_pulses = 0;
  int         cut_captures = 0;

  always_comb begin
    for (int c = 0; c < NUM_CHAINS; c++) chain_so[c] = cut_cells[c][used_cells(c, cut_len)-1];
  end

  always @(negedge clk) begin
    scan_en_half  <= scan_en;
    chain_si_half <= chain_si;
  end

  // A pulse with scan enable low captures only inside a capture window. The
  // pulses of the CUT reset sequence and of functional mode are not modelled.
  always @(posedge clk) begin
    if (seed_load) begin
      cut_len     = int'(sessions[session].chain_len);
      cut_pattern = -1;
      cut_run     = int'(rerun);
      cut_session = int'(session);
      cut_captures = 0;
    end
    if (capture_start) begin
      cut_pattern++;
      capture_window = 1'b1;
      window_pulses  = 0;
    end
    if (capture_done || !cut_rst_n || !rst_n) capture_window = 1'b0;
    #1;
    if (rst_n && quiesce_req && cut_clk) begin
      if (scan_en_half) begin
        void'(cut_shift(cut_cells, cut_len, chain_si_half));
      end else if (capture_window) begin
        capture_pulses++;
        window_pulses++;
        if (window_pulses == (sessions[cut_session].double_pulse ? 2 : 1)) cut_captures++;
        cut_capture(cut_cells, cut_len, (cut_session == defect_session) ? defect : NO_DEFECT,
                    cut_pattern, cut_run);
      end
    end
  end

  // Progress and error counts
  int errors = 0;
  int checks = 0;

  task automatic fail(string message);
    $display("[%0t] ERROR: %s", $time, message);
    errors++;
  endtask

  // Results as the register file would hold them
  lbist_report_t results                 [NUM_SESSIONS];
  int            running_seen            [NUM_SESSIONS];
  int            runs_started = 0;
  int            runs_done = 0;
  int            request_cycles_seen = 0;
  int            request_wait_seen = 0;
  int            quiesce_edges_seen = 0;
  int            first_ack_edge = NEVER;
  logic          scan_en_rose = 1'b0;
  logic          cut_reset_seen = 1'b0;
  logic          occ_refused_seen = 1'b0;
  bit            flip_test = 1'b0;
  int            check_error_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (started) begin
        runs_started++;
        for (int s = 0; s < NUM_SESSIONS; s++) begin
          results[s]      = REPORT_RESET;
          running_seen[s] = 0;
        end
      end
      if (report_write) begin
        results[report_session] = report;
        if (report.result == RES_RUNNING) running_seen[report_session]++;
      end
      if (done) runs_done++;
      if (lbist_req) request_cycles_seen++;
      if (lbist_req && !quiesce_req && quiesce_edges_seen == 0) request_wait_seen++;
      if (quiesce_req) begin
        quiesce_edges_seen++;
        if (quiesce_ack && first_ack_edge == NEVER) first_ack_edge = quiesce_edges_seen;
      end
      if (scan_en) scan_en_rose = 1'b1;
      if (!cut_rst_n) cut_reset_seen = 1'b1;
      if (occ_refused) occ_refused_seen = 1'b1;
      if (occ_check_error) begin
        check_error_cycles++;
        if (!flip_test) fail("clock controller check error without a flipped flop");
      end
    end
  end

  // Run timing, in cycles from the start: the CUT reset sequence and done
  int run_cycle = 0;
  int start_cycle = 0;
  int cut_fall_cycle = NEVER;
  int cut_rise_cycle = NEVER;
  int done_cycle = NEVER;
  int request_first_cycle = NEVER;
  int ate_first_cycle = NEVER;

  always @(posedge clk) begin
    run_cycle++;
    if (rst_n) begin
      if (started) begin
        start_cycle         = run_cycle;
        cut_fall_cycle      = NEVER;
        cut_rise_cycle      = NEVER;
        done_cycle          = NEVER;
        request_first_cycle = NEVER;
        ate_first_cycle     = NEVER;
      end
      if (lbist_req && request_first_cycle == NEVER) request_first_cycle = run_cycle;
      if (ate_pin && ate_first_cycle == NEVER) ate_first_cycle = run_cycle;
      if (busy && !cut_rst_n && cut_fall_cycle == NEVER) cut_fall_cycle = run_cycle - start_cycle;
      if (cut_rst_n && cut_fall_cycle != NEVER && cut_rise_cycle == NEVER) begin
        cut_rise_cycle = run_cycle - start_cycle;
      end
      if (done) done_cycle = run_cycle - start_cycle;
    end
  end


  // Load monitor: slice data, unload tags, shift counts and pacing
  word_t ref_ring;
  int    shift_count = 0;
  int    capture_count = 0;
  int    run_len = 1;
  int    run_patterns = 1;
  int    run_rise = 0;
  int    run_fall = 0;
  int    cycle = 0;
  int    pattern_start_cycle = -1;
  int    max_period = 0;
  int    period_limit = 0;
  logic  watch_abort = 1'b0;
  logic  abort_raised = 1'b0;
  int    runs_completed = 0;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      shift_count   = 0;
      capture_count = 0;
    end else if (seed_load) begin
      ref_ring            = seed;
      shift_count         = 0;
      capture_count       = 0;
      run_len             = int'(sessions[session].chain_len);
      run_patterns        = int'(sessions[session].patterns_m1) + 1;
      run_rise            = int'(timing.rise_settle);
      run_fall            = int'(timing.fall_settle);
      pattern_start_cycle = -1;
      if (seed !== sessions[session].seed) fail("seed is not the session seed");
      if (!mask_write || mask_value !== sessions[session].mask)
        fail("mask not written at seed load");
      if (!misr_clear_signature) fail("signature not cleared at seed load");
    end
    if (rst_n && shift_pulse && slice_valid) begin
      int index;
      index = shift_count % run_len;
      checks++;
      if (chain_si !== phase_slice(ref_ring)) begin
        fail($sformatf("slice %0d differs from the phase shifter of R_%0d", shift_count, shift_count
             ));
      end
      if (int'(unload_index) != index || unload_last !== (index == run_len - 1)) begin
        fail($sformatf("unload tags %0d/%0d at shift %0d", unload_index, unload_last, shift_count));
      end
      if (unload_has_response !== (shift_count >= run_len)) begin
        fail($sformatf("response tag %0d at shift %0d", unload_has_response, shift_count));
      end
      if (shift_count >= (run_patterns + 1) * run_len) fail("shift after the flush");
      if (shift_count / run_len != capture_count) begin
        fail($sformatf("shift %0d out of step with %0d captures", shift_count, capture_count));
      end
      if (index == 0) begin
        if (pattern_start_cycle >= 0) begin
          int period;
          period = cycle - pattern_start_cycle;
          if (period > max_period) max_period = period;
          if (period > 2 * run_len + run_fall + run_rise + 8) begin
            fail($sformatf("pattern period %0d over the bound for L=%0d", period, run_len));
          end
        end
        pattern_start_cycle = cycle;
      end
      ref_ring = ring_next(ref_ring);
      shift_count++;
      if (shift_count == (run_patterns + 1) * run_len) runs_completed++;
    end
    if (rst_n && capture_start) begin
      if (shift_count != (capture_count + 1) * run_len) begin
        fail($sformatf("capture after %0d shifts, %0d captures before", shift_count, capture_count
             ));
      end
      if (capture_count >= run_patterns) fail("capture of the flush");
      if (!capture_decide || !capture_take) fail("capture not decided as a take");
      capture_count++;
    end
    if (abort_raised && (slice_valid || capture_start)) begin
      fail("shift or capture requested after the abort");
    end
    if (watch_abort && (wake_req || stop || alarm)) abort_raised = 1'b1;
  end

  // Configure one session from the reference model
  task automatic set_session(int s, word_t session_seed, int patterns, int chain_len,
                             mask_t group_mask, bit double_pulse, bit spoil = 1'b0);
    word_t signature;
    word_t checkpoints[$];
    session_run(session_seed, patterns, chain_len, group_mask, double_pulse, NO_DEFECT, 0,
                signature, checkpoints);
    sessions[s] = '{
        enable: 1'b1,
        double_pulse: double_pulse,
        chain_len: len_t'(chain_len),
        patterns_m1: PATTERN_WIDTH'(patterns - 1),
        mask: group_mask,
        seed: session_seed,
        expected: spoil ? signature ^ 64'h1 : signature
    };
  endtask

  // Fill the checkpoint table with the good checkpoints of a session. Entries
  // from W-1 on are never compared, so they hold a wrong value.
  task automatic set_table(int s);
    word_t signature;
    word_t checkpoints[$];
    int    windows;
    session_run(sessions[s].seed, int'(sessions[s].patterns_m1) + 1, int'(sessions[s].chain_len),
                sessions[s].mask, sessions[s].double_pulse, NO_DEFECT, 0, signature, checkpoints);
    windows = int'(sessions[s].patterns_m1[15:8]) + 1;
    for (int w = 0; w < TABLE_DEPTH; w++) begin
      table_ram[w] = (w < windows - 1) ? checkpoints[w] : ~signature;
    end
    table_valid   = 1'b1;
    table_session = session_index_t'(s);
  endtask

  // Outcome of a re-run as the specification defines it
  function automatic lbist_report_t rerun_outcome(int s);
    word_t good_signature;
    word_t good[$];
    word_t bad_signature;
    word_t bad[$];
    int    windows;
    session_run(sessions[s].seed, int'(sessions[s].patterns_m1) + 1, int'(sessions[s].chain_len),
                sessions[s].mask, sessions[s].double_pulse, NO_DEFECT, 0, good_signature, good);
    session_run(sessions[s].seed, int'(sessions[s].patterns_m1) + 1, int'(sessions[s].chain_len),
                sessions[s].mask, sessions[s].double_pulse, defect, 1, bad_signature, bad);
    windows = int'(sessions[s].patterns_m1[15:8]) + 1;
    for (int w = 0; w < windows - 1; w++) begin
      if (bad[w] != good[w]) return '{RES_FAIL, CAUSE_MISMATCH, DIAG_FOUND, window_t'(w)};
    end
    if (bad_signature != sessions[s].expected) begin
      return '{RES_FAIL, CAUSE_MISMATCH, DIAG_FOUND, window_t'(windows - 1)};
    end
    return '{RES_FAIL, CAUSE_MISMATCH, DIAG_NOT_REPRODUCED, '0};
  endfunction

  // Check that the first run with the defect fails
  task automatic require_first_run_fail(int s);
    word_t signature;
    word_t checkpoints[$];
    session_run(sessions[s].seed, int'(sessions[s].patterns_m1) + 1, int'(sessions[s].chain_len),
                sessions[s].mask, sessions[s].double_pulse, defect, 0, signature, checkpoints);
    if (signature == sessions[s].expected) $fatal(1, "defect of session %0d is not visible", s);
  endtask

  lbist_report_t expected  [NUM_SESSIONS];
  string         test_name;

  // Return the bench to an idle configuration
  task automatic begin_test(string name);
    test_name = name;
    $display("[%0t] test %s", $time, name);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      sessions[s] = '{
          enable: 1'b0,
          double_pulse: 1'b0,
          chain_len: len_t'(MAX_CELLS),
          patterns_m1: '0,
          mask: '0,
          seed: 64'h1,
          expected: '0
      };
      expected[s] = REPORT_RESET;
    end
    timing              = '{fall_settle: 4'd4, rise_settle: 4'd4, reset_cycles: 8'd16};
    quiesce_timeout     = 16'd1024;
    watchdog            = '1;
    diag_en             = 1'b0;
    table_valid         = 1'b0;
    table_session       = '0;
    wake_req            = 1'b0;
    stop                = 1'b0;
    alarm               = 1'b0;
    ate_req             = 1'b0;
    ack_drop            = 1'b0;
    ack_first           = 4;
    ack_last            = NEVER;
    defect              = NO_DEFECT;
    defect_session      = 0;
    watch_abort         = 1'b0;
    abort_raised        = 1'b0;
    max_period          = 0;
    runs_completed      = 0;
    scan_en_rose        = 1'b0;
    cut_reset_seen      = 1'b0;
    request_cycles_seen = 0;
    request_wait_seen   = 0;
    quiesce_edges_seen  = 0;
    first_ack_edge      = NEVER;
    abort_placed <= 1'b0;
    abort_held   <= 1'b0;
    tie_placed   <= 1'b0;
    tie_held     <= 1'b0;
    abort_by_stop      = 1'b0;
    occ_refused_seen   = 1'b0;
    flip_test          = 1'b0;
    check_error_cycles = 0;
    @(posedge clk);
  endtask

  // Check a run that the quiesce timeout ended: the request stays up through
  // edge QUIESCE_TIMEOUT, falls at the next edge and the CUT is never touched
  task automatic check_timeout(int timeout);
    checks++;
    if (quiesce_edges_seen != timeout + 1) begin
      fail($sformatf(
           "%s: o_quiesce_req high at %0d edges for a timeout of %0d",
           test_name,
           quiesce_edges_seen,
           timeout
           ));
    end
    if (scan_en_rose) fail($sformatf("%s: scan enable rose after a quiesce timeout", test_name));
    if (cut_reset_seen) fail($sformatf("%s: CUT reset after a quiesce timeout", test_name));
  endtask

  // Check a run whose acknowledge came in time at the given edge
  task automatic check_ack_in_time(int edge_number);
    checks++;
    if (first_ack_edge != edge_number) begin
      fail($sformatf(
           "%s: first acknowledge at edge %0d, meant for edge %0d",
           test_name,
           first_ack_edge,
           edge_number
           ));
    end
    if (!scan_en_rose || !cut_reset_seen) begin
      fail($sformatf("%s: no scan enable or no CUT reset after an acknowledge", test_name));
    end
  endtask

  // Start a run by CTRL.START or by a rising edge of i_lbist_start
  task automatic start_run(bit by_pin = 1'b0);
    if (busy) fail("start while busy");
    if (by_pin) begin
      lbist_start <= 1'b1;
      @(posedge clk);
      repeat (3) @(posedge clk);
      lbist_start <= 1'b0;
    end else begin
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
    end
  endtask

  task automatic wait_done();
    int waited;
    waited = 0;
    while (!done && waited < RUN_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (!done) begin
      fail($sformatf("%s: run did not end", test_name));
    end
    @(posedge clk);
  endtask

  // Compare the results and the run bookkeeping with the expectation
  task automatic check_results();
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      checks++;
      if (results[s] !== expected[s]) begin
        fail($sformatf(
             "%s: session %0d result %0d cause %0d diag %0d window %0d, expected %0d %0d %0d %0d",
             test_name,
             s,
             results[s].result,
             results[s].cause,
             results[s].diag,
             results[s].window,
             expected[s].result,
             expected[s].cause,
             expected[s].diag,
             expected[s].window
             ));
      end
    end
    if (runs_started != runs_done)
      fail($sformatf("%s: %0d starts, %0d done", test_name, runs_started, runs_done));
    if (busy || lbist_req) fail($sformatf("%s: busy or request left after done", test_name));
    $display("[%0t]   %s: %0d errors so far, longest pattern period %0d", $time, test_name, errors,
             max_period);
  endtask

  // Wait for the n-th capture start of the current run
  task automatic wait_capture(int n);
    while (!(capture_start && capture_count == n - 1)) @(posedge clk);
  endtask

  // Wait for a sequencer state, to place an event
  task automatic wait_state(lbist_state_e wanted);
    while (state != wanted) @(posedge clk);
  endtask

  // Raise a wake request and check that nothing is requested after it
  task automatic raise_wake();
    wake_req <= 1'b1;
    watch_abort = 1'b1;
  endtask

  // Flops flipped at the start of the CUT reset sequence
  typedef enum int {
    FLIP_LBIST_BLOCKED,
    FLIP_REFUSED_SEEN,
    FLIP_CUT_RST_N,
    FLIP_CUT_RESET_COUNT,
    FLIP_HOLDER,
    FLIP_COUNT
  } flip_e;

  // Flip one flop just after an edge, as an upset would: the force is
  // released before the next edge, so the flop keeps the flipped value
  // until its own next-state logic writes it again
  task automatic flip_flop(flip_e which);
    logic [7:0] original;
    logic [7:0] flipped;
    #1;
    case (which)
      FLIP_LBIST_BLOCKED: original = 8'(u_occ.lbist_blocked_r);
      FLIP_REFUSED_SEEN: original = 8'(u_dut.refused_seen_r);
      FLIP_CUT_RST_N: original = 8'(u_occ.cut_rst_n_r);
      FLIP_HOLDER: original = 8'(u_occ.holder_r);
      default: original = u_occ.cut_reset_count_r;
    endcase
    case (which)
      FLIP_LBIST_BLOCKED: force u_occ.lbist_blocked_r = ~u_occ.lbist_blocked_r;
      FLIP_REFUSED_SEEN: force u_dut.refused_seen_r = ~u_dut.refused_seen_r;
      FLIP_CUT_RST_N: force u_occ.cut_rst_n_r = ~u_occ.cut_rst_n_r;
      FLIP_HOLDER: force u_occ.holder_r = owner_e'(u_occ.holder_r ^ 2'b10);
      default: force u_occ.cut_reset_count_r = u_occ.cut_reset_count_r ^ 8'h80;
    endcase
    #7;
    case (which)
      FLIP_LBIST_BLOCKED: release u_occ.lbist_blocked_r;
      FLIP_REFUSED_SEEN: release u_dut.refused_seen_r;
      FLIP_CUT_RST_N: release u_occ.cut_rst_n_r;
      FLIP_HOLDER: release u_occ.holder_r;
      default: release u_occ.cut_reset_count_r;
    endcase
    case (which)
      FLIP_LBIST_BLOCKED: flipped = 8'(u_occ.lbist_blocked_r);
      FLIP_REFUSED_SEEN: flipped = 8'(u_dut.refused_seen_r);
      FLIP_CUT_RST_N: flipped = 8'(u_occ.cut_rst_n_r);
      FLIP_HOLDER: flipped = 8'(u_occ.holder_r);
      default: flipped = u_occ.cut_reset_count_r;
    endcase
    checks++;
    if (flipped == original) fail($sformatf("%s did not flip", which.name()));
  endtask

  localparam lbist_report_t PASS = '{RES_PASS, CAUSE_NONE, DIAG_NONE, '0};
  localparam lbist_report_t FAIL_MISMATCH = '{RES_FAIL, CAUSE_MISMATCH, DIAG_NONE, '0};

  function automatic lbist_report_t aborted(lbist_cause_e cause);
    return '{(cause == CAUSE_ALARM) ? RES_FAIL : RES_ABORTED, cause, DIAG_NONE, '0};
  endfunction

  // Tests
  initial begin
    for (int w = 0; w < TABLE_DEPTH; w++) table_ram[w] = '0;
    for (int c = 0; c < NUM_CHAINS; c++) for (int k = 0; k < MAX_CELLS; k++) cut_cells[c][k] = 0;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    // One session that passes
    begin_test("single_pass");
    set_session(0, 64'h0123_4567_89ab_cdef, 5, 16, 16'h0000, 1'b0);
    expected[0] = PASS;
    start_run();
    wait_done();
    check_results();
    if (running_seen[0] != 1) fail("RUNNING not reported once");
    if (progress_patterns != 16'd5) fail("pattern count of the session is not 5");
    if (!cut_reset_seen) fail("no CUT reset after a run that raised scan enable");

    // Four descriptors, one disabled and one with a wrong signature
    begin_test("four_sessions");
    set_session(0, 64'h0000_0000_0000_0001, 7, 16, 16'h00f0, 1'b1);
    set_session(1, 64'h1111_2222_3333_4444, 3, 16, 16'h0000, 1'b0);
    sessions[1].enable = 1'b0;
    set_session(2, 64'hfeed_beef_cafe_f00d, 3, 20, 16'h8001, 1'b0, 1'b1);
    set_session(3, 64'h8000_0000_0000_0000, 4, 5, 16'h0000, 1'b1);
    expected[0] = PASS;
    expected[2] = FAIL_MISMATCH;
    expected[3] = PASS;
    start_run(1'b1);
    wait_done();
    check_results();
    if (runs_completed != 3) fail($sformatf("%0d sessions ran to the end", runs_completed));

    // One pattern: its response reaches the MISR only through the flush
    begin_test("one_pattern");
    set_session(1, 64'h5555_aaaa_5555_aaaa, 1, 16, 16'h0000, 1'b0);
    expected[1] = PASS;
    start_run();
    wait_done();
    check_results();

    begin_test("one_pattern_defect");
    set_session(1, 64'h5555_aaaa_5555_aaaa, 1, 16, 16'h0000, 1'b0);
    defect = '{active: 1, chain: 0, position: 3, value: 1, first: 0, last: 0, run_mask: 3};
    defect_session = 1;
    require_first_run_fail(1);
    expected[1] = FAIL_MISMATCH;
    start_run();
    wait_done();
    check_results();

    // Loads of one and two shifts with the shortest settle windows
    begin_test("short_loads");
    set_session(0, 64'h0f0f_0f0f_0f0f_0f0f, 6, 1, 16'h0000, 1'b0);
    set_session(1, 64'h3c3c_3c3c_3c3c_3c3c, 5, 2, 16'h0000, 1'b1);
    timing = '{fall_settle: 4'd1, rise_settle: 4'd1, reset_cycles: 8'd1};
    expected[0] = PASS;
    expected[1] = PASS;
    start_run();
    wait_done();
    check_results();

    // Diagnosis re-run: defect from pattern 600 of 1000 is found in window 2
    begin_test("dr6_found_window2");
    set_session(0, 64'h2468_ace0_1357_9bdf, 1000, 8, 16'h0000, 1'b0);
    set_table(0);
    diag_en = 1'b1;
    defect = '{
        active: 1,
        chain: 9,
        position: 2,
        value: 1,
        first: 600,
        last: 999,
        run_mask: 3
    };
    defect_session = 0;
    require_first_run_fail(0);
    expected[0] = rerun_outcome(0);
    if (expected[0].diag != DIAG_FOUND || expected[0].window != 8'd2) begin
      fail("reference does not place the defect of pattern 600 in window 2");
    end
    start_run();
    wait_done();
    check_results();
    if (progress_window != expected[0].window + 1'b1) begin
      fail($sformatf("progress window %0d after the checkpoint of window 2", progress_window));
    end

    // A stop at a checkpoint is followed by a clean session, whether it meets
    // a capture window or a load in flight
    for (int settle = 1; settle <= 4; settle += 3) begin
      begin_test($sformatf("dr6_found_then_next_settle%0d", settle));
      set_session(0, 64'h2468_ace0_1357_9bdf, 600, 3, 16'h0000, 1'b0);
      set_session(1, 64'h0000_1111_2222_3333, 20, 16, 16'h0f00, 1'b1);
      timing = '{fall_settle: 4'(settle), rise_settle: 4'(settle), reset_cycles: 8'd4};
      set_table(0);
      diag_en = 1'b1;
      defect = '{
          active: 1,
          chain: 0,
          position: 1,
          value: 1,
          first: 260,
          last: 599,
          run_mask: 3
      };
      defect_session = 0;
      require_first_run_fail(0);
      expected[0] = rerun_outcome(0);
      if (expected[0].diag != DIAG_FOUND || expected[0].window != 8'd1) begin
        fail("reference does not place the defect of pattern 260 in window 1");
      end
      expected[1] = PASS;
      start_run();
      wait_done();
      check_results();
    end

    // The tail after the last checkpoint is the last window
    begin_test("dr6_tail_window");
    set_session(0, 64'h2468_ace0_1357_9bdf, 1000, 8, 16'h0000, 1'b0);
    set_table(0);
    diag_en = 1'b1;
    defect  = '{active: 1, chain: 9, position: 2, value: 1, first: 990, last: 990, run_mask: 3};
    require_first_run_fail(0);
    expected[0] = rerun_outcome(0);
    if (expected[0].diag != DIAG_FOUND || expected[0].window != 8'd3) begin
      fail("reference does not place the defect of pattern 990 in window 3");
    end
    start_run();
    wait_done();
    check_results();

    // A session shorter than one window
    begin_test("dr6_short_session");
    set_session(2, 64'h0bad_cafe_0bad_cafe, 100, 12, 16'h0010, 1'b1);
    set_table(2);
    diag_en = 1'b1;
    defect = '{active: 1, chain: 5, position: 4, value: 0, first: 50, last: 60, run_mask: 3};
    defect_session = 2;
    require_first_run_fail(2);
    expected[2] = rerun_outcome(2);
    if (expected[2].diag != DIAG_FOUND || expected[2].window != 8'd0) begin
      fail("reference does not place the defect in window 0");
    end
    start_run();
    wait_done();
    check_results();

    // Defect in the first run only, with two full windows: the checkpoint
    // of the last window is never compared with the table
    begin_test("dr6_not_reproduced");
    set_session(1, 64'h1357_9bdf_2468_ace0, 512, 4, 16'h0000, 1'b0);
    set_session(3, 64'h0000_ffff_0000_ffff, 2, 6, 16'h0000, 1'b0);
    set_table(1);
    diag_en = 1'b1;
    defect = '{
        active: 1,
        chain: 13,
        position: 1,
        value: 1,
        first: 100,
        last: 400,
        run_mask: 1
    };
    defect_session = 1;
    require_first_run_fail(1);
    expected[1] = rerun_outcome(1);
    if (expected[1].diag != DIAG_NOT_REPRODUCED) fail("reference reproduces a first-run defect");
    expected[3] = PASS;
    start_run();
    wait_done();
    check_results();

    // Wake during the re-run: DIAG UNKNOWN, RESULT stays FAIL, the next session aborts
    begin_test("dr6_rerun_aborted");
    set_session(0, 64'h2468_ace0_1357_9bdf, 300, 8, 16'h0000, 1'b0);
    set_session(2, 64'h0000_0000_0000_0003, 3, 8, 16'h0000, 1'b0);
    set_table(0);
    diag_en = 1'b1;
    defect = '{active: 1, chain: 9, position: 2, value: 1, first: 0, last: 299, run_mask: 3};
    defect_session = 0;
    require_first_run_fail(0);
    expected[0] = '{RES_FAIL, CAUSE_MISMATCH, DIAG_UNKNOWN, '0};
    expected[2] = aborted(CAUSE_WAKE);
    start_run();
    while (!rerun) @(posedge clk);
    wait_capture(20);
    raise_wake();
    wait_done();
    check_results();

    // No re-run when the table belongs to another session or DIAG_EN is clear
    begin_test("dr6_table_other_session");
    set_session(0, 64'h2468_ace0_1357_9bdf, 300, 8, 16'h0000, 1'b0);
    set_table(0);
    table_session = 2'd1;
    diag_en = 1'b1;
    defect = '{active: 1, chain: 9, position: 2, value: 1, first: 0, last: 299, run_mask: 3};
    require_first_run_fail(0);
    expected[0] = FAIL_MISMATCH;
    start_run();
    wait_done();
    check_results();
    if (runs_completed != 1) fail("re-run without a table for the session");

    begin_test("dr6_diag_disabled");
    set_session(0, 64'h2468_ace0_1357_9bdf, 300, 8, 16'h0000, 1'b0);
    set_table(0);
    defect = '{active: 1, chain: 9, position: 2, value: 1, first: 0, last: 299, run_mask: 3};
    require_first_run_fail(0);
    expected[0] = FAIL_MISMATCH;
    start_run();
    wait_done();
    check_results();
    if (runs_completed != 1) fail("re-run with DIAG_EN clear");

    // Wake before the acknowledge: the CUT is never touched
    begin_test("dr5_wake_before_ack");
    set_session(0, 64'h1, 3, 8, 16'h0000, 1'b0);
    set_session(2, 64'h2, 3, 8, 16'h0000, 1'b0);
    ack_first   = NEVER;
    expected[0] = aborted(CAUSE_WAKE);
    expected[2] = aborted(CAUSE_WAKE);
    start_run();
    repeat (10) @(posedge clk);
    raise_wake();
    wait_done();
    check_results();
    if (scan_en_rose || cut_reset_seen) fail("CUT touched without an acknowledge");

    // Quiesce timeout: no acknowledge at edges 1 to QUIESCE_TIMEOUT
    begin_test("dr5_quiesce_timeout");
    set_session(1, 64'h1, 3, 8, 16'h0000, 1'b0);
    set_session(3, 64'h2, 3, 8, 16'h0000, 1'b0);
    ack_first = NEVER;
    quiesce_timeout = 16'd20;
    expected[1] = aborted(CAUSE_QUIESCE);
    expected[3] = aborted(CAUSE_QUIESCE);
    start_run();
    wait_done();
    check_results();
    check_timeout(20);

    // An acknowledge at edge QUIESCE_TIMEOUT is in time, one edge later is not
    for (int timeout = 1; timeout <= 20; timeout += 19) begin
      begin_test($sformatf("quiesce_ack_at_edge_%0d_of_%0d", timeout, timeout));
      set_session(1, 64'h77, 3, 8, 16'h0000, 1'b0);
      quiesce_timeout = 16'(timeout);
      ack_first = timeout;
      expected[1] = PASS;
      start_run();
      wait_done();
      check_results();
      check_ack_in_time(timeout);

      begin_test($sformatf("quiesce_ack_at_edge_%0d_of_%0d", timeout + 1, timeout));
      set_session(1, 64'h77, 3, 8, 16'h0000, 1'b0);
      quiesce_timeout = 16'(timeout);
      ack_first = timeout + 1;
      expected[1] = aborted(CAUSE_QUIESCE);
      start_run();
      wait_done();
      check_results();
      check_timeout(timeout);
    end

    // An acknowledge that falls before the path is ready, so scan enable rose
    begin_test("ack_lost_before_ready");
    set_session(2, 64'h78, 3, 8, 16'h0000, 1'b0);
    quiesce_timeout = 16'd20;
    ack_first = 5;
    ack_last = 6;
    expected[2] = aborted(CAUSE_QUIESCE);
    start_run();
    wait_done();
    check_results();
    if (!scan_en_rose || !cut_reset_seen) fail("no CUT reset after scan enable rose");

    // Wake in each phase of a session
    begin_test("wake_in_load");
    set_session(0, 64'h9, 2, 8, 16'h0000, 1'b0);
    set_session(1, 64'ha, 20, 16, 16'h0000, 1'b1);
    set_session(3, 64'hb, 2, 8, 16'h0000, 1'b0);
    expected[0] = PASS;
    expected[1] = aborted(CAUSE_WAKE);
    expected[3] = aborted(CAUSE_WAKE);
    start_run();
    while (!(session == 2'd1 && state == LB_ST_SHIFT)) @(posedge clk);
    wait_capture(5);
    repeat (9) @(posedge clk);
    raise_wake();
    wait_done();
    check_results();
    if (!cut_reset_seen) fail("no CUT reset after an abort with scan enable up");

    begin_test("wake_in_capture");
    set_session(2, 64'hc, 20, 16, 16'h0000, 1'b1);
    expected[2] = aborted(CAUSE_WAKE);
    start_run();
    wait_capture(7);
    raise_wake();
    wait_done();
    check_results();

    // A wake between launch and capture lets the pair complete
    begin_test("wake_between_launch_and_capture");
    set_session(2, 64'hc, 20, 16, 16'h0000, 1'b1);
    expected[2] = aborted(CAUSE_WAKE);
    start_run();
    wait_capture(7);
    begin
      int pulses;
      pulses = capture_pulses;
      while (capture_pulses == pulses) @(posedge clk);
      raise_wake();
      wait_done();
      if (capture_pulses != pulses + 2) begin
        fail($sformatf("%0d capture pulses in the window of the wake", capture_pulses - pulses));
      end
    end
    check_results();

    // A wake or stop up to three cycles after the last capture pulse of
    // pattern 4, well inside the rise settle, still counts that capture
    for (int double_pulse = 0; double_pulse < 2; double_pulse++) begin
      for (int by_stop = 0; by_stop < 2; by_stop++) begin
        for (int delay = 0; delay < 4; delay++) begin
          begin_test($sformatf("%s_%0d_after_last_pulse_double%0d", by_stop ? "stop" : "wake", delay,
                               double_pulse));
          set_session(1, 64'h21 + 64'(delay), 12, 16, 16'h0000, 1'(double_pulse));
          timing = '{fall_settle: 4'd4, rise_settle: 4'd9, reset_cycles: 8'd16};
          expected[1] = aborted(by_stop ? CAUSE_STOP : CAUSE_WAKE);
          start_run();
          wait_capture(4);
          while (cut_captures != 4) @(posedge clk);
          repeat (delay) @(posedge clk);
          watch_abort = 1'b1;
          if (by_stop) begin
            stop <= 1'b1;
            @(posedge clk);
            stop <= 1'b0;
          end else begin
            wake_req <= 1'b1;
          end
          wait_done();
          check_results();
          checks++;
          if (cut_captures != 4 || progress_patterns != 16'(cut_captures)) begin
            fail($sformatf("%s: PROGRESS.PATTERNS %0d after %0d captures with their pulses",
                           test_name, progress_patterns, cut_captures));
          end
        end
      end
    end

    begin_test("wake_in_flush");
    set_session(2, 64'hd, 4, 16, 16'h0000, 1'b0);
    expected[2] = aborted(CAUSE_WAKE);
    start_run();
    wait_state(LB_ST_FLUSH);
    repeat (7) @(posedge clk);
    raise_wake();
    wait_done();
    check_results();

    begin_test("wake_in_compare");
    set_session(2, 64'he, 4, 16, 16'h0000, 1'b0);
    set_session(3, 64'hf, 4, 16, 16'h0000, 1'b0);
    expected[2] = aborted(CAUSE_WAKE);
    expected[3] = aborted(CAUSE_WAKE);
    start_run();
    wait_state(LB_ST_COMPARE);
    raise_wake();
    wait_done();
    check_results();

    begin_test("wake_in_release");
    set_session(2, 64'he, 4, 16, 16'h0000, 1'b0);
    expected[2] = PASS;
    start_run();
    wait_state(LB_ST_RELEASE);
    wake_req <= 1'b1;
    wait_done();
    check_results();

    // Watchdog, stop, alarm and a lost acknowledge
    begin_test("watchdog");
    set_session(0, 64'h10, 2, 8, 16'h0000, 1'b0);
    set_session(1, 64'h11, 100, 16, 16'h0000, 1'b0);
    set_session(2, 64'h12, 2, 8, 16'h0000, 1'b0);
    watchdog = 32'd500;
    expected[0] = PASS;
    expected[1] = aborted(CAUSE_WATCHDOG);
    expected[2] = aborted(CAUSE_WATCHDOG);
    start_run();
    while (!(seed_load && session == 2'd1)) @(posedge clk);
    begin
      int seed_cycle;
      seed_cycle = cycle;
      while (lbist_req) @(posedge clk);
      if (cycle - seed_cycle != 500 + 1) begin
        fail($sformatf(
             "watchdog of 500 dropped the request %0d cycles after the session start",
             cycle - seed_cycle
             ));
      end
    end
    wait_done();
    check_results();

    begin_test("stop");
    set_session(3, 64'h13, 30, 16, 16'h0000, 1'b0);
    expected[3] = aborted(CAUSE_STOP);
    start_run();
    wait_capture(3);
    repeat (11) @(posedge clk);
    stop <= 1'b1;
    watch_abort = 1'b1;
    @(posedge clk);
    stop <= 1'b0;
    wait_done();
    check_results();

    begin_test("alarm_in_session");
    set_session(0, 64'h14, 2, 8, 16'h0000, 1'b0);
    set_session(1, 64'h15, 30, 16, 16'h0000, 1'b0);
    set_session(2, 64'h16, 2, 8, 16'h0000, 1'b0);
    expected[0] = PASS;
    expected[1] = aborted(CAUSE_ALARM);
    expected[2] = aborted(CAUSE_ALARM);
    start_run();
    while (!(session == 2'd1 && state == LB_ST_SHIFT)) @(posedge clk);
    repeat (40) @(posedge clk);
    alarm <= 1'b1;
    watch_abort = 1'b1;
    wait_done();
    check_results();

    begin_test("alarm_at_start");
    set_session(0, 64'h17, 2, 8, 16'h0000, 1'b0);
    set_session(3, 64'h18, 2, 8, 16'h0000, 1'b0);
    alarm = 1'b1;
    expected[0] = aborted(CAUSE_ALARM);
    expected[3] = aborted(CAUSE_ALARM);
    start_run();
    wait_done();
    check_results();
    if (request_cycles_seen != 0) fail("path requested with the alarm set");

    begin_test("ack_lost");
    set_session(0, 64'h19, 30, 16, 16'h0000, 1'b0);
    expected[0] = aborted(CAUSE_QUIESCE);
    start_run();
    wait_capture(4);
    ack_drop <= 1'b1;
    wait_done();
    check_results();

    // The tester holds the path: the request is refused and the run ends
    begin_test("refused");
    set_session(1, 64'h1a, 3, 8, 16'h0000, 1'b0);
    set_session(2, 64'h1b, 3, 8, 16'h0000, 1'b0);
    ate_req <= 1'b1;
    while (owner != OWNER_ATE) @(posedge clk);
    scan_en_rose = 1'b0;
    expected[1]  = aborted(CAUSE_REFUSED);
    expected[2]  = aborted(CAUSE_REFUSED);
    start_run();
    wait_done();
    check_results();
    if (owner != OWNER_ATE) fail("the tester lost the path to a refused request");
    ate_req <= 1'b0;
    while (!occ_idle) @(posedge clk);

    // A wake or a stop in request cycle k (sampled at edge k + 1 of
    // o_quiesce_req) against the first acknowledge at edge a. The abort wins
    // when k + 1 <= a: o_quiesce_req falls at edge k + 1 (edge 1 for k = -1)
    // and the CUT is never touched. Otherwise scan enable rose at edge a and
    // the controlled reset sequence follows.
    for (int by_stop = 0; by_stop <= 1; by_stop++) begin
      for (int k = -1; k <= 3; k++) begin
        for (int a = 1; a <= 3; a++) begin
          lbist_cause_e cause;
          bit           wins;
          cause = by_stop ? CAUSE_STOP : CAUSE_WAKE;
          wins  = k + 1 <= a;
          begin_test($sformatf("abort_%s_cycle%0d_ack%0d", by_stop ? "stop" : "wake", k, a));
          set_session(1, 64'h5a5a, 3, 8, 16'h0000, 1'b0);
          ack_first = a;
          abort_placed <= 1'b1;
          abort_cycle   = k;
          abort_by_stop = by_stop;
          expected[1]   = aborted(cause);
          start_run();
          wait_done();
          check_results();
          checks++;
          if (!abort_held) fail($sformatf("%s: the abort was never placed", test_name));
          if (wins) begin
            if (scan_en_rose || cut_reset_seen) begin
              fail($sformatf("%s: scan enable rose or the CUT was reset", test_name));
            end
            if (quiesce_edges_seen != ((k < 0) ? 1 : k + 1)) begin
              fail($sformatf("%s: o_quiesce_req high at %0d edges", test_name, quiesce_edges_seen));
            end
          end else if (!scan_en_rose || !cut_reset_seen) begin
            fail($sformatf("%s: no CUT reset after scan enable rose", test_name));
          end
        end
      end
    end

    // QUIESCE_TIMEOUT of 1 against a tester request one cycle before, in the
    // same cycle as and one cycle after the first cycle of the run's request.
    // The tester wins the first two and the run is refused. The run wins the
    // third, and the tester's request is refused.
    for (int offset = -1; offset <= 1; offset++) begin
      for (int acked = 0; acked <= 1; acked++) begin
        begin_test($sformatf("timeout1_tester_at_%0d_ack%0d", offset, acked));
        set_session(2, 64'h6b6b, 3, 8, 16'h0000, 1'b0);
        quiesce_timeout = 16'd1;
        ack_first = acked ? 1 : NEVER;
        tie_placed <= 1'b1;
        tie_offset = offset;
        if (offset < 1) expected[2] = aborted(CAUSE_REFUSED);
        else expected[2] = acked ? PASS : aborted(CAUSE_QUIESCE);
        start_run();
        wait_done();
        check_results();
        checks++;
        if (!tie_held) fail($sformatf("%s: the tester request was never placed", test_name));
        if (cut_reset_seen && offset < 1)
          fail($sformatf("%s: CUT reset in a refused run", test_name));
        if (offset == 1 && !occ_refused_seen) begin
          fail($sformatf("%s: the tester's request was not refused", test_name));
        end
        if (ate_first_cycle - request_first_cycle != offset) begin
          fail($sformatf(
               "%s: tester request %0d cycles after the run's request",
               test_name,
               ate_first_cycle - request_first_cycle
               ));
        end
        if (offset == 1 && !acked) check_timeout(1);
        tie_placed <= 1'b0;
        tie_held   <= 1'b0;
        while (!occ_idle) @(posedge clk);
      end
    end

    // A wake or a stop in the first cycle of the run's request, and a tester
    // request in the same cycle. The tester wins and the run ends with the
    // abort's cause, but the run's request stays up for the wait after an
    // early abort, so it is refused and the tester's refused flag is set.
    for (int by_stop = 0; by_stop <= 1; by_stop++) begin
      begin_test($sformatf("tie_%s_same_cycle", by_stop ? "stop" : "wake"));
      set_session(2, 64'h6c6c, 3, 8, 16'h0000, 1'b0);
      ack_first = NEVER;
      tie_placed <= 1'b1;
      tie_offset = 0;
      abort_placed <= 1'b1;
      abort_cycle   = -1;
      abort_by_stop = by_stop;
      expected[2]   = aborted(by_stop ? CAUSE_STOP : CAUSE_WAKE);
      start_run();
      wait_done();
      check_results();
      checks++;
      if (!tie_held || !abort_held) begin
        fail($sformatf("%s: the tester request or the abort was never placed", test_name));
      end
      if (ate_first_cycle != request_first_cycle) begin
        fail($sformatf(
             "%s: tester request %0d cycles after the run's request",
             test_name,
             ate_first_cycle - request_first_cycle
             ));
      end
      if (!occ_refused_seen) fail($sformatf("%s: the run's request was not refused", test_name));
      if (holder != OWNER_ATE) fail($sformatf("%s: the tester did not get the path", test_name));
      if (scan_en_rose || cut_reset_seen) begin
        fail($sformatf("%s: scan enable rose or the CUT was reset", test_name));
      end
      tie_placed <= 1'b0;
      tie_held   <= 1'b0;
      while (!occ_idle) @(posedge clk);
    end

    // A flipped flop at the start of the CUT reset sequence after a passing
    // session neither ends the run nor releases the CUT before the reference
    // run does
    begin
      int reference_fall;
      int reference_rise;
      int reference_done;
      begin_test("flip_reference");
      set_session(0, 64'h7c7c, 4, 8, 16'h0000, 1'b0);
      timing.reset_cycles = 8'd40;
      expected[0] = PASS;
      start_run();
      wait_done();
      check_results();
      reference_fall = cut_fall_cycle;
      reference_rise = cut_rise_cycle;
      reference_done = done_cycle;
      checks++;
      if (reference_rise - reference_fall != 40 || reference_done <= reference_rise) begin
        fail($sformatf(
             "reference run: CUT reset from %0d to %0d, done at %0d",
             reference_fall,
             reference_rise,
             reference_done
             ));
      end
      for (int f = 0; f < FLIP_COUNT; f++) begin
        flip_e which;
        which = flip_e'(f);
        begin_test($sformatf("flip_%s", which.name()));
        set_session(0, 64'h7c7c, 4, 8, 16'h0000, 1'b0);
        timing.reset_cycles = 8'd40;
        expected[0] = PASS;
        flip_test = 1'b1;
        start_run();
        while (cut_rst_n) @(posedge clk);
        repeat (3) @(posedge clk);

        // Turn the assertions off for a flipped holder, because the clock
        // controller asserts that its holder is the LBIST manager in the reset
        if (which == FLIP_HOLDER) $assertoff;
        flip_flop(which);
        wait_done();
        $asserton;
        check_results();
        checks++;
        if (cut_fall_cycle != reference_fall || cut_rise_cycle != reference_rise ||
            done_cycle != reference_done) begin
          fail($sformatf(
               "%s: CUT reset from %0d to %0d, done at %0d, reference %0d to %0d, done at %0d",
               test_name,
               cut_fall_cycle,
               cut_rise_cycle,
               done_cycle,
               reference_fall,
               reference_rise,
               reference_done
               ));
        end
        if ((which == FLIP_CUT_RST_N || which == FLIP_CUT_RESET_COUNT) && check_error_cycles == 0) begin
          fail($sformatf("%s: no check error while the CUT reset timers disagree", test_name));
        end
        while (!occ_idle) @(posedge clk);
      end
    end

    // Start conditions
    begin_test("no_session");
    start_run();
    wait_done();
    check_results();
    if (request_cycles_seen != 0) fail("path requested without an enabled session");

    begin_test("stop_while_idle");
    stop <= 1'b1;
    @(posedge clk);
    stop <= 1'b0;
    repeat (5) @(posedge clk);
    if (busy || runs_started != runs_done) fail("stop started a run");

    begin_test("start_pin_level");
    set_session(0, 64'h1c, 2, 8, 16'h0000, 1'b0);
    expected[0] = PASS;
    lbist_start <= 1'b1;
    wait_done();
    check_results();
    repeat (20) @(posedge clk);
    if (busy) fail("a held start pin started a second run");
    lbist_start <= 1'b0;
    @(posedge clk);
    lbist_start <= 1'b1;
    repeat (30) @(posedge clk);
    lbist_start <= 1'b0;
    repeat (10) @(posedge clk);
    lbist_start <= 1'b1;
    @(posedge clk);
    lbist_start <= 1'b0;
    wait_done();
    check_results();
    repeat (5) @(posedge clk);
    if (busy) fail("a start pin edge during a run started another");

    // A descriptor written in the cycle of the start is used by the run
    begin_test("descriptor_in_start_cycle");
    set_session(2, 64'h1d, 3, 8, 16'h0000, 1'b0);
    begin
      lbist_session_t written;
      written = sessions[2];
      sessions[2].enable = 1'b0;
      expected[2] = PASS;
      start <= 1'b1;
      sessions[2] <= written;
      @(posedge clk);
      start <= 1'b0;
    end
    wait_done();
    check_results();

    // A start pin held high through a core reset starts no run
    begin_test("start_pin_through_reset");
    set_session(0, 64'h1f, 2, 8, 16'h0000, 1'b0);
    rst_n <= 1'b0;
    lbist_start <= 1'b1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (30) @(posedge clk);
    checks++;
    if (busy || runs_started != runs_done || request_cycles_seen != 0) begin
      fail("a start pin held through a reset started a run");
    end
    lbist_start <= 1'b0;
    runs_started = 0;
    runs_done = 0;

    // The CUT reset after a core reset delays o_quiesce_req, and the timeout
    // counts from the request of the clock controller, not from the start
    for (int late = 0; late <= 1; late++) begin
      begin_test($sformatf("quiesce_after_core_reset_ack_%0d", 20 + late));
      set_session(3, 64'h79, 3, 8, 16'h0000, 1'b0);
      quiesce_timeout = 16'd20;
      ack_first = 20 + late;
      rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      runs_started = 0;
      runs_done = 0;
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      expected[3] = late ? aborted(CAUSE_QUIESCE) : PASS;
      while (!cut_rst_n) @(posedge clk);
      cut_reset_seen = 1'b0;
      wait_done();
      check_results();
      if (request_wait_seen < 5) begin
        fail($sformatf(
             "o_quiesce_req followed the path request after %0d edges, not delayed",
             request_wait_seen
             ));
      end
      if (late) check_timeout(20);
      else check_ack_in_time(20);
    end

    // Core reset in a load, then a start in the first cycle after it
    begin_test("reset_in_session");
    set_session(0, 64'h1e, 30, 16, 16'h0000, 1'b0);
    start_run();
    wait_capture(2);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (busy || lbist_req || slice_valid) fail("run state kept through reset");
    runs_started = 0;
    runs_done = 0;
    expected[0] = PASS;
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    wait_done();
    check_results();

    // The largest session: 65,536 patterns of one shift
    begin_test("max_patterns");
    set_session(3, 64'hdead_beef_0000_0001, 65536, 1, 16'h0000, 1'b0);
    timing = '{fall_settle: 4'd1, rise_settle: 4'd1, reset_cycles: 8'd1};
    expected[3] = PASS;
    start_run();
    wait_done();
    check_results();
    if (progress_patterns != '0 || progress_window != 8'd255) begin
      fail($sformatf(
           "progress %0d window %0d after 65,536 patterns", progress_patterns, progress_window));
    end

    $display("[%0t] %0d checks, %0d errors", $time, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
