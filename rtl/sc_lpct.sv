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
    output logic                    o_cw_flush,
    output logic                    o_cw_dict_direct,
    output logic                    o_cw_nib_valid,
    output nibble_t                 o_cw_nib_data,
    output logic                    o_cw_nib_last,
    input  logic                    i_cw_nib_ready,
    input  logic                    i_cw_seg_valid,
    input  logic    [          6:0] i_cw_seg_len,
    input  logic    [SEG_WIDTH-1:0] i_cw_seg_data,
    output logic                    o_cw_seg_ready,
    input  logic                    i_cw_ctl_valid,
    input  ctl_op_e                 i_cw_ctl_op,
    input  logic    [         31:0] i_cw_ctl_data,
    input  logic    [          3:0] i_cw_ctl_entry,
    input  logic    [          4:0] i_cw_ctl_len,
    input  logic                    i_cw_done,
    input  logic                    i_cw_error,
    output logic                    o_cw_dict_write,
    output logic    [          3:0] o_cw_dict_entry,
    output logic    [          4:0] o_cw_dict_len,
    output logic    [         31:0] o_cw_dict_data,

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
    output logic                    o_misr_clear,
    output logic                    o_misr_clear_signature,
    output logic                    o_misr_compare,
    output logic   [MISR_WIDTH-1:0] o_misr_expected,
    input  logic   [MISR_WIDTH-1:0] i_misr_signature,
    input  logic                    i_misr_compare_done,
    input  logic                    i_misr_fail,
    input  count_t                  i_misr_first_fail_index,
    input  count_t                  i_misr_mismatch_count,

    // Fault detection
    input  logic                        i_alarm,
    output logic                  [5:0] o_cfg_parity_error,
    output sc_fdm_pkg::fdm_lpct_t       o_fdm_state
);

  // Configuration
  logic                       ate_en;
  logic                       chan_en;
  logic                       clear;
  len_t                       chain_len;
  nibble_t                    warmup;
  logic                       active;
  logic                       cfg_mask_write;
  mask_t                      cfg_mask_value;
  count_t                     capture_count;
  logic       [          7:0] commit_count;

  // Source to receiver
  logic                       nib_valid;
  nibble_t                    nib_data;
  logic                       nib_ready;
  logic                       src_tap;
  logic                       boundary;
  logic                       src_overrun;
  logic                       src_overflow;

  // Receiver to sequencer and staging
  logic                       load_step;
  len_t                       load_index;
  logic                       load_last;
  logic                       load_abort;
  logic                       ring_free;
  logic                       ring_pending;
  logic                       abort_busy;
  logic       [CRC_WIDTH-1:0] load_crc;
  logic                       dec_valid;
  logic                       dec_take;
  mask_mode_e                 dec_mode;
  logic                       ctl_start;
  logic                       ctl_drop;
  logic                       ctl_commit;
  logic                       ctl_stage_error;
  logic                       ctl_pending;
  logic                       seq_idle;

  // Events
  logic                       ev_capture;
  logic                       ev_load_error;
  logic                       ev_frame_error;
  logic                       ev_control_error;
  logic                       ev_commit;
  logic                       resume_wait;

  // Stream effects on the mask and MISR
  logic                       seq_mask_write;
  mask_t                      seq_mask_value;
  logic                       ctl_mask_write;
  mask_t                      ctl_mask_value;
  logic                       ctl_misr_clear;
  logic                       ctl_misr_compare;
  logic                       ring_clear;
  logic                       ring_step;

  // The tester streams only while it asks for and holds the path
  assign active = ate_en & (i_owner == OWNER_ATE);

  sc_lpct_regs u_regs (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_tap_reset            (i_tap_reset),
      .i_req_valid            (i_req_valid),
      .i_req                  (i_req),
      .o_rsp_valid            (o_rsp_valid),
      .o_rsp                  (o_rsp),
      .i_rsp_ready            (i_rsp_ready),
      .o_lbist_req_valid      (o_lbist_req_valid),
      .o_lbist_req            (o_lbist_req),
      .i_lbist_rsp_valid      (i_lbist_rsp_valid),
      .i_lbist_rsp            (i_lbist_rsp),
      .o_ate_en               (ate_en),
      .o_chan_en              (chan_en),
      .o_clear                (clear),
      .o_chain_len            (chain_len),
      .o_warmup               (warmup),
      .o_capture_cfg          (o_capture_cfg),
      .o_diag_sel0            (o_diag_sel0),
      .o_diag_sel1            (o_diag_sel1),
      .o_mask_write           (cfg_mask_write),
      .o_mask_value           (cfg_mask_value),
      .i_mask                 (i_mask),
      .o_cfg_parity_error     (o_cfg_parity_error),
      .i_capture              (ev_capture),
      .i_load_error           (ev_load_error),
      .i_frame_error          (ev_frame_error),
      .i_control_error        (ev_control_error),
      .i_commit               (ev_commit),
      .i_overrun              (src_overrun | (src_overflow & boundary)),
      .i_refused              (i_refused),
      .i_resume_wait          (resume_wait),
      .i_owner                (i_owner),
      .i_alarm                (i_alarm),
      .i_misr_signature       (i_misr_signature),
      .i_misr_compare_done    (i_misr_compare_done),
      .i_misr_fail            (i_misr_fail),
      .i_misr_first_fail_index(i_misr_first_fail_index),
      .i_misr_mismatch_count  (i_misr_mismatch_count),
      .o_capture_count        (capture_count),
      .o_commit_count         (commit_count),
      .o_snap_valid           (o_snap_valid),
      .o_snap                 (o_snap),
      .i_snap_ready           (i_snap_ready),
      .i_diag                 (i_diag),
      .o_resp                 (o_resp),
      .o_fdm_state            (o_fdm_state.regs)
  );

  sc_lpct_src u_src (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_chan_en   (chan_en),
      .i_owned     (active),
      .i_boundary  (boundary),
      .i_chan      (i_chan),
      .i_tap_reset (i_tap_reset),
      .i_fifo_valid(i_fifo_valid),
      .i_fifo_data (i_fifo_data),
      .o_fifo_ready(o_fifo_ready),
      .o_nib_valid (nib_valid),
      .o_nib_data  (nib_data),
      .i_nib_ready (nib_ready),
      .o_src_tap   (src_tap),
      .o_overrun   (src_overrun),
      .o_overflow  (src_overflow),
      .o_fdm_state (o_fdm_state.src)
  );

  sc_lpct_rx u_rx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_active         (active),
      .i_chain_len      (chain_len),
      .i_warmup         (warmup),
      .i_nib_valid      (nib_valid),
      .i_nib_data       (nib_data),
      .o_nib_ready      (nib_ready),
      .i_src_tap        (src_tap),
      .i_tap_reset      (i_tap_reset),
      .i_overflow       (src_overflow),
      .o_boundary       (boundary),
      .o_ring_clear     (ring_clear),
      .o_ring_step      (ring_step),
      .o_ring_inject    (o_ring_inject),
      .o_load_step      (load_step),
      .o_load_index     (load_index),
      .o_load_last      (load_last),
      .o_load_abort     (load_abort),
      .i_ring_free      (ring_free),
      .i_ring_pending   (ring_pending),
      .i_abort_busy     (abort_busy),
      .i_load_crc       (load_crc),
      .o_dec_valid      (dec_valid),
      .o_dec_take       (dec_take),
      .o_dec_mode       (dec_mode),
      .o_cw_flush       (o_cw_flush),
      .o_cw_nib_valid   (o_cw_nib_valid),
      .o_cw_nib_data    (o_cw_nib_data),
      .o_cw_nib_last    (o_cw_nib_last),
      .i_cw_nib_ready   (i_cw_nib_ready),
      .i_cw_seg_valid   (i_cw_seg_valid),
      .i_cw_done        (i_cw_done),
      .i_cw_error       (i_cw_error),
      .o_ctl_start      (ctl_start),
      .o_ctl_drop       (ctl_drop),
      .o_ctl_commit     (ctl_commit),
      .i_ctl_stage_error(ctl_stage_error),
      .i_ctl_pending    (ctl_pending),
      .i_capture_count  (capture_count),
      .i_commit_count   (commit_count),
      .o_capture        (ev_capture),
      .o_load_error     (ev_load_error),
      .o_frame_error    (ev_frame_error),
      .o_control_error  (ev_control_error),
      .o_resume_wait    (resume_wait),
      .o_fdm_state      (o_fdm_state.rx)
  );

  sc_lpct_seq u_seq (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_active             (active),
      .i_chain_len          (chain_len),
      .i_ring_clear         (ring_clear),
      .i_load_step          (load_step),
      .i_load_index         (load_index),
      .i_load_last          (load_last),
      .i_load_abort         (load_abort),
      .o_ring_free          (ring_free),
      .o_ring_pending       (ring_pending),
      .o_abort_busy         (abort_busy),
      .o_load_crc           (load_crc),
      .i_dec_valid          (dec_valid),
      .i_dec_take           (dec_take),
      .i_dec_mode           (dec_mode),
      .i_ring_slice         (i_ring_slice),
      .i_ring_mask_bits     (i_ring_mask_bits),
      .i_commit_busy        (ctl_pending),
      .o_idle               (seq_idle),
      .o_chain_si           (o_chain_si),
      .o_slice_valid        (o_slice_valid),
      .i_shift_pulse        (i_shift_pulse),
      .o_capture_start      (o_capture_start),
      .o_capture_decide     (o_capture_decide),
      .o_capture_take       (o_capture_take),
      .i_capture_done       (i_capture_done),
      .o_unload_index       (o_unload_index),
      .o_unload_has_response(o_unload_has_response),
      .o_unload_last        (o_unload_last),
      .o_mask_write         (seq_mask_write),
      .o_mask_value         (seq_mask_value),
      .o_fdm_state          (o_fdm_state.seq)
  );

  sc_lpct_ctl u_ctl (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_start               (ctl_start),
      .i_drop                (ctl_drop),
      .i_commit              (ctl_commit),
      .o_stage_error         (ctl_stage_error),
      .o_pending             (ctl_pending),
      .i_ctl_valid           (i_cw_ctl_valid),
      .i_ctl_op              (i_cw_ctl_op),
      .i_ctl_data            (i_cw_ctl_data),
      .i_ctl_entry           (i_cw_ctl_entry),
      .i_ctl_len             (i_cw_ctl_len),
      .i_seq_idle            (seq_idle),
      .o_mask_write          (ctl_mask_write),
      .o_mask_value          (ctl_mask_value),
      .o_misr_clear_signature(ctl_misr_clear),
      .o_misr_compare        (ctl_misr_compare),
      .o_misr_expected       (o_misr_expected),
      .o_dict_write          (o_cw_dict_write),
      .o_dict_entry          (o_cw_dict_entry),
      .o_dict_len            (o_cw_dict_len),
      .o_dict_data           (o_cw_dict_data),
      .o_committed           (ev_commit),
      .o_fdm_state           (o_fdm_state.ctl)
  );

  // Ring commands
  assign o_ring_clear = ring_clear;
  assign o_ring_step = ring_step;

  // Stage dictionary writes here and drain stray segments
  assign o_cw_dict_direct = 1'b0;
  assign o_cw_seg_ready = 1'b1;

  // Segment data waits for CODEWORD frames, which are skipped for now
  logic unused_segment;
  assign unused_segment = ^{i_cw_seg_len, i_cw_seg_data};

  // Stream mask updates win over a configuration write
  assign o_mask_write = seq_mask_write | ctl_mask_write | cfg_mask_write;
  assign o_mask_value = seq_mask_write ? seq_mask_value :
                        ctl_mask_write ? ctl_mask_value : cfg_mask_value;

  // MISR_RESET clears the signature only, and CTRL.CLEAR wins over a compare
  assign o_misr_clear = clear;
  assign o_misr_clear_signature = ctl_misr_clear;
  assign o_misr_compare = ctl_misr_compare & ~clear;

  assign o_ate_req = ate_en;

`ifndef SYNTHESIS
  // Assertions
  a_stream_mask_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(seq_mask_write && ctl_mask_write));

  a_slice_needs_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_slice_valid |-> active);

  a_load_shift_outside_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_misr_compare || ctl_mask_write |-> !o_slice_valid);

  a_shift_on_ready_path :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shift_pulse |-> i_path_ready);

  a_resp_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resume_wait |-> !load_step);
`endif

endmodule
