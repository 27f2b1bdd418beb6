// Functional-side quiesce model

module tb_jtag_func #(
    parameter int ACK_DELAY = 6
) (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_quiesce_req,
    output logic o_quiesce_ack,
    output int   o_request_count
);

  int wait_count;

  // Acknowledge after a delay, drop with the request
  always @(posedge i_clk) begin
    if (!i_quiesce_req || !i_enable) begin
      wait_count <= 0;
      o_quiesce_ack <= 1'b0;
    end else if (wait_count < ACK_DELAY) begin
      wait_count <= wait_count + 1;
    end else begin
      o_quiesce_ack <= 1'b1;
    end
  end

  // Count rising requests
  logic request_q;
  always @(posedge i_clk) begin
    request_q <= i_quiesce_req;
    if (i_quiesce_req && !request_q) o_request_count <= o_request_count + 1;
  end

  initial begin
    o_quiesce_ack = 1'b0;
    o_request_count = 0;
    request_q = 1'b0;
    wait_count = 0;
  end

  // Acknowledge only while requested
  property p_ack_held;
    @(posedge i_clk) o_quiesce_ack |-> i_quiesce_req || $past(
        i_quiesce_req
    );
  endproperty
  a_ack_held :
  assert property (p_ack_held)
  else $error("acknowledge without a request");

endmodule
