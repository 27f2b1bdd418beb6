// Top-level testbench

module tb_top
  import sc_pkg::*;
  import sc_model_pkg::*;
  import sc_tb_pkg::*;
  import sc_tap_bfm_pkg::*;
  import sc_tb_tests_pkg::*;
  import sc_tb_rx_tests_pkg::*;
  import sc_tb_cw_tests_pkg::*;
  import sc_tb_mbist_tests_pkg::*;
  import sc_tb_apb_tests_pkg::*;
  import sc_tb_power_tests_pkg::*;
#(
    parameter bit LONG_CHAINS = 1'b0
);

  localparam realtime CLK_HALF = 6.25ns;
  localparam realtime TCK_HALF = 25.7ns;
  localparam int unsigned LOAD_LENGTH = LONG_CHAINS ? MAX_CHAIN_LEN : 32;

  // Chain lengths of the two builds
  typedef len_t lengths_t[NUM_CHAINS];

  function automatic lengths_t chain_lengths();
    lengths_t lengths;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (LONG_CHAINS) lengths[c] = len_t'(1150 + (c * 13) % 51);
      else lengths[c] = len_t'(20 + (c * 7) % 13);
    end
    lengths[0]   = len_t'(LOAD_LENGTH);
    lengths[1]   = len_t'(LOAD_LENGTH);
    lengths[127] = len_t'(LOAD_LENGTH);
    return lengths;
  endfunction

  localparam lengths_t CHAIN_LENGTHS = chain_lengths();

  // Clock and pins
  logic clk;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  sc_top_if tb_if (.clk(clk));

  // Memory BIST pins, with the collars, memories and fuse box on them
  sc_tb_mem_if mem_if ();

  sc_top #(
      .CHAIN_LENGTHS(CHAIN_LENGTHS)
  ) u_dut (
      .i_clk            (clk),
      .i_por_n          (mem_if.por_n),
      .i_mbist_start    (mem_if.mbist_start),
      .o_mem_test_req   (mem_if.mem_test_req),
      .o_mem_test_select(mem_if.mem_test_select),
      .i_mem_test_rdata (mem_if.mem_test_rdata),
      .o_mem_repair     (mem_if.mem_repair),
      .o_fuse_req       (mem_if.fuse_req),
      .o_fuse_addr      (mem_if.fuse_addr),
      .i_fuse_valid     (mem_if.fuse_valid),
      .i_fuse_rdata     (mem_if.fuse_rdata),
      `include "sc_top_ports.svh"
  );

  // No boundary-scan register and no instruments
  assign tb_if.bsr_tdo = 1'b0;
  assign tb_if.ijtag_so = '0;

  sc_chan_bfm u_chan (
      .i_clk  (clk),
      .i_rst_n(tb_if.rst_n),
      .o_chan (tb_if.chan),
      .i_resp (tb_if.resp)
  );

  sc_cut_model u_cut (
      .i_clk        (clk),
      .i_cut_clk    (tb_if.cut_clk),
      .i_scan_en    (tb_if.scan_en),
      .i_cut_rst_n  (tb_if.cut_rst_n),
      .i_chain_si   (tb_if.chain_si),
      .o_chain_so   (tb_if.chain_so),
      .i_quiesce_req(tb_if.quiesce_req)
  );

  sc_func_model u_func (
      .i_clk        (clk),
      .i_rst_n      (tb_if.rst_n),
      .i_quiesce_req(tb_if.quiesce_req),
      .o_quiesce_ack(tb_if.quiesce_ack),
      .o_wake_req   (tb_if.wake_req),
      .o_lbist_start(tb_if.lbist_start),
      .i_fault      (tb_if.fault),
      .i_irq        (tb_if.irq)
  );

  sc_tb_stall u_stall (.i_clk(clk));

  sc_tb_mem_side u_mem_side (
      .i_clk            (clk),
      .i_cut_clk        (tb_if.cut_clk),
      .i_rst_n          (tb_if.rst_n),
      .i_por_n          (mem_if.por_n),
      .i_mem_test_req   (mem_if.mem_test_req),
      .i_mem_test_select(mem_if.mem_test_select),
      .o_mem_test_rdata (mem_if.mem_test_rdata),
      .i_mem_repair     (mem_if.mem_repair),
      .i_fuse_req       (mem_if.fuse_req),
      .i_fuse_addr      (mem_if.fuse_addr),
      .o_fuse_valid     (mem_if.fuse_valid),
      .o_fuse_rdata     (mem_if.fuse_rdata),
      .i_scan_en        (tb_if.scan_en),
      .i_chain_si       (tb_if.chain_si),
      .i_quiesce_req    (tb_if.quiesce_req),
      .i_quiesce_ack    (tb_if.quiesce_ack),
      .i_fault          (tb_if.fault)
  );

  sc_tb_checks u_checks (
      .i_clk        (clk),
      .i_rst_n      (tb_if.rst_n),
      .i_cut_clk    (tb_if.cut_clk),
      .i_scan_en    (tb_if.scan_en),
      .i_chain_si   (tb_if.chain_si),
      .i_cut_rst_n  (tb_if.cut_rst_n),
      .i_quiesce_req(tb_if.quiesce_req),
      .i_quiesce_ack(tb_if.quiesce_ack)
  );

  // Hold the assertions off for the first clock edges. The reset
  // synchronizers of sc_top take the resets only at the first edge, so until
  // then the assertions would judge the simulator's random initial state.
  initial begin
    $assertoff;
    repeat (3) @(posedge clk);
    $asserton;
  end

  // Flip one SIB update cell while a memory BIST test asks for it, to raise
  // the parity alarm of the network. The assertions are off from the flip
  // until a TAP reset has restored the cell, because the network's own
  // assertions reject the flipped cell and Verilator's $assertoff acts on
  // every assertion whatever its scope. The alarm check stays off until the
  // test has cleared the alarm.
  initial begin
    logic [sc_ijtag_pkg::IJTAG_SIB_COUNT-1:0] flipped;
    forever begin
      wait (flip_sib_request >= 0);
      $assertoff;
      u_dut.u_fault_check.fault_injected = 1'b1;
      flipped = u_dut.u_ijtag.update_r ^ (sc_ijtag_pkg::IJTAG_SIB_COUNT'(1) << flip_sib_request);
      force u_dut.u_ijtag.update_r = flipped;
      flip_sib_done = 1'b1;
      wait (flip_sib_request < 0);
      release u_dut.u_ijtag.update_r;
      flip_sib_done = 1'b0;
      wait (flip_cells_restored);
      $asserton;
      wait (!flip_fault_injected);
      u_dut.u_fault_check.fault_injected = 1'b0;
    end
  end

  // Flip the clock controller's quiesce request in the first cycle in which
  // it is idle again after a memory BIST release, while the run control still
  // waits in its release state, and note the first edges after the flip at
  // which o_quiesce_req and the busy flag behind STATUS.BUSY are low and the
  // alarm is set. The alarm check stays off until the test has cleared the
  // alarm.
  initial begin
    forever begin
      wait (flip_quiesce_request);
      @(negedge clk);
      while (!(u_dut.u_occ.state_r == 4'b0000 && !u_dut.u_occ.quiesce_req_r &&
               u_dut.u_mbist.u_core.u_ctl.state_r == sc_mbist_ctl_pkg::CTL_RELEASE))
      @(negedge clk);
      $assertoff;
      u_dut.u_fault_check.fault_injected = 1'b1;
      flip_quiesce_in_release = u_dut.u_occ.holder_r == OWNER_NONE &&
          u_dut.u_mbist.u_core.u_ctl.o_busy;
      u_dut.u_occ.quiesce_req_r = !u_dut.u_occ.quiesce_req_r;
      $display("tb_top: quiesce request flipped after the memory BIST release");
      #1ns;
      flip_quiesce_seen = tb_if.quiesce_req;
      flip_quiesce_req_low_edge = 0;
      flip_quiesce_busy_low_edge = 0;
      flip_quiesce_alarm_edge = 0;
      for (int edge_index = 1; edge_index <= FLIP_QUIESCE_EDGES; edge_index++) begin
        @(posedge clk);
        #1ns;
        if (flip_quiesce_req_low_edge == 0 && !tb_if.quiesce_req)
          flip_quiesce_req_low_edge = edge_index;
        if (flip_quiesce_busy_low_edge == 0 && !u_dut.u_mbist.u_core.u_ctl.o_busy)
          flip_quiesce_busy_low_edge = edge_index;
        if (flip_quiesce_alarm_edge == 0 && u_dut.alarm) flip_quiesce_alarm_edge = edge_index;
      end
      $asserton;
      flip_quiesce_done = 1'b1;
      wait (!flip_quiesce_request);
      flip_quiesce_done = 1'b0;
      wait (!flip_fault_injected);
      u_dut.u_fault_check.fault_injected = 1'b0;
    end
  end

  // Build the testbench objects and run the selected test
  initial begin
    power_test test;
    tap_bfm tap;
    string name;
    int lengths[NUM_CHAINS];
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no test selected, give +test=<name>");
    for (int c = 0; c < NUM_CHAINS; c++) lengths[c] = int'(CHAIN_LENGTHS[c]);
    cut = new();
    for (int c = 0; c < NUM_CHAINS; c++) cut.len[c] = lengths[c];
    cut.clear();
    sb = new(cut);
    chan = new();
    stall = new();
    tap = new(tb_if, TCK_HALF, name == "power_up");
    test = new(tb_if, mem_if, tap, LONG_CHAINS, lengths);
    tb_if.apb_name = name;
    test.run(name);
    $display(
        "%s: %0d shift pulses, %0d capture pulses, %0d loads checked, o_resp[0] rose %0d times",
        name, u_checks.shift_pulses, u_checks.capture_pulses, cut.checked_loads,
        u_chan.resp0_rise_count);
    if (u_checks.functional_errors != 0)
      $fatal(
          1,
          "%s: %0d cycles with scan outputs active in functional mode",
          name,
          u_checks.functional_errors
      );
    if (u_checks.cut_reset_errors != 0)
      $fatal(1, "%s: %0d CUT reset timing errors", name, u_checks.cut_reset_errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
