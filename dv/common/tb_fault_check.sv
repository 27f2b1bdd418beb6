// Fault detection alarm checker, bound into every sc_top

module tb_fault_check (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_alarm,
    input logic i_fault
);

  // Set by a test that corrupts a control flop or a parity bit on purpose
  bit fault_injected = 1'b0;

  // The fault detection unit never fires without a fault. The fault line also
  // carries a failed LBIST session, so the alarm itself is checked.
  a_no_false_alarm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || fault_injected) !i_alarm)
  else $fatal(1, "the fault detection alarm rose with no injected fault");

  // The fault line is high whenever the alarm is set
  a_alarm_on_fault_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alarm |-> i_fault)
  else $fatal(1, "alarm set with o_fault low");

endmodule

bind sc_top tb_fault_check u_fault_check (
    .i_clk  (i_clk),
    .i_rst_n(rst_n),
    .i_alarm(alarm),
    .i_fault(o_fault)
);
