// Functional side of the quiesce handshake

module tb_quiesce_ack (
    input  logic i_clk,
    input  logic i_quiesce_req,
    output logic o_quiesce_ack
);

  // Cycles from the request to the acknowledge, set by the testbench
  int unsigned ack_delay;
  int unsigned request_cycles;

  initial begin
    ack_delay      = 6;
    request_cycles = 0;
    o_quiesce_ack  = 1'b0;
  end

  // Acknowledge after the delay and drop it with the request
  always @(posedge i_clk) begin
    if (!i_quiesce_req) begin
      request_cycles = 0;
      o_quiesce_ack <= #1ns 1'b0;
    end else begin
      if (request_cycles >= ack_delay) o_quiesce_ack <= #1ns 1'b1;
      request_cycles++;
    end
  end

endmodule
