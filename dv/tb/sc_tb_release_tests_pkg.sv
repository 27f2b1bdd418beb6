// Path release tests

package sc_tb_release_tests_pkg;
  import sc_pkg::*;
  import sc_model_pkg::*;
  import sc_tb_pkg::*;
  import sc_tap_bfm_pkg::*;
  import sc_tb_tests_pkg::*;
  import sc_tb_rx_tests_pkg::*;
  import sc_tb_cw_tests_pkg::*;

  class release_test extends cw_test;
    localparam int RELEASE_LOAD_LENGTH = 2;
    localparam int RELEASE_WARMUP = 6;
    localparam logic [31:0] RELEASE_SINGLE = 32'h0000_002f;
    localparam logic [31:0] RELEASE_DOUBLE = 32'h0000_012f;
    localparam int RELEASE_PATTERNS = 3;
    localparam int RELEASE_IDLES = 24;
    localparam int RELEASE_MARGIN = 4;
    localparam int RELEASE_LATE = 400;
    localparam int RELEASE_TIMEOUT = 4000;

    // Shifts and capture windows seen at the pins
    bit release_watch;
    longint release_edge;
    realtime release_period;
    longint shift_edge[$];
    realtime shift_time[$];
    int window_pulses[$];
    longint scan_en_fall_edge;

    // Measured by the calibration point of a sweep: cycles from the anchor
    // shift to the last load shift, time from the first TCK edge to
    // Update-DR, and cycles from Update-DR to the fall of o_scan_en
    longint target_distance;
    realtime update_lead;
    int write_latency;

    // Outcome of the last point
    int point_windows;
    int point_count;
    realtime point_update;
    int point_errors;
    string release_failures[$];

    function new(virtual sc_top_if vif, tap_bfm tap, bit long_chains, int lengths[NUM_CHAINS]);
      super.new(vif, tap, long_chains, lengths);
      release_watch = 1'b0;
      release_edge  = 0;
    endfunction

    virtual task run_more(input string name);
      case (name)
        "release_sweep": test_release_sweep();
        default: super.run_more(name);
      endcase
    endtask

    // Count shift pulses and capture windows while the tester holds the path.
    // A capture pulse is a CUT pulse with o_scan_en low after the first shift
    // of the ownership, so the pass-through clock before the acknowledge is
    // not taken for one.
    task release_monitor();
      logic scan_en_low_phase;
      bit in_test;
      bit in_window;
      logic scan_en_seen;
      realtime edge_time;
      scan_en_seen = 1'b0;
      in_test = 1'b0;
      in_window = 1'b0;
      edge_time = 0;
      forever begin
        @(negedge vif.clk);
        scan_en_low_phase = vif.scan_en;
        @(posedge vif.clk);
        release_period = $realtime - edge_time;
        edge_time = $realtime;
        release_edge++;
        #3ns;
        if (release_watch && scan_en_seen === 1'b1 && vif.scan_en === 1'b0)
          scan_en_fall_edge = release_edge;
        scan_en_seen = vif.scan_en;
        if (!release_watch || vif.quiesce_req !== 1'b1) begin
          in_test   = 1'b0;
          in_window = 1'b0;
        end else if (vif.cut_clk === 1'b1) begin
          if (scan_en_low_phase === 1'b1) begin
            in_test   = 1'b1;
            in_window = 1'b0;
            shift_edge.push_back(release_edge);
            shift_time.push_back(edge_time);
          end else if (in_test) begin
            if (!in_window) window_pulses.push_back(0);
            in_window = 1'b1;
            window_pulses[window_pulses.size()-1] += 1;
          end
        end
      end
    endtask

    // Start from zero chains, as the model does, because a load of two
    // shifts leaves most cells of the CUT as they were
    function void zero_chains();
      foreach (cut.store[c]) begin
        cut.store[c]   = '0;
        cut.unknown[c] = '0;
      end
    endfunction

    // Queue the patterns of one point in the model and the channel driver
    task release_stream(input bit codeword);
      if (codeword) begin
        add_chain_frame(0, RELEASE_PATTERNS, ENDING_CRC);
        if (stream_violations() != 0)
          $fatal(1, "%s: the chain frame breaks the rate rule", test_name);
        sc_model_build_idle(RELEASE_IDLES);
        cw_send_loads(RELEASE_PATTERNS);
      end else begin
        for (int p = 0; p < RELEASE_PATTERNS; p++) begin
          add_linear(MODEL_MASK_HOLD, int'(seed_base) + p, 0);
          sc_model_build_idle(RELEASE_IDLES);
        end
        send();
        if (sb.capture_count != RELEASE_PATTERNS || sb.load_error_count != 0)
          $fatal(
              1,
              "%s: the model captured %0d of %0d patterns",
              test_name,
              sb.capture_count,
              RELEASE_PATTERNS
          );
      end
    endtask

    // One point of a sweep: take the path, hold a CTRL write of CHAN_EN alone
    // in Pause-DR, send the patterns and let Update-DR fall update_after past
    // the last load shift of the next to last pattern. Then wait for the
    // release and compare the capture count with the windows at the pins.
    task release_point(input bit codeword, input logic [31:0] capture, input realtime update_after,
                       input string label);
      localparam int AnchorShift = RELEASE_PATTERNS - 1;
      status_t status;
      realtime start;
      realtime anchor_time;
      realtime called;
      longint anchor_edge;
      longint update_edge;
      int cycles;
      int expected_pulses;
      bit error;
      start_test();
      zero_chains();
      load_length = RELEASE_LOAD_LENGTH;
      capture_config = capture;
      expected_pulses = capture[8] ? 2 : 1;
      take_path(1'b1, RELEASE_LOAD_LENGTH, RELEASE_WARMUP);
      tap.access_pause(IR_CONFIG, {2'b01, CFG_CTRL, CTRL_CHAN_EN});

      // Send the patterns and find the anchor shift
      shift_edge.delete();
      shift_time.delete();
      window_pulses.delete();
      scan_en_fall_edge = -1;
      release_watch = 1'b1;
      release_stream(codeword);
      cycles = 0;
      while (shift_edge.size() < RELEASE_LOAD_LENGTH * AnchorShift) begin
        @(posedge vif.clk);
        if (++cycles > RELEASE_TIMEOUT)
          $fatal(
              1, "%s: %s: %0d shifts after %0d cycles", test_name, label, shift_edge.size(), cycles
          );
      end
      anchor_edge = shift_edge[RELEASE_LOAD_LENGTH*AnchorShift-1];
      anchor_time = shift_time[RELEASE_LOAD_LENGTH*AnchorShift-1];

      // Update-DR at its time
      start = anchor_time + update_after - update_lead;
      if (start < $realtime)
        $fatal(
            1,
            "%s: %s: Update-DR %0t past the anchor shift comes too early",
            test_name,
            label,
            update_after
        );
      #(start - $realtime);
      called = $realtime;
      tap.pause_update(point_update);
      point_update -= anchor_time;
      update_edge = anchor_edge + longint'($floor(point_update / release_period));
      if (update_lead == 0) update_lead = point_update - (called - anchor_time);
      tap.access_finish(IR_CONFIG, error);
      if (error) $fatal(1, "%s: %s: the CTRL write was refused", test_name, label);

      // Wait for the release
      cycles = 0;
      while (vif.quiesce_req !== 1'b0) begin
        @(posedge vif.clk);
        if (++cycles > RELEASE_TIMEOUT)
          $fatal(
              1,
              "%s: %s: o_quiesce_req still high %0d cycles after the write",
              test_name,
              label,
              cycles
          );
      end
      repeat (4) @(posedge vif.clk);
      release_watch = 1'b0;
      chan.flush();

      // Capture count against the windows at the pins
      read_status(status);
      point_windows = window_pulses.size();
      point_count   = int'(status.capture_count);
      point_errors  = 0;
      if (!status.core_ready || status.owned) begin
        $display("%s: %s: core ready %b owned %b after the release", test_name, label,
                 status.core_ready, status.owned);
        point_errors++;
      end
      if (point_count != point_windows) begin
        $display("%s: %s: STATUS capture count %0d, the CUT got %0d capture windows", test_name,
                 label, point_count, point_windows);
        point_errors++;
      end
      foreach (window_pulses[w]) begin
        if (window_pulses[w] != expected_pulses) begin
          $display("%s: %s: capture window %0d has %0d pulses, expected %0d", test_name, label, w,
                   window_pulses[w], expected_pulses);
          point_errors++;
        end
      end
      if (point_windows < RELEASE_PATTERNS - 1 || point_windows > RELEASE_PATTERNS) begin
        $display("%s: %s: %0d capture windows, expected %0d or %0d", test_name, label,
                 point_windows, RELEASE_PATTERNS - 1, RELEASE_PATTERNS);
        point_errors++;
      end

      // The CUT model compares each window's load with the model's loads in order
      if (cut.checked_loads != point_windows)
        $fatal(
            1,
            "%s: %s: %0d loads checked for %0d windows",
            test_name,
            label,
            cut.checked_loads,
            point_windows
        );

      // The target's last load shift, where it came, keeps its distance from the anchor
      if (target_distance >= 0 && shift_edge.size() >= RELEASE_LOAD_LENGTH * RELEASE_PATTERNS &&
          shift_edge[RELEASE_LOAD_LENGTH*RELEASE_PATTERNS-1] - anchor_edge != target_distance)
        $fatal(
            1,
            "%s: %s: last load shift %0d cycles after the anchor, calibrated %0d",
            test_name,
            label,
            shift_edge[RELEASE_LOAD_LENGTH*RELEASE_PATTERNS-1] - anchor_edge,
            target_distance
        );
      if (target_distance < 0) begin
        if (shift_edge.size() < RELEASE_LOAD_LENGTH * RELEASE_PATTERNS)
          $fatal(1, "%s: %s: %0d shifts in the calibration", test_name, label, shift_edge.size());
        target_distance = shift_edge[RELEASE_LOAD_LENGTH*RELEASE_PATTERNS-1] - anchor_edge;
        if (scan_en_fall_edge <= update_edge)
          $fatal(1, "%s: %s: o_scan_en did not fall after Update-DR", test_name, label);
        write_latency = int'(scan_en_fall_edge - update_edge);
      end
      if (point_errors != 0) release_failures.push_back(label);
    endtask

    // Sweep Update-DR cycle by cycle, so that the CTRL write reaches the core
    // in every cycle from before the last load shift of the last pattern to
    // past its capture window (FALL_SETTLE, the pulses and RISE_SETTLE)
    task release_sweep(input bit codeword, input logic [31:0] capture);
      string kind;
      int seen[int];
      int failures_before;
      int window;
      int first;
      int last;
      kind = $sformatf(
          "%s, %s",
          codeword ? string'("CODEWORD") : string'("LINEAR"),
          capture[8] ? string'("double pulse") : string'("single pulse")
      );
      $display("%s: %s: sweep at L = %0d, W = %0d, FALL_SETTLE %0d, RISE_SETTLE %0d", test_name,
               kind, RELEASE_LOAD_LENGTH, RELEASE_WARMUP, capture[3:0], capture[7:4]);

      // Calibrate with a release after every capture
      target_distance = -1;
      update_lead = 0;
      release_point(codeword, capture, RELEASE_LATE * release_period, $sformatf(
                    "%s, calibration", kind));
      if (point_windows != RELEASE_PATTERNS || point_count != RELEASE_PATTERNS)
        $fatal(
            1,
            "%s: %s: calibration: %0d windows, capture count %0d, expected %0d",
            test_name,
            kind,
            point_windows,
            point_count,
            RELEASE_PATTERNS
        );
      $display(
          "%s: %s: last load shift %0d cycles after the anchor shift, o_scan_en falls %0d cycles after Update-DR",
          test_name, kind, target_distance, write_latency);

      // Place the sweep by the latency of the write
      window = int'(capture[3:0]) + (capture[8] ? 2 : 1) + int'(capture[7:4]);
      first = -RELEASE_MARGIN - write_latency;
      last = window + RELEASE_MARGIN - write_latency;

      // Each point on its own, with Update-DR a third of a cycle after an edge
      failures_before = release_failures.size();
      for (int offset = first; offset <= last; offset++) begin
        string   label;
        realtime delay;
        label = $sformatf("%s, write %0d cycles after the last load shift", kind,
                          offset + write_latency);
        delay = real'(int'(target_distance) + offset) * release_period + release_period / 3;
        release_point(codeword, capture, delay, label);
        seen[point_windows] = 1;
        $display("%s: %s: %0d capture windows, STATUS capture count %0d%s", test_name, label,
                 point_windows, point_count,
                 point_errors != 0 ? string'(", MISMATCH") : string'(""));
      end

      // The sweep must cross the capture decision
      if (!seen.exists(RELEASE_PATTERNS - 1) || !seen.exists(RELEASE_PATTERNS))
        $fatal(
            1,
            "%s: %s: the sweep does not cross the capture decision of pattern %0d",
            test_name,
            kind,
            RELEASE_PATTERNS - 1
        );
      $display("%s: %s: %0d points, %0d failed", test_name, kind, last - first + 1,
               release_failures.size() - failures_before);
    endtask

    // CTRL.ATE_EN cleared around the last capture decision of a stream
    task test_release_sweep();
      load_report_interval = 1000;
      fork
        release_monitor();
      join_none
      repeat (4) @(posedge vif.clk);
      release_sweep(1'b0, RELEASE_SINGLE);
      release_sweep(1'b0, RELEASE_DOUBLE);
      release_sweep(1'b1, RELEASE_SINGLE);
      release_sweep(1'b1, RELEASE_DOUBLE);
      if (release_failures.size() != 0) begin
        foreach (release_failures[i]) $display("%s: failed: %s", test_name, release_failures[i]);
        $fatal(1, "%s: capture count and capture windows differ in %0d releases", test_name,
               release_failures.size());
      end
      $display("%s: capture count equals the capture windows in every release", test_name);
    endtask

  endclass

endpackage
