// Low-pin-count port and hybrid controller

module sc_lpct
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // TAP side, already in the core domain
    input  logic     i_tap_reset,
    input  logic     i_fifo_valid,
    input  nibble_t  i_fifo_data,
    output logic     o_fifo_ready,
    input  logic     i_req_valid,
    input  reg_req_t i_req,
    output logic     o_rsp_valid,
    output reg_rsp_t o_rsp,
    input  logic     i_rsp_ready,
    output logic     o_snap_valid,
    output status_t  o_snap,
    input  logic     i_snap_ready,

    // Channels and response pins
    input  nibble_t    i_chan,
    output logic [1:0] o_resp,

    // LBIST register file, reached through the LBIST instruction
    output logic     o_lbist_req_valid,
    output reg_req_t o_lbist_req,
    input  logic     i_lbist_rsp_valid,
    input  reg_rsp_t i_lbist_rsp,

    // Codeword decoder
    output logic                 o_cw_flush,
    output logic                 o_cw_dict_direct,
    output logic                 o_cw_nib_valid,
    output nibble_t              o_cw_nib_data,
    output logic                 o_cw_nib_last,
    input  logic                 i_cw_nib_ready,
    input  logic                 i_cw_seg_valid,
    input  logic [          6:0] i_cw_seg_len,
    input  logic [SEG_WIDTH-1:0] i_cw_seg_data,
    output logic                 o_cw_seg_ready,
    input  logic                 i_cw_ctl_valid,
    input  ctl_op_e              i_cw_ctl_op,
    input  logic [         31:0] i_cw_ctl_data,
    input  logic [          3:0] i_cw_ctl_entry,
    input  logic [          4:0] i_cw_ctl_len,
    input  logic                 i_cw_done,
    input  logic                 i_cw_error,
    output logic                 o_cw_dict_write,
    output logic [          3:0] o_cw_dict_entry,
    output logic [          4:0] o_cw_dict_len,
    output logic [         31:0] o_cw_dict_data,

    // Ring generator
    output logic    o_ring_clear,
    output logic    o_ring_step,
    output nibble_t o_ring_inject,
    input  slice_t  i_ring_slice,
    input  mask_t   i_ring_mask_bits,

    // Chain load
    output slice_t o_chain_si,

    // Clock controller
    output logic         o_ate_req,
    input  owner_e       i_owner,
    input  logic         i_path_ready,
    input  logic         i_refused,
    output capture_cfg_t o_capture_cfg,
    output logic         o_slice_valid,
    input  logic         i_shift_pulse,
    output logic         o_capture_start,
    output logic         o_capture_decide,
    output logic         o_capture_take,
    input  logic         i_capture_done,

    // Unload tags, valid in the cycle of i_shift_pulse
    output len_t o_unload_index,
    output logic o_unload_has_response,
    output logic o_unload_last,

    // Mask register
    output logic  o_mask_write,
    output mask_t o_mask_value,
    input  mask_t i_mask,

    // Compactor diagnostic routing
    output logic [2:0] o_diag_sel0,
    output logic [2:0] o_diag_sel1,
    input  logic [1:0] i_diag,

    // MISR
    output logic                  o_misr_clear,
    output logic                  o_misr_compare,
    output logic [MISR_WIDTH-1:0] o_misr_expected,
    input  logic [MISR_WIDTH-1:0] i_misr_signature,
    input  logic                  i_misr_compare_done,
    input  logic                  i_misr_fail,
    input  count_t                i_misr_first_fail_index,
    input  count_t                i_misr_mismatch_count,

    // Fault detection
    input  logic       i_alarm,
    output logic [5:0] o_cfg_parity_error
);
endmodule
