// 64-bit MISR with signature compare

module sc_misr
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    // Compacted unload
    input logic                 i_valid,
    input logic [CMP_WIDTH-1:0] i_data,
    input logic                 i_has_response,
    input logic                 i_last,

    // Compare against the expected signature
    input logic                  i_compare,
    input logic [MISR_WIDTH-1:0] i_expected,

    output logic [MISR_WIDTH-1:0] o_signature,
    output logic                  o_compare_done,
    output logic                  o_fail,
    output count_t                o_first_fail_index,
    output count_t                o_mismatch_count,
    output count_t                o_response_count
);
endmodule
