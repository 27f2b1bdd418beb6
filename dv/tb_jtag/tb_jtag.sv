// TAP and reset testbench

module tb_jtag;

  import sc_pkg::*;
  import tb_jtag_pkg::*;

  localparam realtime TIMEOUT = 10_000_000.0;

  tb_jtag_if #(.BSR_CELLS(BSR_CELLS)) tb_if ();

  // Memory BIST ports: no collars and no fuse box
  sc_mbist_pkg::mem_req_t                                unused_mem_test_req;
  logic                     [sc_mbist_pkg::NUM_MEMS-1:0] unused_mem_test_select;
  sc_mbist_pkg::repair_t    [sc_mbist_pkg::NUM_MEMS-1:0] unused_mem_repair;
  logic                                                  unused_fuse_req;
  sc_mbist_pkg::fuse_addr_t                              unused_fuse_addr;

  sc_top dut (
      .i_clk            (tb_if.clk),
      .i_por_n          (tb_if.por_n),
      .i_mbist_start    (1'b0),
      .o_mem_test_req   (unused_mem_test_req),
      .o_mem_test_select(unused_mem_test_select),
      .i_mem_test_rdata ('0),
      .o_mem_repair     (unused_mem_repair),
      .o_fuse_req       (unused_fuse_req),
      .o_fuse_addr      (unused_fuse_addr),
      .i_fuse_valid     (1'b0),
      .i_fuse_rdata     ('0),
      `include "sc_top_ports.svh"
  );

  // Hold the channel, chain, functional and APB inputs idle
  assign tb_if.chan        = '0;
  assign tb_if.chain_so    = '0;
  assign tb_if.wake_req    = 1'b0;
  assign tb_if.lbist_start = 1'b0;
  assign tb_if.psel        = 1'b0;
  assign tb_if.penable     = 1'b0;
  assign tb_if.pwrite      = 1'b0;
  assign tb_if.paddr       = '0;
  assign tb_if.pwdata      = '0;
  assign tb_if.pstrb       = '0;
  assign tb_if.pprot       = '0;

  tb_jtag_bsr #(
      .CELLS      (BSR_CELLS),
      .INPUT_CELLS(BSR_INPUT_CELLS)
  ) bsr (
      .i_tck    (tb_if.tck),
      .i_tdi    (tb_if.tdi),
      .i_capture(tb_if.bsr_capture),
      .i_shift  (tb_if.bsr_shift),
      .i_update (tb_if.bsr_update),
      .i_extest (tb_if.bsr_extest),
      .i_pin    (tb_if.pin_in),
      .i_core   (tb_if.core_out),
      .o_tdo    (tb_if.bsr_tdo),
      .o_pin    (tb_if.pin_out),
      .o_update (tb_if.bsr_latch)
  );

  // Instruments on the external ports of the network
  for (genvar k = 0; k < sc_ijtag_pkg::IJTAG_PORT_COUNT; k++) begin : g_instr
    logic [IJTAG_TDR_LENGTH[k]-1:0] value;

    tb_jtag_instr #(
        .LENGTH(IJTAG_TDR_LENGTH[k])
    ) instr (
        .i_tck    (tb_if.tck),
        .i_reset  (tb_if.ijtag_reset),
        .i_select (tb_if.ijtag_sel[k]),
        .i_capture(tb_if.ijtag_capture),
        .i_shift  (tb_if.ijtag_shift),
        .i_update (tb_if.ijtag_update),
        .i_si     (tb_if.ijtag_si[k]),
        .o_so     (tb_if.ijtag_so[k]),
        .o_value  (value),
        .o_count  (tb_if.instr_count[k])
    );

    assign tb_if.instr_value[k] = 64'(value);
  end

  // Watch the SIB update cells, and hold one flipped while a test asks for it
  assign tb_if.sib_update = dut.u_ijtag.update_r;

  // The flipped cell breaks the network's own invariants on purpose, so every
  // assertion is off until the test has cleared the alarm by a core reset
  initial begin
    logic [sc_ijtag_pkg::IJTAG_SIB_COUNT-1:0] flipped;
    forever begin
      wait (tb_if.flip_sib >= 0);
      $assertoff;
      dut.u_fault_check.fault_injected = 1'b1;
      tb_if.alarm_expected = 1'b1;
      flipped = dut.u_ijtag.update_r ^ (sc_ijtag_pkg::IJTAG_SIB_COUNT'(1) << tb_if.flip_sib);
      force dut.u_ijtag.update_r = flipped;
      tb_if.flip_done = 1'b1;
      wait (tb_if.flip_sib < 0);
      release dut.u_ijtag.update_r;
      tb_if.flip_done = 1'b0;
      wait (!tb_if.alarm_expected);
      dut.u_fault_check.fault_injected = 1'b0;
      $asserton;
    end
  end

  // Detach the memory BIST TDR while a test asks for it. Its segment then
  // reads 0 and issues no register access, as the network model's detached
  // segment does; the TDR has its own tests behind SIB_MBIST.
  initial begin
    forever begin
      wait (tb_if.detach_mbist_tdr);
      force dut.u_mbist.i_tdr_select = 1'b0;
      force dut.ijtag_int_so = '0;
      wait (!tb_if.detach_mbist_tdr);
      release dut.u_mbist.i_tdr_select;
      release dut.ijtag_int_so;
    end
  end

  tb_jtag_func func (
      .i_clk          (tb_if.clk),
      .i_enable       (tb_if.ack_enable),
      .i_quiesce_req  (tb_if.quiesce_req),
      .o_quiesce_ack  (tb_if.quiesce_ack),
      .o_request_count(tb_if.request_count)
  );

  tb_jtag_fdm fdm (
      .i_clk    (tb_if.clk),
      .i_request(tb_if.fdm_request),
      .o_done   (tb_if.fdm_done),
      .o_found  (tb_if.fdm_found)
  );

  // Generate the core clock, stopping it only when low
  initial begin
    tb_if.clk = 1'b0;
    tb_if.clk_run = 1'b1;
    forever begin
      #(CLK_PERIOD / 2);
      if (tb_if.clk_run || tb_if.clk) tb_if.clk = ~tb_if.clk;
    end
  end

  // Run the test named on the command line
  initial begin
    tb_jtag_env env;
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "idcode";
    env = new(tb_if);
    env.run(test);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(TIMEOUT);
    $fatal(1, "time-out");
  end

endmodule
