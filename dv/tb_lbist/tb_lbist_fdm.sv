// Control flop corruption that sets the fault detection alarm

module tb_lbist_fdm (
    input logic i_clk
);

  import sc_fdm_pkg::*;
  import sc_fdm_table_pkg::*;

  function automatic bit listed(logic [15:0] value);
    foreach (CWDEC_LEGAL[i]) if (16'(CWDEC_LEGAL[i]) == value) return 1'b1;
    return 1'b0;
  endfunction

  // Force the decoder's control opcode for one edge to a value that makes its
  // partition unlisted. The decoder is idle in LBIST, so only the alarm follows.
  always @(negedge i_clk) begin
    if (tb_lbist_pkg::alarm_request && !tb_lbist_pkg::alarm_done) begin
      fdm_cwdec_t cwdec;
      bit found;
      found = 1'b0;
      tb_lbist_pkg::alarm_injected = 1'b1;
      tb_lbist.u_dut.u_fault_check.fault_injected = 1'b1;
      cwdec = tb_lbist.u_dut.cw_fdm_state;
      for (int pick = 0; pick < 16 && !found; pick++) begin
        cwdec.ctl_op = 4'(pick);
        found = !listed(16'(cwdec));
      end
      if (!found) $fatal(1, "fdm: no unlisted value of the decoder partition to force");
      $display("fdm: forcing the decoder opcode to %h for one edge", cwdec.ctl_op);
      $assertoff;
      force tb_lbist.u_dut.u_cwdec.ctl_op_r = type (tb_lbist.u_dut.u_cwdec.ctl_op_r)'(cwdec.ctl_op);
      @(negedge i_clk);
      release tb_lbist.u_dut.u_cwdec.ctl_op_r;
      @(negedge i_clk);
      $asserton;
      tb_lbist_pkg::alarm_done = 1'b1;
    end
  end

endmodule
