// TAP and reset testbench

module tb_jtag;

  import sc_pkg::*;
  import tb_jtag_pkg::*;

  localparam realtime TIMEOUT = 10_000_000.0;

  tb_jtag_if #(.BSR_CELLS(BSR_CELLS)) tb_if ();

  sc_top dut (
      .i_clk(tb_if.clk),
      `include "sc_top_ports.svh"
  );

  // Hold the channel, chain, functional and APB inputs idle
  assign tb_if.chan        = '0;
  assign tb_if.chain_so    = '0;
  assign tb_if.ijtag_so    = '0;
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
