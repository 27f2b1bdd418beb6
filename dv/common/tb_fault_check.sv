// Fault line checker, bound into every sc_top

module tb_fault_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_fault
);

  // Set by a test that corrupts a control flop on purpose
  bit fault_injected = 1'b0;

  // The fault detection unit never fires without a fault
  a_no_false_alarm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fault_injected) !i_fault)
  else $fatal(1, "o_fault rose with no injected fault");

endmodule

bind sc_top tb_fault_check u_fault_check (
    .i_clk  (i_clk),
    .i_rst_n(rst_n),
    .i_fault(o_fault)
);
