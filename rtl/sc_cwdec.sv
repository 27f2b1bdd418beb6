// Codeword decoder

// Payload nibbles enter a bit window, bit 3 first; one codeword is decoded
// per cycle. i_nib_last marks the last payload nibble of a frame; o_done
// follows once every codeword of the payload has been decoded and the
// trailing bits checked. i_flush clears the window, a held run and the frame
// state. DICT_WRITE codewords write the dictionary themselves when
// i_dict_direct is high; otherwise they are only reported and a later write
// comes through the i_dict_* port. o_seg_data[0] is the first output bit.
module sc_cwdec
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_flush,
    input logic i_dict_direct,

    // Payload nibbles
    input  logic    i_nib_valid,
    input  nibble_t i_nib_data,
    input  logic    i_nib_last,
    output logic    o_nib_ready,

    // Data segments
    output logic                 o_seg_valid,
    output logic [          6:0] o_seg_len,
    output logic [SEG_WIDTH-1:0] o_seg_data,
    input  logic                 i_seg_ready,

    // Control codewords
    output logic        o_ctl_valid,
    output ctl_op_e     o_ctl_op,
    output logic [31:0] o_ctl_data,
    output logic [ 3:0] o_ctl_entry,
    output logic [ 4:0] o_ctl_len,

    output logic o_done,
    output logic o_error,

    // Staged dictionary write
    input logic        i_dict_write,
    input logic [ 3:0] i_dict_entry,
    input logic [ 4:0] i_dict_len,
    input logic [31:0] i_dict_data,

    output logic [DICT_ENTRIES-1:0] o_dict_parity_error
);
endmodule
