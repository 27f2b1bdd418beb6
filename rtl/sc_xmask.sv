// Unload capture, per-chain length cut-off and group masking

// i_sample is high in the cycle whose closing edge shifts the CUT; the chain
// outputs and the unload tags are registered on that edge. The outputs are
// the masked bits of the registered unload.
module sc_xmask
  import sc_pkg::*;
#(
    parameter len_t CHAIN_LENGTHS[NUM_CHAINS] = '{default: len_t'(MAX_CHAIN_LEN)}
) (
    input logic i_clk,
    input logic i_rst_n,

    // Mask register
    input  logic  i_mask_write,
    input  mask_t i_mask_value,
    output mask_t o_mask,

    // Unload sample
    input logic   i_sample,
    input slice_t i_so,
    input len_t   i_index,
    input logic   i_has_response,
    input logic   i_last,

    output logic   o_valid,
    output slice_t o_data,
    output logic   o_has_response,
    output logic   o_last
);
endmodule
