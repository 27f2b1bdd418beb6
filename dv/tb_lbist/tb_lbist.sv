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

  logic clk;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  sc_top_if tb_if (.clk(clk));

  `include "sc_top_lbist.svh"

  // No boundary-scan register and no instruments
  assign tb_if.bsr_tdo = 1'b0;
  assign tb_if.ijtag_so = '0;

  tb_lbist_cut u_cut (
      .i_clk        (clk),
      .i_rst_n      (tb_if.rst_n),
      .i_cut_clk    (tb_if.cut_clk),
      .i_scan_en    (tb_if.scan_en),
      .i_cut_rst_n  (tb_if.cut_rst_n),
      .i_chain_si   (tb_if.chain_si),
      .o_chain_so   (tb_if.chain_so),
      .i_quiesce_req(tb_if.quiesce_req)
  );

  tb_lbist_func u_func (
      .i_clk        (clk),
      .i_quiesce_req(tb_if.quiesce_req),
      .o_quiesce_ack(tb_if.quiesce_ack)
  );

  tb_lbist_checks u_checks (
      .i_clk        (clk),
      .i_rst_n      (tb_if.rst_n),
      .i_cut_clk    (tb_if.cut_clk),
      .i_scan_en    (tb_if.scan_en),
      .i_chain_si   (tb_if.chain_si),
      .i_cut_rst_n  (tb_if.cut_rst_n),
      .i_quiesce_req(tb_if.quiesce_req),
      .i_quiesce_ack(tb_if.quiesce_ack)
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
    test = new(tb_if, tap, lengths);
    fork
      test.apb.track_reset();
    join_none
    if (!$value$plusargs("test=%s", name)) $fatal(1, "no test selected, give +test=<name>");
    tb_if.apb_name = name;
    test.run(name);
    $display(
        "%s: %0d loads checked against the model, %0d APB transfers (%0d wait states), %0d TAP accesses",
        name, cut.checked_loads, tb_if.apb_transfers, tb_if.apb_wait_states, tap.access_count);
    $display("TEST PASSED");
    $finish;
  end

endmodule
