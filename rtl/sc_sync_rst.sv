// Reset indication from the other clock domain

// o_peer_reset is high while the own reset is applied and while the peer's
// active-low reset level i_peer_rst_n, seen through STAGES flops, is low.
module sc_sync_rst #(
    parameter int unsigned STAGES = 2,
    parameter bit ASYNC_RESET = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_peer_rst_n,
    output logic o_peer_reset
);
endmodule
