// Gray-pointer asynchronous FIFO

module sc_afifo #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH_LOG2 = 3,
    parameter int unsigned SYNC_STAGES = 3,
    parameter bit WRITE_ASYNC_RESET = 1'b1,
    parameter bit READ_ASYNC_RESET = 1'b0
) (
    // Write side
    input  logic             i_wclk,
    input  logic             i_wrst_n,
    input  logic             i_wpeer_reset,
    input  logic             i_wvalid,
    input  logic [WIDTH-1:0] i_wdata,
    output logic             o_wready,

    // Read side
    input  logic             i_rclk,
    input  logic             i_rrst_n,
    input  logic             i_rpeer_reset,
    output logic             o_rvalid,
    output logic [WIDTH-1:0] o_rdata,
    input  logic             i_rready
);
endmodule
