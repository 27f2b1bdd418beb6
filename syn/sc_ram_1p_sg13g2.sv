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
    localparam int unsigned HOLD_WIDTH = 3 + MACRO_ADDR_WIDTH + MACRO_WIDTH;

    logic [HOLD_WIDTH-1:0] hold_in;
    logic [HOLD_WIDTH-1:0] hold_out;

    // Delay every input of the macro by one delay cell. The macro needs about
    // 1 ns of hold time at the slow corner, more than a path from a flop
    // through a few gates gives, and the layout flow keeps these cells.
    assign hold_in = {i_en, i_we, ~i_we, i_addr, i_wdata};

    for (genvar b = 0; b < HOLD_WIDTH; b++) begin : g_hold
      sg13g2_dlygate4sd3_1 u_delay (
          .A(hold_in[b]),
          .X(hold_out[b])
      );
    end

    // The macro reads with REN and writes with WEN, both qualified by MEN.
    // A_DLY is tied high as the datasheet recommends, and the BIST port is
    // off, so A_BIST_EN stays low and the functional port is always selected.
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (hold_out[HOLD_WIDTH-1]),
        .A_WEN      (hold_out[HOLD_WIDTH-2]),
        .A_REN      (hold_out[HOLD_WIDTH-3]),
        .A_ADDR     (hold_out[MACRO_WIDTH+:MACRO_ADDR_WIDTH]),
        .A_DIN      (hold_out[MACRO_WIDTH-1:0]),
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
