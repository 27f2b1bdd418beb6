// Fault detection unit

module sc_fdm
  import sc_pkg::*;
  import sc_lbist_pkg::LB_PARITY_BITS;
  import sc_fdm_pkg::*;
  import sc_fdm_table_pkg::*;
  import sc_mbist_pkg::NUM_MEMS;
  import sc_mbist_pkg::MEM_INDEX_WIDTH;
  import sc_mbist_pkg::ELEMENT_INDEX_WIDTH;
  import sc_mbist_pkg::OP_INDEX_WIDTH;
  import sc_mbist_pkg::SPARE_IOS;
  import sc_mbist_pkg::SPARE_ROWS;
  import sc_mbist_pkg::mem_result_e;
  import sc_mbist_seq_pkg::seq_state_e;
  import sc_mbist_bira_pkg::bira_sub_state_t;
  import sc_mbist_fuse_pkg::fdm_fuse_read_t;
  import sc_mbist_regs_pkg::MB_CHECK_BITS;
  import sc_mbist_regs_pkg::mb_regs_fdm_t;
  import sc_mbist_ctl_pkg::fdm_mbist_ctl_run_t;
  import sc_mbist_ctl_pkg::fdm_mbist_t;
(
    input logic i_clk,
    input logic i_rst_n,

    // Partitions
    input fdm_lpct_t  i_lpct_state,
    input fdm_occ_t   i_occ_state,
    input fdm_cwdec_t i_cwdec_state,
    input fdm_lbist_t i_lbist_state,
    input fdm_mbist_t i_mbist_state,

    // Parity checks
    input logic [               5:0] i_cfg_parity_error,
    input logic [  DICT_ENTRIES-1:0] i_dict_parity_error,
    input logic                      i_mask_parity_error,
    input logic [LB_PARITY_BITS-1:0] i_lbist_parity_error,
    input logic [ MB_CHECK_BITS-1:0] i_mbist_parity_error,

    // Capture pulse count check, already registered
    input logic i_capture_error,

    // Disagreement of the two CUT reset timers
    input logic i_timer_error,

    // Parity of the instrument network's update cells, synchronized
    input logic i_ijtag_parity_error,

    output logic o_alarm
);

  // Memory BIST partitions made of fields of several flop groups
  localparam int unsigned MB_RESULT_BITS = $bits(mem_result_e);
  localparam int unsigned MB_CTL_MEM_BITS = 4 + MB_RESULT_BITS + 1;
  localparam int unsigned MB_SEQ_STATE_BITS = $bits(seq_state_e);
  localparam int unsigned MB_SEQ_RUN_BITS = MB_SEQ_STATE_BITS + MEM_INDEX_WIDTH + NUM_MEMS;
  localparam int unsigned MB_SEQ_STEP_BITS = ELEMENT_INDEX_WIDTH + OP_INDEX_WIDTH + 4;
  localparam int unsigned MB_SEQ_SELECT_BITS = NUM_MEMS + 2;
  localparam int unsigned MB_SUB_BITS = $bits(bira_sub_state_t);
  localparam int unsigned MB_BIRA_ROWS_BITS = SPARE_ROWS + MB_SUB_BITS;
  localparam int unsigned MB_BIRA_IOS_BITS = SPARE_IOS + MB_SUB_BITS;
  localparam int unsigned MB_BIRA_PAIR_BITS = 2 * MB_SUB_BITS;

  logic [    NUM_PARTITIONS-1:0]                      legal;
  logic [    NUM_PARTITIONS-1:0]                      illegal_r;
  logic                                               parity_error_r;
  logic                                               alarm_r;

  logic [          NUM_MEMS-1:0][MB_CTL_MEM_BITS-1:0] mb_ctl_mem;
  logic [   MB_SEQ_RUN_BITS-1:0]                      mb_seq_run;
  logic [  MB_SEQ_STEP_BITS-1:0]                      mb_seq_step;
  logic [MB_SEQ_SELECT_BITS-1:0]                      mb_seq_select;
  logic [ MB_BIRA_ROWS_BITS-1:0]                      mb_bira_rows;
  logic [  MB_BIRA_IOS_BITS-1:0]                      mb_bira_ios;
  logic [ MB_BIRA_PAIR_BITS-1:0]                      mb_bira_sub43;
  logic [ MB_BIRA_PAIR_BITS-1:0]                      mb_bira_sub21;
  logic                                               unused_mbist;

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

  // Check the memory BIST run control
  sc_fdm_part #(
      .WIDTH(MB_CTL_RUN_WIDTH),
      .COUNT(MB_CTL_RUN_COUNT),
      .LEGAL(MB_CTL_RUN_LEGAL)
  ) u_mb_ctl_run (
      .i_value(i_mbist_state.core.ctl.run),
      .o_legal(legal[PART_MB_CTL_RUN])
  );

  // Gather the run flags and the result of each memory
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mb_ctl_mem
    assign mb_ctl_mem[m] = {
      i_mbist_state.core.ctl.mem.selected[m],
      i_mbist_state.core.ctl.mem.tested[m],
      i_mbist_state.core.ctl.mem.failed[m],
      i_mbist_state.core.ctl.mem.verify_select[m],
      i_mbist_state.core.ctl.result.result[m],
      i_mbist_state.core.ctl.result.overflow[m]
    };
  end

  sc_fdm_part #(
      .WIDTH(MB_CTL_MEM0_WIDTH),
      .COUNT(MB_CTL_MEM0_COUNT),
      .LEGAL(MB_CTL_MEM0_LEGAL)
  ) u_mb_ctl_mem0 (
      .i_value(mb_ctl_mem[0]),
      .o_legal(legal[PART_MB_CTL_MEM0])
  );

  sc_fdm_part #(
      .WIDTH(MB_CTL_MEM1_WIDTH),
      .COUNT(MB_CTL_MEM1_COUNT),
      .LEGAL(MB_CTL_MEM1_LEGAL)
  ) u_mb_ctl_mem1 (
      .i_value(mb_ctl_mem[1]),
      .o_legal(legal[PART_MB_CTL_MEM1])
  );

  sc_fdm_part #(
      .WIDTH(MB_CTL_MEM2_WIDTH),
      .COUNT(MB_CTL_MEM2_COUNT),
      .LEGAL(MB_CTL_MEM2_LEGAL)
  ) u_mb_ctl_mem2 (
      .i_value(mb_ctl_mem[2]),
      .o_legal(legal[PART_MB_CTL_MEM2])
  );

  sc_fdm_part #(
      .WIDTH(MB_CTL_MEM3_WIDTH),
      .COUNT(MB_CTL_MEM3_COUNT),
      .LEGAL(MB_CTL_MEM3_LEGAL)
  ) u_mb_ctl_mem3 (
      .i_value(mb_ctl_mem[3]),
      .o_legal(legal[PART_MB_CTL_MEM3])
  );

  // Check the March sequencer. The flags that mark the first operation and
  // the end of a memory are left out, because with any other flop their
  // lists need a sweep through a whole memory.
  assign mb_seq_run = {
    i_mbist_state.core.seq.run.state,
    i_mbist_state.core.seq.run.mem,
    i_mbist_state.core.seq.run.remaining
  };
  assign mb_seq_step = {
    i_mbist_state.core.seq.step.element,
    i_mbist_state.core.seq.step.op,
    i_mbist_state.core.seq.step.req_enable,
    i_mbist_state.core.seq.step.req_write,
    i_mbist_state.core.seq.step.expect_valid,
    i_mbist_state.core.seq.step.mem_start
  };
  assign mb_seq_select = {
    i_mbist_state.core.seq.run.select,
    i_mbist_state.core.seq.run.busy,
    i_mbist_state.core.seq.run.done
  };

  sc_fdm_part #(
      .WIDTH(MB_SEQ_RUN_WIDTH),
      .COUNT(MB_SEQ_RUN_COUNT),
      .LEGAL(MB_SEQ_RUN_LEGAL)
  ) u_mb_seq_run (
      .i_value(mb_seq_run),
      .o_legal(legal[PART_MB_SEQ_RUN])
  );

  sc_fdm_part #(
      .WIDTH(MB_SEQ_STEP_WIDTH),
      .COUNT(MB_SEQ_STEP_COUNT),
      .LEGAL(MB_SEQ_STEP_LEGAL)
  ) u_mb_seq_step (
      .i_value(mb_seq_step),
      .o_legal(legal[PART_MB_SEQ_STEP])
  );

  sc_fdm_part #(
      .WIDTH(MB_SEQ_SELECT_WIDTH),
      .COUNT(MB_SEQ_SELECT_COUNT),
      .LEGAL(MB_SEQ_SELECT_LEGAL)
  ) u_mb_seq_select (
      .i_value(mb_seq_select),
      .o_legal(legal[PART_MB_SEQ_SELECT])
  );

  // Check the analyzer. The sub-analyzers are seen as the analysis of the
  // memory under analysis sees them, so the partitions pair them with that
  // memory's initial repair.
  assign mb_bira_rows = {i_mbist_state.core.bira.initial_row_valid, i_mbist_state.core.bira.sub[0]};
  assign mb_bira_ios = {i_mbist_state.core.bira.initial_io_valid, i_mbist_state.core.bira.sub[5]};
  assign mb_bira_sub43 = {i_mbist_state.core.bira.sub[4], i_mbist_state.core.bira.sub[3]};
  assign mb_bira_sub21 = {i_mbist_state.core.bira.sub[2], i_mbist_state.core.bira.sub[1]};

  sc_fdm_part #(
      .WIDTH(MB_BIRA_ROWS_WIDTH),
      .COUNT(MB_BIRA_ROWS_COUNT),
      .LEGAL(MB_BIRA_ROWS_LEGAL)
  ) u_mb_bira_rows (
      .i_value(mb_bira_rows),
      .o_legal(legal[PART_MB_BIRA_ROWS])
  );

  sc_fdm_part #(
      .WIDTH(MB_BIRA_IOS_WIDTH),
      .COUNT(MB_BIRA_IOS_COUNT),
      .LEGAL(MB_BIRA_IOS_LEGAL)
  ) u_mb_bira_ios (
      .i_value(mb_bira_ios),
      .o_legal(legal[PART_MB_BIRA_IOS])
  );

  sc_fdm_part #(
      .WIDTH(MB_BIRA_SUB43_WIDTH),
      .COUNT(MB_BIRA_SUB43_COUNT),
      .LEGAL(MB_BIRA_SUB43_LEGAL)
  ) u_mb_bira_sub43 (
      .i_value(mb_bira_sub43),
      .o_legal(legal[PART_MB_BIRA_SUB43])
  );

  sc_fdm_part #(
      .WIDTH(MB_BIRA_SUB21_WIDTH),
      .COUNT(MB_BIRA_SUB21_COUNT),
      .LEGAL(MB_BIRA_SUB21_LEGAL)
  ) u_mb_bira_sub21 (
      .i_value(mb_bira_sub21),
      .o_legal(legal[PART_MB_BIRA_SUB21])
  );

  // Check the fuse read sequence, which only the power-on reset resets
  sc_fdm_part #(
      .WIDTH(MB_FUSE_READ_WIDTH),
      .COUNT(MB_FUSE_READ_COUNT),
      .LEGAL(MB_FUSE_READ_LEGAL)
  ) u_mb_fuse_read (
      .i_value(i_mbist_state.core.fuse.read),
      .o_legal(legal[PART_MB_FUSE_READ])
  );

  // Memory BIST flops in no partition
  assign unused_mbist = ^{
    i_mbist_state.core.fuse.hold,
    i_mbist_state.core.seq.run.mem_first,
    i_mbist_state.core.seq.step.mem_end,
    i_mbist_state.core.seq.step.last
  };

  // Check the memory BIST register file
  sc_fdm_part #(
      .WIDTH(MB_REGS_WIDTH),
      .COUNT(MB_REGS_COUNT),
      .LEGAL(MB_REGS_LEGAL)
  ) u_mb_regs (
      .i_value(i_mbist_state.regs),
      .o_legal(legal[PART_MB_REGS])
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
          (|i_lbist_parity_error) | i_timer_error | i_ijtag_parity_error | (|i_mbist_parity_error);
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
      $bits(fdm_lb_results_t),
      $bits(fdm_mbist_ctl_run_t),
      MB_CTL_MEM_BITS,
      MB_CTL_MEM_BITS,
      MB_CTL_MEM_BITS,
      MB_CTL_MEM_BITS,
      MB_SEQ_RUN_BITS,
      MB_SEQ_STEP_BITS,
      MB_SEQ_SELECT_BITS,
      MB_BIRA_ROWS_BITS,
      MB_BIRA_IOS_BITS,
      MB_BIRA_PAIR_BITS,
      MB_BIRA_PAIR_BITS,
      $bits(fdm_fuse_read_t),
      $bits(mb_regs_fdm_t)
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
      LB_RESULT_LO_WIDTH,
      MB_CTL_RUN_WIDTH,
      MB_CTL_MEM0_WIDTH,
      MB_CTL_MEM1_WIDTH,
      MB_CTL_MEM2_WIDTH,
      MB_CTL_MEM3_WIDTH,
      MB_SEQ_RUN_WIDTH,
      MB_SEQ_STEP_WIDTH,
      MB_SEQ_SELECT_WIDTH,
      MB_BIRA_ROWS_WIDTH,
      MB_BIRA_IOS_WIDTH,
      MB_BIRA_SUB43_WIDTH,
      MB_BIRA_SUB21_WIDTH,
      MB_FUSE_READ_WIDTH,
      MB_REGS_WIDTH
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
