// Fault detection unit

module sc_fdm
  import sc_pkg::*;
  import sc_lbist_pkg::LB_PARITY_BITS;
  import sc_fdm_pkg::*;
  import sc_fdm_table_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Partitions
    input fdm_lpct_t  i_lpct_state,
    input fdm_occ_t   i_occ_state,
    input fdm_cwdec_t i_cwdec_state,
    input fdm_lbist_t i_lbist_state,

    // Parity checks
    input logic [               5:0] i_cfg_parity_error,
    input logic [  DICT_ENTRIES-1:0] i_dict_parity_error,
    input logic                      i_mask_parity_error,
    input logic [LB_PARITY_BITS-1:0] i_lbist_parity_error,

    // Capture pulse count check, already registered
    input logic i_capture_error,

    // Disagreement of the two CUT reset timers
    input logic i_timer_error,

    // Parity of the instrument network's update cells, synchronized
    input logic i_ijtag_parity_error,

    output logic o_alarm
);

  logic [NUM_PARTITIONS-1:0] legal;
  logic [NUM_PARTITIONS-1:0] illegal_r;
  logic                      parity_error_r;
  logic                      alarm_r;

  // Check every partition against its reachable values
  sc_fdm_part #(
      .WIDTH(RX_FRAME_WIDTH),
      .COUNT(RX_FRAME_COUNT),
      .LEGAL(RX_FRAME_LEGAL)
  ) u_rx_frame (
      .i_value(i_lpct_state.rx.frame),
      .o_legal(legal[PART_RX_FRAME])
  );

  sc_fdm_part #(
      .WIDTH(RX_DECODE_WIDTH),
      .COUNT(RX_DECODE_COUNT),
      .LEGAL(RX_DECODE_LEGAL)
  ) u_rx_decode (
      .i_value(i_lpct_state.rx.decode),
      .o_legal(legal[PART_RX_DECODE])
  );

  sc_fdm_part #(
      .WIDTH(SEQ_LOAD_WIDTH),
      .COUNT(SEQ_LOAD_COUNT),
      .LEGAL(SEQ_LOAD_LEGAL)
  ) u_seq_load (
      .i_value(i_lpct_state.seq.load),
      .o_legal(legal[PART_SEQ_LOAD])
  );

  sc_fdm_part #(
      .WIDTH(SEQ_CAPTURE_WIDTH),
      .COUNT(SEQ_CAPTURE_COUNT),
      .LEGAL(SEQ_CAPTURE_LEGAL)
  ) u_seq_capture (
      .i_value(i_lpct_state.seq.capture),
      .o_legal(legal[PART_SEQ_CAPTURE])
  );

  sc_fdm_part #(
      .WIDTH(CTL_WIDTH),
      .COUNT(CTL_COUNT),
      .LEGAL(CTL_LEGAL)
  ) u_ctl (
      .i_value(i_lpct_state.ctl),
      .o_legal(legal[PART_CTL])
  );

  sc_fdm_part #(
      .WIDTH(REGS_WIDTH),
      .COUNT(REGS_COUNT),
      .LEGAL(REGS_LEGAL)
  ) u_regs (
      .i_value(i_lpct_state.regs),
      .o_legal(legal[PART_REGS])
  );

  sc_fdm_part #(
      .WIDTH(SRC_WIDTH),
      .COUNT(SRC_COUNT),
      .LEGAL(SRC_LEGAL)
  ) u_src (
      .i_value(i_lpct_state.src),
      .o_legal(legal[PART_SRC])
  );

  sc_fdm_part #(
      .WIDTH(SLICE_WIDTH),
      .COUNT(SLICE_COUNT),
      .LEGAL(SLICE_LEGAL)
  ) u_slice (
      .i_value(i_lpct_state.slice),
      .o_legal(legal[PART_SLICE])
  );

  sc_fdm_part #(
      .WIDTH(OCC_OWNER_WIDTH),
      .COUNT(OCC_OWNER_COUNT),
      .LEGAL(OCC_OWNER_LEGAL)
  ) u_occ_owner (
      .i_value(i_occ_state.owner),
      .o_legal(legal[PART_OCC_OWNER])
  );

  sc_fdm_part #(
      .WIDTH(OCC_PULSE_WIDTH),
      .COUNT(OCC_PULSE_COUNT),
      .LEGAL(OCC_PULSE_LEGAL)
  ) u_occ_pulse (
      .i_value(i_occ_state.pulse),
      .o_legal(legal[PART_OCC_PULSE])
  );

  sc_fdm_part #(
      .WIDTH(CWDEC_WIDTH),
      .COUNT(CWDEC_COUNT),
      .LEGAL(CWDEC_LEGAL)
  ) u_cwdec (
      .i_value(i_cwdec_state),
      .o_legal(legal[PART_CWDEC])
  );

  sc_fdm_part #(
      .WIDTH(LB_RUN_WIDTH),
      .COUNT(LB_RUN_COUNT),
      .LEGAL(LB_RUN_LEGAL)
  ) u_lb_run (
      .i_value(i_lbist_state.seq.run),
      .o_legal(legal[PART_LB_RUN])
  );

  sc_fdm_part #(
      .WIDTH(LB_SESSION_WIDTH),
      .COUNT(LB_SESSION_COUNT),
      .LEGAL(LB_SESSION_LEGAL)
  ) u_lb_session (
      .i_value(i_lbist_state.seq.session),
      .o_legal(legal[PART_LB_SESSION])
  );

  sc_fdm_part #(
      .WIDTH(LB_CAPTURE_WIDTH),
      .COUNT(LB_CAPTURE_COUNT),
      .LEGAL(LB_CAPTURE_LEGAL)
  ) u_lb_capture (
      .i_value(i_lbist_state.seq.capture),
      .o_legal(legal[PART_LB_CAPTURE])
  );

  sc_fdm_part #(
      .WIDTH(LB_LOAD_WIDTH),
      .COUNT(LB_LOAD_COUNT),
      .LEGAL(LB_LOAD_LEGAL)
  ) u_lb_load (
      .i_value(i_lbist_state.seq.load),
      .o_legal(legal[PART_LB_LOAD])
  );

  sc_fdm_part #(
      .WIDTH(LB_COMPARE_WIDTH),
      .COUNT(LB_COMPARE_COUNT),
      .LEGAL(LB_COMPARE_LEGAL)
  ) u_lb_compare (
      .i_value(i_lbist_state.seq.compare),
      .o_legal(legal[PART_LB_COMPARE])
  );

  sc_fdm_part #(
      .WIDTH(LB_CONTROL_WIDTH),
      .COUNT(LB_CONTROL_COUNT),
      .LEGAL(LB_CONTROL_LEGAL)
  ) u_lb_control (
      .i_value(i_lbist_state.regs.control),
      .o_legal(legal[PART_LB_CONTROL])
  );

  sc_fdm_part #(
      .WIDTH(LB_TAP_WIDTH),
      .COUNT(LB_TAP_COUNT),
      .LEGAL(LB_TAP_LEGAL)
  ) u_lb_tap (
      .i_value(i_lbist_state.regs.tap),
      .o_legal(legal[PART_LB_TAP])
  );

  sc_fdm_part #(
      .WIDTH(LB_PREFETCH_WIDTH),
      .COUNT(LB_PREFETCH_COUNT),
      .LEGAL(LB_PREFETCH_LEGAL)
  ) u_lb_prefetch (
      .i_value(i_lbist_state.regs.prefetch),
      .o_legal(legal[PART_LB_PREFETCH])
  );

  sc_fdm_part #(
      .WIDTH(LB_RESULT_HI_WIDTH),
      .COUNT(LB_RESULT_HI_COUNT),
      .LEGAL(LB_RESULT_HI_LEGAL)
  ) u_lb_result_hi (
      .i_value(i_lbist_state.regs.results_hi),
      .o_legal(legal[PART_LB_RESULT_HI])
  );

  sc_fdm_part #(
      .WIDTH(LB_RESULT_LO_WIDTH),
      .COUNT(LB_RESULT_LO_COUNT),
      .LEGAL(LB_RESULT_LO_LEGAL)
  ) u_lb_result_lo (
      .i_value(i_lbist_state.regs.results_lo),
      .o_legal(legal[PART_LB_RESULT_LO])
  );

  // Register the check results, then latch the alarm until the core reset.
  // The capture check has its own register, so it goes to the alarm directly.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      illegal_r      <= '0;
      parity_error_r <= 1'b0;
      alarm_r        <= 1'b0;
    end else begin
      illegal_r <= ~legal;
      parity_error_r <= (|i_cfg_parity_error) | (|i_dict_parity_error) | i_mask_parity_error |
          (|i_lbist_parity_error) | i_timer_error | i_ijtag_parity_error;
      alarm_r <= alarm_r | (|illegal_r) | parity_error_r | i_capture_error;
    end
  end

  assign o_alarm = alarm_r;

  // Check the partition widths against the table
  localparam int unsigned WIDTHS[NUM_PARTITIONS] = '{
      $bits(fdm_rx_frame_t),
      $bits(fdm_rx_decode_t),
      $bits(fdm_seq_load_t),
      $bits(fdm_seq_capture_t),
      $bits(fdm_ctl_t),
      $bits(fdm_regs_t),
      $bits(fdm_src_t),
      $bits(fdm_slice_t),
      $bits(fdm_occ_owner_t),
      $bits(fdm_occ_pulse_t),
      $bits(fdm_cwdec_t),
      $bits(fdm_lb_run_t),
      $bits(fdm_lb_session_t),
      $bits(fdm_lb_capture_t),
      $bits(fdm_lb_load_t),
      $bits(fdm_lb_compare_t),
      $bits(fdm_lb_control_t),
      $bits(fdm_lb_tap_t),
      $bits(fdm_lb_prefetch_t),
      $bits(fdm_lb_results_t),
      $bits(fdm_lb_results_t)
  };
  localparam int unsigned TABLE_WIDTHS[NUM_PARTITIONS] = '{
      RX_FRAME_WIDTH,
      RX_DECODE_WIDTH,
      SEQ_LOAD_WIDTH,
      SEQ_CAPTURE_WIDTH,
      CTL_WIDTH,
      REGS_WIDTH,
      SRC_WIDTH,
      SLICE_WIDTH,
      OCC_OWNER_WIDTH,
      OCC_PULSE_WIDTH,
      CWDEC_WIDTH,
      LB_RUN_WIDTH,
      LB_SESSION_WIDTH,
      LB_CAPTURE_WIDTH,
      LB_LOAD_WIDTH,
      LB_COMPARE_WIDTH,
      LB_CONTROL_WIDTH,
      LB_TAP_WIDTH,
      LB_PREFETCH_WIDTH,
      LB_RESULT_HI_WIDTH,
      LB_RESULT_LO_WIDTH
  };

  for (genvar part = 0; part < NUM_PARTITIONS; part++) begin : g_width
    if (WIDTHS[part] != TABLE_WIDTHS[part]) begin : g_bad_table
      $error("partition %0d differs from sc_fdm_table_pkg, run make fdm-table", part);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_alarm_latched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alarm_r |=> alarm_r);

  a_alarm_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !alarm_r ##1 alarm_r |-> $past(
      |illegal_r || parity_error_r || i_capture_error
  ));

  a_alarm_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (~legal != '0) |-> ##2 alarm_r);
`endif

endmodule
