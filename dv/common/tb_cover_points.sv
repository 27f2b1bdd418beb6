// Cover points of the corner cases and the decoder

module tb_cover_points
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Pins
    input logic i_trst_n,
    input logic i_wake_req,

    // TAP
    input tap_state_e                i_tap_state,
    input logic       [IR_WIDTH-1:0] i_tap_ir,

    // Stream FIFO and decoder
    input logic                       i_fifo_valid,
    input logic                       i_window_filled,
    input logic                       i_nib_accept,
    input logic                       i_seg_valid,
    input logic                       i_kind_dict,
    input logic                       i_kind_literal,
    input logic                       i_kind_run,
    input logic                       i_take_data,
    input logic                       i_take_pad,
    input logic                       i_take_ctl,
    input logic                       i_is_crc,
    input logic                       i_crc_next,
    input logic                       i_crc_early_take,
    input logic                       i_raise_error,
    input logic                       i_data_overflow,
    input logic                       i_frame_end,
    input logic                       i_run_busy,
    input logic                       i_run_emit,
    input logic [     RUN_LEN_BITS:0] i_run_total,
    input logic [DICT_INDEX_BITS-1:0] i_dict_index,
    input logic                       i_load_mode,
    input logic                       i_load_started,
    input logic                       i_dict_write,
    input logic [DICT_INDEX_BITS-1:0] i_dict_write_entry,

    // Load decision of a CODEWORD frame
    input logic i_load_decide,
    input logic i_load_take,

    // Clock controller
    input logic   i_capture_window,
    input logic   i_launch_pulse,
    input owner_e i_holder
);

  localparam int unsigned LONGEST_RUN = 2 ** RUN_LEN_BITS;

  logic                    pipeline_busy;
  logic                    load_overflow;
  logic                    crc_missing;
  logic [DICT_ENTRIES-1:0] rewritten_r;

  // Data between the TAP and the slice buffer
  assign pipeline_busy = i_fifo_valid | i_window_filled | i_seg_valid | i_run_busy;

  // Decoder load errors at the end of a load
  assign load_overflow = i_raise_error & i_data_overflow & ~i_crc_next & ~i_frame_end &
      (i_kind_dict | i_kind_literal);
  assign crc_missing = i_raise_error & i_load_mode & i_crc_next;

  // Track entries rewritten inside the current load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_load_started) begin
      rewritten_r <= '0;
    end else if (i_dict_write) begin
      rewritten_r[i_dict_write_entry] <= 1'b1;
    end
  end

  // Dictionary reconfiguration mid-pattern
  c_dict_write_mid_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_dict_write && i_load_started);

  c_rewritten_entry_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_data && i_kind_dict && i_load_started && rewritten_r[i_dict_index]);

  // Run length spanning a pattern boundary
  c_run_across_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run_emit && i_load_mode && !i_load_started);

  c_run_through_capture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_run_busy && i_capture_window);

  // TRST during Shift-DR with data in the decompressor pipeline. TRST is
  // asynchronous, so the cycle before it is seen low gives the TAP state.
  c_trst_shift_dr_with_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) !i_trst_n && $past(
      i_trst_n && i_tap_state == TAP_SHIFT_DR && i_tap_ir == IR_CWDATA && pipeline_busy
  ));

  // CRC error on a pattern's last codeword
  c_crc_mismatch_codeword_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_load_decide && !i_load_take);

  c_last_codeword_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) load_overflow);

  c_crc_codeword_missing :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) crc_missing);

  // Wake request between launch and capture of an LBIST pattern
  c_wake_launch_capture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wake_req && i_launch_pulse && i_holder == OWNER_LBIST);

  // Stall-free decoder
  c_control_beside_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_run_busy && (i_take_pad || (i_take_ctl && !i_is_crc)));

  c_crc_beside_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_crc_early_take);

  c_nibble_in_capture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_nib_accept && i_load_mode && i_capture_window);

  c_longest_run :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_data && i_kind_run && i_run_total == (RUN_LEN_BITS + 1)'(LONGEST_RUN));

endmodule

bind sc_top tb_cover_points u_cover_points (
    .i_clk             (i_clk),
    .i_rst_n           (rst_n),
    .i_trst_n          (i_trst_n),
    .i_wake_req        (i_wake_req),
    .i_tap_state       (u_tap.state_r),
    .i_tap_ir          (u_tap.ir_r),
    .i_fifo_valid      (fifo_valid),
    .i_window_filled   (u_cwdec.count_r != '0),
    .i_nib_accept      (u_cwdec.nib_accept),
    .i_seg_valid       (cw_seg_valid),
    .i_kind_dict       (u_cwdec.kind == u_cwdec.KIND_DICT),
    .i_kind_literal    (u_cwdec.kind == u_cwdec.KIND_LITERAL),
    .i_kind_run        (u_cwdec.kind == u_cwdec.KIND_RUN),
    .i_take_data       (u_cwdec.take_data),
    .i_take_pad        (u_cwdec.take_pad),
    .i_take_ctl        (u_cwdec.take_ctl),
    .i_is_crc          (u_cwdec.is_crc),
    .i_crc_next        (u_cwdec.crc_next),
    .i_crc_early_take  (u_cwdec.crc_early_take),
    .i_raise_error     (u_cwdec.raise_error),
    .i_data_overflow   (u_cwdec.data_overflow),
    .i_frame_end       (u_cwdec.frame_end),
    .i_run_busy        (u_cwdec.run_busy),
    .i_run_emit        (u_cwdec.run_emit),
    .i_run_total       (u_cwdec.run_total),
    .i_dict_index      (u_cwdec.dict_index),
    .i_load_mode       (u_cwdec.load_mode),
    .i_load_started    (u_cwdec.load_left_r != '0),
    .i_dict_write      (u_cwdec.dict_write),
    .i_dict_write_entry(u_cwdec.dict_write_entry),
    .i_load_decide     (u_lpct.u_slice.decide),
    .i_load_take       (u_lpct.u_slice.take),
    .i_capture_window  (path_ready && !o_scan_en),
    .i_launch_pulse    (u_occ.capture_pulse_r && u_occ.second_pulse_r),
    .i_holder          (u_occ.holder_r)
);
