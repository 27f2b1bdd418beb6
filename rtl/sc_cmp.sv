// XOR space compactor, 128 chains to 8 outputs

module sc_cmp
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_valid,
    input slice_t i_data,
    input logic   i_has_response,
    input logic   i_last,

    // Diagnostic routing
    input logic [2:0] i_diag_sel0,
    input logic [2:0] i_diag_sel1,

    output logic                 o_valid,
    output logic [CMP_WIDTH-1:0] o_data,
    output logic                 o_has_response,
    output logic                 o_last,
    output logic [          1:0] o_diag
);
endmodule
