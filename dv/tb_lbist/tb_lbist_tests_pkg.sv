// LBIST testbench tests

package tb_lbist_tests_pkg;
  import sc_pkg::*;
  import sc_lbist_pkg::*;
  import sc_model_pkg::*;
  import sc_lbist_model_pkg::*;
  import sc_tap_bfm_pkg::*;
  import tb_lbist_pkg::*;

  // CTRL, STATUS and RESULT fields
  localparam logic [31:0] CTRL_START = 32'h01;
  localparam logic [31:0] CTRL_STOP = 32'h02;
  localparam logic [31:0] CTRL_IRQ_EN = 32'h04;
  localparam logic [31:0] CTRL_DIAG_EN = 32'h08;
  localparam logic [31:0] CTRL_CLEAR = 32'h10;
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_DONE = 1;
  localparam int STATUS_FAIL = 2;
  localparam int STATUS_ABORTED = 3;
  localparam int STATUS_ALARM = 4;
  localparam int STATUS_RERUN = 5;
  localparam int MODE_DOUBLE = 16;
  localparam int MODE_ENABLE = 31;
  localparam int TAG_VALID = 8;
  localparam logic [31:0] TIMING_RESET = 32'h0000_1044;
  localparam logic [31:0] MODE_RESET = 32'h0000_04b0;

  // Configuration side, through the CONFIG instruction
  localparam logic [31:0] CONFIG_ATE_EN = 32'h1;
  localparam logic [31:0] CONFIG_CHAN_EN = 32'h2;
  localparam logic [31:0] CONFIG_CLEAR = 32'h8;
  localparam int CONFIG_STATUS_CONTROL_ERROR = 6;
  localparam int CONFIG_STATUS_OWNED = 1;
  localparam int CONFIG_STATUS_COMPARE_DONE = 2;
  localparam int CONFIG_STATUS_FAIL = 3;
  localparam int CONFIG_STATUS_ALARM = 9;
  localparam int CONFIG_STATUS_REFUSED = 10;
  localparam int CONFIG_STATUS_SIGNATURE = 128;
  localparam int CWDATA_OWNED = 1;
  localparam int CWDATA_OVERRUN = 2;

  localparam int unsigned NEVER = 32'hffff_ffff;
  localparam int unsigned POLL_CYCLES = 48;
  localparam int unsigned ABORT_LATENCY = 4;
  localparam int unsigned PACING_SLACK = 8;
  localparam int unsigned WATCHDOG_MARGIN = 96;

  // Drain limit of the sequencer in cycles, and the cycles that the report,
  // the CUT reset and the release may add after it
  localparam int unsigned NEXT_LIMIT = 255;
  localparam int unsigned DRAIN_END_SLACK = 64;

  typedef struct {
    int result;
    int cause;
    int diag;
    int window;
  } expected_report_t;

  // One session descriptor and its model results without defects
  class session_desc;
    int     index;
    bit     enable;
    longint seed;
    int     patterns;
    int     chain_len;
    bit     double_pulse;
    int     mask;
    longint expected;
    longint good_signature;
    longint good_checkpoints[$];
    int     windows;

    function new(int index);
      this.index   = index;
      enable       = 1'b0;
      seed         = 64'h1;
      patterns     = 1;
      chain_len    = 1200;
      double_pulse = 1'b0;
      mask         = 0;
      expected     = 0;
      windows      = 0;
    endfunction

    function logic [31:0] mode_word();
      return 32'(chain_len) | (double_pulse ? 32'h1 << MODE_DOUBLE : 32'h0) |
          (enable ? 32'h1 << MODE_ENABLE : 32'h0);
    endfunction
  endclass

  class lbist_test;
    virtual sc_top_if        vif;
    tap_bfm                  tap;
    apb_requester            apb;
    string                   test_name;
    int unsigned             seed_base;
    int unsigned             random_state;
    int                      lengths                  [  NUM_CHAINS];
    bit                      apb_locked;

    // Register file contents the test programmed
    session_desc             sessions                 [NUM_SESSIONS];
    int                      fall_settle;
    int                      rise_settle;
    int                      reset_cycles;
    int                      quiesce_timeout;
    longint                  watchdog;
    logic             [31:0] ctrl_bits;
    longint                  table_entries            [ TABLE_DEPTH];
    bit                      table_valid;
    int                      table_session;

    // Expectations of the run in progress
    expected_report_t        expected                 [NUM_SESSIONS];
    longint                  expected_signature;
    bit                      signature_known;
    longint                  expected_checkpoint;
    int                      expected_progress_window;
    bit                      checkpoint_known;
    int                      expected_session;
    bit                      alarm_set;
    bit                      run_over;
    bit                      run_complete;
    int                      watch_checks;

    function new(virtual sc_top_if vif, tap_bfm tap, int lengths[NUM_CHAINS]);
      this.vif        = vif;
      this.tap        = tap;
      this.lengths    = lengths;
      apb             = new(vif);
      apb_locked      = 1'b0;
      vif.rst_n       = 1'b0;
      vif.wake_req    = 1'b0;
      vif.lbist_start = 1'b0;
      vif.chan        = NIB_IDLE;
      foreach (sessions[s]) sessions[s] = new(s);
    endfunction

    // Readable seeds, one per test
    function int unsigned test_seed(string name);
      int unsigned hash;
      hash = 32'h811c_9dc5;
      foreach (name[i]) hash = (hash ^ name[i]) * 32'h0100_0193;
      return hash;
    endfunction

    function int unsigned next_random();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 17;
      random_state ^= random_state << 5;
      return random_state;
    endfunction

    function longint random_seed();
      longint seed;
      seed = {32'(next_random()), 32'(next_random())};
      if (seed == 0) seed = 64'h1;
      return seed;
    endfunction

    task cycles(input int unsigned count);
      repeat (count) @(posedge vif.clk);
    endtask

    // ------------------------------------------------------------------
    // Register access
    // ------------------------------------------------------------------

    task lock_apb();
      while (apb_locked) @(posedge vif.clk);
      apb_locked = 1'b1;
      apb.align();
    endtask

    task unlock_apb();
      apb_locked = 1'b0;
    endtask

    task apb_raw(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                 input logic [3:0] strb, output logic [31:0] rdata, output bit error);
      lock_apb();
      apb.transfer(write, addr, wdata, strb, rdata, error);
      unlock_apb();
    endtask

    task apb_write(input logic [REG_ADDR_WIDTH-1:0] word, input logic [31:0] data);
      logic [31:0] rdata;
      bit error;
      apb_raw(1'b1, {4'h0, word, 2'b00}, data, 4'hf, rdata, error);
      if (error) $fatal(1, "%s: APB write %h <= %h refused", test_name, word, data);
    endtask

    task apb_read(input logic [REG_ADDR_WIDTH-1:0] word, output logic [31:0] data);
      bit error;
      apb_raw(1'b0, {4'h0, word, 2'b00}, '0, 4'h0, data, error);
      if (error) $fatal(1, "%s: APB read %h refused", test_name, word);
    endtask

    task apb_read_signature(input logic [REG_ADDR_WIDTH-1:0] low_word, output longint value);
      logic [31:0] low;
      logic [31:0] high;
      apb_read(low_word, low);
      apb_read(low_word + 1, high);
      value = {high, low};
    endtask

    // A refused APB transfer that must leave the addressed word unchanged
    task apb_expect_refused(input string what, input bit write, input logic [11:0] addr,
                            input logic [31:0] wdata, input logic [3:0] strb);
      logic [31:0] rdata;
      bit error;
      apb_raw(write, addr, wdata, strb, rdata, error);
      if (!error)
        $fatal(
            1,
            "%s: APB %s at %h (%s) was not refused",
            test_name,
            write ? "write" : "read",
            addr,
            what
        );
    endtask

    task apb_expect_value(input string what, input logic [REG_ADDR_WIDTH-1:0] word,
                          input logic [31:0] expected_value);
      logic [31:0] value;
      apb_read(word, value);
      if (value !== expected_value)
        $fatal(
            1,
            "%s: %s (word %h) reads %h, expected %h",
            test_name,
            what,
            word,
            value,
            expected_value
        );
    endtask

    task tap_access(input bit write, input logic [REG_ADDR_WIDTH-1:0] word,
                    input logic [31:0] wdata, output logic [31:0] rdata, output bit error);
      tap.reg_access(IR_LBIST, write, word, wdata, rdata, error);
    endtask

    task tap_read(input logic [REG_ADDR_WIDTH-1:0] word, output logic [31:0] data);
      bit error;
      tap_access(1'b0, word, '0, data, error);
      if (error) $fatal(1, "%s: TAP read %h refused", test_name, word);
    endtask

    task tap_write(input logic [REG_ADDR_WIDTH-1:0] word, input logic [31:0] data);
      logic [31:0] rdata;
      bit error;
      tap_access(1'b1, word, data, rdata, error);
      if (error) $fatal(1, "%s: TAP write %h <= %h refused", test_name, word, data);
    endtask

    task config_status(output logic [STATUS_DR_WIDTH-1:0] status);
      tap.status_read(status);
    endtask

    function logic [REG_ADDR_WIDTH-1:0] session_word(int session, logic [2:0] offset);
      return LB_SESSION_BASE + REG_ADDR_WIDTH'(SESSION_STRIDE * session) + REG_ADDR_WIDTH'(offset);
    endfunction

    // ------------------------------------------------------------------
    // Test set-up
    // ------------------------------------------------------------------

    task core_reset(input int unsigned count);
      @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b0;
      repeat (count) @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b1;
    endtask

    // Both resets, a fresh model and CUT, and the register file at its reset
    // values. TRST comes after the core reset, which ends the power-on reset.
    task start_test();
      core_reset(8);
      tap.trst_pulse(4);
      tap.idle(1);
      cycles(24);
      sc_model_reset();
      sc_model_cut_clear();
      for (int c = 0; c < NUM_CHAINS; c++) sc_model_set_chain_length(c, lengths[c]);
      sc_lbist_model_reset();
      cut.defects.delete();
      cut.plan.delete();
      cut.scramble();
      cut.begin_run();
      foreach (sessions[s]) sessions[s] = new(s);
      fall_settle           = 4;
      rise_settle           = 4;
      reset_cycles          = 16;
      quiesce_timeout       = 1024;
      watchdog              = 64'hffff_ffff;
      ctrl_bits             = '0;
      table_valid           = 1'b0;
      table_session         = 0;
      alarm_set             = 1'b0;
      quiesce_ack_delay     = 6;
      quiesce_force_low     = 1'b0;
      quiesce_ack_at_once   = 1'b0;
      tester_path           = 1'b0;
      expected_reset_cycles = 16;
      expected_fall_settle  = 4;
      foreach (table_entries[i]) table_entries[i] = 0;
    endtask

    // X cells in groups 3 and 12, which every session of these tests masks
    function void place_x_cells();
      sc_model_cut_set_x(3 * GROUP_SIZE + 2, 5);
      sc_model_cut_set_x(3 * GROUP_SIZE + 6, 0);
      sc_model_cut_set_x(12 * GROUP_SIZE + 1, 11);
      sc_model_cut_set_x(12 * GROUP_SIZE + 7, lengths[12*GROUP_SIZE+7] - 1);
    endfunction

    localparam int X_GROUPS = (1 << 3) | (1 << 12);

    function void set_session(int s, int patterns, int chain_len, bit double_pulse, int extra_mask);
      sessions[s].enable       = 1'b1;
      sessions[s].seed         = random_seed();
      sessions[s].patterns     = patterns;
      sessions[s].chain_len    = chain_len;
      sessions[s].double_pulse = double_pulse;
      sessions[s].mask         = X_GROUPS | extra_mask;
    endfunction

    // Re-apply the scheduled defects to the model
    function void apply_model_defects();
      sc_lbist_model_reset();
      foreach (cut.defects[d])
      sc_lbist_model_defect_window(cut.defects[d].chain, cut.defects[d].cell_index,
                                   cut.defects[d].value, cut.defects[d].first, cut.defects[d].last,
                                   cut.defects[d].runs);
    endfunction

    function int model_run(session_desc d, int run);
      int windows;
      windows =
          sc_lbist_model_run(d.seed, d.patterns, d.chain_len, d.mask, int'(d.double_pulse), run);
      if (windows < 1) $fatal(1, "%s: the model refused session %0d", test_name, d.index);
      if (sc_lbist_model_x_leak() != 0)
        $fatal(
            1,
            "%s: session %0d lets %0d unknown bits into the model MISR",
            test_name,
            d.index,
            sc_lbist_model_x_leak()
        );
      return windows;
    endfunction

    // Good signatures and checkpoints, EXPECT set to the good signature
    function void compute_good();
      sc_lbist_model_reset();
      foreach (sessions[s]) begin
        session_desc d;
        d = sessions[s];
        if (!d.enable) continue;
        d.windows = model_run(d, 0);
        d.good_signature = sc_lbist_model_signature();
        d.expected = d.good_signature;
        d.good_checkpoints.delete();
        for (int w = 0; w < d.windows; w++)
        d.good_checkpoints.push_back(sc_lbist_model_checkpoint(w));
        $display("%s: session %0d seed %h N = %0d L = %0d %s mask %h, W = %0d, signature %h",
                 test_name, s, d.seed, d.patterns, d.chain_len,
                 d.double_pulse ? "double" : "single", d.mask, d.windows, d.good_signature);
      end
      apply_model_defects();
    endfunction

    function void add_defect(int chain, int cell_index, int value, int first, int last, int runs);
      scheduled_defect defect;
      defect = new(chain, cell_index, value, first, last, runs);
      cut.defects.push_back(defect);
      apply_model_defects();
    endfunction

    // A defect in an unmasked group of session s that changes the signature of
    // the given run, so the test is sure to exercise what it schedules
    function void add_visible_defect(int s, int first, int last, int runs, int run);
      session_desc d;
      d = sessions[s];
      for (int attempt = 0; attempt < 64; attempt++) begin
        int chain;
        int cell_index;
        chain = int'(next_random() % NUM_CHAINS);
        if (((d.mask >> (chain / GROUP_SIZE)) & 1) != 0) continue;
        cell_index = int'(next_random() % lengths[chain]);
        for (int value = 0; value < 2; value++) begin
          add_defect(chain, cell_index, value, first, last, runs);
          void'(model_run(d, run));
          if (sc_lbist_model_signature() != d.good_signature) begin
            $display("%s: defect stuck-at-%0d at chain %0d cell %0d, patterns %0d to %0d, runs %0d",
                     test_name, value, chain, cell_index, first, last, runs);
            return;
          end
          void'(cut.defects.pop_back());
          apply_model_defects();
        end
      end
      $fatal(1, "%s: no visible defect found for session %0d", test_name, s);
    endfunction

    // Table entries: the good checkpoints of session s, random elsewhere
    function void fill_table(int s);
      foreach (table_entries[i]) table_entries[i] = random_seed();
      for (int w = 0; w + 1 < sessions[s].windows; w++)
      table_entries[w] = sessions[s].good_checkpoints[w];
      table_valid   = 1'b1;
      table_session = s;
    endfunction

    // ------------------------------------------------------------------
    // Programming
    // ------------------------------------------------------------------

    task program_timing();
      apb_write(LB_TIMING, 32'(fall_settle) | (32'(rise_settle) << 4) | (32'(reset_cycles) << 8));
      apb_write(LB_QUIESCE_TIMEOUT, 32'(quiesce_timeout));
      apb_write(LB_WATCHDOG, 32'(watchdog));
      expected_reset_cycles = reset_cycles;
      expected_fall_settle  = fall_settle;
    endtask

    task program_session(int s);
      session_desc d;
      d = sessions[s];
      apb_write(session_word(s, LB_SEED_LO), d.seed[31:0]);
      apb_write(session_word(s, LB_SEED_HI), d.seed[63:32]);
      apb_write(session_word(s, LB_PATTERNS), 32'(d.patterns - 1));
      apb_write(session_word(s, LB_MODE), d.mode_word());
      apb_write(session_word(s, LB_MASK), 32'(d.mask));
      apb_write(session_word(s, LB_EXPECT_LO), d.expected[31:0]);
      apb_write(session_word(s, LB_EXPECT_HI), d.expected[63:32]);
    endtask

    task program_table();
      apb_write(LB_TABLE_INDEX, 32'h0);
      for (int i = 0; i < TABLE_DEPTH; i++) begin
        apb_write(LB_TABLE_DATA_LO, table_entries[i][31:0]);
        apb_write(LB_TABLE_DATA_HI, table_entries[i][63:32]);
      end
      apb_write(LB_TABLE_TAG, (table_valid ? 32'h1 << TAG_VALID : 32'h0) | 32'(table_session));
    endtask

    task program_all();
      program_timing();
      foreach (sessions[s]) program_session(s);
      apb_write(LB_TABLE_TAG, (table_valid ? 32'h1 << TAG_VALID : 32'h0) | 32'(table_session));
      apb_write(LB_CTRL, ctrl_bits);
    endtask

    // ------------------------------------------------------------------
    // Prediction
    // ------------------------------------------------------------------

    function expected_report_t report(int result, int cause, int diag, int window);
      expected_report_t r;
      r.result = result;
      r.cause  = cause;
      r.diag   = diag;
      r.window = window;
      return r;
    endfunction

    // Checkpoints exist for windows below W - 1, the last window ends at the final signature
    function void expect_last_checkpoint(int windows);
      expected_progress_window = windows - 1;
      if (windows < 2) return;
      expected_checkpoint = sc_lbist_model_checkpoint(windows - 2);
      checkpoint_known = 1'b1;
    endfunction

    // The plan of runs the CUT will see and every expected register value
    function void predict_run();
      bit diag_en;
      cut.plan.delete();
      signature_known = 1'b0;
      checkpoint_known = 1'b0;
      expected_session = -1;
      diag_en = ctrl_bits[3];
      foreach (sessions[s]) begin
        session_desc d;
        session_run first;
        longint signature;
        d = sessions[s];
        if (!d.enable) begin
          expected[s] = report(RES_NONE, CAUSE_NONE, DIAG_NONE, 0);
          continue;
        end
        expected_session = s;
        void'(model_run(d, 0));
        signature = sc_lbist_model_signature();
        first = new(s, 0, d.seed, d.patterns, d.chain_len, d.mask, d.double_pulse);
        cut.plan.push_back(first);
        expected_signature = signature;
        signature_known = 1'b1;
        expect_last_checkpoint(d.windows);
        if (signature == d.expected) begin
          expected[s] = report(RES_PASS, CAUSE_NONE, DIAG_NONE, 0);
        end else if (diag_en && table_valid && table_session == s) begin
          session_run again;
          int failing;
          void'(model_run(d, 1));
          failing = -1;
          for (int w = 0; w + 1 < d.windows && failing < 0; w++)
          if (sc_lbist_model_checkpoint(w) != table_entries[w]) failing = w;
          if (failing < 0 && sc_lbist_model_signature() != d.expected) failing = d.windows - 1;
          again = new(s, 1, d.seed, d.patterns, d.chain_len, d.mask, d.double_pulse);
          cut.plan.push_back(again);
          if (failing < 0) begin
            expected[s] = report(RES_FAIL, CAUSE_MISMATCH, DIAG_NOT_REPRODUCED, 0);
            expected_signature = sc_lbist_model_signature();
            expect_last_checkpoint(d.windows);
          end else begin
            expected[s] = report(RES_FAIL, CAUSE_MISMATCH, DIAG_FOUND, failing);
            if (failing < d.windows - 1) begin
              again.stop_after(WINDOW_PATTERNS * (failing + 1));
              expected_signature = sc_lbist_model_checkpoint(failing);
              expected_checkpoint = sc_lbist_model_checkpoint(failing);
              checkpoint_known = 1'b1;
              expected_progress_window = failing + 1;
            end else begin
              expected_signature = sc_lbist_model_signature();
              expect_last_checkpoint(d.windows);
            end
          end
        end else begin
          expected[s] = report(RES_FAIL, CAUSE_MISMATCH, DIAG_NONE, 0);
        end
        $display("%s: expect session %0d %s, cause %0d, diag %0d, window %0d", test_name, s,
                 result_name(expected[s].result), expected[s].cause, expected[s].diag,
                 expected[s].window);
      end
      foreach (cut.plan[e]) $display("%s: plan %0d: %s", test_name, e, cut.plan[e].describe());
      cut.begin_run();
      run_complete = 1'b1;
    endfunction

    function string result_name(int result);
      case (result)
        RES_NONE: return "NONE";
        RES_RUNNING: return "RUNNING";
        RES_PASS: return "PASS";
        RES_ABORTED: return "ABORTED";
        RES_FAIL: return "FAIL";
        default: return $sformatf("%b", 4'(result));
      endcase
    endfunction

    function bit any_result(int result);
      foreach (expected[s]) if (expected[s].result == result) return 1'b1;
      return 1'b0;
    endfunction

    // An abort in session s: s and every later enabled session take the cause
    function void expect_abort(int s, int cause);
      run_complete = 1'b0;
      signature_known = 1'b0;
      checkpoint_known = 1'b0;
      for (int i = s; i < NUM_SESSIONS; i++) begin
        if (!sessions[i].enable) continue;
        if (i == s && expected[i].result == RES_FAIL && cause != CAUSE_ALARM && cut_in_rerun(
                i
            )) begin
          expected[i] = report(RES_FAIL, CAUSE_MISMATCH, DIAG_UNKNOWN, 0);
        end else if (cause == CAUSE_ALARM) begin
          expected[i] = report(RES_FAIL, CAUSE_ALARM, DIAG_NONE, 0);
        end else begin
          expected[i] = report(RES_ABORTED, cause, DIAG_NONE, 0);
        end
      end
    endfunction

    function bit cut_in_rerun(int s);
      return !cut.no_load_yet && cut.load_entry < cut.plan.size() &&
          cut.plan[cut.load_entry].session == s && cut.plan[cut.load_entry].run == 1;
    endfunction

    // While the alarm is set every RESULT reads FAIL with cause ALARM
    function void expect_alarm();
      alarm_set = 1'b1;
      run_complete = 1'b0;
      signature_known = 1'b0;
      checkpoint_known = 1'b0;
      foreach (expected[s])
      expected[s] = report(RES_FAIL, CAUSE_ALARM, expected[s].diag, expected[s].window);
    endfunction

    // ------------------------------------------------------------------
    // Running
    // ------------------------------------------------------------------

    task start_by_ctrl();
      run_over = 1'b0;
      apb_write(LB_CTRL, ctrl_bits | CTRL_START);
      $display("%s: run started by CTRL.START at cycle %0d", test_name, pins.cycle);
    endtask

    task start_by_pin();
      run_over = 1'b0;
      @(posedge vif.clk);
      #1ns;
      vif.lbist_start = 1'b1;
      $display("%s: run started by i_lbist_start at cycle %0d", test_name, pins.cycle + 1);
      cycles(3);
      #1ns;
      vif.lbist_start = 1'b0;
    endtask

    function int unsigned run_cycle_bound();
      longint bound;
      bound = 4000 + 2 * quiesce_timeout;
      foreach (cut.plan[e])
      bound += (cut.plan[e].patterns + 2) * (2 * cut.plan[e].chain_len + fall_settle + rise_settle + 8 + 16);
      return int'(bound);
    endfunction

    // Poll STATUS until the run has ended
    task wait_run_end();
      logic [31:0] status;
      int unsigned waited;
      int unsigned bound;
      bound  = run_cycle_bound();
      waited = 0;
      forever begin
        apb_read(LB_STATUS, status);
        if (!status[STATUS_BUSY]) break;
        if (waited > bound)
          $fatal(1, "%s: run still busy after %0d cycles, STATUS %h", test_name, waited, status);
        cycles(POLL_CYCLES);
        waited += POLL_CYCLES + 3;
      end
      run_over = 1'b1;
      $display("%s: run ended at cycle %0d: %0d shifts, %0d captures, %0d loads checked",
               test_name, pins.cycle, cut.shifts, cut.captures, cut.checked_loads);
    endtask

    // Poll STATUS for at most bound cycles, for a test that reports a hung run itself
    task poll_run_end(input int unsigned bound, output bit ended, output logic [31:0] status);
      int unsigned waited;
      waited = 0;
      ended  = 1'b0;
      forever begin
        apb_read(LB_STATUS, status);
        if (!status[STATUS_BUSY]) break;
        if (waited > bound) return;
        cycles(POLL_CYCLES);
        waited += POLL_CYCLES + 3;
      end
      ended = 1'b1;
      run_over = 1'b1;
    endtask

    // Mid-run reads: RUNNING, SESSION, RERUN, PROGRESS and CHECKPOINT
    task watch_run();
      int points[4] = '{3, 260, 520, 777};
      int entry;
      int index;
      entry = -1;
      index = 0;
      while (!run_over) begin
        int e;
        int p;
        session_run r;
        @(posedge vif.clk);
        if (cut.no_load_yet || cut.load_pending || cut.load_entry >= cut.plan.size()) continue;
        e = cut.load_entry;
        p = cut.load_pattern;
        r = cut.plan[e];
        if (e != entry) begin
          entry = e;
          index = 0;
        end
        while (index < 4 && points[index] < p) index++;
        if (index < 4 && points[index] == p && p + 2 < r.patterns && cut.load_shifts >= 2 &&
            cut.load_shifts + 6 <= r.chain_len) begin
          index++;
          check_mid_run(e, p);
        end
      end
    endtask

    task check_mid_run(input int e, input int p);
      logic [31:0] progress;
      logic [31:0] status;
      logic [31:0] result;
      longint checkpoint;
      session_run r;
      r = cut.plan[e];
      apb_read(LB_PROGRESS, progress);
      apb_read(LB_STATUS, status);
      apb_read(session_word(r.session, LB_RESULT), result);
      if (progress[15:0] != 16'(p) || progress[23:16] != 8'((p - 1) / WINDOW_PATTERNS))
        $fatal(
            1,
            "%s: PROGRESS %h while loading pattern %0d of %s",
            test_name,
            progress,
            p,
            r.describe()
        );
      if (!status[STATUS_BUSY] || status[STATUS_DONE] || status[7:6] != 2'(r.session) ||
          status[STATUS_RERUN] != r.run[0] || status[12:8] == LB_ST_IDLE)
        $fatal(
            1, "%s: STATUS %h while loading pattern %0d of %s", test_name, status, p, r.describe()
        );
      if (r.run == 0 && result[3:0] != RES_RUNNING)
        $fatal(1, "%s: RESULT %h of a running session (%s)", test_name, result, r.describe());
      if (r.run == 1 && (result[3:0] != RES_FAIL || result[6:4] != CAUSE_MISMATCH))
        $fatal(1, "%s: RESULT %h during the re-run, the FAIL must stay latched", test_name, result);
      if (r.run == 1 && vif.fault !== 1'b1)
        $fatal(1, "%s: o_fault low during the re-run of a failed session", test_name);
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        logic [31:0] other;
        if (s == r.session || !sessions[s].enable) continue;
        apb_read(session_word(s, LB_RESULT), other);
        if (s > r.session && other[3:0] != RES_NONE)
          $fatal(1, "%s: RESULT %h of session %0d before it ran", test_name, other, s);
        if (s < r.session && other[3:0] != expected[s].result)
          $fatal(
              1,
              "%s: RESULT %h of ended session %0d, expected %s",
              test_name,
              other,
              s,
              result_name(
                  expected[s].result
              )
          );
      end
      if (p > WINDOW_PATTERNS) begin
        int w;
        w = (p - WINDOW_PATTERNS - 1) / WINDOW_PATTERNS;
        apb_read_signature(LB_CHECKPOINT_LO, checkpoint);
        cut.use_model(e);
        if (checkpoint != sc_lbist_model_checkpoint(w))
          $fatal(
              1,
              "%s: CHECKPOINT %h while loading pattern %0d of %s, model checkpoint %0d is %h",
              test_name,
              checkpoint,
              p,
              r.describe(),
              w,
              sc_lbist_model_checkpoint(
                  w
              )
          );
      end
      watch_checks++;
      $display("%s: mid-run check at pattern %0d of %s passed", test_name, p, r.describe());
    endtask

    // Run to the end with the mid-run checks
    task run_and_watch(input bit by_pin);
      watch_checks = 0;
      run_over = 1'b0;
      fork
        watch_run();
      join_none
      if (by_pin) start_by_pin();
      else start_by_ctrl();
      wait_run_end();
      cycles(2);
    endtask

    // ------------------------------------------------------------------
    // End-of-run checks
    // ------------------------------------------------------------------

    task check_result(input int s, input logic [31:0] value, input string source);
      expected_report_t r;
      r = expected[s];
      if (value != {8'h0, 8'(r.window), 6'h0, 2'(r.diag), 1'b0, 3'(r.cause), 4'(r.result)})
        $fatal(
            1,
            "%s: %s RESULT of session %0d is %h (result %s, cause %0d, diag %0d, window %0d), expected %s, cause %0d, diag %0d, window %0d",
            test_name,
            source,
            s,
            value,
            result_name(
                int'(value[3:0])
            ),
            value[6:4],
            value[9:8],
            value[23:16],
            result_name(
                r.result
            ),
            r.cause,
            r.diag,
            r.window
        );
      if (value[3:0] == RES_PASS && alarm_set)
        $fatal(
            1, "%s: %s RESULT of session %0d reads PASS with the alarm set", test_name, source, s
        );
    endtask

    task check_results(input string source);
      logic [31:0] value;
      foreach (expected[s]) begin
        if (source == "TAP") tap_read(session_word(s, LB_RESULT), value);
        else apb_read(session_word(s, LB_RESULT), value);
        check_result(s, value, source);
      end
    endtask

    task check_end();
      logic [31:0] status;
      logic [31:0] irq;
      logic [31:0] progress;
      longint value;
      bit fail;
      bit aborted;
      fail    = any_result(RES_FAIL) || alarm_set;
      aborted = any_result(RES_ABORTED);

      check_results("APB");
      check_results("TAP");
      apb_read(LB_STATUS, status);
      if (status[STATUS_BUSY] || !status[STATUS_DONE] || status[STATUS_FAIL] != fail ||
          status[STATUS_ABORTED] != aborted || status[STATUS_ALARM] != alarm_set ||
          status[STATUS_RERUN] || status[12:8] != LB_ST_IDLE ||
          (expected_session >= 0 && status[7:6] != 2'(expected_session)) || status[31:13] != 0)
        $fatal(
            1,
            "%s: STATUS %h after the run, expected done, fail %b, aborted %b, alarm %b, session %0d",
            test_name,
            status,
            fail,
            aborted,
            alarm_set,
            expected_session
        );
      apb_read(LB_IRQ, irq);
      if (irq !== 32'h1) $fatal(1, "%s: IRQ %h after the run", test_name, irq);
      cycles(1);
      if (vif.irq !== ctrl_bits[2])
        $fatal(1, "%s: o_irq %b with IRQ.DONE set and IRQ_EN %b", test_name, vif.irq, ctrl_bits[2]);
      if (vif.fault !== fail) $fatal(1, "%s: o_fault %b, expected %b", test_name, vif.fault, fail);
      if (vif.quiesce_req !== 1'b0 || vif.scan_en !== 1'b0 || vif.cut_rst_n !== 1'b1)
        $fatal(
            1,
            "%s: run done with o_quiesce_req %b o_scan_en %b o_cut_rst_n %b",
            test_name,
            vif.quiesce_req,
            vif.scan_en,
            vif.cut_rst_n
        );

      if (signature_known) begin
        apb_read_signature(LB_SIGNATURE_LO, value);
        if (value != expected_signature)
          $fatal(1, "%s: SIGNATURE %h, model %h", test_name, value, expected_signature);
        $display("%s: SIGNATURE %h equals the model", test_name, value);
      end
      if (checkpoint_known) begin
        apb_read_signature(LB_CHECKPOINT_LO, value);
        if (value != expected_checkpoint)
          $fatal(1, "%s: CHECKPOINT %h, model %h", test_name, value, expected_checkpoint);
        $display("%s: CHECKPOINT %h equals the model", test_name, value);
      end
      if (run_complete && cut.plan.size() > 0) begin
        int last;
        last = cut.plan.size() - 1;
        apb_read(LB_PROGRESS, progress);
        if (progress[15:0] != 16'(cut.entry_captures[last]) ||
            progress[23:16] != 8'(expected_progress_window) || progress[31:24] != 0)
          $fatal(
              1,
              "%s: PROGRESS %h after the run, %0d captures and %0d checkpoints in the last run",
              test_name,
              progress,
              cut.entry_captures[last],
              expected_progress_window
          );
        check_cut_complete();
      end
      check_pacing();
      if (pins.functional_errors != 0)
        $fatal(1, "%s: %0d functional-mode pin errors", test_name, pins.functional_errors);
      if (pins.clock_stopped_before_ack != 0)
        $fatal(
            1,
            "%s: o_cut_clk stopped in %0d cycles before the acknowledge",
            test_name,
            pins.clock_stopped_before_ack
        );
      $display("%s: results, STATUS, IRQ, o_irq and o_fault as expected", test_name);
    endtask

    // Every planned run captured its patterns and flushed
    task check_cut_complete();
      foreach (cut.plan[e]) begin
        session_run r;
        r = cut.plan[e];
        if (cut.entry_captures[e] < r.captures_min || cut.entry_captures[e] > r.captures_max)
          $fatal(
              1,
              "%s: %0d captures in %s, expected %0d",
              test_name,
              cut.entry_captures[e],
              r.describe(),
              r.captures_min
          );
      end
      if (!cut.plan[cut.plan.size()-1].stopped &&
          (cut.load_pattern != cut.plan[cut.plan.size()-1].patterns ||
           cut.load_shifts != cut.plan[cut.plan.size()-1].chain_len))
        $fatal(
            1,
            "%s: the last flush ended after %0d shifts of pattern %0d",
            test_name,
            cut.load_shifts,
            cut.load_pattern
        );
    endtask

    // First shifts of consecutive patterns at most 2L + F + R + 8 cycles apart
    task check_pacing();
      int worst;
      for (int i = 1; i < cut.records.size(); i++) begin
        capture_record previous;
        capture_record now;
        int bound;
        previous = cut.records[i-1];
        now = cut.records[i];
        if (now.entry != previous.entry || now.pattern != previous.pattern + 1) continue;
        bound = 2 * cut.plan[now.entry].chain_len + fall_settle + rise_settle + PACING_SLACK;
        if (now.load_start - previous.load_start > bound)
          $fatal(
              1,
              "%s: patterns %0d and %0d of %s start %0d cycles apart, bound %0d",
              test_name,
              previous.pattern,
              now.pattern,
              cut.plan[now.entry].describe(),
              now.load_start - previous.load_start,
              bound
          );
        if (int'(now.load_start - previous.load_start) > worst)
          worst = int'(now.load_start - previous.load_start);
      end
      if (cut.records.size() > 1)
        $display("%s: longest pattern period %0d cycles", test_name, worst);
    endtask

    // ------------------------------------------------------------------
    // Helpers for the abort tests
    // ------------------------------------------------------------------

    // Wait until the CUT is part-way through the load of pattern p of plan entry e
    task wait_load(input int e, input int p, input int shifts);
      int unsigned waited;
      waited = 0;
      while (cut.no_load_yet || cut.load_pending || cut.load_entry < e ||
             (cut.load_entry == e && (cut.load_pattern < p ||
                                      (cut.load_pattern == p && cut.load_shifts < shifts)))) begin
        @(posedge vif.clk);
        #4ns;
        waited++;
        if (waited > run_cycle_bound())
          $fatal(1, "%s: pattern %0d of plan entry %0d never loaded", test_name, p, e);
      end
    endtask

    // Return just after the rising edge that the pin monitor counts as cycle c
    task wait_cycle(input longint c);
      forever begin
        if (pins.cycle >= c) break;
        @(posedge vif.clk);
        #1ns;
      end
      if (pins.cycle != c) $fatal(1, "%s: cycle %0d already passed", test_name, c);
    endtask

    task raise_wake(input string where);
      #1ns;
      vif.wake_req = 1'b1;
      $display("%s: i_wake_req raised %s at cycle %0d", test_name, where, pins.cycle);
    endtask

    // No shift or capture pulse later than a few cycles after the abort is seen
    task check_stopped(input longint abort_cycle, input string what);
      if (cut.last_shift_cycle > abort_cycle + ABORT_LATENCY)
        $fatal(
            1,
            "%s: shift pulse at cycle %0d, %0d cycles after %s",
            test_name,
            cut.last_shift_cycle,
            cut.last_shift_cycle - abort_cycle,
            what
        );
      if (cut.last_capture_cycle > abort_cycle + ABORT_LATENCY)
        $fatal(
            1,
            "%s: capture pulse at cycle %0d, %0d cycles after %s",
            test_name,
            cut.last_capture_cycle,
            cut.last_capture_cycle - abort_cycle,
            what
        );
    endtask

    task lower_wake();
      @(posedge vif.clk);
      #1ns;
      vif.wake_req = 1'b0;
    endtask

    // ------------------------------------------------------------------
    // Sessions end to end
    // ------------------------------------------------------------------

    task test_session_pass();
      place_x_cells();
      set_session(0, 40, 32, 1'b1, 16'h0040);
      compute_good();
      ctrl_bits = CTRL_IRQ_EN;
      program_all();
      predict_run();
      run_and_watch(1'b0);
      check_end();
      if (cut.checked_loads != 40 || watch_checks == 0)
        $fatal(
            1,
            "%s: %0d loads checked, %0d mid-run checks",
            test_name,
            cut.checked_loads,
            watch_checks
        );
    endtask

    task test_four_sessions();
      place_x_cells();
      set_session(0, 33, 29, 1'b1, 16'h0001);
      set_session(1, 20, 32, 1'b0, 16'h0300);
      set_session(2, 300, 28, 1'b1, 16'h0000);
      set_session(3, 17, 31, 1'b0, 16'h8004);
      sessions[2].seed = 64'h1;
      compute_good();
      fall_settle  = 3;
      rise_settle  = 6;
      reset_cycles = 23;
      program_all();
      predict_run();
      run_and_watch(1'b1);
      check_end();

      // Second run of sessions 1 and 3 only, the others read NONE after the start
      $display("%s: second run of sessions 1 and 3", test_name);
      sessions[0].enable = 1'b0;
      sessions[2].enable = 1'b0;
      sessions[1].seed = random_seed();
      sessions[3].chain_len = 28;
      sessions[3].double_pulse = 1'b1;
      compute_good();
      fall_settle  = 7;
      rise_settle  = 2;
      reset_cycles = 5;
      program_all();
      predict_run();
      run_and_watch(1'b0);
      check_end();
    endtask

    // First unload masked, flush unload compacted, one-pattern sessions
    task test_first_unload_flush();
      place_x_cells();
      set_session(0, 1, 32, 1'b1, 16'h0000);
      set_session(1, 1, 30, 1'b0, 16'h00f0);
      set_session(2, 25, 32, 1'b1, 16'h0f00);
      set_session(3, 25, 28, 1'b0, 16'h0000);
      compute_good();

      // Each defect is visible in its own session only
      add_isolated_defect(1, 0, 0, 1, 0);
      add_isolated_defect(2, 24, 24, 1, 0);
      program_all();
      predict_run();
      if (expected[0].result != RES_PASS || expected[1].result != RES_FAIL ||
          expected[2].result != RES_FAIL || expected[3].result != RES_PASS)
        $fatal(1, "%s: the defects do not give pass, fail, fail, pass in the model", test_name);
      run_and_watch(1'b0);
      check_end();
    endtask

    // A visible defect whose group every other enabled session masks
    function void add_isolated_defect(int s, int first, int last, int runs, int run);
      add_visible_defect(s, first, last, runs, run);
      foreach (sessions[i])
      if (i != s && sessions[i].enable)
        sessions[i].mask |= 1 << (cut.defects[cut.defects.size()-1].chain / GROUP_SIZE);
      fix_masks();
    endfunction

    // Recompute good values after mask changes, keeping the defects
    function void fix_masks();
      scheduled_defect kept[$];
      kept = cut.defects;
      cut.defects.delete();
      compute_good();
      cut.defects = kept;
      apply_model_defects();
    endfunction

    task test_status_irq();
      logic [31:0] value;
      place_x_cells();

      // No enabled session: done at once, no request
      ctrl_bits = CTRL_IRQ_EN;
      program_all();
      predict_run();
      start_by_ctrl();
      cycles(4);
      wait_run_end();
      if (pins.intervals != 0)
        $fatal(1, "%s: o_quiesce_req rose with no enabled session", test_name);
      check_end();

      // IRQ.DONE clears on a write of 1 only, o_irq follows IRQ_EN
      apb_write(LB_IRQ, 32'h0);
      apb_expect_value("IRQ after writing 0", LB_IRQ, 32'h1);
      apb_write(LB_IRQ, 32'h1);
      apb_expect_value("IRQ after writing 1", LB_IRQ, 32'h0);
      cycles(1);
      if (vif.irq !== 1'b0) $fatal(1, "%s: o_irq high after IRQ.DONE was cleared", test_name);

      // A passing and a failing session, IRQ_EN clear
      set_session(0, 12, 32, 1'b1, 16'h0000);
      set_session(2, 15, 29, 1'b0, 16'h0000);
      compute_good();
      add_isolated_defect(2, 3, 14, 1, 0);
      ctrl_bits = '0;
      program_all();
      predict_run();
      run_and_watch(1'b0);
      check_end();

      // CLEAR: results to NONE, DONE and the fail part of o_fault cleared, IRQ kept
      apb_write(LB_CTRL, CTRL_CLEAR);
      foreach (expected[s]) expected[s] = report(RES_NONE, CAUSE_NONE, DIAG_NONE, 0);
      check_results("APB");
      apb_read(LB_STATUS, value);
      if (value[STATUS_DONE] || value[STATUS_FAIL] || value[STATUS_ABORTED] || value[STATUS_BUSY])
        $fatal(1, "%s: STATUS %h after CLEAR", test_name, value);
      apb_expect_value("IRQ after CLEAR", LB_IRQ, 32'h1);
      apb_expect_value("CTRL after CLEAR", LB_CTRL, 32'h0);
      cycles(1);
      if (vif.fault !== 1'b0) $fatal(1, "%s: o_fault high after CLEAR", test_name);

      // Fail again, then the next start clears o_fault before any session ends
      program_all();
      predict_run();
      run_and_watch(1'b0);
      check_end();
      predict_run();
      start_by_ctrl();
      while (vif.fault !== 1'b0 && cut.shifts == 0) @(posedge vif.clk);
      if (vif.fault !== 1'b0)
        $fatal(1, "%s: o_fault still high at the first shift after the next start", test_name);
      $display("%s: o_fault low at cycle %0d, before the first shift", test_name, pins.cycle);
      wait_run_end();
      if (vif.fault !== 1'b1) $fatal(1, "%s: o_fault low after a FAIL", test_name);
      check_end();

      // IRQ_EN set late raises o_irq for the pending IRQ.DONE
      ctrl_bits = CTRL_IRQ_EN;
      apb_write(LB_CTRL, ctrl_bits);
      cycles(1);
      if (vif.irq !== 1'b1) $fatal(1, "%s: o_irq low with IRQ.DONE and IRQ_EN set", test_name);
    endtask

    task test_signature_checkpoint();
      place_x_cells();
      set_session(1, 600, 28, 1'b1, 16'h0000);
      compute_good();
      program_all();
      predict_run();
      run_and_watch(1'b0);
      check_end();
      if (watch_checks < 3)
        $fatal(1, "%s: %0d mid-run checks, expected 3", test_name, watch_checks);

      // N = 512: the last checkpoint is the final signature
      sessions[1].enable = 1'b0;
      set_session(3, 512, 30, 1'b0, 16'h0000);
      compute_good();
      if (sessions[3].good_checkpoints[1] != sessions[3].good_signature)
        $fatal(1, "%s: model checkpoint 1 differs from the final signature", test_name);
      program_all();
      predict_run();
      run_and_watch(1'b0);
      check_end();
    endtask

    // ------------------------------------------------------------------
    // Failure and diagnosis
    // ------------------------------------------------------------------

    task setup_diagnosis(input int s, input int patterns, input int first, input int last,
                         input int runs, input int expected_window);
      place_x_cells();
      set_session(s, patterns, 28, 1'b1, 16'h0000);
      compute_good();
      add_visible_defect(s, first, last, runs, (runs & 1) != 0 ? 0 : 1);
      fill_table(s);
      ctrl_bits = CTRL_DIAG_EN | CTRL_IRQ_EN;
      program_all();
      program_table();
      predict_run();
      if (expected_window >= 0 &&
          (expected[s].diag != DIAG_FOUND || expected[s].window != expected_window))
        $fatal(
            1,
            "%s: the model gives diag %0d window %0d, the test needs window %0d",
            test_name,
            expected[s].diag,
            expected[s].window,
            expected_window
        );
    endtask

    // The table and TABLE_INDEX are not changed by a run
    task check_table_kept();
      logic [31:0] low;
      logic [31:0] high;
      apb_expect_value("TABLE_INDEX after the run", LB_TABLE_INDEX, 32'h0);
      for (int w = 0; w < 4; w++) begin
        apb_write(LB_TABLE_INDEX, 32'(w));
        apb_read(LB_TABLE_DATA_LO, low);
        apb_read(LB_TABLE_DATA_HI, high);
        if ({high, low} != table_entries[w])
          $fatal(
              1,
              "%s: table entry %0d is %h after the run, written %h",
              test_name,
              w,
              {
                high, low
              },
              table_entries[w]
          );
      end
      apb_write(LB_TABLE_INDEX, 32'h0);
    endtask

    task test_dr6_first_fail_latched();
      setup_diagnosis(0, 700, 100, 699, 3, 0);
      set_session(1, 30, 32, 1'b0, 16'h0000);
      compute_good_keep_defects();
      program_all();
      predict_run();
      run_and_watch(1'b0);
      check_end();
      check_table_kept();
      if (watch_checks < 4)
        $fatal(1, "%s: %0d mid-run checks, the re-run was not watched", test_name, watch_checks);
    endtask

    // Recompute good values of new sessions, keeping defects and the table
    function void compute_good_keep_defects();
      scheduled_defect kept[$];
      kept = cut.defects;
      cut.defects.delete();
      compute_good();
      cut.defects = kept;
      apply_model_defects();
    endfunction

    task test_dr6_window();
      setup_diagnosis(2, 1000, 600, 999, 3, 2);
      run_and_watch(1'b0);
      check_end();
      check_table_kept();
    endtask

    task test_dr6_tail_window();
      setup_diagnosis(1, 1000, 990, 990, 3, 3);
      run_and_watch(1'b0);
      check_end();
    endtask

    task test_dr6_short_session();
      setup_diagnosis(3, 100, 40, 99, 3, 0);
      run_and_watch(1'b0);
      check_end();
    endtask

    task test_dr6_not_reproduced();
      setup_diagnosis(0, 600, 0, 599, 1, -1);
      if (expected[0].diag != DIAG_NOT_REPRODUCED)
        $fatal(1, "%s: the model reproduces the first-run defect", test_name);
      run_and_watch(1'b0);
      check_end();
    endtask

    // Wake during the re-run: DIAG UNKNOWN, RESULT stays FAIL
    task test_dr6_rerun_abort();
      longint wake_cycle;
      setup_diagnosis(0, 800, 300, 799, 3, 1);
      set_session(2, 20, 32, 1'b1, 16'h0000);
      compute_good_keep_defects();
      program_all();
      predict_run();
      run_over = 1'b0;
      start_by_ctrl();
      wait_load(1, 100, 10);
      expect_abort(0, CAUSE_WAKE);
      if (expected[0].diag != DIAG_UNKNOWN)
        $fatal(1, "%s: the CUT is not in the re-run", test_name);
      raise_wake("during the re-run");
      wake_cycle = pins.cycle + 1;
      wait_run_end();
      check_stopped(wake_cycle, "the wake request");
      expected_session = 0;
      lower_wake();
      check_end();
    endtask

    task test_dr6_other_tag();
      // Table tagged with session 0, session 1 fails: no re-run
      place_x_cells();
      set_session(0, 20, 32, 1'b0, 16'h0000);
      set_session(1, 40, 32, 1'b1, 16'h0000);
      compute_good();
      add_isolated_defect(1, 5, 39, 3, 0);
      fill_table(0);
      ctrl_bits = CTRL_DIAG_EN;
      program_all();
      program_table();
      predict_run();
      if (cut.plan.size() != 2 || expected[1].diag != DIAG_NONE)
        $fatal(1, "%s: a re-run was planned with another session's table", test_name);
      run_and_watch(1'b0);
      check_end();

      // Tag names session 1 but is not valid: no re-run either
      table_session = 1;
      table_valid   = 1'b0;
      apb_write(LB_TABLE_TAG, 32'h1);
      predict_run();
      run_and_watch(1'b0);
      check_end();
    endtask

    task test_dr6_diag_off();
      setup_diagnosis(0, 300, 0, 299, 3, 0);
      ctrl_bits = CTRL_IRQ_EN;
      apb_write(LB_CTRL, ctrl_bits);
      predict_run();
      if (cut.plan.size() != 1 || expected[0].diag != DIAG_NONE)
        $fatal(1, "%s: a re-run was planned with DIAG_EN clear", test_name);
      run_and_watch(1'b0);
      check_end();
    endtask

    // ------------------------------------------------------------------
    // Aborts
    // ------------------------------------------------------------------

    // Three sessions for the abort tests
    task setup_three(input int n0, input int n1, input int n2, input bit double_pulse);
      place_x_cells();
      set_session(0, n0, 32, double_pulse, 16'h0000);
      set_session(1, n1, 30, double_pulse, 16'h0010);
      set_session(2, n2, 28, double_pulse, 16'h0000);
      compute_good();
      program_all();
      predict_run();
    endtask

    task test_wake_quiesce();
      quiesce_ack_delay = -1;
      setup_three(10, 10, 10, 1'b1);
      start_by_ctrl();
      while (vif.quiesce_req !== 1'b1) @(posedge vif.clk);
      cycles(30);
      expect_abort(0, CAUSE_WAKE);
      raise_wake("while waiting for the acknowledge");
      wait_run_end();
      expected_session = -1;
      lower_wake();
      check_end();
      if (cut.shifts != 0 || cut.captures != 0 || pins.interval_scan_en_rose || pins.cut_resets != 0)
        $fatal(1, "%s: the CUT was touched before the acknowledge", test_name);

      // The next run with the acknowledge passes
      quiesce_ack_delay = 12;
      predict_run();
      run_and_watch(1'b0);
      check_end();
    endtask

    task test_wake_load();
      longint wake_cycle;
      longint captures_at_wake;
      setup_three(20, 30, 10, 1'b1);
      run_over = 1'b0;
      start_by_ctrl();
      wait_load(1, 10, 15);
      captures_at_wake = cut.captures;
      expect_abort(1, CAUSE_WAKE);
      raise_wake("during a load");
      wake_cycle = pins.cycle + 1;
      wait_run_end();
      check_stopped(wake_cycle, "the wake request");
      if (cut.captures != captures_at_wake)
        $fatal(
            1,
            "%s: %0d captures after the wake request in a load",
            test_name,
            cut.captures - captures_at_wake
        );
      if (pins.cut_resets != 1) $fatal(1, "%s: no controlled CUT reset after the abort", test_name);
      expected_session = 1;
      lower_wake();
      check_end();
    endtask

    // Wake seen one edge before, at, and after the launch edge of pattern 12
    task test_wake_pair();
      int offsets[3] = '{-1, 0, 1};
      foreach (offsets[i]) begin
        longint launch;
        longint period;
        longint raise;
        capture_record last;
        $display("%s: wake seen %0d edges from the launch edge", test_name, offsets[i]);
        setup_three(30, 10, 10, 1'b1);
        run_over = 1'b0;
        start_by_ctrl();
        while (cut.records.size() < 12) @(posedge vif.clk);
        period = cut.records[11].cycle - cut.records[10].cycle;
        launch = cut.records[11].cycle + period;
        raise  = launch + offsets[i] - 1;
        wait_cycle(raise);
        #3ns;
        expect_abort(0, CAUSE_WAKE);
        raise_wake($sformatf("for launch cycle %0d", launch));
        wait_run_end();
        lower_wake();
        if (offsets[i] >= 0) begin
          if (cut.records.size() != 13 || cut.records[12].cycle != launch)
            $fatal(
                1,
                "%s: the pair of pattern 12 launched at %0d did not complete (%0d captures)",
                test_name,
                launch,
                cut.records.size()
            );
          $display("%s: pattern 12 window had %0d CUT pulses", test_name, cut.records[12].pulses);
        end
        if (cut.records.size() == 13 && cut.records[12].pulses != 2)
          $fatal(1, "%s: %0d pulses in the last window", test_name, cut.records[12].pulses);
        check_stopped(launch + 1, "the pair of pattern 12");

        // Both pulses on consecutive cycles, then one controlled CUT reset of full length
        last = cut.records[cut.records.size()-1];
        if (last.second_cycle != last.cycle + 1)
          $fatal(
              1,
              "%s: capture pulse of pattern %0d at cycle %0d, launch at %0d",
              test_name,
              last.pattern,
              last.second_cycle,
              last.cycle
          );
        if (pins.cut_resets != 1 || cut.reset_pulses != reset_cycles ||
            pins.cut_reset_fall_cycle <= last.second_cycle)
          $fatal(
              1,
              "%s: %0d CUT resets of %0d CUT edges from cycle %0d, expected one of %0d after the capture pulse at %0d",
              test_name,
              pins.cut_resets,
              cut.reset_pulses,
              pins.cut_reset_fall_cycle,
              reset_cycles,
              last.second_cycle
          );
        $display("%s: pair at cycles %0d and %0d, CUT reset from cycle %0d for %0d edges",
                 test_name, last.cycle, last.second_cycle, pins.cut_reset_fall_cycle,
                 cut.reset_pulses);
        expected_session = 0;
        check_end();
        start_test();
      end
    endtask

    task test_wake_flush();
      longint wake_cycle;
      setup_three(20, 20, 10, 1'b1);
      run_over = 1'b0;
      start_by_ctrl();
      wait_load(0, 20, 12);
      if (cut.entry_captures[0] != 20) $fatal(1, "%s: not in the flush", test_name);
      expect_abort(0, CAUSE_WAKE);
      raise_wake("during the flush");
      wake_cycle = pins.cycle + 1;
      wait_run_end();
      check_stopped(wake_cycle, "the wake request");
      expected_session = 0;
      lower_wake();
      check_end();
    endtask

    // Wake from the last flush shift on: PASS or ABORTED for session 0, never
    // ABORTED after a PASS at an earlier offset
    task test_wake_compare();
      int offsets[8] = '{0, 1, 2, 3, 4, 6, 8, 12};
      bit passed;
      int outcome[$];
      passed = 1'b0;
      foreach (offsets[i]) begin
        logic [31:0] value;
        longint flush_end;
        setup_three(12, 20, 10, 1'b0);
        run_over = 1'b0;
        start_by_ctrl();
        wait_load(0, 12, 32);
        flush_end = cut.last_shift_cycle;
        wait_cycle(flush_end + offsets[i]);
        #3ns;
        raise_wake($sformatf("%0d cycles after the last flush shift", offsets[i]));
        wait_run_end();
        lower_wake();
        apb_read(session_word(0, LB_RESULT), value);
        $display("%s: offset %0d gives session 0 %s", test_name, offsets[i], result_name(
                 int'(value[3:0])));
        if (value[3:0] == RES_PASS) begin
          passed = 1'b1;
        end else begin
          if (passed)
            $fatal(
                1,
                "%s: ABORTED at offset %0d after a PASS at an earlier offset",
                test_name,
                offsets[i]
            );
          expect_abort(0, CAUSE_WAKE);
        end
        if (value[3:0] == RES_PASS) expect_abort(1, CAUSE_WAKE);
        expected_session = -1;
        check_end();
        start_test();
      end

      // Wake after session 1 has begun: session 0 has passed
      setup_three(12, 20, 10, 1'b0);
      run_over = 1'b0;
      start_by_ctrl();
      wait_load(1, 0, 1);
      expect_abort(1, CAUSE_WAKE);
      raise_wake("after the first shift of session 1");
      wait_run_end();
      lower_wake();
      expected_session = 1;
      check_end();
    endtask

    task test_wake_release();
      // Wake during the CUT reset: results stay, the reset runs its full length
      setup_three(10, 12, 14, 1'b1);
      run_over = 1'b0;
      start_by_ctrl();
      while (vif.cut_rst_n !== 1'b0) @(posedge vif.clk);
      cycles(4);
      raise_wake("during the CUT reset");
      wait_run_end();
      lower_wake();
      check_end();
      if (pins.cut_reset_cycles != reset_cycles)
        $fatal(1, "%s: CUT reset %0d cycles", test_name, pins.cut_reset_cycles);

      // Wake in the fall settle before the CUT reset
      fall_settle = 12;
      program_timing();
      predict_run();
      run_over = 1'b0;
      start_by_ctrl();
      wait_load(2, 14, 28);
      while (vif.scan_en !== 1'b0) @(posedge vif.clk);
      cycles(3);
      raise_wake("in the fall settle of the release");
      wait_run_end();
      lower_wake();
      check_end();
    endtask

    task test_watchdog();
      longint span[2];
      longint limit;
      longint first_shift;

      // Reference run for the session lengths
      setup_three(60, 60, 10, 1'b1);
      sessions[2].enable = 1'b0;
      program_all();
      predict_run();
      run_and_watch(1'b0);
      check_end();
      for (int e = 0; e < 2; e++) span[e] = cut.entry_last_shift[e] - cut.entry_first_shift[e];
      $display("%s: sessions take %0d and %0d cycles from first to last shift", test_name, span[0],
               span[1]);

      // Each session fits, both together do not: the watchdog restarts per session
      watchdog = (span[0] > span[1] ? span[0] : span[1]) + WATCHDOG_MARGIN;
      if (watchdog > span[0] + span[1]) $fatal(1, "%s: sessions too short for the test", test_name);
      program_timing();
      predict_run();
      run_and_watch(1'b0);
      check_end();

      // Half a session: both sessions abort
      watchdog = span[0] / 2;
      program_timing();
      predict_run();
      run_over = 1'b0;
      start_by_ctrl();
      wait_load(0, 1, 1);
      first_shift = cut.entry_first_shift[0];
      expect_abort(0, CAUSE_WATCHDOG);
      wait_run_end();
      limit = first_shift + watchdog;
      $display("%s: watchdog %0d, last shift %0d cycles after the first", test_name, watchdog,
               cut.last_shift_cycle - first_shift);
      if (cut.last_shift_cycle > limit + ABORT_LATENCY ||
          cut.last_shift_cycle < limit - WATCHDOG_MARGIN)
        $fatal(
            1,
            "%s: the watchdog of %0d cycles stopped the shifts %0d cycles after the first",
            test_name,
            watchdog,
            cut.last_shift_cycle - first_shift
        );
      expected_session = 0;
      check_end();

      // The re-run restarts the watchdog: a full re-run after a first-run failure
      start_test();
      place_x_cells();
      set_session(0, 60, 32, 1'b1, 16'h0000);
      compute_good();
      add_visible_defect(0, 0, 59, 1, 0);
      fill_table(0);
      watchdog  = span[0] + WATCHDOG_MARGIN;
      ctrl_bits = CTRL_DIAG_EN;
      program_all();
      program_table();
      predict_run();
      if (expected[0].diag != DIAG_NOT_REPRODUCED)
        $fatal(1, "%s: expected a full re-run in the model", test_name);
      run_and_watch(1'b0);
      check_end();
    endtask

    task test_stop();
      longint stop_cycle;

      // STOP in a load of session 0
      setup_three(30, 10, 10, 1'b0);
      run_over = 1'b0;
      start_by_ctrl();
      wait_load(0, 8, 10);
      expect_abort(0, CAUSE_STOP);
      apb_write(LB_CTRL, ctrl_bits | CTRL_STOP);
      stop_cycle = pins.cycle;
      wait_run_end();
      check_stopped(stop_cycle, "the STOP write");
      expected_session = 0;
      check_end();
      apb_expect_value("CTRL after STOP", LB_CTRL, ctrl_bits);

      // STOP before the acknowledge: only the request is dropped
      quiesce_ack_delay = -1;
      predict_run();
      run_over = 1'b0;
      start_by_ctrl();
      cycles(20);
      expect_abort(0, CAUSE_STOP);
      apb_write(LB_CTRL, ctrl_bits | CTRL_STOP);
      wait_run_end();
      expected_session = -1;
      check_end();
      if (cut.shifts != 0 || pins.interval_scan_en_rose || pins.cut_resets != 0)
        $fatal(1, "%s: the CUT was touched before the acknowledge", test_name);
    endtask

    // Quiesce timeout before scan enable rose: only the request is dropped
    task test_dr5_quiesce_timeout();
      longint requested;
      quiesce_ack_delay = -1;
      quiesce_timeout   = 200;
      setup_three(10, 10, 10, 1'b1);
      start_by_ctrl();
      expect_abort(0, CAUSE_QUIESCE);
      wait_run_end();
      requested = pins.req_fall_cycle - pins.req_rise_cycle;
      $display("%s: o_quiesce_req high for %0d cycles, QUIESCE_TIMEOUT %0d", test_name, requested,
               quiesce_timeout);
      if (requested != quiesce_timeout + 1)
        $fatal(
            1,
            "%s: request held %0d cycles for a timeout of %0d",
            test_name,
            requested,
            quiesce_timeout
        );
      if (cut.shifts != 0 || cut.captures != 0 || pins.interval_scan_en_rose ||
          pins.cut_resets != 0 || cut.reset_pulses != 0)
        $fatal(
            1,
            "%s: the CUT was touched: %0d shifts, %0d captures, %0d reset pulses",
            test_name,
            cut.shifts,
            cut.captures,
            cut.reset_pulses
        );
      expected_session = -1;
      check_end();

      // An acknowledge first sampled at edge QUIESCE_TIMEOUT is in time. The
      // functional side drives it after edge delay + 1, counted from the first
      // edge with the request high as edge 1.
      quiesce_ack_delay = quiesce_timeout - 2;
      predict_run();
      run_and_watch(1'b0);
      check_end();

      // One edge later it is too late
      quiesce_ack_delay = quiesce_timeout - 1;
      predict_run();
      start_by_ctrl();
      expect_abort(0, CAUSE_QUIESCE);
      wait_run_end();
      expected_session = -1;
      check_end();
      if (pins.interval_scan_en_rose || pins.cut_resets != 0)
        $fatal(1, "%s: the CUT was touched after a late acknowledge", test_name);
    endtask

    // Acknowledge withdrawn in mid-run and in the rise settle
    task test_ack_drop();
      longint drop_cycle;
      setup_three(20, 20, 10, 1'b1);
      run_over = 1'b0;
      start_by_ctrl();
      wait_load(1, 8, 10);
      expect_abort(1, CAUSE_QUIESCE);
      #1ns;
      quiesce_force_low = 1'b1;
      drop_cycle = pins.cycle + 1;
      $display("%s: i_quiesce_ack withdrawn in mid-run at cycle %0d", test_name, pins.cycle);
      wait_run_end();
      check_stopped(drop_cycle, "the acknowledge fell");
      quiesce_force_low = 1'b0;
      expected_session  = 1;
      check_end();

      predict_run();
      run_over = 1'b0;
      start_by_ctrl();
      while (vif.scan_en !== 1'b1) @(posedge vif.clk);
      #1ns;
      quiesce_force_low = 1'b1;
      $display("%s: i_quiesce_ack withdrawn in the rise settle at cycle %0d", test_name,
               pins.cycle);
      expect_abort(0, CAUSE_QUIESCE);
      wait_run_end();
      quiesce_force_low = 1'b0;
      if (cut.shifts != 0)
        $fatal(1, "%s: %0d shifts after the acknowledge fell", test_name, cut.shifts);
      expected_session = -1;
      check_end();
    endtask

    task inject_alarm();
      alarm_request = 1'b1;
      while (!alarm_done) @(posedge vif.clk);
      alarm_request = 1'b0;
    endtask

    task check_alarm_visible();
      logic [STATUS_DR_WIDTH-1:0] status;
      config_status(status);
      if (!status[CONFIG_STATUS_ALARM] || !status[CONFIG_STATUS_FAIL])
        $fatal(1, "%s: configuration STATUS %h without alarm and fail", test_name, status[15:0]);
      if (vif.fault !== 1'b1) $fatal(1, "%s: o_fault low with the alarm set", test_name);
    endtask

    task test_alarm_mid_session();
      longint alarm_cycle;
      logic [31:0] value;
      setup_three(20, 60, 20, 1'b1);
      run_over = 1'b0;
      start_by_ctrl();
      wait_load(1, 20, 8);
      expect_abort(1, CAUSE_ALARM);
      inject_alarm();
      alarm_cycle = pins.cycle + 2;
      expect_alarm();
      wait_run_end();
      check_stopped(alarm_cycle, "the alarm");
      expected_session = 1;
      check_end();
      check_alarm_visible();

      // No register reads PASS afterwards
      for (int word = 0; word < 48; word++) begin
        apb_read(REG_ADDR_WIDTH'(word), value);
        if (word >= LB_SESSION_BASE && (word % SESSION_STRIDE) == LB_RESULT &&
            value[3:0] == RES_PASS)
          $fatal(1, "%s: word %h reads PASS with the alarm set", test_name, word);
      end

      // A start with the alarm set reports FAIL without requesting the path
      predict_run();
      expect_alarm();
      pins.intervals = 0;
      start_by_ctrl();
      wait_run_end();
      if (pins.intervals != 0) $fatal(1, "%s: o_quiesce_req rose with the alarm set", test_name);
      expected_session = -1;
      check_end();

      // Only the core reset clears the alarm
      apb_write(LB_CTRL, CTRL_CLEAR);
      check_alarm_visible();
      start_test();
      cycles(2);
      if (vif.fault !== 1'b0) $fatal(1, "%s: o_fault high after the core reset", test_name);
      alarm_injected = 1'b0;
      alarm_done = 1'b0;
      setup_three(10, 10, 10, 1'b0);
      run_and_watch(1'b0);
      check_end();
    endtask

    task test_alarm_at_start();
      setup_three(10, 10, 10, 1'b1);
      sessions[1].enable = 1'b0;
      program_all();
      predict_run();
      inject_alarm();
      check_alarm_visible();
      expect_alarm();
      pins.intervals = 0;
      start_by_pin();
      wait_run_end();
      if (pins.intervals != 0) $fatal(1, "%s: o_quiesce_req rose with the alarm set", test_name);
      if (cut.shifts != 0) $fatal(1, "%s: the CUT was shifted with the alarm set", test_name);
      expected_session = -1;
      check_end();
    endtask

    // Upset of a capture flop, served by the forced-fault module
    task inject_upset(input upset_e kind);
      upset_done    = 1'b0;
      upset_request = kind;
      while (!upset_done) @(posedge vif.clk);
      upset_request = UPSET_NONE;
    endtask

    // A double-pulse and a single-pulse session, with the second-pulse flop
    // flipped at the first pulse of one window in each run: the capture check
    // raises the alarm when the window closes, and the run aborts
    task test_fdm_second_pulse();
      for (int s = 0; s < 2; s++) begin
        if (s != 0) begin
          start_test();
          alarm_injected = 1'b0;
        end
        place_x_cells();
        set_session(0, 12, 32, 1'b1, 16'h0000);
        set_session(1, 12, 30, 1'b0, 16'h0010);
        compute_good();
        ctrl_bits = CTRL_IRQ_EN;
        program_all();
        predict_run();
        start_by_ctrl();
        wait_load(s, 5, 8);
        expect_abort(s, CAUSE_ALARM);
        $display("%s: flipping the second-pulse flop in the %s session %0d", test_name,
                 s == 0 ? "double-pulse" : "single-pulse", s);
        inject_upset(UPSET_SECOND_PULSE);
        expect_alarm();
        wait_run_end();
        check_stopped(upset_alarm_cycle, "the capture check alarm");
        expected_session = s;
        check_end();
        check_alarm_visible();
      end
    endtask

    // The sequencer's capture start raised in the cycle a capture completes
    // asks for a window with no load before it, which the capture check
    // reports. Cleared in the cycle of the request, it drops the capture, so
    // the session waits until the watchdog aborts it without an alarm.
    task test_fdm_capture_start();
      place_x_cells();
      set_session(0, 12, 32, 1'b0, 16'h0000);
      set_session(1, 8, 30, 1'b1, 16'h0010);
      compute_good();
      ctrl_bits = CTRL_IRQ_EN;
      program_all();
      predict_run();
      start_by_ctrl();
      wait_load(0, 4, 8);
      expect_abort(0, CAUSE_ALARM);
      $display("%s: raising the capture start after the capture of pattern 4", test_name);
      inject_upset(UPSET_CAPTURE_ADD);
      expect_alarm();
      wait_run_end();
      check_stopped(upset_alarm_cycle, "the capture check alarm");
      expected_session = 0;
      check_end();
      check_alarm_visible();

      start_test();
      alarm_injected = 1'b0;
      place_x_cells();
      set_session(0, 12, 32, 1'b0, 16'h0000);
      set_session(1, 8, 30, 1'b1, 16'h0010);
      compute_good();
      ctrl_bits = CTRL_IRQ_EN;
      watchdog  = 4000;
      program_all();
      predict_run();
      start_by_ctrl();
      wait_load(1, 3, 8);
      expect_abort(1, CAUSE_WATCHDOG);
      $display("%s: clearing the capture start of pattern 3 of session 1", test_name);
      inject_upset(UPSET_CAPTURE_DROP);
      wait_run_end();
      expected_session = 1;
      check_end();
      if (vif.fault !== 1'b0) $fatal(1, "%s: o_fault high after the dropped capture", test_name);
      $display("%s: the dropped capture ended in a watchdog abort, the alarm stayed low",
               test_name);
    endtask

    // The run ends within the drain limit after a capture pending upset: the
    // abort comes at the limit, then the report, the CUT reset and the release
    task check_drain_limit_end();
      longint waited;
      waited = pins.req_fall_cycle - upset_cycle;
      $display("%s: o_quiesce_req fell %0d cycles after the upset", test_name, waited);
      if (waited < NEXT_LIMIT || waited > NEXT_LIMIT + DRAIN_END_SLACK)
        $fatal(
            1,
            "%s: o_quiesce_req fell %0d cycles after the upset, expected %0d to %0d",
            test_name,
            waited,
            NEXT_LIMIT,
            NEXT_LIMIT + DRAIN_END_SLACK
        );
      if (pins.cut_resets != 1)
        $fatal(1, "%s: %0d CUT reset sequences after the upset", test_name, pins.cut_resets);
      if (vif.fault !== 1'b0 || alarm_set)
        $fatal(1, "%s: fault line or alarm after the capture pending upset", test_name);
    endtask

    // A capture pending flag raised while no capture is requested keeps the
    // sequencer waiting in NEXT for a capture that never comes. The drain
    // limit aborts the run with cause WATCHDOG: in QUIESCE every session is
    // ABORTED, between sessions the ones not yet run are, and after the last
    // session the results stay as taken and only the run ends.
    task test_fdm_capture_pending();
      setup_three(10, 10, 10, 1'b1);
      expect_abort(0, CAUSE_WATCHDOG);
      start_by_ctrl();
      $display("%s: raising the capture pending flag in QUIESCE", test_name);
      inject_upset(UPSET_PENDING_QUIESCE);
      wait_run_end();
      if (cut.shifts != 0 || cut.captures != 0)
        $fatal(
            1,
            "%s: %0d shifts and %0d captures after an upset before the first session",
            test_name,
            cut.shifts,
            cut.captures
        );
      check_drain_limit_end();
      expected_session = 0;
      check_end();

      start_test();
      setup_three(10, 10, 10, 1'b1);
      expect_abort(1, CAUSE_WATCHDOG);
      upset_session = 0;
      start_by_ctrl();
      $display("%s: raising the capture pending flag in NEXT after session 0", test_name);
      inject_upset(UPSET_PENDING_NEXT);
      wait_run_end();
      check_stopped(upset_cycle, "the capture pending upset");
      check_drain_limit_end();
      expected_session = 0;
      check_end();

      start_test();
      setup_three(10, 10, 10, 1'b1);
      upset_session = 2;
      start_by_ctrl();
      $display("%s: raising the capture pending flag in NEXT after the last session", test_name);
      inject_upset(UPSET_PENDING_NEXT);
      wait_run_end();
      check_drain_limit_end();
      expected_session = 2;
      check_end();
    endtask

    // Bounds of a flipped quiesce request from the specification, in edges
    // after the flip: the request falls at the first, STATUS.BUSY of a run
    // waiting for its release by the third, and the alarm is set at the second
    localparam int QUIESCE_FLIP_REQ_EDGE = 1;
    localparam int QUIESCE_FLIP_BUSY_BOUND = 3;
    localparam int QUIESCE_FLIP_ALARM_EDGE = 2;

    // Wait for o_irq and give the first edge that samples it high, which is
    // where the fault-injection campaign places the end of a run
    task wait_irq_cycle(output longint irq_cycle);
      int unsigned waited;
      waited = 0;
      do begin
        @(posedge vif.clk);
        #1ns;
        if (++waited > run_cycle_bound()) $fatal(1, "%s: no interrupt", test_name);
      end while (vif.irq !== 1'b1);
      irq_cycle = pins.cycle + 1;
    endtask

    // The quiesce request flipped high in the one cycle of a run in which
    // the clock controller has handed the path back and the sequencer still
    // waits in RELEASE for it to be idle, a few cycles before the interrupt.
    // It must be undone at the next edge, the run must end, and the alarm
    // must report the flip.
    task test_fdm_quiesce_request();
      longint start_cycle;
      longint irq_cycle;
      longint end_offset;

      // Run without the flip and take the cycle of its interrupt
      ctrl_bits = CTRL_IRQ_EN;
      setup_three(10, 10, 10, 1'b1);
      start_by_ctrl();
      start_cycle = pins.cycle;
      wait_irq_cycle(irq_cycle);
      end_offset = irq_cycle - start_cycle;
      wait_run_end();
      expected_session = 2;
      check_end();
      $display("%s: run without the flip ends %0d cycles after its start", test_name, end_offset);

      // Same run, flipped four cycles before that end
      start_test();
      alarm_injected = 1'b0;
      ctrl_bits = CTRL_IRQ_EN;
      setup_three(10, 10, 10, 1'b1);
      expect_alarm();
      upset_done = 1'b0;
      upset_request = UPSET_QUIESCE_REQUEST;
      start_by_ctrl();
      start_cycle = pins.cycle;
      wait_run_end();
      while (!upset_done) @(posedge vif.clk);
      upset_request = UPSET_NONE;
      $display("%s: quiesce request flipped %0d cycles before the end of the run without it",
               test_name, start_cycle + end_offset - quiesce_flip_cycle);

      if (!quiesce_flip_occ_idle || !quiesce_flip_seq_release)
        $fatal(
            1,
            "%s: the flip did not meet an idle clock controller and a sequencer in RELEASE",
            test_name
        );
      if (!quiesce_flip_seen) $fatal(1, "%s: o_quiesce_req did not follow the flip", test_name);
      $display("%s: o_quiesce_req low at edge %0d, busy low at edge %0d, alarm at edge %0d",
               test_name, quiesce_flip_req_low_edge, quiesce_flip_busy_low_edge,
               quiesce_flip_alarm_edge);
      if (quiesce_flip_req_low_edge != QUIESCE_FLIP_REQ_EDGE)
        $fatal(
            1,
            "%s: o_quiesce_req low first at edge %0d after the flip, expected %0d",
            test_name,
            quiesce_flip_req_low_edge,
            QUIESCE_FLIP_REQ_EDGE
        );
      if (quiesce_flip_busy_low_edge == 0 || quiesce_flip_busy_low_edge > QUIESCE_FLIP_BUSY_BOUND)
        $fatal(
            1,
            "%s: STATUS.BUSY low first at edge %0d after the flip, expected 1 to %0d",
            test_name,
            quiesce_flip_busy_low_edge,
            QUIESCE_FLIP_BUSY_BOUND
        );
      if (quiesce_flip_alarm_edge != QUIESCE_FLIP_ALARM_EDGE)
        $fatal(
            1,
            "%s: alarm first at edge %0d after the flip, expected %0d",
            test_name,
            quiesce_flip_alarm_edge,
            QUIESCE_FLIP_ALARM_EDGE
        );
      check_end();
      check_alarm_visible();
    endtask

    // Flip one of the sequencer's run flags while no run is in progress
    task flip_idle_flag(input upset_e kind);
      upset_done = 1'b0;
      upset_request = kind;
      while (!upset_done) @(posedge vif.clk);
      upset_request = UPSET_NONE;
      $display(
          "%s: %s at cycle %0d: busy low at edge %0d, o_quiesce_req high after %0d edges, o_scan_en after %0d, alarm at edge %0d",
          test_name, kind.name(), quiesce_flip_cycle, quiesce_flip_busy_low_edge,
          quiesce_flip_req_high_edges, quiesce_flip_scan_en_edges, quiesce_flip_alarm_edge);
      if (quiesce_flip_alarm_edge != QUIESCE_FLIP_ALARM_EDGE)
        $fatal(
            1,
            "%s: alarm first at edge %0d after the flip, expected %0d",
            test_name,
            quiesce_flip_alarm_edge,
            QUIESCE_FLIP_ALARM_EDGE
        );
      if (quiesce_flip_scan_en_edges != 0)
        $fatal(1, "%s: o_scan_en high after the flip", test_name);
    endtask

    // The sequencer's busy flag and path request flipped while no run is in
    // progress. Busy must clear at the next edge, the request may raise
    // o_quiesce_req for one cycle at most and never scan enable, and the
    // alarm must report each flip. A run after a core reset then passes.
    task test_fdm_idle_flags();
      logic [31:0] status;
      cycles(4);
      flip_idle_flag(UPSET_IDLE_BUSY);
      if (quiesce_flip_busy_low_edge != 1 || quiesce_flip_req_high_edges != 0)
        $fatal(1, "%s: flipped busy flag not cleared at the next edge, or a request", test_name);
      apb_read(LB_STATUS, status);
      if (status[STATUS_BUSY] || !status[STATUS_ALARM])
        $fatal(1, "%s: STATUS %h after the flipped busy flag", test_name, status);
      check_alarm_visible();

      start_test();
      alarm_injected = 1'b0;
      cycles(4);
      pins.intervals = 0;
      flip_idle_flag(UPSET_IDLE_REQUEST);
      if (quiesce_flip_req_high_edges > 1 || quiesce_flip_req_low_edge == 0)
        $fatal(
            1,
            "%s: o_quiesce_req high after %0d edges of the flipped request",
            test_name,
            quiesce_flip_req_high_edges
        );
      apb_read(LB_STATUS, status);
      if (status[STATUS_BUSY] || !status[STATUS_ALARM] || vif.quiesce_req !== 1'b0)
        $fatal(
            1,
            "%s: STATUS %h, o_quiesce_req %b after the flipped request",
            test_name,
            status,
            vif.quiesce_req
        );
      check_alarm_visible();

      start_test();
      alarm_injected = 1'b0;
      ctrl_bits = CTRL_IRQ_EN;
      setup_three(10, 10, 10, 1'b1);
      start_by_ctrl();
      wait_run_end();
      expected_session = 2;
      check_end();
    endtask

    // Raise the sequencer's final compare flag in the load of pattern p of
    // plan entry e, after the given number of its shifts
    task force_final_compare(input int e, input int p, input int shifts);
      wait_load(e, p, shifts);
      compare_force_done    = 1'b0;
      compare_force_request = 1'b1;
      while (!compare_force_done) @(posedge vif.clk);
      compare_force_request = 1'b0;
      $display("%s: final compare flag raised in pattern %0d of %s", test_name, p,
               cut.plan[e].describe());
    endtask

    // A compare flag raised too early may end in a mismatch or in the alarm,
    // never in a pass of the defective session
    task check_early_compare(input int s);
      logic [31:0] status;
      logic [31:0] value;
      wait_run_end();
      apb_read(LB_STATUS, status);
      if (status[STATUS_ALARM]) begin
        $display("%s: the alarm is set, every session reads FAIL with cause ALARM", test_name);
        expect_alarm();
      end else begin
        $display("%s: no alarm, session %0d must read FAIL with cause MISMATCH", test_name, s);
      end
      signature_known  = 1'b0;
      checkpoint_known = 1'b0;
      apb_read(session_word(s, LB_RESULT), value);
      if (value[3:0] == RES_PASS)
        $fatal(
            1,
            "%s: session %0d on a defective CUT reads PASS after the early compare flag",
            test_name,
            s
        );
      check_end();
    endtask

    // Clear the injection state after a core reset
    task restart_clean();
      start_test();
      alarm_injected = 1'b0;
      compare_force_done = 1'b0;
    endtask

    // The final compare flag raised between the seed load and the final
    // compare of a session on a defective CUT: first session after a core
    // reset, second session of a run after a passing one, and a run after a
    // passing run
    task test_stale_final_compare();
      // First session after the core reset
      place_x_cells();
      set_session(0, 12, 32, 1'b0, 16'h0000);
      compute_good();
      add_visible_defect(0, 0, 11, 1, 0);
      ctrl_bits = CTRL_IRQ_EN;
      program_all();
      predict_run();
      if (expected[0].result != RES_FAIL)
        $fatal(1, "%s: the defect does not fail session 0 in the model", test_name);
      run_over = 1'b0;
      start_by_ctrl();
      force_final_compare(0, 5, 10);
      expected_session = 0;
      check_early_compare(0);

      // A passing session, then a failing one in the same run
      restart_clean();
      place_x_cells();
      set_session(0, 10, 30, 1'b1, 16'h0000);
      set_session(1, 12, 32, 1'b0, 16'h0010);
      compute_good();
      add_isolated_defect(1, 0, 11, 1, 0);
      ctrl_bits = CTRL_IRQ_EN;
      program_all();
      predict_run();
      if (expected[0].result != RES_PASS || expected[1].result != RES_FAIL)
        $fatal(1, "%s: the defect does not give pass, fail in the model", test_name);
      run_over = 1'b0;
      start_by_ctrl();
      force_final_compare(1, 12, 6);
      expected_session = 1;
      check_early_compare(1);

      // A passing run, then the CUT gets a defect and the same session runs again
      restart_clean();
      place_x_cells();
      set_session(2, 12, 28, 1'b1, 16'h0000);
      compute_good();
      ctrl_bits = CTRL_IRQ_EN;
      program_all();
      predict_run();
      if (expected[2].result != RES_PASS)
        $fatal(1, "%s: session 2 fails in the model without a defect", test_name);
      run_and_watch(1'b0);
      check_end();
      $display("%s: session 2 passed, adding a defect", test_name);
      add_visible_defect(2, 0, 11, 1, 0);
      predict_run();
      if (expected[2].result != RES_FAIL)
        $fatal(1, "%s: the defect does not fail session 2 in the model", test_name);
      run_over = 1'b0;
      start_by_ctrl();
      force_final_compare(0, 0, 3);
      expected_session = 2;
      check_early_compare(2);
    endtask

    // Take the path as the tester and wait until it is owned
    task tester_take();
      logic [STATUS_DR_WIDTH-1:0] status;
      tester_path = 1'b1;
      tap.config_write(CFG_CTRL, CONFIG_ATE_EN);
      for (int i = 0; i < 40; i++) begin
        config_status(status);
        if (status[CONFIG_STATUS_OWNED]) break;
      end
      if (!status[CONFIG_STATUS_OWNED]) $fatal(1, "%s: the tester never owned the path", test_name);
      $display("%s: the tester owns the path", test_name);
    endtask

    task tester_release();
      tap.config_write(CFG_CTRL, 32'h0);
      while (vif.quiesce_req !== 1'b0) @(posedge vif.clk);
      cycles(8);
      tester_path = 1'b0;
    endtask

    task test_refused();
      logic [STATUS_DR_WIDTH-1:0] status;
      setup_three(10, 10, 10, 1'b0);
      tester_take();
      expect_abort(0, CAUSE_REFUSED);
      start_by_ctrl();
      wait_run_end();
      expected_session = -1;
      if (cut.shifts != 0 || pins.cut_resets != 0)
        $fatal(1, "%s: the LBIST run touched the CUT while the tester owned it", test_name);
      config_status(status);
      if (!status[CONFIG_STATUS_OWNED]) $fatal(1, "%s: the tester lost the path", test_name);
      tester_release();
      check_end();

      // After the tester has released the path the run goes ahead
      predict_run();
      run_and_watch(1'b0);
      check_end();
    endtask

    task test_ate_en_during_run();
      logic [STATUS_DR_WIDTH-1:0] status;
      logic [31:0] rdata;
      bit error;
      setup_three(30, 20, 10, 1'b1);
      run_over = 1'b0;
      fork
        watch_run();
      join_none
      start_by_ctrl();
      wait_load(0, 5, 4);
      tap.reg_access(IR_CONFIG, 1'b1, CFG_CTRL, CONFIG_ATE_EN, rdata, error);
      $display("%s: CONFIG CTRL.ATE_EN written during the run, error bit %b", test_name, error);
      config_status(status);
      if (!status[CONFIG_STATUS_REFUSED] || status[CONFIG_STATUS_OWNED])
        $fatal(
            1,
            "%s: configuration STATUS %h, expected refused and not owned",
            test_name,
            status[15:0]
        );
      wait_run_end();
      check_end();

      // The refused request stays refused after the run has released the path
      cycles(200);
      config_status(status);
      if (status[CONFIG_STATUS_OWNED] || vif.quiesce_req !== 1'b0)
        $fatal(1, "%s: the refused tester request took the path after the run", test_name);

      // Withdrawn and asked again, it is granted
      tap.config_write(CFG_CTRL, 32'h0);
      tester_take();
      tester_release();
    endtask

    // ------------------------------------------------------------------
    // Tester commands during a run
    // ------------------------------------------------------------------

    // A CONTROL frame that would mask every group, reset the MISR and compare it with zero
    function void blocked_control_frame(ref nibble_t nibbles[$]);
      sc_model_stream_clear();
      sc_model_ctl_clear();
      sc_model_ctl_mask(16'hffff);
      sc_model_ctl_misr_reset();
      sc_model_ctl_expect(64'h0);
      if (sc_model_build_control(0, 0) < 0) $fatal(1, "%s: CONTROL build failed", test_name);
      nibbles.delete();
      for (int i = 0; i < sc_model_stream_length(); i++)
      nibbles.push_back(nibble_t'(sc_model_stream_nibble(i)));
      sc_model_stream_clear();
    endfunction

    // Hold each nibble on the channels for two cycles, as a tester does
    task drive_channels(input nibble_t nibbles[$]);
      foreach (nibbles[i]) begin
        @(posedge vif.clk);
        #1ns;
        vif.chan = nibbles[i];
        @(posedge vif.clk);
      end
      @(posedge vif.clk);
      #1ns;
      vif.chan = NIB_IDLE;
    endtask

    task config_write_error(input string what, input logic [REG_ADDR_WIDTH-1:0] addr,
                            input logic [31:0] wdata, output bit error);
      logic [31:0] rdata;
      tap.reg_access(IR_CONFIG, 1'b1, addr, wdata, rdata, error);
      $display("%s: %s, CONFIG write %h <= %h, error bit %b", test_name, what, addr, wdata, error);
    endtask

    task expect_config_error(input string what, input logic [REG_ADDR_WIDTH-1:0] addr,
                             input logic [31:0] wdata, input bit expected_error);
      bit error;
      config_write_error(what, addr, wdata, error);
      if (error !== expected_error)
        $fatal(1, "%s: %s: error bit %b, expected %b", test_name, what, error, expected_error);
    endtask

    task expect_refused_flag(input string what, input bit expected_flag);
      logic [STATUS_DR_WIDTH-1:0] status;
      config_status(status);
      $display("%s: %s: STATUS refused %b owned %b compare done %b fail %b", test_name, what,
               status[CONFIG_STATUS_REFUSED], status[CONFIG_STATUS_OWNED],
               status[CONFIG_STATUS_COMPARE_DONE], status[CONFIG_STATUS_FAIL]);
      if (status[CONFIG_STATUS_REFUSED] !== expected_flag || status[CONFIG_STATUS_OWNED] ||
          status[CONFIG_STATUS_COMPARE_DONE] || status[CONFIG_STATUS_FAIL])
        $fatal(
            1,
            "%s: %s: STATUS %h, expected refused %b and no ownership, compare or fail",
            test_name,
            what,
            status[15:0],
            expected_flag
        );
    endtask

    // Fail unless the CUT is still being loaded by plan entry e
    task expect_in_entry(input int e, input string what);
      if (cut.no_load_yet || cut.load_entry != e || vif.quiesce_req !== 1'b1)
        $fatal(1, "%s: %s did not fall in %s", test_name, what, cut.plan[e].describe());
    endtask

    // CTRL.CLEAR, MASK writes and CONTROL frames while the run holds the path
    task test_tester_blocked();
      logic [STATUS_DR_WIDTH-1:0] status;
      logic [31:0] mask;
      logic [3:0] capture;
      bit clear_error;
      bit mask_error;
      nibble_t frame[$];
      blocked_control_frame(frame);

      // Run 1: CTRL.CLEAR and a MASK write in session 1, results checked first
      setup_three(30, 120, 10, 1'b1);
      run_over = 1'b0;
      fork
        watch_run();
      join_none
      start_by_ctrl();
      wait_load(1, 3, 4);
      config_write_error("CTRL.CLEAR during the run", CFG_CTRL, CONFIG_CLEAR, clear_error);
      config_write_error("MASK during the run", CFG_MASK, 32'hffff, mask_error);
      tap.config_read(CFG_MASK, mask);
      if (mask != 32'(sessions[1].mask))
        $fatal(
            1, "%s: MASK reads %h in session 1, its mask is %h", test_name, mask, sessions[1].mask
        );
      expect_in_entry(1, "the CONFIG writes");
      wait_run_end();
      check_end();
      if (!clear_error || !mask_error)
        $fatal(
            1,
            "%s: error bits %b (CTRL.CLEAR) and %b (MASK), both writes must be refused",
            test_name,
            clear_error,
            mask_error
        );
      expect_refused_flag("after CTRL.CLEAR and MASK", 1'b1);

      // Once the path is released, CTRL.CLEAR is accepted and clears the flag and the MISR
      expect_config_error("CTRL.CLEAR after the run", CFG_CTRL, CONFIG_CLEAR, 1'b0);
      expect_refused_flag("after the accepted CTRL.CLEAR", 1'b0);
      config_status(status);
      if (status[CONFIG_STATUS_SIGNATURE+:64] != 64'h0)
        $fatal(
            1, "%s: signature %h after CTRL.CLEAR", test_name, status[CONFIG_STATUS_SIGNATURE+:64]
        );

      // Run 2: the CONTROL frame through CWDATA, then on the channels
      predict_run();
      run_over = 1'b0;
      fork
        watch_run();
      join_none
      start_by_ctrl();
      wait_load(1, 2, 4);
      tap.cwdata_stream(frame, -1, capture);
      tap.cwdata_flags(capture);
      expect_in_entry(1, "the CWDATA frame");
      $display("%s: CONTROL frame of %0d nibbles through CWDATA, capture bits %b", test_name,
               frame.size(), capture);
      if (capture[CWDATA_OWNED] || !capture[CWDATA_OVERRUN])
        $fatal(1, "%s: CWDATA capture %b, expected not owned and overrun", test_name, capture);
      expect_refused_flag("after the CWDATA frame", 1'b0);
      expect_config_error("CTRL.CHAN_EN during the run", CFG_CTRL, CONFIG_CHAN_EN, 1'b0);
      drive_channels(frame);
      expect_in_entry(1, "the channel frame");
      $display("%s: CONTROL frame of %0d nibbles on the channels at cycle %0d", test_name,
               frame.size(), pins.cycle);
      expect_refused_flag("after the channel frame", 1'b1);
      wait_run_end();
      check_end();
      tap.config_read(CFG_MASK, mask);
      if (mask != 32'(sessions[2].mask))
        $fatal(
            1,
            "%s: MASK reads %h after the run, the last session's mask is %h",
            test_name,
            mask,
            sessions[2].mask
        );
      expect_refused_flag("after the run", 1'b1);
      tap.config_write(CFG_CTRL, 32'h0);
    endtask

    // ------------------------------------------------------------------
    // Requests that meet the quiesce handshake
    // ------------------------------------------------------------------

    localparam int ABORT_WAKE = 0;
    localparam int ABORT_STOP = 1;

    // Edges of the first request of a run, numbered as the pin monitor counts
    // them, -1 until seen. Request edge n of the specification is monitor edge
    // request_edge + n - 1.
    longint request_edge;
    longint request_fall_edge;
    longint ack_edge;
    longint wake_edge;
    longint second_request_edge;
    bit     sampling;
    string  case_notes;

    function void begin_sampling();
      request_edge        = -1;
      request_fall_edge   = -1;
      ack_edge            = -1;
      wake_edge           = -1;
      second_request_edge = -1;
      sampling            = 1'b1;
    endfunction

    // Read the pins in the low phase, where they hold what the next edge samples
    task sample_request();
      forever begin
        longint edge_index;
        @(negedge vif.clk);
        if (!sampling) continue;
        edge_index = pins.cycle + 1;
        if (request_edge < 0 && vif.quiesce_req === 1'b1) request_edge = edge_index;
        if (request_edge >= 0 && request_fall_edge < 0 && vif.quiesce_req !== 1'b1)
          request_fall_edge = edge_index;
        if (request_edge >= 0 && request_fall_edge < 0 && ack_edge < 0 && vif.quiesce_ack === 1'b1)
          ack_edge = edge_index;
        if (request_fall_edge >= 0 && second_request_edge < 0 && vif.quiesce_req === 1'b1)
          second_request_edge = edge_index;
        if (wake_edge < 0 && vif.wake_req === 1'b1) wake_edge = edge_index;
      end
    endtask

    // Keep a failed check of one case, so a sweep reports every failing case
    function void check_case(input bit condition, input string message);
      if (condition) return;
      case_notes = case_notes == "" ? message : {case_notes, "; ", message};
    endfunction

    function logic [31:0] report_word(expected_report_t r);
      return {8'h0, 8'(r.window), 6'h0, 2'(r.diag), 1'b0, 3'(r.cause), 4'(r.result)};
    endfunction

    // Every RESULT as predicted, read over APB
    task check_case_results();
      logic [31:0] value;
      foreach (expected[s]) begin
        apb_read(session_word(s, LB_RESULT), value);
        check_case(value == report_word(expected[s]), $sformatf(
                   "RESULT of session %0d %h (%s, cause %0d), expected %h (%s, cause %0d)",
                   s,
                   value,
                   result_name(
                       int'(value[3:0])
                   ),
                   value[6:4],
                   report_word(
                       expected[s]
                   ),
                   result_name(
                       expected[s].result
                   ),
                   expected[s].cause
                   ));
      end
    endtask

    // i_lbist_start rises after edge start_edge, so that the next edge samples it
    task start_pin_after(input longint start_edge);
      wait_cycle(start_edge);
      vif.lbist_start = 1'b1;
      fork
        begin
          cycles(3);
          #1ns;
          vif.lbist_start = 1'b0;
        end
      join_none
    endtask

    // Edges from the rise of i_lbist_start to request edge 1, in a run that passes
    task measure_start_latency(output longint latency);
      longint start_edge;
      quiesce_ack_delay = 0;
      predict_run();
      begin_sampling();
      run_over   = 1'b0;
      start_edge = pins.cycle + 4;
      start_pin_after(start_edge);
      wait_run_end();
      check_end();
      latency = request_edge - start_edge;
      $display("%s: request edge 1 comes %0d edges after i_lbist_start rose", test_name, latency);
    endtask

    // One run with the abort taken at request edge taken_at and the acknowledge
    // first sampled at request edge ack_at. A wake request is taken at the edge
    // that samples it, a STOP at the edge after the end of its access phase.
    task abort_case(input int kind, input int taken_at, input int ack_at, input longint latency,
                    output string notes);
      string what;
      string abort_name;
      string scan_en_seen;
      string fall_seen;
      int cause;
      int fall_at;
      longint start_edge;
      longint abort_edge;
      longint taken_edge;
      longint clock_stops;
      logic [31:0] value;
      abort_name = "CTRL.STOP";
      if (kind == ABORT_WAKE) abort_name = "i_wake_req";
      what = $sformatf("%s taken at request edge %0d, acknowledge at edge %0d", abort_name,
                       taken_at, ack_at);
      cause = kind == ABORT_WAKE ? CAUSE_WAKE : CAUSE_STOP;
      quiesce_ack_at_once = ack_at == 1;
      quiesce_ack_delay = ack_at == 1 ? -1 : ack_at - 2;
      predict_run();
      expect_abort(0, cause);
      expected_session = -1;
      clock_stops = pins.clock_stopped_before_ack;
      begin_sampling();
      run_over   = 1'b0;
      start_edge = pins.cycle + 4;
      taken_edge = start_edge + latency + taken_at - 1;
      abort_edge = kind == ABORT_WAKE ? taken_edge : taken_edge - 1;
      fork
        start_pin_after(start_edge);
        if (kind == ABORT_WAKE) begin
          wait_cycle(abort_edge - 1);
          vif.wake_req = 1'b1;
        end else begin
          apb_at(abort_edge, 1'b1, LB_CTRL, ctrl_bits | CTRL_STOP, value);
        end
      join
      wait_run_end();
      lower_wake();
      cycles(8);

      // The case must be the one planned. An abort taken before edge 1 may keep
      // the request from rising at all.
      if (request_edge != start_edge + latency && !(taken_at == 0 && request_edge < 0))
        $fatal(
            1,
            "%s: %s: request edge 1 at %0d, the calibration gave %0d",
            test_name,
            what,
            request_edge,
            start_edge + latency
        );
      if (kind == ABORT_WAKE && wake_edge != abort_edge)
        $fatal(
            1,
            "%s: %s: i_wake_req first sampled at %0d, planned %0d",
            test_name,
            what,
            wake_edge,
            abort_edge
        );
      if (ack_edge >= 0 && ack_edge - request_edge + 1 != ack_at)
        $fatal(
            1,
            "%s: %s: acknowledge first sampled at request edge %0d",
            test_name,
            what,
            ack_edge - request_edge + 1
        );

      case_notes = "";
      check_case_results();
      apb_read(LB_STATUS, value);
      check_case(
          !value[STATUS_BUSY] && value[STATUS_DONE] && value[STATUS_ABORTED] && !value[STATUS_FAIL],
          $sformatf("STATUS %h, expected done and aborted", value));
      check_case(vif.quiesce_req === 1'b0,
                 "o_quiesce_req still high when the run was reported done");
      if (taken_at <= ack_at) begin
        // The abort wins: the request falls at the abort's edge, at edge 1 at the earliest
        fall_at = taken_at < 1 ? 2 : taken_at + 1;
        check_case(request_edge < 0 || request_fall_edge - request_edge + 1 == fall_at, $sformatf(
                   "o_quiesce_req sampled low again at edge %0d, expected %0d",
                   request_fall_edge - request_edge + 1,
                   fall_at
                   ));
        check_case(!pins.interval_scan_en_rose, $sformatf(
                   "o_scan_en rose at edge %0d", pins.scan_en_rise_cycle - request_edge + 1));
        check_case(pins.cut_resets == 0 && cut.reset_pulses == 0, $sformatf(
                   "o_cut_rst_n low for %0d CUT edges", cut.reset_pulses));
        check_case(cut.shifts == 0 && cut.captures == 0, $sformatf(
                   "%0d shift and %0d capture pulses", cut.shifts, cut.captures));
        check_case(pins.clock_stopped_before_ack == clock_stops,
                   "o_cut_clk stopped before the acknowledge");
      end else begin
        // The acknowledge wins: scan enable rises at its edge and the reset sequence follows
        check_case(pins.interval_scan_en_rose && pins.scan_en_rise_cycle - request_edge == ack_at,
                   $sformatf(
                   "o_scan_en %s, expected to rise at edge %0d",
                   pins.interval_scan_en_rose ? $sformatf(
                       "sampled high from edge %0d", pins.scan_en_rise_cycle - request_edge + 1
                   ) : "never rose",
                   ack_at
                   ));
        check_case(pins.cut_resets == 1 && cut.reset_pulses == reset_cycles, $sformatf(
                   "%0d CUT resets of %0d CUT edges, expected one of %0d",
                   pins.cut_resets,
                   cut.reset_pulses,
                   reset_cycles
                   ));
        check_case(
            cut.last_shift_cycle <= taken_edge + longint'(ABORT_LATENCY) &&
                       cut.last_capture_cycle <= taken_edge + longint'(ABORT_LATENCY),
            "CUT pulses after the abort");
      end
      notes = case_notes;
      fall_seen = "never rose";
      if (request_edge >= 0)
        fall_seen = $sformatf(
            "sampled low again at edge %0d", request_fall_edge - request_edge + 1
        );
      scan_en_seen = "stayed low";
      if (pins.interval_scan_en_rose)
        scan_en_seen = $sformatf(
            "sampled high from edge %0d", pins.scan_en_rise_cycle - request_edge + 1
        );
      $display("%s: %s: o_quiesce_req %s, o_scan_en %s, %0d CUT reset edges: %s", test_name, what,
               fall_seen, scan_en_seen, cut.reset_pulses,
               notes == "" ? "as specified" : {"FAILED: ", notes});
    endtask

    // Wake request and STOP taken at request edges 0 to 4 against an
    // acknowledge at edges 1 to 5. An abort taken at the acknowledge's edge or
    // earlier leaves the CUT untouched.
    task test_abort_before_ack();
      localparam int ACK_LAST = 5;
      longint latency;
      string failed[$];
      int count;
      setup_three(10, 10, 10, 1'b1);
      fork
        sample_request();
      join_none
      measure_start_latency(latency);
      count = 0;
      for (int kind = ABORT_WAKE; kind <= ABORT_STOP; kind++) begin
        for (int taken_at = 0; taken_at <= 4; taken_at++) begin
          for (int ack_at = 1; ack_at <= ACK_LAST; ack_at++) begin
            string notes;

            // An abort that reaches the pins at or before the edge that samples the start is not in a run
            if (latency + taken_at - 1 - (kind == ABORT_STOP ? 1 : 0) <= 1) begin
              $display("%s: abort taken at request edge %0d comes with the start, left out",
                       test_name, taken_at);
              continue;
            end
            abort_case(kind, taken_at, ack_at, latency, notes);
            count++;
            if (notes != "")
              failed.push_back($sformatf(
                               "%s taken at edge %0d, acknowledge at edge %0d: %s",
                               kind == ABORT_WAKE ? "wake" : "stop",
                               taken_at,
                               ack_at,
                               notes
                               ));
          end
        end
      end
      quiesce_ack_at_once = 1'b0;
      sampling = 1'b0;
      if (pins.functional_errors != 0)
        failed.push_back($sformatf("%0d functional-mode pin errors", pins.functional_errors));
      $display("%s: %0d cases, %0d failed", test_name, count, failed.size());
      foreach (failed[i]) $display("%s: failed: %s", test_name, failed[i]);
      if (failed.size() != 0)
        $fatal(1, "%s: %0d of %0d cases failed", test_name, failed.size(), count);
    endtask

    // Outcome of a run that meets the tester's request
    localparam int MEET_RUN_FIRST = 0;
    localparam int MEET_RUN_THEN_TESTER = 1;
    localparam int MEET_TESTER_WINS = 2;
    localparam int MEET_INCONSISTENT = 3;
    localparam int MEET_RUN_EITHER = 4;

    function string meet_name(int outcome);
      case (outcome)
        MEET_RUN_FIRST: return "run first, tester refused";
        MEET_RUN_THEN_TESTER: return "run first, tester after its release";
        MEET_TESTER_WINS: return "tester wins, run refused";
        MEET_RUN_EITHER: return "run first, tester refused or after the run's release";
        default: return "inconsistent";
      endcase
    endfunction

    // Take the tester's ATE_EN back and clear its sticky flags
    task withdraw_tester();
      tap.config_write(CFG_CTRL, CONFIG_CLEAR);
      while (vif.quiesce_req !== 1'b0) @(posedge vif.clk);
      cycles(8);
      tester_path = 1'b0;
    endtask

    // Owned and refused flags of the configuration STATUS once the path has settled
    task tester_flags(output bit owned, output bit refused);
      logic [STATUS_DR_WIDTH-1:0] status;
      cycles(100);
      config_status(status);
      owned   = status[CONFIG_STATUS_OWNED];
      refused = status[CONFIG_STATUS_REFUSED];
    endtask

    // QUIESCE_TIMEOUT = 1 and a CONFIG write of CTRL.ATE_EN against CTRL.START.
    // Two requests meet in one cycle when each alone raises o_quiesce_req at the
    // same edge, so the APB start is swept around the edge that makes the run's
    // request coincide with the tester's.
    task test_timeout_one_meets_tester();
      localparam int OFFSET_FIRST = -3;
      localparam int OFFSET_LAST = 3;
      longint lbist_latency;
      longint tester_latency;
      longint tester_edge;
      longint start_edge;
      logic [31:0] value;
      logic [REG_DR_WIDTH-1:0] result;
      logic [31:0] status;
      bit owned;
      bit refused;
      bit ended;
      string failed[$];
      int outcomes[$];
      int switches;

      place_x_cells();
      set_session(0, 10, 32, 1'b1, 16'h0000);
      compute_good();
      quiesce_timeout = 1;
      program_all();
      quiesce_ack_delay = 0;
      tap.select(IR_CONFIG);
      fork
        sample_request();
      join_none

      // The run alone: an acknowledge at edge 2 is too late
      predict_run();
      expect_abort(0, CAUSE_QUIESCE);
      expected_session = -1;
      begin_sampling();
      run_over   = 1'b0;
      start_edge = pins.cycle + 6;
      apb_at(start_edge, 1'b1, LB_CTRL, ctrl_bits | CTRL_START, value);
      wait_run_end();
      lbist_latency = request_edge - start_edge;
      $display("%s: the run alone: request edge 1 %0d edges after the START access, held %0d edges",
               test_name, lbist_latency, request_fall_edge - request_edge);
      if (request_fall_edge - request_edge != quiesce_timeout + 1)
        $fatal(
            1,
            "%s: request held %0d edges for QUIESCE_TIMEOUT = 1",
            test_name,
            request_fall_edge - request_edge
        );
      if (pins.interval_scan_en_rose || pins.cut_resets != 0)
        $fatal(1, "%s: the CUT was touched after a timeout", test_name);
      check_end();

      // The tester alone, its scan started just after an edge
      tester_path = 1'b1;
      tap.select(IR_CONFIG);
      begin_sampling();
      @(posedge vif.clk);
      #1ns;
      tester_edge = pins.cycle;
      tap.access_scan(IR_CONFIG, {1'b0, 1'b1, CFG_CTRL, CONFIG_ATE_EN}, result);
      tap.poll_done(IR_CONFIG, result);
      tester_flags(owned, refused);
      tester_latency = request_edge - tester_edge;
      $display("%s: the tester alone: request edge 1 %0d edges after its scan began, owned %b",
               test_name, tester_latency, owned);
      if (!owned || refused) $fatal(1, "%s: the tester alone did not own the path", test_name);
      withdraw_tester();

      // Sweep the start across the tester's request
      for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) begin
        longint tester_request;
        longint lbist_request;
        int cause;
        int outcome;
        int wanted;
        bit matched;
        string edges;
        string seen;
        predict_run();
        expected_session = -1;
        tester_path = 1'b1;
        tap.select(IR_CONFIG);
        begin_sampling();
        run_over = 1'b0;
        @(posedge vif.clk);
        #1ns;
        tester_edge    = pins.cycle;
        tester_request = tester_edge + tester_latency;
        start_edge     = tester_request - lbist_latency + offset;
        lbist_request  = start_edge + lbist_latency;
        fork
          tap.access_scan(IR_CONFIG, {1'b0, 1'b1, CFG_CTRL, CONFIG_ATE_EN}, result);
          apb_at(start_edge, 1'b1, LB_CTRL, ctrl_bits | CTRL_START, value);
        join
        tap.poll_done(IR_CONFIG, result);
        poll_run_end(run_cycle_bound(), ended, status);
        tester_flags(owned, refused);
        apb_read(session_word(0, LB_RESULT), value);
        cause = int'(value[6:4]);
        if (!ended)
          $display(
              "%s: start %0d cycles from the tie: run still busy with STATUS %h",
              test_name,
              offset,
              status
          );

        // Classify from the pins and registers alone
        if (!ended) outcome = MEET_INCONSISTENT;
        else if (value[3:0] == RES_ABORTED && cause == CAUSE_REFUSED && owned && refused &&
            request_edge == tester_request)
          outcome = MEET_TESTER_WINS;
        else if (value[3:0] == RES_ABORTED && cause == CAUSE_QUIESCE &&
                 request_edge == lbist_request && request_fall_edge - request_edge == 2)
          outcome = owned == refused ? MEET_INCONSISTENT : owned ? MEET_RUN_THEN_TESTER :
              MEET_RUN_FIRST;
        else outcome = MEET_INCONSISTENT;
        outcomes.push_back(outcome);

        // The tester wins a tie, and a run one cycle ahead still holds the path
        wanted = offset >= 0 ? MEET_TESTER_WINS : offset == -1 ? MEET_RUN_FIRST : MEET_RUN_EITHER;
        matched = outcome == wanted || (wanted == MEET_RUN_EITHER &&
                                        (outcome == MEET_RUN_FIRST || outcome == MEET_RUN_THEN_TESTER));
        edges = $sformatf("request sampled high from edge %0d", request_edge - tester_request);
        if (request_fall_edge >= 0)
          edges = {edges, $sformatf(" to %0d", request_fall_edge - tester_request - 1)};
        if (second_request_edge >= 0)
          edges = {edges, $sformatf(" and from %0d", second_request_edge - tester_request)};
        if (!ended) edges = {edges, $sformatf(", run never ended (STATUS %h)", status)};
        seen = $sformatf(
            "%s, RESULT %h (%s, cause %0d), tester owned %b refused %b",
            edges,
            value,
            result_name(
                int'(value[3:0])
            ),
            cause,
            owned,
            refused
        );
        $display("%s: start %0d cycles from the tie: %s: %s%s", test_name, offset, seen, meet_name(
                 outcome), matched ? "" : {", expected ", meet_name(wanted)});
        if (!matched)
          failed.push_back(
              $sformatf(
              "start %0d cycles from the tie: %s; expected %s", offset, seen, meet_name(wanted)));
        withdraw_tester();

        // A hung run ends with the tester's release or else with a core reset
        if (!ended) begin
          poll_run_end(run_cycle_bound(), ended, status);
          $display("%s: after the tester's release the run is %s, STATUS %h", test_name,
                   ended ? "over" : "busy", status);
          if (!ended) begin
            core_reset(8);
            cycles(40);
            program_all();
          end
        end
      end

      // The winner changes once along the sweep
      switches = 0;
      for (int i = 1; i < outcomes.size(); i++)
        if ((outcomes[i] == MEET_TESTER_WINS) != (outcomes[i-1] == MEET_TESTER_WINS)) switches++;
      if (switches != 1)
        failed.push_back($sformatf("the winner changes %0d times along the sweep", switches));
      sampling = 1'b0;
      if (pins.functional_errors != 0)
        failed.push_back($sformatf("%0d functional-mode pin errors", pins.functional_errors));
      foreach (failed[i]) $display("%s: failed: %s", test_name, failed[i]);
      if (failed.size() != 0)
        $fatal(1, "%s: %0d of %0d checks failed", test_name, failed.size(), outcomes.size() + 1);
      $display("%s: every start offset gives the specified owner", test_name);
    endtask

    // A CONTROL frame through CWDATA and CTRL.CLEAR of the configuration
    // registers during a session leave its signature and its PASS alone
    task test_tester_clear_during_run();
      localparam int CONTROL_PATTERN = 10;
      localparam int CLEAR_PATTERN = 30;
      string names[4] = '{
          "no tester command",
          "a CONTROL frame",
          "CTRL.CLEAR",
          "a CONTROL frame and CTRL.CLEAR"
      };
      nibble_t frame[$];
      longint unchanged;
      string failed[$];

      place_x_cells();
      set_session(0, 60, 32, 1'b1, 16'h0000);
      compute_good();
      program_all();

      // Build a frame that unmasks the X groups, resets the MISR and compares
      sc_model_stream_clear();
      sc_model_ctl_clear();
      sc_model_ctl_mask(0);
      sc_model_ctl_misr_reset();
      sc_model_ctl_expect(sessions[0].good_signature ^ 64'h1);
      if (sc_model_build_control(0, 0) < 0) $fatal(1, "%s: CONTROL build failed", test_name);
      sc_model_build_idle(4);
      for (int i = 0; i < sc_model_stream_length(); i++)
        frame.push_back(nibble_t'(sc_model_stream_nibble(i)));

      foreach (names[c]) begin
        bit control;
        bit clear;
        logic [31:0] value;
        logic [31:0] rdata;
        logic [3:0] flags;
        logic [STATUS_DR_WIDTH-1:0] status;
        longint signature;
        bit error;
        control = c == 1 || c == 3;
        clear   = c == 2 || c == 3;
        $display("%s: session with %s", test_name, names[c]);
        predict_run();
        run_over = 1'b0;
        start_by_ctrl();
        case_notes = "";

        // Send the frame, then check that CWDATA dropped it for lack of ownership
        if (control) begin
          wait_load(0, CONTROL_PATTERN, 4);
          $display("%s: CONTROL frame of %0d nibbles into CWDATA at cycle %0d", test_name,
                   frame.size(), pins.cycle);
          tap.cwdata_stream(frame, -1, flags);
          tap.cwdata_flags(flags);
          check_case(!flags[1] && flags[2], $sformatf(
                     "CWDATA capture %b after the frame, expected not owned and overrun", flags));
        end

        // Write CTRL.CLEAR; its error bit is not checked, the specification leaves it open
        if (clear) begin
          wait_load(0, CLEAR_PATTERN, 4);
          tap.reg_access(IR_CONFIG, 1'b1, CFG_CTRL, CONFIG_CLEAR, rdata, error);
          $display("%s: CONFIG CTRL.CLEAR done at cycle %0d, in the load of pattern %0d",
                   test_name, pins.cycle, cut.load_pattern);
        end
        if (cut.load_entry != 0 || cut.load_pattern >= sessions[0].patterns)
          $fatal(1, "%s: the commands ended after the session's last load", test_name);
        wait_run_end();

        apb_read(session_word(0, LB_RESULT), value);
        apb_read_signature(LB_SIGNATURE_LO, signature);
        if (c == 0) unchanged = signature;
        $display("%s: %s: RESULT %h (%s, cause %0d), SIGNATURE %h, model %h, without commands %h",
                 test_name, names[c], value, result_name(int'(value[3:0])), value[6:4], signature,
                 expected_signature, unchanged);
        check_case(value == report_word(expected[0]), $sformatf(
                   "RESULT %h (%s, cause %0d), expected PASS",
                   value,
                   result_name(
                       int'(value[3:0])
                   ),
                   value[6:4]
                   ));
        check_case(signature == expected_signature && signature == unchanged, $sformatf(
                   "SIGNATURE %h, model %h", signature, expected_signature));

        // The dropped frame neither commits nor compares
        if (c == 1) begin
          config_status(status);
          check_case(
              status[103:96] == 0 && !status[CONFIG_STATUS_CONTROL_ERROR] &&
                         !status[CONFIG_STATUS_COMPARE_DONE] && !status[CONFIG_STATUS_FAIL],
              $sformatf(
              "configuration STATUS %h, commit count %0d, expected no commit, compare or error",
              status[15:0],
              status[103:96]
              ));
        end
        if (case_notes != "") begin
          failed.push_back({names[c], ": ", case_notes});
          $display("%s: %s: FAILED: %s", test_name, names[c], case_notes);
        end else begin
          check_end();
        end
      end
      foreach (failed[i]) $display("%s: failed: %s", test_name, failed[i]);
      if (failed.size() != 0)
        $fatal(1, "%s: %0d of %0d sessions failed", test_name, failed.size(), $size(names));
    endtask

    // ------------------------------------------------------------------
    // PROGRESS after an abort
    // ------------------------------------------------------------------

    localparam int PROGRESS_PATTERNS = 5;
    localparam int PROGRESS_CHAIN_LEN = 28;

    // Last capture pulse of capture k and the first shift of the load after
    // it, in cycles from the first shift of the captured pattern
    typedef struct {
      int     captures;
      longint last_pulse;
      longint next_shift;
    } capture_timing_t;

    // Run the session without an abort and take the capture timing from the pins
    task measure_captures(input int captures[], output capture_timing_t timing[$]);
      predict_run();
      run_over = 1'b0;
      start_by_ctrl();
      wait_run_end();
      check_end();
      timing.delete();
      foreach (captures[i]) begin
        capture_timing_t entry;
        capture_record record;
        longint next_start;
        record = cut.records[captures[i]-1];
        next_start = captures[i] < cut.records.size() ? cut.records[captures[i]].load_start :
            cut.load_start;
        entry.captures = captures[i];
        entry.last_pulse = (record.second_cycle >= 0 ? record.second_cycle : record.cycle) -
            record.load_start;
        entry.next_shift = next_start - record.load_start;
        timing.push_back(entry);
        $display(
            "%s: capture %0d: last pulse %0d cycles after its first shift, next load %0d cycles after the last pulse",
            test_name, entry.captures, entry.last_pulse, entry.next_shift - entry.last_pulse);
      end
    endtask

    // One run aborted at edge last pulse + 1 + offset, where the last pulse is
    // that of capture k. A wake request is taken at the edge that samples it, a
    // STOP at the edge after the end of its access phase.
    task progress_case(input int kind, input capture_timing_t timing, input longint offset,
                       output string what, output string notes, output bit patterns_short);
      int cause;
      int captures;
      longint load_start;
      longint last_pulse;
      longint taken_edge;
      logic [31:0] value;
      logic [31:0] progress;
      capture_record record;
      cause = kind == ABORT_WAKE ? CAUSE_WAKE : CAUSE_STOP;
      what = $sformatf(
          "%s pulse, FALL %0d RISE %0d, %s taken at edge %0d after capture %0d",
          sessions[0].double_pulse ? "double" : "single",
          fall_settle,
          rise_settle,
          kind == ABORT_WAKE ? "wake" : "STOP",
          offset + 1,
          timing.captures
      );
      predict_run();
      expect_abort(0, cause);
      expected_session = 0;
      begin_sampling();
      run_over = 1'b0;
      start_by_ctrl();

      // Place the abort from the first shift of the captured pattern
      wait_load(0, timing.captures - 1, 1);
      load_start = cut.load_start;
      last_pulse = load_start + timing.last_pulse;
      taken_edge = last_pulse + 1 + offset;
      if (kind == ABORT_WAKE) begin
        wait_cycle(taken_edge - 1);
        vif.wake_req = 1'b1;
      end else begin
        apb_at(taken_edge - 1, 1'b1, LB_CTRL, ctrl_bits | CTRL_STOP, value);
      end
      wait_run_end();
      lower_wake();

      // The case must be the one planned
      if (cut.records.size() < timing.captures)
        $fatal(1, "%s: %s: only %0d captures at the pins", test_name, what, cut.records.size());
      record = cut.records[timing.captures-1];
      if ((record.second_cycle >= 0 ? record.second_cycle : record.cycle) != last_pulse)
        $fatal(
            1,
            "%s: %s: last pulse of capture %0d at cycle %0d, planned %0d",
            test_name,
            what,
            timing.captures,
            record.second_cycle >= 0 ? record.second_cycle : record.cycle,
            last_pulse
        );
      if (kind == ABORT_WAKE && wake_edge != taken_edge)
        $fatal(
            1,
            "%s: %s: i_wake_req first sampled at %0d, planned %0d",
            test_name,
            what,
            wake_edge,
            taken_edge
        );

      // Captures at the pins, then PROGRESS, RESULT and STATUS
      case_notes = "";
      captures   = cut.entry_captures[0];
      check_case(captures == timing.captures, $sformatf(
                 "%0d capture windows at the pins, expected %0d", captures, timing.captures));
      check_case(
          cut.last_shift_cycle <= taken_edge + longint'(ABORT_LATENCY) &&
                     cut.last_capture_cycle <= taken_edge + longint'(ABORT_LATENCY),
          "CUT pulses after the abort");
      apb_read(LB_PROGRESS, progress);
      patterns_short = progress[15:0] < 16'(captures);
      check_case(progress[15:0] == 16'(captures), $sformatf(
                 "PROGRESS.PATTERNS %0d after %0d captures at the pins", progress[15:0], captures));
      check_case(progress[31:16] == 0, $sformatf(
                 "PROGRESS %h, expected WINDOW 0 in a session of one window", progress));
      check_case_results();
      apb_read(LB_STATUS, value);
      check_case(
          !value[STATUS_BUSY] && value[STATUS_DONE] && value[STATUS_ABORTED] &&
                     !value[STATUS_FAIL] && !value[STATUS_ALARM] && value[7:6] == 2'd0 &&
                     value[12:8] == LB_ST_IDLE && value[31:13] == 0,
          $sformatf("STATUS %h, expected done and aborted in session 0", value));
      check_case(pins.cut_resets == 1 && cut.reset_pulses == reset_cycles, $sformatf(
                 "%0d CUT resets of %0d CUT edges, expected one of %0d",
                 pins.cut_resets,
                 cut.reset_pulses,
                 reset_cycles
                 ));
      check_case(vif.fault === 1'b0 && vif.quiesce_req === 1'b0 && vif.cut_rst_n === 1'b1,
                 $sformatf(
                 "o_fault %b, o_quiesce_req %b, o_cut_rst_n %b after the run",
                 vif.fault,
                 vif.quiesce_req,
                 vif.cut_rst_n
                 ));
      notes = case_notes;
      $display("%s: %s: %0d captures at the pins, PROGRESS.PATTERNS %0d: %s", test_name, what,
               captures, progress[15:0], notes == "" ? "as specified" : {"FAILED: ", notes});
    endtask

    // Wake request and STOP taken at every edge from the one after the last
    // capture pulse of capture k to the one after the first shift of the next
    // load, for both pulse modes and four settle timings
    task test_abort_progress();
      int settles[4][2] = '{'{4, 1}, '{2, 3}, '{15, 7}, '{1, 15}};
      int captures[3] = '{1, 3, PROGRESS_PATTERNS};
      string failed[$];
      int count;
      int short_total;
      fork
        sample_request();
      join_none
      place_x_cells();
      count = 0;
      short_total = 0;
      for (int double_pulse = 0; double_pulse < 2; double_pulse++) begin
        foreach (settles[i]) begin
          capture_timing_t timing[$];
          fall_settle = settles[i][0];
          rise_settle = settles[i][1];
          set_session(0, PROGRESS_PATTERNS, PROGRESS_CHAIN_LEN, double_pulse[0], 16'h0000);
          compute_good();
          program_all();
          $display("%s: %s pulse, FALL_SETTLE %0d, RISE_SETTLE %0d", test_name,
                   double_pulse != 0 ? "double" : "single", fall_settle, rise_settle);
          measure_captures(captures, timing);
          foreach (timing[j]) begin
            for (int kind = ABORT_WAKE; kind <= ABORT_STOP; kind++) begin
              int cases;
              int short_count;
              longint last_offset;
              cases = 0;
              short_count = 0;
              last_offset = timing[j].next_shift - timing[j].last_pulse;
              for (longint offset = 0; offset <= last_offset; offset++) begin
                string what;
                string notes;
                bit short_pattern;
                progress_case(kind, timing[j], offset, what, notes, short_pattern);
                cases++;
                if (short_pattern) short_count++;
                if (notes != "") failed.push_back({what, ": ", notes});
              end
              $display("%s: %s after capture %0d: PROGRESS.PATTERNS short in %0d of %0d aborts",
                       test_name, kind == ABORT_WAKE ? "wake" : "STOP", timing[j].captures,
                       short_count, cases);
              count += cases;
              short_total += short_count;
            end
          end
        end
      end
      sampling = 1'b0;
      if (pins.functional_errors != 0)
        failed.push_back($sformatf("%0d functional-mode pin errors", pins.functional_errors));
      $display("%s: %0d aborts, %0d failed, PROGRESS.PATTERNS short in %0d", test_name, count,
               failed.size(), short_total);
      foreach (failed[i]) $display("%s: failed: %s", test_name, failed[i]);
      if (failed.size() != 0)
        $fatal(1, "%s: %0d of %0d aborts failed", test_name, failed.size(), count);
    endtask

    // ------------------------------------------------------------------
    // Aborts at the end of a checkpoint window
    // ------------------------------------------------------------------

    localparam int WINDOW_END_PATTERNS = 729;
    localparam int WINDOW_END_FIRST = -4;
    localparam int WINDOW_END_LAST = 5;
    localparam int ABORT_WATCHDOG = 2;
    localparam int WATCHDOG_FIRST = -8;
    localparam int WATCHDOG_LAST = 16;

    // Edges from a CUT shift to the MISR step of its unload. The specification
    // gives this delay for o_resp only, so it is used to name the cases and
    // never to predict a value.
    localparam int MISR_STEP_DELAY = 2;

    // How the MISR step of the unload that ends the window met the abort edge
    localparam int STEP_NO_SHIFT = 0;
    localparam int STEP_LATE_SHIFT = 1;
    localparam int STEP_AFTER = 2;
    localparam int STEP_AT = 3;
    localparam int STEP_BEFORE = 4;
    localparam int STEP_KINDS = 5;

    // CUT edge of the shift that ends a window, and the run it belongs to
    longint window_end_cycle;
    int     window_end_watch;

    function string step_name(int kind, int step);
      if (kind == ABORT_WATCHDOG && step == STEP_AT) return "window-ending unload compacted last";
      if (kind == ABORT_WATCHDOG && step == STEP_BEFORE)
        return "window-ending unload compacted, more after it";
      if (kind == ABORT_WATCHDOG && step == STEP_LATE_SHIFT)
        return "window-ending shift reached the CUT, not compacted";
      case (step)
        STEP_NO_SHIFT: return "shift never issued";
        STEP_LATE_SHIFT: return "shift after the abort edge, not compacted";
        STEP_AFTER: return "checkpoint step after the abort edge";
        STEP_AT: return "checkpoint step at the abort edge";
        STEP_BEFORE: return "checkpoint step before the abort edge";
        default: return "?";
      endcase
    endfunction

    function string abort_kind_name(int kind);
      case (kind)
        ABORT_WAKE: return "wake";
        ABORT_STOP: return "STOP";
        default: return "watchdog";
      endcase
    endfunction

    // Record the CUT edge of shift number target - 1 of the current run
    task watch_shift_count(input longint target, input int watch);
      window_end_cycle = -1;
      while (window_end_watch == watch) begin
        @(posedge vif.clk);
        #4ns;
        if (window_end_watch == watch && window_end_cycle < 0 && cut.shifts >= target)
          window_end_cycle = cut.last_shift_cycle;
      end
    endtask

    // Start a watch of the window-ending shift of checkpoint w in a new run
    function longint window_end_shifts(int w);
      return longint'(WINDOW_PATTERNS * (w + 1) + 1) * sessions[0].chain_len;
    endfunction

    // Checkpoints taken once the first shifts of the session have entered the MISR
    function int checkpoints_taken(longint shifts);
      int taken;
      taken = 0;
      for (int w = 0; w + 1 < sessions[0].windows; w++)
      if (shifts >= window_end_shifts(w)) taken = w + 1;
      return taken;
    endfunction

    // Full run: the CUT edges of the window-ending shifts, counted from the
    // first shift of the load two patterns earlier
    task measure_window_ends(output longint offsets[2], output longint first_to_end[2]);
      foreach (offsets[w]) begin
        window_end_watch++;
        predict_run();
        fork
          watch_shift_count(window_end_shifts(w), window_end_watch);
        join_none
        run_over = 1'b0;
        start_by_ctrl();
        wait_run_end();
        window_end_watch++;
        check_end();
        if (window_end_cycle < 0) $fatal(1, "%s: window %0d never ended", test_name, w);
        offsets[w] = window_end_cycle - cut.records[WINDOW_PATTERNS*(w+1)-2].load_start;
        first_to_end[w] = window_end_cycle - cut.entry_first_shift[0];
        $display(
            "%s: L = %0d: the unload that ends window %0d reaches the CUT %0d cycles after the first shift of pattern %0d, %0d after the first shift of the session",
            test_name, sessions[0].chain_len, w, offsets[w], WINDOW_PATTERNS * (w + 1) - 2,
            first_to_end[w]);
      end
    endtask

    // One run aborted near the window-ending shift of checkpoint w. STOP and
    // wake are taken at edge s + offset, where s is the CUT edge of that
    // shift. The watchdog is programmed to first_to_end + offset, and its abort
    // edge is not known from the pins.
    task window_end_case(input int kind, input int w, input longint planned_offset,
                         input longint first_to_end, input longint offset, output int step,
                         output string notes);
      string what;
      string seen;
      int cause;
      int taken;
      longint planned_end;
      longint limit_edge;
      longint taken_edge;
      longint shifts;
      longint signature;
      longint checkpoint;
      longint model_signature;
      logic [31:0] progress;
      logic [31:0] value;
      session_desc d;
      d = sessions[0];
      cause = kind == ABORT_WAKE ? CAUSE_WAKE : kind == ABORT_STOP ? CAUSE_STOP : CAUSE_WATCHDOG;
      what = $sformatf(
          "L = %0d, window %0d, %s %s %0d",
          d.chain_len,
          w,
          abort_kind_name(
              kind
          ),
          kind == ABORT_WATCHDOG ? "at the window end" : "taken at edge s",
          offset
      );
      if (kind == ABORT_WATCHDOG) begin
        watchdog = first_to_end + offset;
        program_timing();
      end
      predict_run();
      expect_abort(0, cause);
      expected_session = 0;
      begin_sampling();
      window_end_watch++;
      fork
        watch_shift_count(window_end_shifts(w), window_end_watch);
      join_none
      run_over = 1'b0;
      start_by_ctrl();
      taken_edge  = -1;
      planned_end = -1;

      // Place STOP and wake from the first shift of the load two patterns earlier
      if (kind != ABORT_WATCHDOG) begin
        wait_load(0, WINDOW_PATTERNS * (w + 1) - 2, 1);
        planned_end = cut.load_start + planned_offset;
        taken_edge  = planned_end + offset;
        if (kind == ABORT_WAKE) begin
          wait_cycle(taken_edge - 1);
          vif.wake_req = 1'b1;
        end else begin
          apb_at(taken_edge - 1, 1'b1, LB_CTRL, ctrl_bits | CTRL_STOP, value);
        end
      end
      wait_run_end();
      lower_wake();
      window_end_watch++;

      // The case must be the one planned
      if (kind == ABORT_WAKE && wake_edge != taken_edge)
        $fatal(
            1,
            "%s: %s: i_wake_req first sampled at %0d, planned %0d",
            test_name,
            what,
            wake_edge,
            taken_edge
        );
      if (kind != ABORT_WATCHDOG && window_end_cycle >= 0 && window_end_cycle != planned_end)
        $fatal(
            1,
            "%s: %s: the window-ending shift reached the CUT at %0d, planned %0d",
            test_name,
            what,
            window_end_cycle,
            planned_end
        );

      // Unload shifts compacted. A shift that reaches the CUT at the edge after
      // the abort edge is the only one left out.
      case_notes = "";
      shifts = cut.shifts;
      limit_edge = kind == ABORT_WATCHDOG ? cut.entry_first_shift[0] + watchdog : taken_edge;
      check_case(
          cut.last_shift_cycle <= limit_edge + longint'(ABORT_LATENCY) &&
                     cut.last_capture_cycle <= limit_edge + longint'(ABORT_LATENCY),
          $sformatf(
          "last shift at %0d, last capture at %0d, abort at %0d",
          cut.last_shift_cycle,
          cut.last_capture_cycle,
          limit_edge
          ));
      void'(model_run(d, 0));
      apb_read_signature(LB_SIGNATURE_LO, signature);
      apb_read_signature(LB_CHECKPOINT_LO, checkpoint);
      apb_read(LB_PROGRESS, progress);
      if (kind != ABORT_WATCHDOG) begin
        check_case(cut.last_shift_cycle <= taken_edge + 1, $sformatf(
                   "shift pulse at edge %0d, abort taken at %0d", cut.last_shift_cycle, taken_edge
                   ));
        if (shifts > 0 && cut.last_shift_cycle == taken_edge + 1) shifts--;
        model_signature = sc_lbist_model_signature_after(shifts);
      end else begin
        // The abort edge is not known: SIGNATURE must hold every shift, or all
        // but the last, and the other fields follow the one it holds
        model_signature = sc_lbist_model_signature_after(shifts);
        if (shifts > 0 && signature != model_signature &&
            signature == sc_lbist_model_signature_after(
                shifts - 1
            )) begin
          shifts--;
          model_signature = signature;
        end
      end

      // Name the case from the window-ending shift at the pins
      if (window_end_cycle < 0) step = STEP_NO_SHIFT;
      else if (shifts < window_end_shifts(w)) step = STEP_LATE_SHIFT;
      else if (kind == ABORT_WATCHDOG)
        step = shifts == window_end_shifts(w) ? STEP_AT : STEP_BEFORE;
      else if (taken_edge < window_end_cycle + MISR_STEP_DELAY) step = STEP_AFTER;
      else if (taken_edge == window_end_cycle + MISR_STEP_DELAY) step = STEP_AT;
      else step = STEP_BEFORE;

      // SIGNATURE, WINDOW and CHECKPOINT from the model, PATTERNS from the pins
      taken = checkpoints_taken(shifts);
      check_case(signature == model_signature, $sformatf(
                 "SIGNATURE %h, model %h after %0d shifts", signature, model_signature, shifts));
      check_case(progress[23:16] == 8'(taken), $sformatf(
                 "PROGRESS.WINDOW %0d, expected %0d (PROGRESS %h)", progress[23:16], taken, progress
                 ));
      if (taken > 0)
        check_case(checkpoint == sc_lbist_model_checkpoint(taken - 1), $sformatf(
                   "CHECKPOINT %h, model checkpoint %0d is %h",
                   checkpoint,
                   taken - 1,
                   sc_lbist_model_checkpoint(
                       taken - 1
                   )
                   ));
      check_case(progress[15:0] == 16'(cut.entry_captures[0]) && progress[31:24] == 0, $sformatf(
                 "PROGRESS %h after %0d captures at the pins", progress, cut.entry_captures[0]));
      check_case_results();
      apb_read(LB_STATUS, value);
      check_case(
          !value[STATUS_BUSY] && value[STATUS_DONE] && value[STATUS_ABORTED] &&
                     !value[STATUS_FAIL] && !value[STATUS_ALARM] && value[7:6] == 2'd0 &&
                     value[12:8] == LB_ST_IDLE && value[31:13] == 0,
          $sformatf("STATUS %h, expected done and aborted in session 0", value));
      check_case(pins.cut_resets == 1 && cut.reset_pulses == reset_cycles, $sformatf(
                 "%0d CUT resets of %0d CUT edges, expected one of %0d",
                 pins.cut_resets,
                 cut.reset_pulses,
                 reset_cycles
                 ));
      notes = case_notes;
      seen = window_end_cycle < 0 ? "never reached the CUT" :
          $sformatf("reached the CUT at edge %0d", window_end_cycle);
      if (kind != ABORT_WATCHDOG) seen = {seen, $sformatf(", abort taken at edge %0d", taken_edge)};
      $display(
          "%s: %s: window-ending shift %s, %0d shifts compacted (%s): WINDOW %0d, CHECKPOINT %h, SIGNATURE %h: %s",
          test_name, what, seen, shifts, step_name(kind, step), progress[23:16], checkpoint,
          signature, notes == "" ? "as specified" : {"FAILED: ", notes});
    endtask

    // With L = 1 or 2 most cells of the 16- to 28-cell chains are never
    // loaded, so their unknown reset contents spread through the captures.
    // Group 0 alone is unmasked, and the cells it unloads are stuck in every
    // capture, which gives the MISR known data for every unload.
    task setup_window_end(input int chain_len);
      session_desc d;
      cut.defects.delete();
      set_session(0, WINDOW_END_PATTERNS, chain_len, 1'b0, 16'hfffe);
      for (int c = 0; c < GROUP_SIZE; c++)
        for (int k = 1; k <= 2; k++) begin
          scheduled_defect defect;
          defect = new(
              c,
              lengths[c] - k,
              c == 0 ? 1 : int'(next_random() & 1),
              0,
              WINDOW_END_PATTERNS - 1,
              LBIST_RUN_BOTH
          );
          cut.defects.push_back(defect);
        end
      apply_model_defects();
      d = sessions[0];
      d.windows = model_run(d, 0);
      d.expected = sc_lbist_model_signature();
      d.good_signature = d.expected;
      $display("%s: seed %h N = %0d L = %0d, only group 0 unmasked, W = %0d, signature %h",
               test_name, d.seed, d.patterns, d.chain_len, d.windows, d.expected);
      program_all();
    endtask

    // STOP and wake taken at each edge from four before to five after the CUT
    // edge of the shift that unloads pattern 256w + 255, for w = 0 and 1 and
    // L = 1 and 2, then with L = 2 the watchdog swept across the same shift
    task test_abort_window_end();
      int chain_lengths[2] = '{1, 2};
      string failed[$];
      string missing[$];
      int count;
      fork
        sample_request();
      join_none
      place_x_cells();
      fall_settle = 3;
      rise_settle = 1;
      count = 0;
      foreach (chain_lengths[i]) begin
        longint offsets[2];
        longint first_to_end[2];
        setup_window_end(chain_lengths[i]);
        measure_window_ends(offsets, first_to_end);
        for (int kind = ABORT_WAKE; kind <= ABORT_WATCHDOG; kind++) begin
          // Skip the watchdog with L = 1, where SIGNATURE stays 0 and cannot
          // tell whether the last shift was compacted
          if (kind == ABORT_WATCHDOG && chain_lengths[i] == 1) continue;
          for (int w = 0; w < 2; w++) begin
            int seen  [STEP_KINDS];
            int first;
            int last;
            foreach (seen[k]) seen[k] = 0;
            first = kind == ABORT_WATCHDOG ? WATCHDOG_FIRST : WINDOW_END_FIRST;
            last  = kind == ABORT_WATCHDOG ? WATCHDOG_LAST : WINDOW_END_LAST;
            for (int offset = first; offset <= last; offset++) begin
              int step;
              string notes;
              window_end_case(kind, w, offsets[w], first_to_end[w], offset, step, notes);
              seen[step]++;
              count++;
              if (notes != "")
                failed.push_back($sformatf(
                                 "L = %0d, window %0d, %s offset %0d (%s): %s",
                                 chain_lengths[i],
                                 w,
                                 abort_kind_name(
                                     kind
                                 ),
                                 offset,
                                 step_name(
                                     kind, step
                                 ),
                                 notes
                                 ));
            end
            $display(
                "%s: L = %0d, window %0d, %s: %0d never issued, %0d not compacted, %0d after, %0d at, %0d before the abort edge",
                test_name, chain_lengths[i], w, abort_kind_name(kind), seen[STEP_NO_SHIFT],
                seen[STEP_LATE_SHIFT], seen[STEP_AFTER], seen[STEP_AT], seen[STEP_BEFORE]);

            // The watchdog sweep needs a run that ends with the window-ending
            // shift compacted, the others every named case
            if (kind == ABORT_WATCHDOG) begin
              if (seen[STEP_AT] == 0 || seen[STEP_BEFORE] == 0 ||
                  seen[STEP_NO_SHIFT] + seen[STEP_LATE_SHIFT] == 0)
                missing.push_back($sformatf("L = %0d, window %0d, watchdog", chain_lengths[i], w));
            end else if (seen[STEP_AFTER] == 0 || seen[STEP_AT] == 0 || seen[STEP_BEFORE] == 0 ||
                         seen[STEP_NO_SHIFT] + seen[STEP_LATE_SHIFT] == 0) begin
              missing.push_back(
                  $sformatf("L = %0d, window %0d, %s", chain_lengths[i], w, abort_kind_name(kind)));
            end
          end
        end
        watchdog = 64'hffff_ffff;
        program_timing();
      end
      sampling = 1'b0;
      if (pins.functional_errors != 0)
        failed.push_back($sformatf("%0d functional-mode pin errors", pins.functional_errors));
      $display("%s: %0d aborts, %0d failed", test_name, count, failed.size());
      foreach (failed[i]) $display("%s: failed: %s", test_name, failed[i]);
      foreach (missing[i]) $display("%s: sweep missed a case: %s", test_name, missing[i]);
      if (missing.size() != 0)
        $fatal(1, "%s: %0d sweeps did not reach every case", test_name, missing.size());
      if (failed.size() != 0)
        $fatal(1, "%s: %0d of %0d aborts failed", test_name, failed.size(), count);
    endtask

    // ------------------------------------------------------------------
    // Register file
    // ------------------------------------------------------------------

    task check_reset_values(input string source);
      logic [31:0] expected_words[48];
      logic [31:0] value;
      foreach (expected_words[i]) expected_words[i] = 32'h0;
      expected_words[LB_TIMING] = TIMING_RESET;
      expected_words[LB_QUIESCE_TIMEOUT] = 32'd1024;
      expected_words[LB_WATCHDOG] = 32'hffff_ffff;
      expected_words[LB_VERSION] = LB_VERSION_VALUE;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        expected_words[session_word(s, LB_SEED_LO)] = 32'h1;
        expected_words[session_word(s, LB_MODE)] = MODE_RESET;
      end
      foreach (expected_words[word]) begin
        if (word == LB_TABLE_DATA_LO || word == LB_TABLE_DATA_HI) continue;
        if (source == "TAP") tap_read(REG_ADDR_WIDTH'(word), value);
        else apb_read(REG_ADDR_WIDTH'(word), value);
        if (value !== expected_words[word])
          $fatal(
              1,
              "%s: %s word %h reads %h at reset, expected %h",
              test_name,
              source,
              word,
              value,
              expected_words[word]
          );
      end
      $display("%s: every register at its reset value through %s", test_name, source);
    endtask

    // Words that hold plain values and their writable bits
    function logic [31:0] writable(int word);
      if (word == LB_TIMING) return 32'h0000_ffff;
      if (word == LB_QUIESCE_TIMEOUT) return 32'h0000_ffff;
      if (word == LB_WATCHDOG) return 32'hffff_ffff;
      if (word == LB_TABLE_TAG) return 32'h0000_0103;
      if (word == LB_TABLE_INDEX) return 32'h0000_00ff;
      if (word >= LB_SESSION_BASE) begin
        case (word % SESSION_STRIDE)
          LB_SEED_LO, LB_SEED_HI, LB_EXPECT_LO, LB_EXPECT_HI: return 32'hffff_ffff;
          LB_PATTERNS, LB_MASK: return 32'h0000_ffff;
          LB_MODE: return 32'h8001_07ff;
          default: return 32'h0;
        endcase
      end
      return 32'h0;
    endfunction

    task test_regs_reset();
      check_reset_values("APB");
      check_reset_values("TAP");

      // Unlisted bits read 0 and ignore writes, through both sides
      apb_write(session_word(1, LB_MASK), 32'hdead_5a5a);
      apb_expect_value("MASK with unlisted bits", session_word(1, LB_MASK), 32'h0000_5a5a);
      tap_write(session_word(2, LB_PATTERNS), 32'hffff_1234);
      apb_expect_value("PATTERNS with unlisted bits", session_word(2, LB_PATTERNS), 32'h0000_1234);
      apb_write(LB_TABLE_TAG, 32'hffff_ff02);
      apb_expect_value("TABLE_TAG with unlisted bits", LB_TABLE_TAG, 32'h0000_0102);
      apb_write(LB_CTRL, 32'hffff_ffec);
      apb_expect_value("CTRL with unlisted bits", LB_CTRL, 32'h0000_000c);
      apb_write(LB_CTRL, 32'h0);
      apb_write(LB_IRQ, 32'hffff_fffe);
      apb_expect_value("IRQ after writing unlisted bits", LB_IRQ, 32'h0);

      // A TAP write and an APB read see the same register
      for (int word = LB_SESSION_BASE; word < LB_SESSION_BASE + 32; word++) begin
        logic [31:0] data;
        logic [31:0] value;
        if (writable(word) == 0) continue;
        data = next_random() & writable(word);
        if (word % SESSION_STRIDE == LB_MODE)
          data = (data & 32'hffff_f800) | 32'(1 + next_random() % 1200);
        if (word % 2 == 0) tap_write(REG_ADDR_WIDTH'(word), data);
        else apb_write(REG_ADDR_WIDTH'(word), data);
        if (word % 2 == 0) apb_read(REG_ADDR_WIDTH'(word), value);
        else tap_read(REG_ADDR_WIDTH'(word), value);
        if (value !== data)
          $fatal(1, "%s: word %h reads %h after writing %h", test_name, word, value, data);
      end
    endtask

    task test_regs_pslverr();
      logic [31:0] previous;
      logic [31:0] rdata;
      bit error;
      int read_only[10] = '{
          LB_STATUS,
          LB_CHECKPOINT_LO,
          LB_CHECKPOINT_HI,
          LB_SIGNATURE_LO,
          LB_SIGNATURE_HI,
          LB_PROGRESS,
          LB_VERSION,
          6'h17,
          6'h1f,
          6'h27
      };

      // Unlisted words, both directions, both sides
      for (int word = 6'h30; word < 6'h40; word++) begin
        apb_expect_refused("unlisted word", 1'b0, 12'(word * 4), '0, 4'h0);
        apb_expect_refused("unlisted word", 1'b1, 12'(word * 4), 32'hffff_ffff, 4'hf);
      end
      tap_access(1'b0, 6'h30, '0, rdata, error);
      if (!error) $fatal(1, "%s: TAP read of word 30 not refused", test_name);
      tap_access(1'b1, 6'h3f, 32'h1, rdata, error);
      if (!error) $fatal(1, "%s: TAP write of word 3f not refused", test_name);

      // Byte address bits 1:0 and 11:8
      apb_read(session_word(0, LB_SEED_LO), previous);
      for (int low = 1; low < 4; low++) begin
        apb_expect_refused("unaligned", 1'b1, 12'(session_word(0, LB_SEED_LO) * 4 + low),
                           32'h1234_5678, 4'hf);
        apb_expect_refused("unaligned", 1'b0, 12'(session_word(0, LB_SEED_LO) * 4 + low), '0, 4'h0);
      end
      // Page 1 is the memory BIST register file, which has its own tests
      for (int high = 2; high < 16; high++) begin
        apb_expect_refused("high address bits", 1'b1, 12'(high << 8) | 12'(session_word(
                           0, LB_SEED_LO) * 4), 32'h8765_4321, 4'hf);
        apb_expect_refused("high address bits", 1'b0, 12'(high << 8) | 12'(LB_VERSION * 4), '0,
                           4'h0);
      end
      apb_expect_value("SEED_LO after refused writes", session_word(0, LB_SEED_LO), previous);

      // Read-only words, through APB and the TAP
      foreach (read_only[i]) begin
        apb_read(REG_ADDR_WIDTH'(read_only[i]), previous);
        apb_expect_refused("read-only word", 1'b1, 12'(read_only[i] * 4), ~previous, 4'hf);
        apb_expect_value("read-only word after a refused write", REG_ADDR_WIDTH'(read_only[i]),
                         previous);
      end
      apb_expect_refused("read-only RESULT", 1'b1, 12'(6'h2f * 4), 32'h5, 4'hf);
      tap_access(1'b1, LB_VERSION, 32'h0, rdata, error);
      if (!error) $fatal(1, "%s: TAP write of VERSION not refused", test_name);
      tap_access(1'b1, session_word(3, LB_RESULT), 32'h5, rdata, error);
      if (!error) $fatal(1, "%s: TAP write of RESULT not refused", test_name);
      apb_expect_value("VERSION", LB_VERSION, LB_VERSION_VALUE);

      // Partial strobes
      apb_write(session_word(2, LB_EXPECT_HI), 32'h0bad_f00d);
      for (int strb = 0; strb < 15; strb++)
        apb_expect_refused("partial strobe", 1'b1, 12'(session_word(2, LB_EXPECT_HI) * 4),
                           32'hffff_ffff, 4'(strb));
      apb_expect_value("EXPECT_HI after partial strobes", session_word(2, LB_EXPECT_HI),
                       32'h0bad_f00d);

      // Core in reset: APB refused, no effect
      @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b0;
      cycles(3);
      apb_expect_refused("core in reset", 1'b1, 12'(session_word(1, LB_SEED_HI) * 4), 32'h7777_7777,
                         4'hf);
      apb_expect_refused("core in reset", 1'b0, 12'(LB_VERSION * 4), '0, 4'h0);
      #1ns;
      vif.rst_n = 1'b1;
      cycles(30);
      apb_expect_value("SEED_HI after a write in reset", session_word(1, LB_SEED_HI), 32'h0);
    endtask

    task expect_range(input string what, input logic [REG_ADDR_WIDTH-1:0] word,
                      input logic [31:0] data, input bit accepted, input logic [31:0] stored);
      logic [31:0] previous;
      logic [31:0] rdata;
      bit error;
      apb_read(word, previous);
      apb_raw(1'b1, {4'h0, word, 2'b00}, data, 4'hf, rdata, error);
      if (error == accepted)
        $fatal(
            1,
            "%s: %s write %h to word %h %s",
            test_name,
            what,
            data,
            word,
            accepted ? "refused" : "accepted"
        );
      apb_expect_value(what, word, accepted ? stored : previous);
    endtask

    task test_regs_range();
      logic [31:0] rdata;
      bit error;
      expect_range("TIMING fall 0", LB_TIMING, 32'h0000_1040, 1'b0, 0);
      expect_range("TIMING rise 0", LB_TIMING, 32'h0000_1004, 1'b0, 0);
      expect_range("TIMING reset 0", LB_TIMING, 32'h0000_0044, 1'b0, 0);
      expect_range("TIMING maxima", LB_TIMING, 32'h0000_ffff, 1'b1, 32'h0000_ffff);
      expect_range("TIMING minima", LB_TIMING, 32'h0000_0111, 1'b1, 32'h0000_0111);
      expect_range("TIMING unlisted bits with fall 0", LB_TIMING, 32'hffff_0110, 1'b0, 0);
      expect_range("TIMING unlisted bits", LB_TIMING, 32'h5a5a_2233, 1'b1, 32'h0000_2233);
      expect_range("QUIESCE_TIMEOUT 0", LB_QUIESCE_TIMEOUT, 32'h0, 1'b0, 0);
      expect_range("QUIESCE_TIMEOUT 0 after dropping bits", LB_QUIESCE_TIMEOUT, 32'h0001_0000, 1'b0,
                   0);
      expect_range("QUIESCE_TIMEOUT maximum", LB_QUIESCE_TIMEOUT, 32'h0000_ffff, 1'b1,
                   32'h0000_ffff);
      expect_range("QUIESCE_TIMEOUT 1", LB_QUIESCE_TIMEOUT, 32'h0000_0001, 1'b1, 32'h1);
      expect_range("WATCHDOG 0", LB_WATCHDOG, 32'h0, 1'b0, 0);
      expect_range("WATCHDOG 1", LB_WATCHDOG, 32'h1, 1'b1, 32'h1);
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        logic [REG_ADDR_WIDTH-1:0] mode;
        mode = session_word(s, LB_MODE);
        expect_range("MODE L 0", mode, 32'h8001_0000, 1'b0, 0);
        expect_range("MODE L 1201", mode, 32'h0000_04b1, 1'b0, 0);
        expect_range("MODE L 2047", mode, 32'h8000_07ff, 1'b0, 0);
        expect_range("MODE L 0 after dropping bits", mode, 32'h0000_0800, 1'b0, 0);
        expect_range("MODE L 1", mode, 32'h0001_0001, 1'b1, 32'h0001_0001);
        expect_range("MODE L 1200", mode, 32'h8000_04b0, 1'b1, 32'h8000_04b0);
        expect_range("MODE unlisted bits", mode, 32'h7ffe_f820, 1'b1, 32'h0000_0020);
        expect_range("PATTERNS maximum", session_word(s, LB_PATTERNS), 32'hffff_ffff, 1'b1,
                     32'h0000_ffff);
        expect_range("PATTERNS 0", session_word(s, LB_PATTERNS), 32'h0, 1'b1, 32'h0);
      end

      // The TAP side reports the same refusals with its error bit
      tap_access(1'b1, LB_QUIESCE_TIMEOUT, 32'h0, rdata, error);
      if (!error) $fatal(1, "%s: TAP write of QUIESCE_TIMEOUT 0 not refused", test_name);
      tap_access(1'b1, session_word(3, LB_MODE), 32'h0000_04b1, rdata, error);
      if (!error) $fatal(1, "%s: TAP write of MODE L 1201 not refused", test_name);
      tap_access(1'b1, LB_TIMING, 32'h0000_2233, rdata, error);
      if (error) $fatal(1, "%s: TAP write of a legal TIMING refused", test_name);
      apb_expect_value("TIMING after the TAP write", LB_TIMING, 32'h0000_2233);
    endtask

    // Writes refused while BUSY, CTRL START and CLEAR refused, the rest accepted
    task test_regs_busy();
      logic [31:0] previous;
      logic [31:0] rdata;
      bit error;
      int guarded[$];
      guarded = '{
          LB_TIMING,
          LB_QUIESCE_TIMEOUT,
          LB_WATCHDOG,
          LB_TABLE_TAG,
          LB_TABLE_INDEX,
          LB_TABLE_DATA_LO,
          LB_TABLE_DATA_HI
      };
      for (int word = LB_SESSION_BASE; word < LB_SESSION_BASE + 32; word++)
        if (word % SESSION_STRIDE != LB_RESULT) guarded.push_back(word);

      setup_three(400, 10, 10, 1'b0);
      apb_write(LB_TABLE_INDEX, 32'h0000_0021);
      apb_write(LB_TABLE_DATA_LO, 32'h0bad_cafe);
      apb_write(LB_TABLE_DATA_HI, 32'h5eed_f00d);
      apb_write(LB_TABLE_INDEX, 32'h0000_0021);
      run_over = 1'b0;
      start_by_ctrl();
      wait_load(0, 2, 2);
      apb_expect_value("TABLE_DATA_LO during a run", LB_TABLE_DATA_LO, 32'h0bad_cafe);
      apb_expect_value("TABLE_DATA_HI during a run", LB_TABLE_DATA_HI, 32'h5eed_f00d);
      foreach (guarded[i]) begin
        logic [31:0] data;
        bit table_data;
        table_data = guarded[i] == LB_TABLE_DATA_LO || guarded[i] == LB_TABLE_DATA_HI;
        if (!table_data) apb_read(REG_ADDR_WIDTH'(guarded[i]), previous);
        data = guarded[i] == LB_TIMING ? 32'h0000_3355 : guarded[i] % SESSION_STRIDE == LB_MODE ?
            32'h8001_0010 : 32'h0000_0101;
        apb_expect_refused("write while busy", 1'b1, 12'(guarded[i] * 4), data, 4'hf);
        if (!table_data)
          apb_expect_value("word after a write refused while busy", REG_ADDR_WIDTH'(guarded[i]),
                           previous);
      end
      tap_access(1'b1, session_word(0, LB_SEED_LO), 32'h1234, rdata, error);
      if (!error) $fatal(1, "%s: TAP descriptor write while busy not refused", test_name);
      apb_expect_refused("START while busy", 1'b1, 12'(LB_CTRL * 4), CTRL_START, 4'hf);
      apb_expect_refused("CLEAR while busy", 1'b1, 12'(LB_CTRL * 4), CTRL_CLEAR, 4'hf);
      apb_write(LB_CTRL, CTRL_IRQ_EN);
      apb_expect_value("CTRL with IRQ_EN written while busy", LB_CTRL, CTRL_IRQ_EN);
      apb_write(LB_CTRL, 32'h0);
      apb_read(LB_STATUS, previous);
      if (!previous[STATUS_BUSY]) $fatal(1, "%s: the run ended during the busy checks", test_name);

      // STOP is accepted and ends the run, then the writes go through
      expect_abort(0, CAUSE_STOP);
      apb_write(LB_CTRL, CTRL_STOP);
      wait_run_end();
      expected_session = 0;
      check_end();
      apb_expect_value("TABLE_INDEX after the run", LB_TABLE_INDEX, 32'h0000_0021);
      apb_write(LB_TABLE_INDEX, 32'h0000_0033);
      apb_expect_value("TABLE_INDEX written after the run", LB_TABLE_INDEX, 32'h0000_0033);
      apb_write(session_word(3, LB_MASK), 32'h0000_0101);
      apb_expect_value("MASK after the run", session_word(3, LB_MASK), 32'h0000_0101);
    endtask

    // Core reset, then an APB transfer whose access phase ends at edge 2
    task reset_then_access(input bit write, input logic [REG_ADDR_WIDTH-1:0] word,
                           input logic [31:0] wdata, output logic [31:0] rdata, output bit error);
      apb_locked = 1'b1;
      @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b0;
      cycles(4);
      #1ns;
      vif.rst_n = 1'b1;
      cycles(1);
      #1ns;
      apb.transfer(write, {4'h0, word, 2'b00}, wdata, 4'hf, rdata, error);
      apb_locked = 1'b0;
      cycles(30);
    endtask

    task test_regs_table();
      logic [31:0] low;
      logic [31:0] high;
      longint stale;
      bit error;
      foreach (table_entries[i]) table_entries[i] = random_seed();

      // The staged low word is 0 after the reset
      apb_write(LB_TABLE_INDEX, 32'd7);
      apb_write(LB_TABLE_DATA_HI, 32'h1234_5678);
      apb_write(LB_TABLE_INDEX, 32'd7);
      apb_read(LB_TABLE_DATA_LO, low);
      apb_read(LB_TABLE_DATA_HI, high);
      if ({high, low} != 64'h1234_5678_0000_0000)
        $fatal(
            1,
            "%s: entry 7 reads %h after a high word write with nothing staged",
            test_name,
            {
              high, low
            }
        );

      // 256 entries written with the index incrementing, then read back
      apb_write(LB_TABLE_INDEX, 32'h0);
      for (int i = 0; i < TABLE_DEPTH; i++) begin
        if (i % 3 == 1) tap_write(LB_TABLE_DATA_LO, table_entries[i][31:0]);
        else apb_write(LB_TABLE_DATA_LO, table_entries[i][31:0]);
        apb_write(LB_TABLE_DATA_HI, table_entries[i][63:32]);
      end
      apb_expect_value("TABLE_INDEX after 256 entries", LB_TABLE_INDEX, 32'h0);
      for (int i = 0; i < TABLE_DEPTH; i++) begin
        apb_write(LB_TABLE_INDEX, 32'(i));
        apb_read(LB_TABLE_DATA_LO, low);
        apb_read(LB_TABLE_DATA_HI, high);
        if ({high, low} != table_entries[i])
          $fatal(
              1,
              "%s: table entry %0d reads %h, written %h",
              test_name,
              i,
              {
                high, low
              },
              table_entries[i]
          );
      end
      apb_expect_value("TABLE_INDEX after reads", LB_TABLE_INDEX, 32'(TABLE_DEPTH - 1));
      for (int i = 0; i < 8; i++) begin
        int entry;
        entry = int'(next_random() % TABLE_DEPTH);
        tap_write(LB_TABLE_INDEX, 32'(entry));
        tap_read(LB_TABLE_DATA_HI, high);
        tap_read(LB_TABLE_DATA_LO, low);
        if ({high, low} != table_entries[entry])
          $fatal(1, "%s: TAP reads table entry %0d as %h", test_name, entry, {high, low});
      end
      $display("%s: 256 table entries written and read back", test_name);

      // Writing across the wrap, reading the next entry after each write
      apb_write(LB_TABLE_INDEX, 32'd250);
      for (int i = 0; i < 10; i++) begin
        int entry;
        entry = (250 + i) % TABLE_DEPTH;
        table_entries[entry] = random_seed();
        apb_write(LB_TABLE_DATA_LO, table_entries[entry][31:0]);
        apb_write(LB_TABLE_DATA_HI, table_entries[entry][63:32]);
        apb_read(LB_TABLE_DATA_LO, low);
        apb_read(LB_TABLE_DATA_HI, high);
        if ({high, low} != table_entries[(entry+1)%TABLE_DEPTH])
          $fatal(
              1,
              "%s: after writing entry %0d, TABLE_DATA reads %h, entry %0d holds %h",
              test_name,
              entry,
              {
                high, low
              },
              (entry + 1) % TABLE_DEPTH,
              table_entries[(entry+1)%TABLE_DEPTH]
          );
      end
      apb_expect_value("TABLE_INDEX after the wrap", LB_TABLE_INDEX, 32'd4);

      // A staged low word without its high word stores nothing
      stale = table_entries[9];
      apb_write(LB_TABLE_INDEX, 32'd9);
      apb_write(LB_TABLE_DATA_LO, ~stale[31:0]);
      apb_write(LB_TABLE_INDEX, 32'd8);
      apb_write(LB_TABLE_INDEX, 32'd9);
      apb_read(LB_TABLE_DATA_LO, low);
      apb_read(LB_TABLE_DATA_HI, high);
      if ({high, low} != stale)
        $fatal(1, "%s: a staged low word changed entry 9 to %h", test_name, {high, low});

      // The table keeps its entries through a core reset and reads in the first cycle after it
      reset_then_access(1'b0, LB_TABLE_DATA_LO, '0, low, error);
      if (error || low != table_entries[0][31:0])
        $fatal(
            1,
            "%s: TABLE_DATA_LO in the first cycle after a reset: PSLVERR %b data %h, entry 0 %h",
            test_name,
            error,
            low,
            table_entries[0][31:0]
        );
      apb_read(LB_TABLE_DATA_HI, high);
      if (high != table_entries[0][63:32])
        $fatal(1, "%s: entry 0 reads %h after a core reset", test_name, {high, low});
    endtask

    // APB and TAP on one register with the APB access swept across the cycle
    // in which the TAP access reaches the register file. The outcome must be a
    // serial order, APB first up to one cycle and TAP first after it, and the
    // cycle must be the same for every pairing of reads and writes.
    task test_regs_apb_tap_meet();
      localparam int SWEEP_FIRST = 100;
      localparam int SWEEP_LAST = 320;
      logic [REG_ADDR_WIDTH-1:0] word;
      int boundary[3];
      string pairing[3] = '{"TAP read, APB write", "TAP write, APB write", "TAP write, APB read"};
      word = session_word(2, LB_SEED_LO);
      tap.select(IR_LBIST);
      foreach (boundary[kind]) begin
        bit apb_first_seen;
        bit tap_first_seen;
        boundary[kind] = -1;
        apb_first_seen = 1'b0;
        tap_first_seen = 1'b0;
        for (int offset = SWEEP_FIRST; offset <= SWEEP_LAST; offset++) begin
          logic [31:0] old_value;
          logic [31:0] apb_value;
          logic [31:0] tap_value;
          logic [31:0] apb_rdata;
          logic [31:0] final_value;
          logic [REG_DR_WIDTH-1:0] result;
          bit apb_error;
          bit apb_first;
          old_value = 32'h0100_0000 | 32'(offset);
          apb_value = 32'h0a00_0000 | 32'(offset);
          tap_value = 32'h0700_0000 | 32'(offset);
          apb_write(word, old_value);
          @(posedge vif.clk);
          fork
            begin
              tap.access_scan(IR_LBIST, {1'b0, kind != 0, word, tap_value}, result);
            end
            begin
              repeat (offset) @(posedge vif.clk);
              #1ns;
              apb_locked = 1'b1;
              apb.transfer(kind != 2, {4'h0, word, 2'b00}, apb_value, 4'hf, apb_rdata, apb_error);
              apb_locked = 1'b0;
              if (apb_error) $fatal(1, "%s: APB access refused at offset %0d", test_name, offset);
            end
          join
          tap.poll_done(IR_LBIST, result);
          if (result[33] || result[35])
            $fatal(
                1,
                "%s: TAP access at offset %0d: error %b dropped %b",
                test_name,
                offset,
                result[33],
                result[35]
            );
          apb_read(word, final_value);
          case (kind)
            0: begin
              if (final_value != apb_value || (result[31:0] != old_value && result[31:0] != apb_value))
                $fatal(
                    1,
                    "%s: %s at offset %0d: TAP read %h, final %h",
                    test_name,
                    pairing[kind],
                    offset,
                    result[31:0],
                    final_value
                );
              apb_first = result[31:0] == apb_value;
            end
            1: begin
              if (final_value != apb_value && final_value != tap_value)
                $fatal(
                    1,
                    "%s: %s at offset %0d: final %h",
                    test_name,
                    pairing[kind],
                    offset,
                    final_value
                );
              apb_first = final_value == tap_value;
            end
            default: begin
              if (final_value != tap_value || (apb_rdata != old_value && apb_rdata != tap_value))
                $fatal(
                    1,
                    "%s: %s at offset %0d: APB read %h, final %h",
                    test_name,
                    pairing[kind],
                    offset,
                    apb_rdata,
                    final_value
                );
              apb_first = apb_rdata == old_value;
            end
          endcase
          if (apb_first && tap_first_seen)
            $fatal(
                1,
                "%s: %s: APB first at offset %0d after TAP first at an earlier one",
                test_name,
                pairing[kind],
                offset
            );
          if (apb_first) begin
            apb_first_seen = 1'b1;
            boundary[kind] = offset;
          end else begin
            tap_first_seen = 1'b1;
          end
        end
        if (!apb_first_seen || !tap_first_seen)
          $fatal(1, "%s: %s: the sweep did not cross the TAP access", test_name, pairing[kind]);
        $display("%s: %s: APB first up to offset %0d", test_name, pairing[kind], boundary[kind]);
      end
      if (boundary[0] != boundary[1] || boundary[1] != boundary[2])
        $fatal(
            1,
            "%s: the pairings change order at offsets %0d, %0d and %0d",
            test_name,
            boundary[0],
            boundary[1],
            boundary[2]
        );
    endtask

    // A descriptor write in the cycle of the start is used by the run
    task test_regs_start_write();
      longint first_seed;
      longint second_seed;
      logic [31:0] rdata;
      bit error;
      place_x_cells();
      set_session(0, 20, 32, 1'b1, 16'h0000);
      first_seed = sessions[0].seed;
      second_seed = {first_seed[63:32], ~first_seed[31:0]};
      sessions[0].seed = second_seed;
      compute_good();
      sessions[0].seed = first_seed;
      program_all();
      sessions[0].seed = second_seed;
      predict_run();

      // The access phase and the first high cycle of i_lbist_start end at the same edge
      run_over   = 1'b0;
      apb_locked = 1'b1;
      apb.align();
      fork
        apb.transfer(1'b1, 12'(session_word(0, LB_SEED_LO) * 4), second_seed[31:0], 4'hf, rdata,
                     error);
        begin
          @(posedge vif.clk);
          #1ns;
          vif.lbist_start = 1'b1;
        end
      join
      apb_locked = 1'b0;
      $display("%s: SEED_LO written in the cycle of the start, PSLVERR %b", test_name, error);
      if (error) $fatal(1, "%s: the write in the cycle of the start was refused", test_name);
      cycles(2);
      #1ns;
      vif.lbist_start = 1'b0;
      wait_run_end();
      check_end();
      apb_expect_value("SEED_LO", session_word(0, LB_SEED_LO), second_seed[31:0]);
    endtask

    // Raise i_lbist_start and return the cycle whose closing edge samples it
    task start_at(output longint start_cycle);
      run_over = 1'b0;
      @(posedge vif.clk);
      #1ns;
      vif.lbist_start = 1'b1;
      start_cycle = pins.cycle;
      cycles(3);
      #1ns;
      vif.lbist_start = 1'b0;
    endtask

    // One APB transfer whose first access cycle ends at edge T, counted as the
    // pin monitor counts
    task apb_at(input longint edge_index, input bit write, input logic [REG_ADDR_WIDTH-1:0] word,
                input logic [31:0] wdata, output logic [31:0] rdata);
      bit error;
      apb_locked = 1'b1;
      wait_cycle(edge_index - 2);
      apb.transfer(write, {4'h0, word, 2'b00}, wdata, 4'hf, rdata, error);
      apb_locked = 1'b0;
      if (error) $fatal(1, "%s: APB access at edge %0d refused", test_name, edge_index);
    endtask

    // First edge, counted from the start cycle, at which a read of word shows
    // bit set to value in its first access cycle
    task find_edge(input logic [REG_ADDR_WIDTH-1:0] word, input int bit_index, input bit value,
                   output longint offset);
      longint start_cycle;
      logic [31:0] data;
      offset = -1;
      // A read takes three cycles, so three runs with reads three edges apart
      // cover every edge
      for (int phase = 0; phase < 3; phase++) begin
        longint edge_index;
        apb_write(LB_IRQ, 32'h1);
        predict_run();
        start_at(start_cycle);
        edge_index = start_cycle + 40 + phase;
        forever begin
          apb_at(edge_index, 1'b0, word, '0, data);
          if (data[bit_index] == value) break;
          edge_index += 3;
        end
        if (offset < 0 || edge_index - start_cycle < offset) offset = edge_index - start_cycle;
        wait_run_end();
        check_end();
      end
    endtask

    // The end of a run acts after an IRQ write of the same cycle
    task test_regs_same_cycle();
      longint start_cycle;
      longint busy_clear;
      longint done_set;
      longint irq_set;
      logic [31:0] value;
      place_x_cells();
      set_session(0, 3, 28, 1'b1, 16'h0000);
      compute_good();
      ctrl_bits = CTRL_IRQ_EN;
      program_all();

      // The run is reported done at one edge: BUSY clear, STATUS.DONE and IRQ.DONE set
      find_edge(LB_STATUS, STATUS_BUSY, 1'b0, busy_clear);
      find_edge(LB_STATUS, STATUS_DONE, 1'b1, done_set);
      find_edge(LB_IRQ, 0, 1'b1, irq_set);
      $display(
          "%s: first reads after the end: BUSY clear %0d, DONE set %0d, IRQ.DONE set %0d cycles from the start",
          test_name, busy_clear, done_set, irq_set);

      // IRQ write of 1 in the cycle before, in the cycle of and after the end
      for (int shift = -1; shift <= 1; shift++) begin
        logic [31:0] irq;
        apb_write(LB_IRQ, 32'h1);
        predict_run();
        start_at(start_cycle);
        apb_at(start_cycle + irq_set - 1 + shift, 1'b1, LB_IRQ, 32'h1, value);
        wait_run_end();
        apb_read(LB_IRQ, irq);
        $display("%s: IRQ write %0d cycles from the end leaves IRQ %h", test_name, shift, irq);
        if (irq != (shift <= 0 ? 32'h1 : 32'h0))
          $fatal(
              1,
              "%s: IRQ %h after a clear %0d cycles from the end of the run",
              test_name,
              irq,
              shift
          );
        cycles(1);
        if (vif.irq !== irq[0]) $fatal(1, "%s: o_irq %b with IRQ %h", test_name, vif.irq, irq);
      end
      predict_run();
      run_and_watch(1'b1);
      check_end();
      if (busy_clear != done_set || busy_clear != irq_set)
        $fatal(1, "%s: the end of the run is reported over several cycles", test_name);
    endtask

    // ------------------------------------------------------------------
    // Resets
    // ------------------------------------------------------------------

    // Core reset mid-session, then an APB access whose access phase ends at
    // edge first_edge after the reset, counted from the first edge with i_rst_n high
    task core_reset_in_run(input int first_edge, input bit accepted);
      logic [31:0] rdata;
      bit error;
      longint reset_cycle;
      setup_three(40, 20, 10, 1'b1);
      run_over = 1'b0;
      start_by_ctrl();
      wait_load(0, 15, 12);
      $display("%s: core reset in mid-session at cycle %0d", test_name, pins.cycle);
      apb_locked = 1'b1;
      @(posedge vif.clk);
      #1ns;
      vif.rst_n   = 1'b0;
      reset_cycle = pins.cycle;
      cycles(3);
      #1ns;
      apb.transfer(1'b1, 12'(session_word(2, LB_MASK) * 4), 32'h0000_1111, 4'hf, rdata, error);
      if (!error) $fatal(1, "%s: APB write during the core reset not refused", test_name);
      cycles(2);
      #1ns;

      // Edge 0 is the next edge; the setup phase starts after edge first_edge - 2
      vif.rst_n = 1'b1;
      if (first_edge >= 2) cycles(first_edge - 1);
      #1ns;
      apb.transfer(1'b1, 12'(session_word(1, LB_SEED_HI) * 4), 32'h0000_beef, 4'hf, rdata, error);
      apb_locked = 1'b0;
      $display("%s: APB write with its access phase at edge %0d after the reset: PSLVERR %b",
               test_name, first_edge, error);
      if (error == accepted)
        $fatal(
            1,
            "%s: the write at edge %0d was %s",
            test_name,
            first_edge,
            accepted ? "refused" : "accepted"
        );
      apb_expect_value("SEED_HI after the first write", session_word(1, LB_SEED_HI),
                       accepted ? 32'h0000_beef : 32'h0);
      if (cut.last_shift_cycle > reset_cycle + 2)
        $fatal(
            1,
            "%s: shift pulse %0d cycles after the core reset",
            test_name,
            cut.last_shift_cycle - reset_cycle
        );
      if (vif.quiesce_req !== 1'b0 || vif.scan_en !== 1'b0)
        $fatal(1, "%s: the path is still owned after the core reset", test_name);
      if (vif.fault !== 1'b0 || vif.irq !== 1'b0)
        $fatal(1, "%s: o_fault %b o_irq %b after the core reset", test_name, vif.fault, vif.irq);
      apb_write(session_word(1, LB_SEED_HI), 32'h0);
      cycles(30);
      check_reset_values("APB");
    endtask

    task test_core_reset_mid();
      core_reset_in_run(1, 1'b0);
      core_reset_in_run(2, 1'b1);

      // A run after the resets passes
      start_test();
      setup_three(12, 10, 10, 1'b1);
      run_and_watch(1'b0);
      check_end();

      // i_lbist_start held high through a core reset starts no run
      predict_run();
      @(posedge vif.clk);
      #1ns;
      vif.lbist_start = 1'b1;
      cycles(40);
      core_reset(6);
      for (int i = 0; i < 300; i++) begin
        @(posedge vif.clk);
        if (vif.quiesce_req !== 1'b0)
          $fatal(1, "%s: a run started after the core reset with i_lbist_start high", test_name);
      end
      apb_expect_value("STATUS after a reset with i_lbist_start high", LB_STATUS, 32'h0);
      apb_expect_value("IRQ after a reset with i_lbist_start high", LB_IRQ, 32'h0);
      #1ns;
      vif.lbist_start = 1'b0;
      setup_three(12, 10, 10, 1'b0);
      run_and_watch(1'b1);
      check_end();
    endtask

    task test_trst_mid();
      logic [31:0] value;
      setup_three(40, 30, 10, 1'b1);
      ctrl_bits = CTRL_IRQ_EN;
      apb_write(LB_CTRL, ctrl_bits);
      run_over = 1'b0;
      fork
        watch_run();
      join_none
      start_by_ctrl();
      wait_load(0, 10, 3);

      // TRST with no access in flight, then a read in the first TCK after it
      $display("%s: TRST in mid-session at cycle %0d", test_name, pins.cycle);
      tap.trst_pulse(3);
      tap_read(session_word(1, LB_MASK), value);
      if (value != 32'(sessions[1].mask))
        $fatal(1, "%s: MASK of session 1 reads %h after TRST", test_name, value);

      // TRST in the middle of an access scan drops it, the next one is ordinary
      tap.select(IR_LBIST);
      tap.enter_shift_dr();
      repeat (20) tap.clock_tms(1'b0);
      tap.trst_pulse(2);
      tap_write(LB_CTRL, ctrl_bits);
      tap_read(session_word(2, LB_PATTERNS), value);
      if (value != 32'(sessions[2].patterns - 1))
        $fatal(1, "%s: PATTERNS of session 2 reads %h after TRST", test_name, value);
      wait_run_end();
      check_end();
    endtask

    // ------------------------------------------------------------------
    // Selection
    // ------------------------------------------------------------------

    task run(input string name);
      test_name = name;
      seed_base = test_seed(test_name);
      random_state = seed_base | 1;
      $display("%s: start, seed %h", test_name, seed_base);
      start_test();
      case (test_name)
        "session_pass": test_session_pass();
        "four_sessions": test_four_sessions();
        "first_unload_flush": test_first_unload_flush();
        "status_irq": test_status_irq();
        "signature_checkpoint": test_signature_checkpoint();
        "dr6_first_fail_latched": test_dr6_first_fail_latched();
        "dr6_window": test_dr6_window();
        "dr6_tail_window": test_dr6_tail_window();
        "dr6_short_session": test_dr6_short_session();
        "dr6_not_reproduced": test_dr6_not_reproduced();
        "dr6_rerun_abort": test_dr6_rerun_abort();
        "dr6_other_tag": test_dr6_other_tag();
        "dr6_diag_off": test_dr6_diag_off();
        "wake_quiesce": test_wake_quiesce();
        "wake_load": test_wake_load();
        "wake_pair": test_wake_pair();
        "wake_flush": test_wake_flush();
        "wake_compare": test_wake_compare();
        "wake_release": test_wake_release();
        "watchdog": test_watchdog();
        "stop": test_stop();
        "dr5_quiesce_timeout": test_dr5_quiesce_timeout();
        "ack_drop": test_ack_drop();
        "alarm_mid_session": test_alarm_mid_session();
        "alarm_at_start": test_alarm_at_start();
        "fdm_second_pulse": test_fdm_second_pulse();
        "fdm_capture_start": test_fdm_capture_start();
        "fdm_capture_pending": test_fdm_capture_pending();
        "fdm_quiesce_request": test_fdm_quiesce_request();
        "fdm_idle_flags": test_fdm_idle_flags();
        "stale_final_compare": test_stale_final_compare();
        "refused": test_refused();
        "ate_en_during_run": test_ate_en_during_run();
        "tester_blocked": test_tester_blocked();
        "abort_before_ack": test_abort_before_ack();
        "timeout_one_meets_tester": test_timeout_one_meets_tester();
        "tester_clear_during_run": test_tester_clear_during_run();
        "abort_progress": test_abort_progress();
        "abort_window_end": test_abort_window_end();
        "regs_reset": test_regs_reset();
        "regs_pslverr": test_regs_pslverr();
        "regs_range": test_regs_range();
        "regs_busy": test_regs_busy();
        "regs_table": test_regs_table();
        "regs_apb_tap_meet": test_regs_apb_tap_meet();
        "regs_start_write": test_regs_start_write();
        "regs_same_cycle": test_regs_same_cycle();
        "core_reset_mid": test_core_reset_mid();
        "trst_mid": test_trst_mid();
        default: $fatal(1, "unknown test %s", test_name);
      endcase
    endtask

  endclass

endpackage
