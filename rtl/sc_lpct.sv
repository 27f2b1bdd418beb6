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
    output logic                       o_cw_flush,
    output logic                       o_cw_dict_direct,
    output load_bits_t                 o_cw_load_bits,
    output logic                       o_cw_nib_valid,
    output nibble_t                    o_cw_nib_data,
    output logic                       o_cw_nib_last,
    input  logic                       i_cw_nib_ready,
    input  logic                       i_cw_seg_valid,
    input  logic       [          6:0] i_cw_seg_len,
    input  logic       [SEG_WIDTH-1:0] i_cw_seg_data,
    input  logic                       i_cw_seg_last,
    output logic                       o_cw_seg_ready,
    input  logic                       i_cw_ctl_valid,
    input  ctl_op_e                    i_cw_ctl_op,
    input  logic       [         31:0] i_cw_ctl_data,
    input  logic       [          3:0] i_cw_ctl_entry,
    input  logic       [          4:0] i_cw_ctl_len,
    input  logic                       i_cw_done,
    input  logic                       i_cw_error,
    output logic                       o_cw_dict_write,
    output logic       [          3:0] o_cw_dict_entry,
    output logic       [          4:0] o_cw_dict_len,
    output logic       [         31:0] o_cw_dict_data,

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
    input  logic         i_lbist_path,
    input  logic         i_path_ready,
    input  logic         i_path_drop,
    input  logic         i_refused,
    output capture_cfg_t o_capture_cfg,
    output logic         o_slice_valid,
    input  logic         i_shift_pulse,
    output logic         o_capture_start,
    output logic         o_capture_decide,
    output logic         o_capture_take,
    output logic         o_capture_owed,
    input  logic         i_capture_pulsed,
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
  logic                       owned;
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
  logic                       capture_busy;
  logic                       cw_seg_ready;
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
  logic                       ctl_mask_kept;
  logic                       ctl_blocked;
  logic                       chan_blocked;
  logic                       ring_clear;
  logic                       ring_step;
  nibble_t                    ring_inject;

  // Receiver and CODEWORD payload path toward the sequencer
  logic                       rx_load_step;
  len_t                       rx_load_index;
  logic                       rx_load_last;
  logic                       rx_dec_valid;
  logic                       rx_dec_take;
  logic                       rx_ring_clear;
  logic                       rx_ring_step;
  nibble_t                    rx_ring_inject;
  logic                       cw_start;
  logic                       cw_ring_dest;
  logic                       cw_frame;
  logic                       cw_idle;
  logic                       cw_ring_clear;
  logic                       cw_ring_step;
  nibble_t                    cw_ring_inject;
  logic                       cw_load_step;
  logic                       cw_chain_step;
  len_t                       cw_load_index;
  logic                       cw_load_last;
  slice_t                     cw_slice;
  logic                       cw_dec_valid;
  logic                       cw_dec_take;
  logic                       cw_dec_mask_valid;
  mask_t                      cw_dec_mask;
  logic                       cw_fail;
  logic                       cw_abort_needed;
  logic                       slot_buffer_r;
  slice_t                     seq_slice;

  // The tester streams only while it asks for and holds the path
  assign owned  = (i_owner == OWNER_ATE);
  assign active = ate_en & owned;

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
      .i_refused              (i_refused | ctl_blocked | chan_blocked),
      .i_resume_wait          (resume_wait),
      .i_owner                (i_owner),
      .i_lbist_path           (i_lbist_path),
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
      .o_ring_clear     (rx_ring_clear),
      .o_ring_step      (rx_ring_step),
      .o_ring_inject    (rx_ring_inject),
      .o_load_step      (rx_load_step),
      .o_load_index     (rx_load_index),
      .o_load_last      (rx_load_last),
      .o_load_abort     (load_abort),
      .i_ring_free      (ring_free),
      .i_ring_pending   (ring_pending),
      .i_abort_busy     (abort_busy),
      .i_load_crc       (load_crc),
      .o_dec_valid      (rx_dec_valid),
      .o_dec_take       (rx_dec_take),
      .o_dec_mode       (dec_mode),
      .o_cw_flush       (o_cw_flush),
      .o_cw_nib_valid   (o_cw_nib_valid),
      .o_cw_nib_data    (o_cw_nib_data),
      .o_cw_nib_last    (o_cw_nib_last),
      .i_cw_nib_ready   (i_cw_nib_ready),
      .i_cw_seg_valid   (i_cw_seg_valid),
      .i_cw_done        (i_cw_done),
      .i_cw_error       (i_cw_error),
      .o_cw_start       (cw_start),
      .o_cw_ring_dest   (cw_ring_dest),
      .i_cw_index       (cw_load_index),
      .i_cw_idle        (cw_idle),
      .i_cw_fail        (cw_fail),
      .i_cw_abort_needed(cw_abort_needed),
      .o_ctl_start      (ctl_start),
      .o_ctl_drop       (ctl_drop),
      .o_ctl_commit     (ctl_commit),
      .i_ctl_stage_error(ctl_stage_error),
      .i_ctl_pending    (ctl_pending),
      .i_capture_busy   (capture_busy),
      .i_capture_count  (capture_count),
      .i_commit_count   (commit_count),
      .o_load_error     (ev_load_error),
      .o_frame_error    (ev_frame_error),
      .o_control_error  (ev_control_error),
      .o_resume_wait    (resume_wait),
      .o_fdm_state      (o_fdm_state.rx)
  );

  sc_lpct_slice u_slice (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_active        (active),
      .i_chain_len     (chain_len),
      .i_warmup        (warmup),
      .i_start         (cw_start),
      .i_ring_dest     (cw_ring_dest),
      .i_flush         (o_cw_flush),
      .o_frame         (cw_frame),
      .o_idle          (cw_idle),
      .o_load_bits     (o_cw_load_bits),
      .i_seg_valid     (i_cw_seg_valid),
      .i_seg_len       (i_cw_seg_len),
      .i_seg_data      (i_cw_seg_data),
      .i_seg_last      (i_cw_seg_last),
      .o_seg_ready     (cw_seg_ready),
      .i_ctl_valid     (i_cw_ctl_valid),
      .i_ctl_op        (i_cw_ctl_op),
      .i_ctl_data      (i_cw_ctl_data),
      .o_ring_clear    (cw_ring_clear),
      .o_ring_step     (cw_ring_step),
      .o_ring_inject   (cw_ring_inject),
      .o_load_step     (cw_load_step),
      .o_chain_step    (cw_chain_step),
      .o_load_index    (cw_load_index),
      .o_load_last     (cw_load_last),
      .o_slice         (cw_slice),
      .i_ring_free     (ring_free),
      .i_ring_pending  (ring_pending),
      .i_abort_busy    (abort_busy),
      .i_load_crc      (load_crc),
      .o_dec_valid     (cw_dec_valid),
      .o_dec_take      (cw_dec_take),
      .o_dec_mask_valid(cw_dec_mask_valid),
      .o_dec_mask      (cw_dec_mask),
      .o_fail          (cw_fail),
      .o_abort_needed  (cw_abort_needed),
      .o_fdm_state     (o_fdm_state.slice)
  );

  // Merge the two issuers; the receiver and the payload path never step together
  assign ring_clear = rx_ring_clear | cw_ring_clear;
  assign ring_step = rx_ring_step | cw_ring_step;
  assign ring_inject = cw_ring_step ? cw_ring_inject : rx_ring_inject;
  assign load_step = rx_load_step | cw_load_step;
  assign load_index = cw_load_step ? cw_load_index : rx_load_index;
  assign load_last = cw_load_step ? cw_load_last : rx_load_last;
  assign dec_valid = rx_dec_valid | cw_dec_valid;
  assign dec_take = cw_dec_valid ? cw_dec_take : rx_dec_take;

  // Count a pattern at its last capture pulse, so the count and the pulses
  // agree in every cycle of a release
  assign ev_capture = i_capture_pulsed;

  // The pending slot holds a buffer slice until the ring steps again
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_buffer_r <= 1'b0;
    end else if (load_step) begin
      slot_buffer_r <= cw_chain_step;
    end
  end

  assign seq_slice = slot_buffer_r ? cw_slice : i_ring_slice;

  sc_lpct_seq u_seq (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_active             (active),
      .i_owned              (owned),
      .i_path_drop          (i_path_drop),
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
      .i_dec_mask_valid     (cw_dec_mask_valid),
      .i_dec_mask           (cw_dec_mask),
      .i_ring_slice         (seq_slice),
      .i_ring_mask_bits     (i_ring_mask_bits),
      .i_commit_busy        (ctl_pending),
      .o_idle               (seq_idle),
      .o_chain_si           (o_chain_si),
      .o_slice_valid        (o_slice_valid),
      .i_shift_pulse        (i_shift_pulse),
      .o_capture_start      (o_capture_start),
      .o_capture_decide     (o_capture_decide),
      .o_capture_take       (o_capture_take),
      .o_capture_owed       (o_capture_owed),
      .o_capture_busy       (capture_busy),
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
  assign o_ring_inject = ring_inject;

  // CODEWORD frames write the dictionary directly; segments outside them are drained
  assign o_cw_dict_direct = cw_frame;
  assign o_cw_seg_ready = cw_frame ? cw_seg_ready : 1'b1;

  // Drop CONTROL effects still pending when the LBIST manager takes the path
  assign ctl_mask_kept = ctl_mask_write & ~i_lbist_path;
  assign ctl_blocked = i_lbist_path & (ctl_mask_write | ctl_misr_clear | ctl_misr_compare);

  // Flag channel data sent while the LBIST manager holds the path
  assign chan_blocked = i_lbist_path & chan_en & (i_chan != NIB_IDLE);

  // Stream mask updates win over a configuration write
  assign o_mask_write = seq_mask_write | ctl_mask_kept | cfg_mask_write;
  assign o_mask_value = seq_mask_write ? seq_mask_value :
                        ctl_mask_kept ? ctl_mask_value : cfg_mask_value;

  // MISR_RESET clears the signature only, and CTRL.CLEAR wins over a compare.
  // An accepted CLEAR acts at the latest one edge into an LBIST hold, well
  // before the LBIST manager owns the path, so the owner gate only keeps a
  // clear from an upset flop away from a session's signature.
  assign o_misr_clear = clear & (i_owner != OWNER_LBIST);
  assign o_misr_clear_signature = ctl_misr_clear & ~i_lbist_path;
  assign o_misr_compare = ctl_misr_compare & ~clear & ~i_lbist_path;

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

  a_one_issuer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((rx_load_step || rx_ring_step || rx_ring_clear) &&
        (cw_load_step || cw_ring_step || cw_ring_clear)));

  a_one_decision_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rx_dec_valid && cw_dec_valid));

  a_resp_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resume_wait |-> !load_step);

  a_no_stream_with_lbist :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lbist_path |-> !active);
`endif

endmodule
