// Toggle handshake with held data across clock domains

// The source holds i_src_data in its own register and flips a request
// toggle; the destination raises o_dst_valid for one cycle when it sees the
// flip and acknowledges with its own toggle. o_src_ready is high when no
// transfer is in flight. Each peer_reset input is the other side's reset
// indication, already synchronized into this side's clock.
module sc_xhs #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned SYNC_STAGES = 3,
    parameter bit SRC_ASYNC_RESET = 1'b0,
    parameter bit DST_ASYNC_RESET = 1'b0
) (
    // Source side
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic             i_src_peer_reset,
    input  logic             i_src_valid,
    input  logic [WIDTH-1:0] i_src_data,
    output logic             o_src_ready,

    // Destination side
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    input  logic             i_dst_peer_reset,
    output logic             o_dst_valid,
    output logic [WIDTH-1:0] o_dst_data
);
endmodule
