// TAP and reset testbench

module tb_jtag;

  import sc_pkg::*;
  import tb_jtag_pkg::*;

  localparam realtime TIMEOUT = 10_000_000.0;

  logic [NUM_CHAINS-1:0] chain_si;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  tb_jtag_if #(.BSR_CELLS(BSR_CELLS)) vif ();

  sc_top dut (
      .i_clk        (vif.clk),
      .i_rst_n      (vif.rst_n),
      .i_tck        (vif.tck),
      .i_trst_n     (vif.trst_n),
      .i_tms        (vif.tms),
      .i_tdi        (vif.tdi),
      .o_tdo        (vif.tdo),
      .o_tdo_en     (vif.tdo_en),
      .o_bsr_capture(vif.bsr_capture),
      .o_bsr_shift  (vif.bsr_shift),
      .o_bsr_update (vif.bsr_update),
      .o_bsr_extest (vif.bsr_extest),
      .i_bsr_tdo    (vif.bsr_tdo),
      .i_chan       ('0),
      .o_resp       (vif.resp),
      .o_chain_si   (chain_si),
      .i_chain_so   ('0),
      .o_scan_en    (vif.scan_en),
      .o_cut_clk    (vif.cut_clk),
      .o_cut_rst_n  (vif.cut_rst_n),
      .o_quiesce_req(vif.quiesce_req),
      .i_quiesce_ack(vif.quiesce_ack),
      .i_wake_req   (1'b0),
      .i_lbist_start(1'b0),
      .i_psel       (1'b0),
      .i_penable    (1'b0),
      .i_pwrite     (1'b0),
      .i_paddr      ('0),
      .i_pwdata     ('0),
      .i_pstrb      ('0),
      .i_pprot      ('0),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_fault      (vif.fault),
      .o_irq        (irq)
  );

  tb_jtag_bsr #(
      .CELLS      (BSR_CELLS),
      .INPUT_CELLS(BSR_INPUT_CELLS)
  ) bsr (
      .i_tck    (vif.tck),
      .i_tdi    (vif.tdi),
      .i_capture(vif.bsr_capture),
      .i_shift  (vif.bsr_shift),
      .i_update (vif.bsr_update),
      .i_extest (vif.bsr_extest),
      .i_pin    (vif.pin_in),
      .i_core   (vif.core_out),
      .o_tdo    (vif.bsr_tdo),
      .o_pin    (vif.pin_out),
      .o_update (vif.bsr_latch)
  );

  tb_jtag_func func (
      .i_clk          (vif.clk),
      .i_enable       (vif.ack_enable),
      .i_quiesce_req  (vif.quiesce_req),
      .o_quiesce_ack  (vif.quiesce_ack),
      .o_request_count(vif.request_count)
  );

  tb_jtag_fdm fdm (
      .i_clk    (vif.clk),
      .i_request(vif.fdm_request),
      .o_done   (vif.fdm_done),
      .o_found  (vif.fdm_found)
  );

  // Generate the core clock, stopping it only when low
  initial begin
    vif.clk = 1'b0;
    vif.clk_run = 1'b1;
    forever begin
      #(CLK_PERIOD / 2);
      if (vif.clk_run || vif.clk) vif.clk = ~vif.clk;
    end
  end

  // Run the test named on the command line
  initial begin
    tb_jtag_env env;
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "idcode";
    env = new(vif);
    env.run(test);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(TIMEOUT);
    $fatal(1, "time-out");
  end

endmodule
