// Functional-side model with the quiesce handshake

module sc_func_model (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_quiesce_req,
    output logic o_quiesce_ack,
    output logic o_wake_req,
    output logic o_lbist_start,
    input  logic i_fault,
    input  logic i_irq
);

  int unsigned req_cycles;

  initial begin
    req_cycles    = 0;
    o_quiesce_ack = 1'b0;
    o_wake_req    = 1'b0;
    o_lbist_start = 1'b0;
  end

  // Acknowledge quiesce after a programmable delay, drop it with the request
  always @(posedge i_clk) begin
    if (!i_quiesce_req || sc_tb_pkg::quiesce_force_low) begin
      req_cycles = 0;
      o_quiesce_ack <= #1ns 1'b0;
    end else begin
      if (req_cycles >= sc_tb_pkg::quiesce_ack_delay) o_quiesce_ack <= #1ns 1'b1;
      req_cycles++;
    end
  end

  // Fault and interrupt stay low until the LBIST manager is built
  always @(posedge i_clk) begin
    if (i_rst_n && (i_fault !== 1'b0 || i_irq !== 1'b0))
      $fatal(1, "func: o_fault %b o_irq %b, both must be 0", i_fault, i_irq);
  end

endmodule
