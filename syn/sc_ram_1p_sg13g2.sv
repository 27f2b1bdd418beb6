// SG13G2 single-port RAM

module sc_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);

  if (DEPTH == MACRO_DEPTH && WIDTH == MACRO_WIDTH) begin : g_macro
    // The macro reads with REN and writes with WEN, both qualified by MEN.
    // A_DLY is tied high as the datasheet recommends, and the BIST port is
    // off, so A_BIST_EN stays low and the functional port is always selected.
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (i_we),
        .A_REN      (~i_we),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       ({MACRO_WIDTH{1'b1}}),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR({MACRO_ADDR_WIDTH{1'b0}}),
        .A_BIST_DIN ({MACRO_WIDTH{1'b0}}),
        .A_BIST_BM  ({MACRO_WIDTH{1'b0}})
    );
  end else begin : g_no_macro
    $error("sc_ram_1p: no SG13G2 macro for %0d x %0d", DEPTH, WIDTH);
  end

endmodule
