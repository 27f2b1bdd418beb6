// Ring generator and phase shifter

// o_slice and o_mask_bits are the phase shifter outputs of the current state.
module sc_ring
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_clear,
    input logic                  i_seed_load,
    input logic [RING_WIDTH-1:0] i_seed,
    input logic                  i_step,
    input nibble_t               i_inject,

    output logic [RING_WIDTH-1:0] o_state,
    output slice_t                o_slice,
    output mask_t                 o_mask_bits
);
endmodule
