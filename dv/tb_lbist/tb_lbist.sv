// LBIST testbench top

module tb_lbist
  import sc_pkg::*;
  import tb_lbist_pkg::*;
  import sc_tap_bfm_pkg::*;
  import tb_lbist_tests_pkg::*;
;

  localparam realtime CLK_HALF = 6.25ns;
  localparam realtime TCK_HALF = 25.7ns;
  localparam int unsigned LONGEST_CHAIN = 28;

  // Unequal short chains, the longest three at 28 cells
  typedef len_t lengths_t[NUM_CHAINS];

  function automatic lengths_t chain_lengths();
    lengths_t lengths;
    for (int c = 0; c < NUM_CHAINS; c++) lengths[c] = len_t'(16 + (c * 7) % 13);
    lengths[0]   = len_t'(LONGEST_CHAIN);
    lengths[1]   = len_t'(LONGEST_CHAIN);
    lengths[127] = len_t'(LONGEST_CHAIN);
    return lengths;
  endfunction

  localparam lengths_t CHAIN_LENGTHS = chain_lengths();

  logic                  clk;
  logic                  tdo_en;
  logic                  bsr_capture;
  logic                  bsr_shift;
  logic                  bsr_update;
  logic                  bsr_extest;
  logic [NUM_CHAINS-1:0] chain_si;
  logic [NUM_CHAINS-1:0] chain_so;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  sc_tb_if tb_if (.clk(clk));
  tb_lbist_if func_if (.clk(clk));

  sc_top #(
      .CHAIN_LENGTHS(CHAIN_LENGTHS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (tb_if.rst_n),
      .i_tck        (tb_if.tck),
      .i_trst_n     (tb_if.trst_n),
      .i_tms        (tb_if.tms),
      .i_tdi        (tb_if.tdi),
      .o_tdo        (tb_if.tdo),
      .o_tdo_en     (tdo_en),
      .o_bsr_capture(bsr_capture),
      .o_bsr_shift  (bsr_shift),
      .o_bsr_update (bsr_update),
      .o_bsr_extest (bsr_extest),
      .i_bsr_tdo    (1'b0),
      .i_chan       (func_if.chan),
      .o_resp       (tb_if.resp),
      .o_chain_si   (chain_si),
      .i_chain_so   (chain_so),
      .o_scan_en    (func_if.scan_en),
      .o_cut_clk    (func_if.cut_clk),
      .o_cut_rst_n  (func_if.cut_rst_n),
      .o_quiesce_req(func_if.quiesce_req),
      .i_quiesce_ack(func_if.quiesce_ack),
      .i_wake_req   (func_if.wake_req),
      .i_lbist_start(func_if.lbist_start),
      .i_psel       (tb_if.psel),
      .i_penable    (tb_if.penable),
      .i_pwrite     (tb_if.pwrite),
      .i_paddr      (tb_if.paddr),
      .i_pwdata     (tb_if.pwdata),
      .i_pstrb      (tb_if.pstrb),
      .i_pprot      (tb_if.pprot),
      .o_pready     (tb_if.pready),
      .o_prdata     (tb_if.prdata),
      .o_pslverr    (tb_if.pslverr),
      .o_fault      (func_if.fault),
      .o_irq        (func_if.irq)
  );

  tb_lbist_cut u_cut (
      .i_clk        (clk),
      .i_rst_n      (tb_if.rst_n),
      .i_cut_clk    (func_if.cut_clk),
      .i_scan_en    (func_if.scan_en),
      .i_cut_rst_n  (func_if.cut_rst_n),
      .i_chain_si   (chain_si),
      .o_chain_so   (chain_so),
      .i_quiesce_req(func_if.quiesce_req)
  );

  tb_lbist_func u_func (
      .i_clk        (clk),
      .i_quiesce_req(func_if.quiesce_req),
      .o_quiesce_ack(func_if.quiesce_ack)
  );

  tb_lbist_checks u_checks (
      .i_clk        (clk),
      .i_rst_n      (tb_if.rst_n),
      .i_cut_clk    (func_if.cut_clk),
      .i_scan_en    (func_if.scan_en),
      .i_chain_si   (chain_si),
      .i_cut_rst_n  (func_if.cut_rst_n),
      .i_quiesce_req(func_if.quiesce_req),
      .i_quiesce_ack(func_if.quiesce_ack)
  );

  tb_lbist_fdm u_fdm (.i_clk(clk));

  // Keep the bound alarm check off from an injection to the next core reset
  always @(negedge clk) u_dut.u_fault_check.fault_injected = alarm_injected;

  // Build the testbench objects and run the selected test
  initial begin
    lbist_test test;
    tap_bfm tap;
    string name;
    int lengths[NUM_CHAINS];

    // Give i_rst_n a falling edge before the first clock edge, whatever its initial value
    tb_if.rst_n = 1'b1;
    #1ns;
    for (int c = 0; c < NUM_CHAINS; c++) lengths[c] = int'(CHAIN_LENGTHS[c]);
    pins = new();
    cut  = new();
    for (int c = 0; c < NUM_CHAINS; c++) cut.len[c] = lengths[c];
    tap  = new(tb_if, TCK_HALF);
    test = new(tb_if, func_if, tap, lengths);
    fork
      test.apb.track_reset();
    join_none
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no test selected, give +test=<name>");
    test.run(name);
    $display(
        "%s: %0d loads checked against the model, %0d APB transfers (%0d wait states), %0d TAP accesses",
        name, cut.checked_loads, test.apb.transfers, test.apb.wait_states, tap.access_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
