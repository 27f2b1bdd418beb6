// Fault detection unit testbench

module tb_fdm;

  import sc_pkg::*;
  import sc_lbist_pkg::LB_PARITY_BITS;
  import sc_fdm_pkg::*;
  import sc_fdm_table_pkg::*;
  import sc_mbist_pkg::NUM_MEMS;
  import sc_mbist_regs_pkg::MB_CHECK_BITS;
  import sc_mbist_ctl_pkg::*;

  localparam int unsigned ALARM_LATENCY = 2;
  localparam int unsigned CAPTURE_ALARM_LATENCY = 1;
  localparam int unsigned HOLD_CYCLES = 50;
  localparam int unsigned WALK_CYCLES = 4000;
  localparam int unsigned DATA_SEED = 32'h5eed_fd01;
  localparam int unsigned LBIST_PARITY_FIRST = 6 + DICT_ENTRIES + 1;
  localparam int unsigned TIMER_INPUT = LBIST_PARITY_FIRST + LB_PARITY_BITS;
  localparam int unsigned IJTAG_INPUT = TIMER_INPUT + 1;
  localparam int unsigned MBIST_PARITY_FIRST = IJTAG_INPUT + 1;
  localparam int unsigned PARITY_INPUTS = MBIST_PARITY_FIRST + MB_CHECK_BITS;

  // One check per table partition
  localparam int unsigned NUM_CHECKS = NUM_PARTITIONS;

  logic                             clk = 1'b0;
  logic                             rst_n;
  fdm_lpct_t                        lpct_state;
  fdm_occ_t                         occ_state;
  fdm_cwdec_t                       cwdec_state;
  fdm_lbist_t                       lbist_state;
  fdm_mbist_t                       mbist_state;
  logic        [ MB_CHECK_BITS-1:0] mbist_parity_error;
  logic        [LB_PARITY_BITS-1:0] lbist_parity_error;
  logic        [               5:0] cfg_parity_error;
  logic        [  DICT_ENTRIES-1:0] dict_parity_error;
  logic                             mask_parity_error;
  logic                             capture_error;
  logic                             timer_error;
  logic                             ijtag_parity_error;
  logic                             alarm;
  int                               errors = 0;
  int unsigned                      random_state = DATA_SEED;

  sc_fdm u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_lpct_state        (lpct_state),
      .i_occ_state         (occ_state),
      .i_cwdec_state       (cwdec_state),
      .i_lbist_state       (lbist_state),
      .i_mbist_state       (mbist_state),
      .i_cfg_parity_error  (cfg_parity_error),
      .i_dict_parity_error (dict_parity_error),
      .i_mask_parity_error (mask_parity_error),
      .i_lbist_parity_error(lbist_parity_error),
      .i_mbist_parity_error(mbist_parity_error),
      .i_capture_error     (capture_error),
      .i_timer_error       (timer_error),
      .i_ijtag_parity_error(ijtag_parity_error),
      .o_alarm             (alarm)
  );

  always #6.25 clk = ~clk;

  // Draw test data from a fixed seed
  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  // Partition properties from the table
  function automatic int unsigned part_width(int unsigned part);
    unique case (part)
      PART_RX_FRAME: return RX_FRAME_WIDTH;
      PART_RX_DECODE: return RX_DECODE_WIDTH;
      PART_SEQ_LOAD: return SEQ_LOAD_WIDTH;
      PART_SEQ_CAPTURE: return SEQ_CAPTURE_WIDTH;
      PART_CTL: return CTL_WIDTH;
      PART_REGS: return REGS_WIDTH;
      PART_SRC: return SRC_WIDTH;
      PART_OCC_OWNER: return OCC_OWNER_WIDTH;
      PART_OCC_PULSE: return OCC_PULSE_WIDTH;
      PART_SLICE: return SLICE_WIDTH;
      PART_LB_RUN: return LB_RUN_WIDTH;
      PART_LB_SESSION: return LB_SESSION_WIDTH;
      PART_LB_CAPTURE: return LB_CAPTURE_WIDTH;
      PART_LB_LOAD: return LB_LOAD_WIDTH;
      PART_LB_COMPARE: return LB_COMPARE_WIDTH;
      PART_LB_CONTROL: return LB_CONTROL_WIDTH;
      PART_LB_TAP: return LB_TAP_WIDTH;
      PART_LB_PREFETCH: return LB_PREFETCH_WIDTH;
      PART_LB_RESULT_HI: return LB_RESULT_HI_WIDTH;
      PART_LB_RESULT_LO: return LB_RESULT_LO_WIDTH;
      PART_MB_CTL_RUN: return MB_CTL_RUN_WIDTH;
      PART_MB_CTL_MEM0: return MB_CTL_MEM0_WIDTH;
      PART_MB_CTL_MEM1: return MB_CTL_MEM1_WIDTH;
      PART_MB_CTL_MEM2: return MB_CTL_MEM2_WIDTH;
      PART_MB_CTL_MEM3: return MB_CTL_MEM3_WIDTH;
      PART_MB_SEQ_RUN: return MB_SEQ_RUN_WIDTH;
      PART_MB_SEQ_STEP: return MB_SEQ_STEP_WIDTH;
      PART_MB_SEQ_SELECT: return MB_SEQ_SELECT_WIDTH;
      PART_MB_BIRA_ROWS: return MB_BIRA_ROWS_WIDTH;
      PART_MB_BIRA_IOS: return MB_BIRA_IOS_WIDTH;
      PART_MB_BIRA_SUB43: return MB_BIRA_SUB43_WIDTH;
      PART_MB_BIRA_SUB21: return MB_BIRA_SUB21_WIDTH;
      PART_MB_FUSE_READ: return MB_FUSE_READ_WIDTH;
      PART_MB_REGS: return MB_REGS_WIDTH;
      default: return CWDEC_WIDTH;
    endcase
  endfunction

  function automatic int unsigned part_count(int unsigned part);
    unique case (part)
      PART_RX_FRAME: return RX_FRAME_COUNT;
      PART_RX_DECODE: return RX_DECODE_COUNT;
      PART_SEQ_LOAD: return SEQ_LOAD_COUNT;
      PART_SEQ_CAPTURE: return SEQ_CAPTURE_COUNT;
      PART_CTL: return CTL_COUNT;
      PART_REGS: return REGS_COUNT;
      PART_SRC: return SRC_COUNT;
      PART_OCC_OWNER: return OCC_OWNER_COUNT;
      PART_OCC_PULSE: return OCC_PULSE_COUNT;
      PART_SLICE: return SLICE_COUNT;
      PART_LB_RUN: return LB_RUN_COUNT;
      PART_LB_SESSION: return LB_SESSION_COUNT;
      PART_LB_CAPTURE: return LB_CAPTURE_COUNT;
      PART_LB_LOAD: return LB_LOAD_COUNT;
      PART_LB_COMPARE: return LB_COMPARE_COUNT;
      PART_LB_CONTROL: return LB_CONTROL_COUNT;
      PART_LB_TAP: return LB_TAP_COUNT;
      PART_LB_PREFETCH: return LB_PREFETCH_COUNT;
      PART_LB_RESULT_HI: return LB_RESULT_HI_COUNT;
      PART_LB_RESULT_LO: return LB_RESULT_LO_COUNT;
      PART_MB_CTL_RUN: return MB_CTL_RUN_COUNT;
      PART_MB_CTL_MEM0: return MB_CTL_MEM0_COUNT;
      PART_MB_CTL_MEM1: return MB_CTL_MEM1_COUNT;
      PART_MB_CTL_MEM2: return MB_CTL_MEM2_COUNT;
      PART_MB_CTL_MEM3: return MB_CTL_MEM3_COUNT;
      PART_MB_SEQ_RUN: return MB_SEQ_RUN_COUNT;
      PART_MB_SEQ_STEP: return MB_SEQ_STEP_COUNT;
      PART_MB_SEQ_SELECT: return MB_SEQ_SELECT_COUNT;
      PART_MB_BIRA_ROWS: return MB_BIRA_ROWS_COUNT;
      PART_MB_BIRA_IOS: return MB_BIRA_IOS_COUNT;
      PART_MB_BIRA_SUB43: return MB_BIRA_SUB43_COUNT;
      PART_MB_BIRA_SUB21: return MB_BIRA_SUB21_COUNT;
      PART_MB_FUSE_READ: return MB_FUSE_READ_COUNT;
      PART_MB_REGS: return MB_REGS_COUNT;
      default: return CWDEC_COUNT;
    endcase
  endfunction

  function automatic logic [15:0] part_legal(int unsigned part, int unsigned index);
    unique case (part)
      PART_RX_FRAME: return 16'(RX_FRAME_LEGAL[index]);
      PART_RX_DECODE: return 16'(RX_DECODE_LEGAL[index]);
      PART_SEQ_LOAD: return 16'(SEQ_LOAD_LEGAL[index]);
      PART_SEQ_CAPTURE: return 16'(SEQ_CAPTURE_LEGAL[index]);
      PART_CTL: return 16'(CTL_LEGAL[index]);
      PART_REGS: return 16'(REGS_LEGAL[index]);
      PART_SRC: return 16'(SRC_LEGAL[index]);
      PART_OCC_OWNER: return 16'(OCC_OWNER_LEGAL[index]);
      PART_OCC_PULSE: return 16'(OCC_PULSE_LEGAL[index]);
      PART_SLICE: return 16'(SLICE_LEGAL[index]);
      PART_LB_RUN: return 16'(LB_RUN_LEGAL[index]);
      PART_LB_SESSION: return 16'(LB_SESSION_LEGAL[index]);
      PART_LB_CAPTURE: return 16'(LB_CAPTURE_LEGAL[index]);
      PART_LB_LOAD: return 16'(LB_LOAD_LEGAL[index]);
      PART_LB_COMPARE: return 16'(LB_COMPARE_LEGAL[index]);
      PART_LB_CONTROL: return 16'(LB_CONTROL_LEGAL[index]);
      PART_LB_TAP: return 16'(LB_TAP_LEGAL[index]);
      PART_LB_PREFETCH: return 16'(LB_PREFETCH_LEGAL[index]);
      PART_LB_RESULT_HI: return 16'(LB_RESULT_HI_LEGAL[index]);
      PART_LB_RESULT_LO: return 16'(LB_RESULT_LO_LEGAL[index]);
      PART_MB_CTL_RUN: return 16'(MB_CTL_RUN_LEGAL[index]);
      PART_MB_CTL_MEM0: return 16'(MB_CTL_MEM0_LEGAL[index]);
      PART_MB_CTL_MEM1: return 16'(MB_CTL_MEM1_LEGAL[index]);
      PART_MB_CTL_MEM2: return 16'(MB_CTL_MEM2_LEGAL[index]);
      PART_MB_CTL_MEM3: return 16'(MB_CTL_MEM3_LEGAL[index]);
      PART_MB_SEQ_RUN: return 16'(MB_SEQ_RUN_LEGAL[index]);
      PART_MB_SEQ_STEP: return 16'(MB_SEQ_STEP_LEGAL[index]);
      PART_MB_SEQ_SELECT: return 16'(MB_SEQ_SELECT_LEGAL[index]);
      PART_MB_BIRA_ROWS: return 16'(MB_BIRA_ROWS_LEGAL[index]);
      PART_MB_BIRA_IOS: return 16'(MB_BIRA_IOS_LEGAL[index]);
      PART_MB_BIRA_SUB43: return 16'(MB_BIRA_SUB43_LEGAL[index]);
      PART_MB_BIRA_SUB21: return 16'(MB_BIRA_SUB21_LEGAL[index]);
      PART_MB_FUSE_READ: return 16'(MB_FUSE_READ_LEGAL[index]);
      PART_MB_REGS: return 16'(MB_REGS_LEGAL[index]);
      default: return 16'(CWDEC_LEGAL[index]);
    endcase
  endfunction

  // Search the table the slow way, independently of the checker
  function automatic bit listed(int unsigned part, logic [15:0] value);
    for (int unsigned index = 0; index < part_count(part); index++) begin
      if (part_legal(part, index) == value) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [15:0] random_legal(int unsigned part);
    return part_legal(part, next_random() % part_count(part));
  endfunction

  // Find an unlisted value, or report that the partition has none
  function automatic bit random_illegal(int unsigned part, output logic [15:0] value);
    int unsigned space = 1 << part_width(part);
    if (part_count(part) >= space) return 1'b0;
    do begin
      value = 16'(next_random() % space);
    end while (listed(
        part, value
    ));
    return 1'b1;
  endfunction

  // Memory BIST fields of a partition value, in the order of the generator's partition list
  task automatic set_mbist(int unsigned part, int unsigned mem, logic [15:0] value);
    unique case (part)
      PART_MB_CTL_RUN: mbist_state.core.ctl.run = fdm_mbist_ctl_run_t'(value[MB_CTL_RUN_WIDTH-1:0]);
      PART_MB_CTL_MEM0, PART_MB_CTL_MEM1, PART_MB_CTL_MEM2, PART_MB_CTL_MEM3: begin
        mem = part - PART_MB_CTL_MEM0;
        mbist_state.core.ctl.mem.selected[mem] = value[7];
        mbist_state.core.ctl.mem.tested[mem] = value[6];
        mbist_state.core.ctl.mem.failed[mem] = value[5];
        mbist_state.core.ctl.mem.verify_select[mem] = value[4];
        mbist_state.core.ctl.result.result[mem] = sc_mbist_pkg::mem_result_e'(value[3:1]);
        mbist_state.core.ctl.result.overflow[mem] = value[0];
      end
      PART_MB_SEQ_RUN: begin
        {mbist_state.core.seq.run.state, mbist_state.core.seq.run.mem,
         mbist_state.core.seq.run.remaining} = value[MB_SEQ_RUN_WIDTH-1:0];
      end
      PART_MB_SEQ_STEP: begin
        {mbist_state.core.seq.step.element, mbist_state.core.seq.step.op,
         mbist_state.core.seq.step.req_enable, mbist_state.core.seq.step.req_write,
         mbist_state.core.seq.step.expect_valid, mbist_state.core.seq.step.mem_start} =
            value[MB_SEQ_STEP_WIDTH-1:0];
      end
      PART_MB_SEQ_SELECT: begin
        {mbist_state.core.seq.run.select, mbist_state.core.seq.run.busy,
         mbist_state.core.seq.run.done} = value[MB_SEQ_SELECT_WIDTH-1:0];
      end
      PART_MB_BIRA_ROWS: begin
        {mbist_state.core.bira.initial_row_valid, mbist_state.core.bira.sub[0]} =
            value[MB_BIRA_ROWS_WIDTH-1:0];
      end
      PART_MB_BIRA_IOS: begin
        {mbist_state.core.bira.initial_io_valid, mbist_state.core.bira.sub[5]} =
            value[MB_BIRA_IOS_WIDTH-1:0];
      end
      PART_MB_BIRA_SUB43: begin
        {mbist_state.core.bira.sub[4], mbist_state.core.bira.sub[3]} =
            value[MB_BIRA_SUB43_WIDTH-1:0];
      end
      PART_MB_BIRA_SUB21: begin
        {mbist_state.core.bira.sub[2], mbist_state.core.bira.sub[1]} =
            value[MB_BIRA_SUB21_WIDTH-1:0];
      end
      PART_MB_FUSE_READ:
      mbist_state.core.fuse.read =
          sc_mbist_fuse_pkg::fdm_fuse_read_t'(value[MB_FUSE_READ_WIDTH-1:0]);
      default: mbist_state.regs = sc_mbist_regs_pkg::mb_regs_fdm_t'(value[MB_REGS_WIDTH-1:0]);
    endcase
  endtask

  task automatic set_part(int unsigned part, logic [15:0] value, int unsigned mem = 0);
    if (part >= PART_MB_CTL_RUN) begin
      set_mbist(part, mem, value);
      return;
    end
    unique case (part)
      PART_RX_FRAME: lpct_state.rx.frame = fdm_rx_frame_t'(value[RX_FRAME_WIDTH-1:0]);
      PART_RX_DECODE: lpct_state.rx.decode = fdm_rx_decode_t'(value[RX_DECODE_WIDTH-1:0]);
      PART_SEQ_LOAD: lpct_state.seq.load = fdm_seq_load_t'(value[SEQ_LOAD_WIDTH-1:0]);
      PART_SEQ_CAPTURE: lpct_state.seq.capture = fdm_seq_capture_t'(value[SEQ_CAPTURE_WIDTH-1:0]);
      PART_CTL: lpct_state.ctl = fdm_ctl_t'(value[CTL_WIDTH-1:0]);
      PART_REGS: lpct_state.regs = fdm_regs_t'(value[REGS_WIDTH-1:0]);
      PART_SRC: lpct_state.src = fdm_src_t'(value[SRC_WIDTH-1:0]);
      PART_OCC_OWNER: occ_state.owner = fdm_occ_owner_t'(value[OCC_OWNER_WIDTH-1:0]);
      PART_OCC_PULSE: occ_state.pulse = fdm_occ_pulse_t'(value[OCC_PULSE_WIDTH-1:0]);
      PART_SLICE: lpct_state.slice = fdm_slice_t'(value[SLICE_WIDTH-1:0]);
      PART_LB_RUN: lbist_state.seq.run = fdm_lb_run_t'(value[LB_RUN_WIDTH-1:0]);
      PART_LB_SESSION: lbist_state.seq.session = fdm_lb_session_t'(value[LB_SESSION_WIDTH-1:0]);
      PART_LB_CAPTURE: lbist_state.seq.capture = fdm_lb_capture_t'(value[LB_CAPTURE_WIDTH-1:0]);
      PART_LB_LOAD: lbist_state.seq.load = fdm_lb_load_t'(value[LB_LOAD_WIDTH-1:0]);
      PART_LB_COMPARE: lbist_state.seq.compare = fdm_lb_compare_t'(value[LB_COMPARE_WIDTH-1:0]);
      PART_LB_CONTROL: lbist_state.regs.control = fdm_lb_control_t'(value[LB_CONTROL_WIDTH-1:0]);
      PART_LB_TAP: lbist_state.regs.tap = fdm_lb_tap_t'(value[LB_TAP_WIDTH-1:0]);
      PART_LB_PREFETCH:
      lbist_state.regs.prefetch = fdm_lb_prefetch_t'(value[LB_PREFETCH_WIDTH-1:0]);
      PART_LB_RESULT_HI:
      lbist_state.regs.results_hi = fdm_lb_results_t'(value[LB_RESULT_HI_WIDTH-1:0]);
      PART_LB_RESULT_LO:
      lbist_state.regs.results_lo = fdm_lb_results_t'(value[LB_RESULT_LO_WIDTH-1:0]);
      default: cwdec_state = fdm_cwdec_t'(value[CWDEC_WIDTH-1:0]);
    endcase
  endtask

  // Map a check to its table partition and memory
  function automatic int unsigned check_part(int unsigned check);
    return check;
  endfunction

  function automatic int unsigned check_mem(int unsigned check);
    return 0;
  endfunction

  task automatic set_check(int unsigned check, logic [15:0] value);
    set_part(check_part(check), value, check_mem(check));
  endtask

  function automatic logic [15:0] random_check_legal(int unsigned check);
    return random_legal(check_part(check));
  endfunction

  task automatic all_legal();
    for (int unsigned check = 0; check < NUM_CHECKS; check++) begin
      set_check(check, random_check_legal(check));
    end
    cfg_parity_error   = '0;
    dict_parity_error  = '0;
    mask_parity_error  = 1'b0;
    lbist_parity_error = '0;
    capture_error      = 1'b0;
    timer_error        = 1'b0;
    ijtag_parity_error = 1'b0;
    mbist_parity_error = '0;
  endtask

  task automatic set_parity(int unsigned input_index, logic value);
    if (input_index < 6) cfg_parity_error[input_index] = value;
    else if (input_index < 6 + DICT_ENTRIES) dict_parity_error[input_index-6] = value;
    else if (input_index < LBIST_PARITY_FIRST) mask_parity_error = value;
    else if (input_index < TIMER_INPUT) lbist_parity_error[input_index-LBIST_PARITY_FIRST] = value;
    else if (input_index == TIMER_INPUT) timer_error = value;
    else if (input_index == IJTAG_INPUT) ijtag_parity_error = value;
    else if (input_index < PARITY_INPUTS)
      mbist_parity_error[input_index-MBIST_PARITY_FIRST] = value;
    else capture_error = value;
  endtask

  task automatic fail(string message);
    $display("ERROR at %0t: %s", $time, message);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Inputs change after the falling edge and are sampled at the next rising edge
  task automatic cycle();
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic reset();
    rst_n = 1'b0;
    all_legal();
    repeat (3) cycle();
    if (alarm !== 1'b0) fail("alarm set in reset");
    rst_n = 1'b1;
  endtask

  // Apply one fault for one cycle, check the latency, the latch and the release by reset
  task automatic check_fault(string name, int unsigned check, logic [15:0] value, int parity,
                             int unsigned latency = ALARM_LATENCY);
    if (parity < 0) set_check(check, value);
    else set_parity(parity, 1'b1);
    cycle();
    all_legal();
    // The first edge registers the check, the second sets the alarm
    for (int unsigned edge_count = 1; edge_count < latency; edge_count++) begin
      if (alarm !== 1'b0) fail($sformatf("%s: alarm after %0d edges", name, edge_count));
      cycle();
    end
    if (alarm !== 1'b1) fail($sformatf("%s: no alarm %0d edges later", name, latency));
    for (int unsigned hold = 0; hold < HOLD_CYCLES; hold++) begin
      for (int unsigned other = 0; other < NUM_CHECKS; other++) begin
        set_check(other, random_check_legal(other));
      end
      cycle();
      if (alarm !== 1'b1) fail($sformatf("%s: alarm released without reset", name));
    end
    reset();
    repeat (4) begin
      cycle();
      if (alarm !== 1'b0) fail($sformatf("%s: alarm after reset with legal values", name));
    end
  endtask

  initial begin
    logic [15:0] bad;
    int unsigned checked;

    rst_n = 1'b0;
    all_legal();
    cycle();
    reset();

    // Walk through legal values only
    $display("legal walk of %0d cycles", WALK_CYCLES);
    for (int unsigned step = 0; step < WALK_CYCLES; step++) begin
      for (int unsigned check = 0; check < NUM_CHECKS; check++) begin
        if (next_random() % 4 == 0) set_check(check, random_check_legal(check));
      end
      cycle();
      if (alarm !== 1'b0) fail($sformatf("alarm on legal values, step %0d", step));
    end

    // Every table entry is accepted
    $display("every listed value");
    for (int unsigned check = 0; check < NUM_CHECKS; check++) begin
      for (int unsigned index = 0; index < part_count(check_part(check)); index++) begin
        set_check(check, part_legal(check_part(check), index));
        cycle();
      end
      all_legal();
    end
    repeat (3) cycle();
    if (alarm !== 1'b0) fail("alarm on a listed value");

    // Three unlisted values in each partition
    checked = 0;
    for (int unsigned check = 0; check < NUM_CHECKS; check++) begin
      for (int trial = 0; trial < 3; trial++) begin
        if (!random_illegal(check_part(check), bad)) begin
          fail($sformatf("partition %0d has no unlisted value", check_part(check)));
          break;
        end
        $display("partition %0d, memory %0d: unlisted value %0h", check_part(check), check_mem(
                 check), bad);
        check_fault($sformatf(
                    "partition %0d memory %0d value %0h", check_part(check), check_mem(check), bad),
                    check, bad, -1);
        checked++;
      end
    end

    // Every parity input
    for (int parity = 0; parity < PARITY_INPUTS; parity++) begin
      $display("parity input %0d", parity);
      check_fault($sformatf("parity input %0d", parity), 0, '0, parity);
    end

    // The capture pulse check registers its error itself, so the alarm follows at the next edge
    $display("capture pulse check error");
    check_fault("capture pulse check error", 0, '0, PARITY_INPUTS, CAPTURE_ALARM_LATENCY);

    // An unlisted value held through reset fires again after the release
    $display("fault held through reset");
    void'(random_illegal(PART_OCC_OWNER, bad));
    rst_n = 1'b0;
    set_part(PART_OCC_OWNER, bad);
    repeat (4) begin
      cycle();
      if (alarm !== 1'b0) fail("alarm while in reset");
    end
    rst_n = 1'b1;
    cycle();
    if (alarm !== 1'b0) fail("alarm one edge after the reset");
    cycle();
    if (alarm !== 1'b1) fail("no alarm two edges after the reset");
    reset();

    if (errors == 0 && checked == 3 * NUM_CHECKS) $display("TEST PASSED");
    else $fatal(1, "%0d errors, %0d unlisted values checked", errors, checked);
    $finish;
  end

endmodule
