// Functional side: quiesce acknowledge with a programmable delay

module tb_lbist_func (
    input  logic i_clk,
    input  logic i_quiesce_req,
    output logic o_quiesce_ack
);

  int unsigned request_cycles;

  initial begin
    request_cycles = 0;
    o_quiesce_ack  = 1'b0;
  end

  // Acknowledge after the delay, or never for a negative delay, and drop it with the
  // request or when a test withdraws it. The delay counts from edge 1, so an
  // acknowledge with delay d is first sampled at edge d + 2.
  always @(posedge i_clk) begin
    if (!i_quiesce_req || tb_lbist_pkg::quiesce_force_low) begin
      request_cycles = 0;
      o_quiesce_ack <= #1ns 1'b0;
    end else begin
      if (tb_lbist_pkg::quiesce_ack_delay >= 0 && request_cycles >= tb_lbist_pkg::quiesce_ack_delay)
        o_quiesce_ack <= #1ns 1'b1;
      request_cycles++;
    end

    // Acknowledge in the cycle the request rises, so edge 1 samples it
    #2ns;
    if (tb_lbist_pkg::quiesce_ack_at_once && i_quiesce_req && !tb_lbist_pkg::quiesce_force_low)
      o_quiesce_ack = 1'b1;
  end

endmodule
