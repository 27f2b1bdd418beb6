// LBIST testbench classes

package tb_lbist_pkg;
  import sc_pkg::*;
  import sc_model_pkg::*;
  import sc_lbist_model_pkg::*;

  localparam int unsigned CELLS = 32;
  localparam int unsigned WINDOW_PATTERNS = 256;

  typedef logic [CELLS-1:0] cells_t;

  // One run of one session, in the order the CUT sees them
  class session_run;
    int     session;
    int     run;
    longint seed;
    int     patterns;
    int     chain_len;
    int     mask;
    bit     double_pulse;

    // A re-run stopped at a checkpoint may or may not capture the load that
    // completes the checkpoint, so it allows one more capture than its minimum
    int     captures_min;
    int     captures_max;
    bit     stopped;

    function new(int session, int run, longint seed, int patterns, int chain_len, int mask,
                 bit double_pulse);
      this.session      = session;
      this.run          = run;
      this.seed         = seed;
      this.patterns     = patterns;
      this.chain_len    = chain_len;
      this.mask         = mask;
      this.double_pulse = double_pulse;
      captures_min      = patterns;
      captures_max      = patterns;
      stopped           = 1'b0;
    endfunction

    function void stop_after(int captures);
      captures_min = captures;
      captures_max = captures + 1;
      stopped      = 1'b1;
    endfunction

    function string describe();
      return $sformatf(
          "session %0d %s (N = %0d, L = %0d)",
          session,
          run != 0 ? "re-run" : "first run",
          patterns,
          chain_len
      );
    endfunction
  endclass

  // Stuck-at defect active on captures of a pattern range in the runs of a mask
  class scheduled_defect;
    int chain;
    int cell_index;
    int value;
    int first;
    int last;
    int runs;

    function new(int chain, int cell_index, int value, int first, int last, int runs);
      this.chain = chain;
      this.cell_index = cell_index;
      this.value = value;
      this.first = first;
      this.last = last;
      this.runs = runs;
    endfunction

    function bit active(int pattern, int run);
      return pattern >= first && pattern <= last && ((runs >> run) & 1) != 0;
    endfunction
  endclass

  // One capture window as seen at the CUT pins
  class capture_record;
    int     entry;
    int     pattern;
    longint cycle;
    longint second_cycle;
    longint load_start;
    int     pulses;
  endclass

  // Circuit under test: 128 chains, capture through the model's function
  class lbist_cut;
    int              len                [NUM_CHAINS];
    cells_t          value              [NUM_CHAINS];
    cells_t          unknown            [NUM_CHAINS];
    int unsigned     random_state;
    scheduled_defect defects            [         $];
    session_run      plan               [         $];
    capture_record   records            [         $];
    longint          entry_first_shift  [         $];
    longint          entry_last_shift   [         $];
    int              entry_captures     [         $];

    // Load being shifted
    bit              no_load_yet;
    bit              load_pending;
    int              load_entry;
    int              load_pattern;
    int              load_shifts;
    longint          load_start;
    int              next_entry;
    int              next_pattern;
    int              model_entry;

    // Counters of the current run
    longint          shifts;
    longint          captures;
    longint          reset_pulses;
    longint          last_shift_cycle;
    longint          last_capture_cycle;
    int              checked_loads;
    capture_record   open_window;

    // Set by an upset of a capture flop, after which windows are not checked
    bit              upset_seen;

    function new();
      random_state = 32'h1b15_7c07;
      foreach (len[c]) len[c] = CELLS;
      scramble();
      begin_run();
    endfunction

    function bit next_random();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 17;
      random_state ^= random_state << 5;
      return random_state[0];
    endfunction

    // Contents the model does not know: before the first load and after a reset
    function void scramble();
      foreach (value[c]) begin
        for (int k = 0; k < CELLS; k++) value[c][k] = next_random();
        unknown[c] = '1;
      end
    endfunction

    // Forget the previous run, keep the chain contents
    function void begin_run();
      records.delete();
      entry_first_shift.delete();
      entry_last_shift.delete();
      entry_captures.delete();
      foreach (plan[e]) begin
        entry_first_shift.push_back(-1);
        entry_last_shift.push_back(-1);
        entry_captures.push_back(0);
      end
      no_load_yet        = 1'b1;
      load_pending       = 1'b0;
      load_entry         = 0;
      load_pattern       = 0;
      load_shifts        = 0;
      load_start         = 0;
      next_entry         = 0;
      next_pattern       = 0;
      model_entry        = -1;
      shifts             = 0;
      captures           = 0;
      reset_pulses       = 0;
      last_shift_cycle   = -1;
      last_capture_cycle = -1;
      checked_loads      = 0;
      open_window        = null;
      upset_seen         = 1'b0;
    endfunction

    function slice_t scan_out();
      slice_t so;
      foreach (len[c]) so[c] = value[c][len[c]-1];
      return so;
    endfunction

    // Make the model's last run the one of a plan entry, for its load bits
    function void use_model(int entry);
      int windows;
      session_run r;
      if (model_entry == entry) return;
      r = plan[entry];
      windows =
          sc_lbist_model_run(r.seed, r.patterns, r.chain_len, r.mask, int'(r.double_pulse), r.run);
      if (windows < 1) $fatal(1, "cut: the model refused %s", r.describe());
      model_entry = entry;
    endfunction

    function void start_load(int entry, int pattern, longint cycle);
      if (entry >= plan.size())
        $fatal(1, "cut: shift pulse at cycle %0d after every planned session has ended", cycle);
      load_entry   = entry;
      load_pattern = pattern;
      load_shifts  = 0;
      load_start   = cycle;
      if (entry_first_shift[entry] < 0) entry_first_shift[entry] = cycle;
    endfunction

    // One shift pulse
    function void shift(slice_t si, longint cycle);
      session_run r;
      if (plan.size() == 0)
        $fatal(1, "cut: shift pulse at cycle %0d with no planned session", cycle);
      if (no_load_yet) begin
        no_load_yet = 1'b0;
        start_load(0, 0, cycle);
      end else if (load_pending) begin
        load_pending = 1'b0;
        start_load(next_entry, next_pattern, cycle);
      end else if (load_shifts == plan[load_entry].chain_len) begin
        r = plan[load_entry];
        if (load_pattern < r.patterns && load_pattern < r.captures_min)
          $fatal(
              1,
              "cut: pattern %0d of %s was loaded but not captured (shift at cycle %0d)",
              load_pattern,
              r.describe(),
              cycle
          );
        start_load(load_entry + 1, 0, cycle);
      end
      foreach (len[c]) begin
        value[c]   = {value[c][CELLS-2:0], si[c]};
        unknown[c] = {unknown[c][CELLS-2:0], 1'b0};
      end
      load_shifts++;
      shifts++;
      entry_last_shift[load_entry] = cycle;
      last_shift_cycle = cycle;
    endfunction

    // Compare the chains with the model's load, cell 0 at the scan-in end
    function void check_load(int entry, int pattern);
      int mismatches;
      int expected;
      int cells;
      use_model(entry);
      mismatches = 0;
      foreach (len[c]) begin
        cells = len[c] < plan[entry].chain_len ? len[c] : plan[entry].chain_len;
        for (int k = 0; k < cells; k++) begin
          expected = sc_lbist_model_load_bit(pattern, c, k);
          if (expected < 0)
            $fatal(
                1,
                "cut: the model has no load bit for pattern %0d chain %0d cell %0d",
                pattern,
                c,
                k
            );
          if (unknown[c][k] || value[c][k] !== expected[0]) begin
            if (mismatches < 6)
              $display(
                  "cut: pattern %0d of %s chain %0d cell %0d is %b, model loaded %0d",
                  pattern,
                  plan[entry].describe(),
                  c,
                  k,
                  value[c][k],
                  expected
              );
            mismatches++;
          end
        end
      end
      if (mismatches != 0)
        $fatal(
            1,
            "cut: load of pattern %0d of %s differs from the model in %0d cells",
            pattern,
            plan[entry].describe(),
            mismatches
        );
      checked_loads++;
    endfunction

    function int defect_value(int chain, int cell_index, int pattern, int run);
      int stuck;
      stuck = -1;
      foreach (defects[d])
      if (defects[d].chain == chain && defects[d].cell_index == cell_index && defects[d].active(
              pattern, run
          ))
        stuck = defects[d].value;
      return stuck;
    endfunction

    // One capture through the model's capture function and the scheduled defects
    function void apply_capture(int pattern, int run);
      cells_t next[NUM_CHAINS];
      cells_t next_unknown[NUM_CHAINS];
      int right_chain;
      int other_chain;
      int right;
      int other;
      int result;
      int stuck;
      foreach (len[c]) begin
        right_chain = (c + CUT_RIGHT_OFFSET) % NUM_CHAINS;
        other_chain = (c + CUT_OTHER_OFFSET) % NUM_CHAINS;
        next[c] = '0;
        next_unknown[c] = '0;
        for (int k = 0; k < len[c]; k++) begin
          right  = (k + 1 < len[right_chain]) ? int'(value[right_chain][k+1]) : 0;
          other  = (k < len[other_chain]) ? int'(value[other_chain][k]) : 0;
          result = sc_model_cut_capture(c, k, int'(value[c][k]), right, other);
          stuck  = defect_value(c, k, pattern, run);
          if (stuck >= 0) result = stuck;
          if (result == CUT_UNKNOWN) begin
            next[c][k] = next_random();
            next_unknown[c][k] = 1'b1;
          end else begin
            next[c][k] = result[0];
          end
        end
      end
      foreach (len[c]) begin
        value[c]   = next[c];
        unknown[c] = next_unknown[c];
      end
    endfunction

    // First pulse of a capture window
    function void capture(longint cycle);
      session_run r;
      capture_record record;
      if (no_load_yet) $fatal(1, "cut: capture pulse at cycle %0d before any load", cycle);
      if (upset_seen && load_pending) begin
        $display("cut: capture window at cycle %0d without a load, after the upset", cycle);
        captures++;
        last_capture_cycle = cycle;
        return;
      end
      if (load_pending)
        $fatal(1, "cut: second capture window at cycle %0d without a load in between", cycle);
      r = plan[load_entry];
      if (load_shifts != r.chain_len)
        $fatal(
            1,
            "cut: capture pulse at cycle %0d after %0d shifts of the %0d-shift load of pattern %0d of %s",
            cycle,
            load_shifts,
            r.chain_len,
            load_pattern,
            r.describe()
        );
      if (load_pattern >= r.patterns)
        $fatal(1, "cut: capture pulse at cycle %0d after the flush of %s", cycle, r.describe());
      if (load_pattern >= r.captures_max)
        $fatal(
            1,
            "cut: capture of pattern %0d of %s at cycle %0d, after the checkpoint that stops it",
            load_pattern,
            r.describe(),
            cycle
        );
      check_load(load_entry, load_pattern);
      apply_capture(load_pattern, r.run);
      record              = new();
      record.entry        = load_entry;
      record.pattern      = load_pattern;
      record.cycle        = cycle;
      record.second_cycle = -1;
      record.load_start   = load_start;
      record.pulses       = 0;
      records.push_back(record);
      open_window = record;
      entry_captures[load_entry]++;
      captures++;
      last_capture_cycle = cycle;
      if (r.stopped && load_pattern + 1 >= r.captures_max) begin
        next_entry   = load_entry + 1;
        next_pattern = 0;
      end else begin
        next_entry   = load_entry;
        next_pattern = load_pattern + 1;
      end
      load_pending = 1'b1;
    endfunction

    // Second pulse of the open capture window
    function void second_pulse(longint cycle);
      if (open_window != null) open_window.second_cycle = cycle;
    endfunction

    // Close a capture window and check its pulse count
    function void close_window(int pulses);
      int expected;
      if (open_window == null) return;
      open_window.pulses = pulses;
      expected = plan[open_window.entry].double_pulse ? 2 : 1;
      if (pulses != expected && upset_seen)
        $display(
            "cut: %0d CUT pulses in the capture window at cycle %0d after the upset, %0d planned",
            pulses,
            open_window.cycle,
            expected
        );
      else if (pulses != expected)
        $fatal(
            1,
            "cut: %0d CUT pulses in the capture window of pattern %0d of %s at cycle %0d, expected %0d",
            pulses,
            open_window.pattern,
            plan[open_window.entry].describe(),
            open_window.cycle,
            expected
        );
      open_window = null;
    endfunction

    function void reset_pulse();
      reset_pulses++;
      scramble();
    endfunction

    // Last capture record of an entry, or null
    function capture_record last_record(int entry);
      for (int i = records.size() - 1; i >= 0; i--)
      if (records[i].entry == entry) return records[i];
      return null;
    endfunction
  endclass

  // Pin observations kept by the pin monitor
  class pin_state;
    longint cycle;
    longint req_rise_cycle;
    longint req_fall_cycle;
    longint scan_en_rise_cycle;
    longint scan_en_fall_cycle;
    longint cut_reset_fall_cycle;
    longint cut_reset_rise_cycle;
    int     intervals;
    int     cut_resets;
    int     cut_reset_cycles;
    bit     interval_scan_en_rose;
    bit     in_interval;
    longint clock_stopped_before_ack;
    longint functional_errors;
  endclass

  // Expected wait states around the APB4 requester of sc_top_if. Transfers
  // start at the current time and end just after the edge that completes
  // their access phase.
  class apb_requester;
    virtual sc_top_if vif;
    int unsigned      high_edges;

    function new(virtual sc_top_if vif);
      this.vif   = vif;
      high_edges = 0;
      vif.apb_idle();
    endfunction

    task automatic align();
      vif.apb_align();
    endtask

    // Count the edges with i_rst_n sampled high. The core is out of reset
    // from the second one on, as the reset synchronizer releases it.
    task automatic track_reset();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) high_edges = 0;
        else if (high_edges < 2) high_edges++;
      end
    endtask

    function automatic bit core_in_reset();
      return vif.rst_n !== 1'b1 || high_edges < 2;
    endfunction

    // A read takes one wait state when the core is out of reset in its first
    // access cycle, whatever its address, and a write none
    function automatic int unsigned expected_waits(bit write);
      return (write || core_in_reset()) ? 0 : 1;
    endfunction

    // Reads carry changing PWDATA and every transfer a changing PPROT, which
    // the completer must ignore
    task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit error);
      int unsigned waits;
      int unsigned expected;
      vif.apb_start(write, addr, write ? wdata : 32'(vif.apb_transfers * 32'h9e37_79b9), strb,
                    3'(vif.apb_transfers));
      expected = expected_waits(write);
      vif.apb_wait_ready(waits);
      if (waits != expected)
        $fatal(
            1,
            "apb: %0d wait states at address %h (PWRITE %b), expected %0d",
            waits,
            addr,
            write,
            expected
        );
      rdata = vif.prdata;
      error = vif.pslverr;
      vif.apb_end();
    endtask
  endclass

  // Testbench state shared with the pin-level modules
  lbist_cut cut;
  pin_state pins;

  // Functional side: cycles from o_quiesce_req to i_quiesce_ack, negative for never
  int quiesce_ack_delay = 6;

  // Withdraws the acknowledge while set
  bit quiesce_force_low;

  // Acknowledges as soon as the request is high, for an acknowledge at edge 1
  bit quiesce_ack_at_once;

  // Pin checks: the tester owns the path, expected settle and reset lengths
  bit tester_path;
  int expected_reset_cycles = 16;
  int expected_fall_settle = 4;

  // Set once the alarm has been injected on purpose
  bit alarm_injected;

  // Alarm injection request and its acknowledge
  bit alarm_request;
  bit alarm_done;

  // Upsets of the capture flops, served by the forced-fault module
  typedef enum int {
    UPSET_NONE,
    UPSET_SECOND_PULSE,
    UPSET_CAPTURE_ADD,
    UPSET_CAPTURE_DROP,
    UPSET_PENDING_QUIESCE,
    UPSET_PENDING_NEXT,
    UPSET_QUIESCE_REQUEST,
    UPSET_IDLE_BUSY,
    UPSET_IDLE_REQUEST
  } upset_e;

  upset_e upset_request = UPSET_NONE;

  // Session whose drain in NEXT the capture pending upset waits for, and the
  // cycle of that upset
  int upset_session;
  longint upset_cycle;
  bit upset_done;
  longint upset_alarm_cycle;

  // Flip of the clock controller's quiesce request at the falling edge of the
  // cycle in which it is idle again while the sequencer waits in RELEASE, and
  // what the forced-fault module saw at the edges after it (edge 1 ends the
  // cycle of the flip, 0 for not within QUIESCE_FLIP_EDGES)
  localparam int QUIESCE_FLIP_EDGES = 16;
  longint quiesce_flip_cycle;
  bit quiesce_flip_occ_idle;
  bit quiesce_flip_seq_release;
  bit quiesce_flip_seen;
  int quiesce_flip_req_low_edge;
  int quiesce_flip_busy_low_edge;
  int quiesce_flip_alarm_edge;
  int quiesce_flip_req_high_edges;
  int quiesce_flip_scan_en_edges;

  // Final compare flag of the sequencer, forced high by the forced-fault module
  bit compare_force_request;
  bit compare_force_done;

endpackage
