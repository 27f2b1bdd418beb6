// Control flop corruption that sets the fault detection alarm

module tb_lbist_fdm (
    input logic i_clk
);

  import sc_fdm_pkg::*;
  import sc_fdm_table_pkg::*;

  function automatic bit listed(logic [15:0] value);
    foreach (CWDEC_LEGAL[i]) if (16'(CWDEC_LEGAL[i]) == value) return 1'b1;
    return 1'b0;
  endfunction

  // Force the decoder's control opcode for one edge to a value that makes its
  // partition unlisted. The decoder is idle in LBIST, so only the alarm follows.
  always @(negedge i_clk) begin
    if (tb_lbist_pkg::alarm_request && !tb_lbist_pkg::alarm_done) begin
      fdm_cwdec_t cwdec;
      bit found;
      found = 1'b0;
      tb_lbist_pkg::alarm_injected = 1'b1;
      tb_lbist.u_dut.u_fault_check.fault_injected = 1'b1;
      cwdec = tb_lbist.u_dut.cw_fdm_state;
      for (int pick = 0; pick < 16 && !found; pick++) begin
        cwdec.ctl_op = 4'(pick);
        found = !listed(16'(cwdec));
      end
      if (!found) $fatal(1, "fdm: no unlisted value of the decoder partition to force");
      $display("fdm: forcing the decoder opcode to %h for one edge", cwdec.ctl_op);
      $assertoff;
      force tb_lbist.u_dut.u_cwdec.ctl_op_r = type (tb_lbist.u_dut.u_cwdec.ctl_op_r)'(cwdec.ctl_op);
      @(negedge i_clk);
      release tb_lbist.u_dut.u_cwdec.ctl_op_r;
      @(negedge i_clk);
      $asserton;
      tb_lbist_pkg::alarm_done = 1'b1;
    end
  end

  // Force the sequencer's final compare flag high for one edge between the
  // seed load and the final compare. The flag then holds itself until the
  // compare state takes it, so the decision comes before the session's own
  // signature is compared.
  always @(negedge i_clk) begin
    if (tb_lbist_pkg::compare_force_request && !tb_lbist_pkg::compare_force_done) begin
      if (!(tb_lbist.u_dut.u_lbist.u_seq.state_r inside {sc_lbist_pkg::LB_ST_SHIFT,
          sc_lbist_pkg::LB_ST_CAPTURE, sc_lbist_pkg::LB_ST_FLUSH}))
        $fatal(1, "fdm: final compare flag forced outside a load, capture or flush");
      if (tb_lbist.u_dut.u_lbist.u_seq.u_load.final_equal_valid_r)
        $fatal(1, "fdm: final compare flag already high before the force");
      tb_lbist_pkg::alarm_injected = 1'b1;
      tb_lbist.u_dut.u_fault_check.fault_injected = 1'b1;
      $display("fdm: forcing the final compare flag high for one edge at cycle %0d",
               tb_lbist_pkg::pins.cycle);
      $assertoff;
      force tb_lbist.u_dut.u_lbist.u_seq.u_load.final_equal_valid_r = 1'b1;
      @(negedge i_clk);
      release tb_lbist.u_dut.u_lbist.u_seq.u_load.final_equal_valid_r;
      @(negedge i_clk);
      $asserton;

      // Require the flag to hold itself after the release
      if (!tb_lbist.u_dut.u_lbist.u_seq.u_load.final_equal_valid_r)
        $fatal(1, "fdm: final compare flag fell again after the force");
      tb_lbist_pkg::compare_force_done = 1'b1;
    end
  end

  // Upset one capture flop by a write that it keeps until its next update:
  // flip the second-pulse flop at the first pulse of a window, raise the
  // sequencer's capture start in the cycle a capture completes, clear it in
  // the cycle of a capture request, or raise the capture pending flag while
  // no capture is requested (in QUIESCE, or in NEXT after a given session)
  bit capture_pulse_last = 1'b0;
  bit upset_applied;

  always @(negedge i_clk) begin
    upset_applied = 1'b0;
    if (!tb_lbist_pkg::upset_done) begin
      unique case (tb_lbist_pkg::upset_request)
        tb_lbist_pkg::UPSET_SECOND_PULSE: begin
          if (tb_lbist.u_dut.u_occ.capture_pulse_r && !capture_pulse_last) begin
            $assertoff;
            tb_lbist.u_dut.u_occ.second_pulse_r = !tb_lbist.u_dut.u_occ.second_pulse_r;
            upset_applied = 1'b1;
          end
        end
        tb_lbist_pkg::UPSET_CAPTURE_ADD: begin
          if (tb_lbist.u_dut.u_occ.capture_done_r && tb_lbist.u_dut.u_lbist.u_seq.u_load.capture_pending_r)
          begin
            $assertoff;
            tb_lbist.u_dut.u_lbist.u_seq.u_load.capture_start_r = 1'b1;
            upset_applied = 1'b1;
          end
        end
        tb_lbist_pkg::UPSET_CAPTURE_DROP: begin
          if (tb_lbist.u_dut.u_lbist.u_seq.u_load.capture_start_r) begin
            $assertoff;
            tb_lbist.u_dut.u_lbist.u_seq.u_load.capture_start_r = 1'b0;
            upset_applied = 1'b1;
          end
        end
        tb_lbist_pkg::UPSET_PENDING_QUIESCE: begin
          if (tb_lbist.u_dut.u_lbist.u_seq.state_r == sc_lbist_pkg::LB_ST_QUIESCE &&
              tb_lbist.u_dut.u_lbist.u_seq.request_r) begin
            $assertoff;
            tb_lbist.u_dut.u_lbist.u_seq.u_load.capture_pending_r = 1'b1;
            upset_applied = 1'b1;
          end
        end
        tb_lbist_pkg::UPSET_PENDING_NEXT: begin
          if (tb_lbist.u_dut.u_lbist.u_seq.state_r == sc_lbist_pkg::LB_ST_NEXT &&
              tb_lbist.u_dut.u_lbist.u_seq.session_started_r &&
              tb_lbist.u_dut.u_lbist.u_seq.session_r == 2'(tb_lbist_pkg::upset_session)) begin
            if (tb_lbist.u_dut.u_lbist.u_seq.u_load.capture_pending_r)
              $fatal(1, "fdm: capture pending already high in NEXT before the upset");
            $assertoff;
            tb_lbist.u_dut.u_lbist.u_seq.u_load.capture_pending_r = 1'b1;
            upset_applied = 1'b1;
          end
        end
        tb_lbist_pkg::UPSET_QUIESCE_REQUEST: begin
          if (tb_lbist.u_dut.u_occ.state_r == 4'b0000 && !tb_lbist.u_dut.u_occ.quiesce_req_r &&
              tb_lbist.u_dut.u_lbist.u_seq.state_r == sc_lbist_pkg::LB_ST_RELEASE) begin
            $assertoff;
            flip_quiesce_request();
            upset_applied = 1'b1;
          end
        end
        tb_lbist_pkg::UPSET_IDLE_BUSY, tb_lbist_pkg::UPSET_IDLE_REQUEST: begin
          if (tb_lbist.u_dut.u_lbist.u_seq.state_r == sc_lbist_pkg::LB_ST_IDLE &&
              tb_lbist.u_dut.u_occ.state_r == 4'b0000) begin
            $assertoff;
            tb_lbist_pkg::quiesce_flip_cycle = tb_lbist_pkg::pins.cycle;
            if (tb_lbist_pkg::upset_request == tb_lbist_pkg::UPSET_IDLE_BUSY)
              tb_lbist.u_dut.u_lbist.u_seq.busy_r = !tb_lbist.u_dut.u_lbist.u_seq.busy_r;
            else tb_lbist.u_dut.u_lbist.u_seq.request_r = !tb_lbist.u_dut.u_lbist.u_seq.request_r;
            upset_applied = 1'b1;
          end
        end
        default: ;
      endcase
    end
    capture_pulse_last = tb_lbist.u_dut.u_occ.capture_pulse_r;

    if (upset_applied) begin
      $display("fdm: upset %s at cycle %0d", tb_lbist_pkg::upset_request.name(),
               tb_lbist_pkg::pins.cycle);
      if (tb_lbist_pkg::upset_request inside {tb_lbist_pkg::UPSET_QUIESCE_REQUEST,
                                              tb_lbist_pkg::UPSET_IDLE_BUSY,
                                              tb_lbist_pkg::UPSET_IDLE_REQUEST}) begin
        tb_lbist_pkg::alarm_injected = 1'b1;
        watch_quiesce_flip();
        $asserton;
      end else if (tb_lbist_pkg::upset_request inside {tb_lbist_pkg::UPSET_PENDING_QUIESCE,
                                                       tb_lbist_pkg::UPSET_PENDING_NEXT}) begin
        // Leave the CUT checks strict, as the flag starts no capture
        tb_lbist_pkg::upset_cycle = tb_lbist_pkg::pins.cycle;
        repeat (2) @(negedge i_clk);
        $asserton;
      end else if (tb_lbist_pkg::upset_request == tb_lbist_pkg::UPSET_CAPTURE_DROP) begin
        tb_lbist_pkg::cut.upset_seen = 1'b1;
        repeat (2) @(negedge i_clk);
        $asserton;
      end else begin
        tb_lbist_pkg::cut.upset_seen = 1'b1;
        tb_lbist_pkg::alarm_injected = 1'b1;
        check_alarm_after_window(tb_lbist_pkg::upset_request == tb_lbist_pkg::UPSET_SECOND_PULSE);
        $asserton;
      end
      tb_lbist_pkg::upset_done = 1'b1;
    end
  end

  // Flip the quiesce request flop and note the cycle and where the clock
  // controller and the sequencer stand
  task automatic flip_quiesce_request();
    tb_lbist_pkg::quiesce_flip_cycle = tb_lbist_pkg::pins.cycle;
    tb_lbist_pkg::quiesce_flip_occ_idle = tb_lbist.u_dut.u_occ.state_r == 4'b0000 &&
        tb_lbist.u_dut.u_occ.holder_r == sc_pkg::OWNER_NONE;
    tb_lbist_pkg::quiesce_flip_seq_release =
        tb_lbist.u_dut.u_lbist.u_seq.state_r == sc_lbist_pkg::LB_ST_RELEASE;
    tb_lbist.u_dut.u_occ.quiesce_req_r = !tb_lbist.u_dut.u_occ.quiesce_req_r;
    #1ns;
    tb_lbist_pkg::quiesce_flip_seen = tb_lbist.u_dut.o_quiesce_req;
  endtask

  // Find the first edges after the flip at which o_quiesce_req is low, the
  // busy flag behind STATUS.BUSY is low and the alarm is set, and count the
  // edges after which o_quiesce_req or o_scan_en is high
  task automatic watch_quiesce_flip();
    tb_lbist_pkg::quiesce_flip_req_low_edge   = 0;
    tb_lbist_pkg::quiesce_flip_busy_low_edge  = 0;
    tb_lbist_pkg::quiesce_flip_alarm_edge     = 0;
    tb_lbist_pkg::quiesce_flip_req_high_edges = 0;
    tb_lbist_pkg::quiesce_flip_scan_en_edges  = 0;
    for (int edge_index = 1; edge_index <= tb_lbist_pkg::QUIESCE_FLIP_EDGES; edge_index++) begin
      @(posedge i_clk);
      #1ns;
      if (tb_lbist_pkg::quiesce_flip_req_low_edge == 0 && !tb_lbist.u_dut.o_quiesce_req)
        tb_lbist_pkg::quiesce_flip_req_low_edge = edge_index;
      if (tb_lbist_pkg::quiesce_flip_busy_low_edge == 0 && !tb_lbist.u_dut.u_lbist.busy)
        tb_lbist_pkg::quiesce_flip_busy_low_edge = edge_index;
      if (tb_lbist_pkg::quiesce_flip_alarm_edge == 0 && tb_lbist.u_dut.alarm)
        tb_lbist_pkg::quiesce_flip_alarm_edge = edge_index;
      if (tb_lbist.u_dut.o_quiesce_req) tb_lbist_pkg::quiesce_flip_req_high_edges++;
      if (tb_lbist.u_dut.o_scan_en) tb_lbist_pkg::quiesce_flip_scan_en_edges++;
    end
  endtask

  // The alarm rises at the second edge after the edge that closes the capture window
  task automatic check_alarm_after_window(bit window_open);
    longint close_cycle;
    int unsigned waited;
    close_cycle = -1;
    waited = 0;
    while (close_cycle < 0) begin
      @(posedge i_clk);
      #1ns;
      if (++waited > 200) $fatal(1, "fdm: no capture window closed after the upset");
      if (!window_open) begin
        window_open = !tb_lbist.u_dut.o_scan_en;
      end else if (tb_lbist.u_dut.o_scan_en || !tb_lbist.u_dut.o_quiesce_req ||
                   !tb_lbist.u_dut.o_cut_rst_n) begin
        close_cycle = tb_lbist_pkg::pins.cycle;
      end
      if (tb_lbist.u_dut.alarm) $fatal(1, "fdm: alarm before the capture window closed");
    end
    @(posedge i_clk);
    #1ns;
    if (tb_lbist.u_dut.alarm) $fatal(1, "fdm: alarm one edge after the capture window closed");
    @(posedge i_clk);
    #1ns;
    if (!tb_lbist.u_dut.alarm) $fatal(1, "fdm: no alarm two edges after the capture window closed");
    tb_lbist_pkg::upset_alarm_cycle = tb_lbist_pkg::pins.cycle;
    $display("fdm: window closed at cycle %0d, alarm at cycle %0d", close_cycle,
             tb_lbist_pkg::upset_alarm_cycle);
  endtask

endmodule
