// Stream frame receiver

module sc_lpct_rx
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration and ownership
    input logic    i_active,
    input len_t    i_chain_len,
    input nibble_t i_warmup,

    // Nibble source
    input  logic    i_nib_valid,
    input  nibble_t i_nib_data,
    output logic    o_nib_ready,
    input  logic    i_src_tap,
    input  logic    i_tap_reset,
    input  logic    i_overflow,
    output logic    o_boundary,

    // Ring and load sequencer
    output logic                       o_ring_clear,
    output logic                       o_ring_step,
    output nibble_t                    o_ring_inject,
    output logic                       o_load_step,
    output len_t                       o_load_index,
    output logic                       o_load_last,
    output logic                       o_load_abort,
    input  logic                       i_ring_free,
    input  logic                       i_ring_pending,
    input  logic                       i_abort_busy,
    input  logic       [CRC_WIDTH-1:0] i_load_crc,
    output logic                       o_dec_valid,
    output logic                       o_dec_take,
    output mask_mode_e                 o_dec_mode,

    // Codeword decoder
    output logic    o_cw_flush,
    output logic    o_cw_nib_valid,
    output nibble_t o_cw_nib_data,
    output logic    o_cw_nib_last,
    input  logic    i_cw_nib_ready,
    input  logic    i_cw_seg_valid,
    input  logic    i_cw_done,
    input  logic    i_cw_error,

    // CODEWORD payload path
    output logic o_cw_start,
    output logic o_cw_ring_dest,
    input  len_t i_cw_index,
    input  logic i_cw_idle,
    input  logic i_cw_fail,
    input  logic i_cw_abort_needed,

    // Control staging
    output logic o_ctl_start,
    output logic o_ctl_drop,
    output logic o_ctl_commit,
    input  logic i_ctl_stage_error,
    input  logic i_ctl_pending,
    input  logic i_capture_busy,

    // Counts checked by RESUME
    input count_t       i_capture_count,
    input logic   [7:0] i_commit_count,

    // Events and state
    output logic o_load_error,
    output logic o_frame_error,
    output logic o_control_error,
    output logic o_resume_wait,

    // Fault detection partition
    output sc_fdm_pkg::fdm_rx_t o_fdm_state
);

  localparam int unsigned FIELD_WIDTH = 24;
  localparam int unsigned COUNT_BITS = 16;
  localparam int unsigned CRC_NIBBLES = 4;
  localparam int unsigned CTL_LEN_NIBBLES = 3;
  localparam int unsigned CW_FIELD_NIBBLES = 5;
  localparam int unsigned RESUME_FIELD_NIBBLES = 6;
  localparam logic [1:0] IDLE_COUNT_MAX = 2'(RESUME_IDLE_MIN);

  typedef enum logic [3:0] {
    RX_HUNT      = 4'd0,
    RX_LIN_WARM  = 4'd1,
    RX_LIN_LOAD  = 4'd2,
    RX_LIN_CRC   = 4'd3,
    RX_CTL_LEN   = 4'd4,
    RX_CTL_CHECK = 4'd5,
    RX_CTL_PAY   = 4'd6,
    RX_CTL_CRC   = 4'd7,
    RX_CW_FIELD  = 4'd8,
    RX_CW_CHECK  = 4'd9,
    RX_RES_FIELD = 4'd10,
    RX_RES_CRC   = 4'd11,
    RX_WAIT      = 4'd12,
    RX_CW_PAY    = 4'd13,
    RX_CW_END    = 4'd14
  } rx_state_e;

  rx_state_e                    state_r;
  rx_state_e                    state_nxt;
  logic                         waiting_r;
  logic       [ COUNT_BITS-1:0] count_r;
  logic       [ COUNT_BITS-1:0] count_nxt;
  logic       [FIELD_WIDTH-1:0] field_r;
  logic       [FIELD_WIDTH-1:0] field_nxt;
  nibble_t                      check_r;
  nibble_t                      check_nxt;
  mask_mode_e                   mode_r;
  mask_mode_e                   mode_nxt;
  len_t                         index_r;
  len_t                         index_nxt;
  logic       [            1:0] idle_count_r;
  logic       [            1:0] idle_count_nxt;
  logic       [  CRC_WIDTH-1:0] crc_r;
  logic       [  CRC_WIDTH-1:0] crc_nxt;
  logic       [  CRC_WIDTH-1:0] crc_step;
  logic                         ctl_bad_r;
  logic                         ctl_bad_nxt;
  logic                         cw_done_r;
  logic                         cw_error_r;
  logic                         cw_nib_valid_r;
  nibble_t                      cw_nib_data_r;
  logic                         cw_nib_last_r;
  logic                         cw_slot;
  logic                         in_frame;
  logic                         abort;
  logic                         take;
  logic                         can_take;
  nibble_t                      nib;
  logic       [  CRC_WIDTH-1:0] crc_received;
  logic       [ COUNT_BITS-1:0] ctl_len;
  logic                         in_linear;
  logic                         in_control;
  logic                         ctl_fail_now;
  logic                         in_codeword;
  logic                         cw_fail;
  logic       [            3:0] cw_mode;
  logic       [ COUNT_BITS-1:0] cw_len;
  logic                         cw_header_ok;
  logic                         cw_start;
  logic                         resume_match;

  // Outputs driven from the state machine
  logic                         ring_clear;
  logic                         ring_step;
  logic                         load_step;
  logic                         load_abort;
  logic                         dec_valid;
  logic                         dec_take;
  logic                         cw_push;
  logic                         cw_flush;
  logic                         ctl_start;
  logic                         ctl_drop;
  logic                         ctl_commit;
  logic                         load_error;
  logic                         frame_error;
  logic                         control_error;

  assign nib = i_nib_data;
  assign in_frame = (state_r != RX_HUNT) && (state_r != RX_WAIT);
  assign abort = in_frame & ((i_tap_reset & i_src_tap) | i_overflow);
  assign in_codeword  = (state_r == RX_CW_FIELD) || (state_r == RX_CW_CHECK) ||
                        (state_r == RX_CW_PAY) || (state_r == RX_CW_END);
  assign cw_fail = ((state_r == RX_CW_PAY) || (state_r == RX_CW_END)) & (i_cw_error | i_cw_fail);

  // Destination, mask mode and length of a CODEWORD header
  assign cw_mode = field_r[19:16];
  assign cw_len = field_r[15:0];
  assign cw_header_ok = (nib == check_r) && (cw_len != '0) && !cw_mode[1] && (cw_mode[3:2] != 2'd3);
  assign crc_received = {field_r[CRC_WIDTH-5:0], nib};
  assign ctl_len = COUNT_BITS'(field_r[11:0]);
  assign in_linear    = (state_r == RX_LIN_WARM) || (state_r == RX_LIN_LOAD) ||
                        (state_r == RX_LIN_CRC);
  assign in_control   = (state_r == RX_CTL_LEN) || (state_r == RX_CTL_CHECK) ||
                        (state_r == RX_CTL_PAY) || (state_r == RX_CTL_CRC);
  assign cw_slot = ~cw_nib_valid_r | i_cw_nib_ready;

  // CONTROL payload and RESUME bits enter the CRC bit 3 first
  sc_crc16 #(
      .DATA_WIDTH(4)
  ) u_crc (
      .i_crc (crc_r),
      .i_data({nib[0], nib[1], nib[2], nib[3]}),
      .o_crc (crc_step)
  );

  // The RESUME CRC nibbles run through the same update, so a matching CRC
  // leaves a zero remainder after the last one
  assign resume_match = (crc_step == '0) && (field_r[23:8] == i_capture_count) &&
                        (field_r[7:0] == i_commit_count);

  // Decide whether the nibble at the head can be taken this cycle
  always_comb begin
    can_take = 1'b1;
    unique case (state_r)
      RX_HUNT: begin
        // A new pattern waits until an aborted one has finished its shifts
        if (nib == NIB_LINEAR_HOLD || nib == NIB_LINEAR_NEW || nib == NIB_LINEAR_FULL) begin
          can_take = i_ring_free & ~i_abort_busy;
        end else if (nib == NIB_CONTROL) begin
          can_take = ~i_ctl_pending;
        end
      end
      RX_LIN_WARM, RX_LIN_LOAD: can_take = i_ring_free;
      RX_LIN_CRC: can_take = (count_r != '0) | ~i_ring_pending;
      RX_CTL_PAY: can_take = ctl_bad_r | cw_slot;
      RX_CTL_CRC: can_take = (count_r != '0) | ctl_bad_r | cw_done_r | cw_error_r;
      RX_RES_CRC: can_take = (count_r != '0) | (~i_ctl_pending & ~i_capture_busy);
      RX_CW_PAY: can_take = cw_slot;
      RX_CW_END: can_take = (nib == NIB_IDLE);
      default: can_take = 1'b1;
    endcase
    if (!i_active || abort || cw_fail) can_take = 1'b0;
  end

  assign take = i_nib_valid & can_take;
  assign ctl_fail_now = ctl_bad_r | cw_error_r | ~cw_done_r | i_ctl_stage_error |
                        (crc_r != crc_received);

  // Frame state machine
  always_comb begin
    state_nxt      = state_r;
    count_nxt      = count_r;
    field_nxt      = field_r;
    check_nxt      = check_r;
    mode_nxt       = mode_r;
    index_nxt      = index_r;
    idle_count_nxt = idle_count_r;
    crc_nxt        = crc_r;
    ctl_bad_nxt    = ctl_bad_r;
    ring_clear     = 1'b0;
    ring_step      = 1'b0;
    load_step      = 1'b0;
    load_abort     = 1'b0;
    dec_valid      = 1'b0;
    dec_take       = 1'b0;
    cw_push        = 1'b0;
    cw_flush       = 1'b0;
    ctl_start      = 1'b0;
    ctl_drop       = 1'b0;
    ctl_commit     = 1'b0;
    load_error     = 1'b0;
    frame_error    = 1'b0;
    control_error  = 1'b0;
    cw_start       = 1'b0;

    // Mark a failed CONTROL payload and stop feeding the decoder
    if (state_r == RX_CTL_PAY || state_r == RX_CTL_CRC) begin
      if (!ctl_bad_r && (i_cw_error || i_ctl_stage_error || i_cw_seg_valid)) begin
        ctl_bad_nxt = 1'b1;
        cw_flush    = 1'b1;
      end
    end

    if (!i_active) begin
      // Drop a frame in progress without further shifts
      if (in_frame) begin
        state_nxt = waiting_r ? RX_WAIT : RX_HUNT;
        ctl_drop  = 1'b1;
        cw_flush  = 1'b1;
      end
      idle_count_nxt = '0;
    end else if (abort) begin
      // Abort a frame hit by a FIFO overflow, or a TAP-sourced frame by its type
      state_nxt = RX_WAIT;
      idle_count_nxt = '0;
      ctl_drop = 1'b1;
      cw_flush = 1'b1;
      load_abort = in_linear | (in_codeword & i_cw_abort_needed);
      if (i_overflow || in_linear || in_codeword) load_error = 1'b1;
      else if (in_control) control_error = 1'b1;
      else frame_error = 1'b1;
    end else if (cw_fail) begin
      // Abort a CODEWORD frame on a decode, CRC or rate error
      state_nxt = RX_WAIT;
      idle_count_nxt = '0;
      cw_flush = 1'b1;
      load_abort = i_cw_abort_needed;
      load_error = 1'b1;
    end else if (state_r == RX_CW_END) begin
      // Drop IDLE nibbles and leave once the decoder has finished and the last load is decided
      if (cw_done_r && i_cw_idle) begin
        cw_flush  = 1'b1;
        state_nxt = RX_HUNT;
      end
    end else if (take) begin
      unique case (state_r)
        RX_HUNT: begin
          unique case (nib)
            NIB_IDLE: ;
            NIB_LINEAR_HOLD, NIB_LINEAR_NEW, NIB_LINEAR_FULL: begin
              ring_clear = 1'b1;
              index_nxt = '0;
              mode_nxt   = (nib == NIB_LINEAR_HOLD) ? MASK_HOLD :
                           (nib == NIB_LINEAR_NEW) ? MASK_NEW : MASK_FULL;
              count_nxt = COUNT_BITS'(i_warmup) - 1'b1;
              state_nxt = RX_LIN_WARM;
            end
            NIB_CONTROL: begin
              check_nxt = HEADER_CHECK_SALT;
              count_nxt = COUNT_BITS'(CTL_LEN_NIBBLES - 1);
              state_nxt = RX_CTL_LEN;
            end
            NIB_CODEWORD: begin
              check_nxt = HEADER_CHECK_SALT;
              count_nxt = COUNT_BITS'(CW_FIELD_NIBBLES - 1);
              state_nxt = RX_CW_FIELD;
            end
            NIB_RESUME: begin
              crc_nxt   = CRC_INIT;
              count_nxt = COUNT_BITS'(RESUME_FIELD_NIBBLES - 1);
              state_nxt = RX_RES_FIELD;
            end
            default: begin
              frame_error    = 1'b1;
              idle_count_nxt = '0;
              state_nxt      = RX_WAIT;
            end
          endcase
        end

        // Warm-up steps the ring without a slice
        RX_LIN_WARM: begin
          ring_step = 1'b1;
          count_nxt = count_r - 1'b1;
          if (count_r == '0) begin
            state_nxt = RX_LIN_LOAD;
          end
        end

        // Each load step leaves one slice for the sequencer
        RX_LIN_LOAD: begin
          ring_step = 1'b1;
          load_step = 1'b1;
          index_nxt = index_r + 1'b1;
          if (index_r == i_chain_len - 1'b1) begin
            count_nxt = COUNT_BITS'(CRC_NIBBLES - 1);
            state_nxt = RX_LIN_CRC;
          end
        end

        // Compare the received CRC once the last slice is in
        RX_LIN_CRC: begin
          field_nxt = {field_r[FIELD_WIDTH-5:0], nib};
          count_nxt = count_r - 1'b1;
          if (count_r == '0) begin
            dec_valid = 1'b1;
            dec_take  = (crc_received == i_load_crc);
            if (dec_take) begin
              state_nxt = RX_HUNT;
            end else begin
              load_error     = 1'b1;
              idle_count_nxt = '0;
              state_nxt      = RX_WAIT;
            end
          end
        end

        RX_CTL_LEN: begin
          field_nxt = {field_r[FIELD_WIDTH-5:0], nib};
          check_nxt = check_r ^ nib;
          count_nxt = count_r - 1'b1;
          if (count_r == '0) state_nxt = RX_CTL_CHECK;
        end

        // A zero payload length is outside the field's range
        RX_CTL_CHECK: begin
          if (nib == check_r && ctl_len != '0) begin
            count_nxt   = ctl_len - 1'b1;
            crc_nxt     = CRC_INIT;
            ctl_bad_nxt = 1'b0;
            ctl_start   = 1'b1;
            cw_flush    = 1'b1;
            state_nxt   = RX_CTL_PAY;
          end else begin
            frame_error    = 1'b1;
            idle_count_nxt = '0;
            state_nxt      = RX_WAIT;
          end
        end

        RX_CTL_PAY: begin
          crc_nxt   = crc_step;
          cw_push   = ~ctl_bad_nxt;
          count_nxt = count_r - 1'b1;
          if (count_r == '0) begin
            count_nxt = COUNT_BITS'(CRC_NIBBLES - 1);
            state_nxt = RX_CTL_CRC;
          end
        end

        // Commit only with a matching CRC and a clean decode
        RX_CTL_CRC: begin
          field_nxt = {field_r[FIELD_WIDTH-5:0], nib};
          count_nxt = count_r - 1'b1;
          if (count_r == '0) begin
            if (ctl_fail_now || ctl_bad_nxt) begin
              control_error  = 1'b1;
              ctl_drop       = 1'b1;
              cw_flush       = 1'b1;
              idle_count_nxt = '0;
              state_nxt      = RX_WAIT;
            end else begin
              ctl_commit = 1'b1;
              state_nxt  = RX_HUNT;
            end
          end
        end

        RX_CW_FIELD: begin
          field_nxt = {field_r[FIELD_WIDTH-5:0], nib};
          check_nxt = check_r ^ nib;
          count_nxt = count_r - 1'b1;
          if (count_r == '0) state_nxt = RX_CW_CHECK;
        end

        // Mask mode new needs the ring, so it holds when the chains are the destination
        RX_CW_CHECK: begin
          if (cw_header_ok) begin
            cw_start = 1'b1;
            cw_flush = 1'b1;
            count_nxt = cw_len - 1'b1;
            mode_nxt  = (cw_mode[3:2] == 2'd2) ? MASK_FULL :
                        (cw_mode[3:2] == 2'd1 && cw_mode[0]) ? MASK_NEW : MASK_HOLD;
            state_nxt = RX_CW_PAY;
          end else begin
            frame_error    = 1'b1;
            idle_count_nxt = '0;
            state_nxt      = RX_WAIT;
          end
        end

        RX_CW_PAY: begin
          cw_push   = 1'b1;
          count_nxt = count_r - 1'b1;
          if (count_r == '0) state_nxt = RX_CW_END;
        end

        RX_RES_FIELD: begin
          field_nxt = {field_r[FIELD_WIDTH-5:0], nib};
          crc_nxt   = crc_step;
          count_nxt = count_r - 1'b1;
          if (count_r == '0) begin
            count_nxt = COUNT_BITS'(CRC_NIBBLES - 1);
            state_nxt = RX_RES_CRC;
          end
        end

        // Compare the counts after the captures and commits ahead of the frame
        RX_RES_CRC: begin
          crc_nxt   = crc_step;
          count_nxt = count_r - 1'b1;
          if (count_r == '0) begin
            if (resume_match) begin
              state_nxt = RX_HUNT;
            end else begin
              frame_error    = 1'b1;
              idle_count_nxt = '0;
              state_nxt      = RX_WAIT;
            end
          end
        end

        // Resume wait drops every nibble and looks for IDLE, IDLE, RESUME
        RX_WAIT: begin
          // Clear the IDLE count on the way out, because it has no use
          // outside resume wait and a stale count would only widen the
          // reachable values of the partition
          if (nib == NIB_RESUME && idle_count_r == IDLE_COUNT_MAX) begin
            crc_nxt        = CRC_INIT;
            count_nxt      = COUNT_BITS'(RESUME_FIELD_NIBBLES - 1);
            idle_count_nxt = '0;
            state_nxt      = RX_RES_FIELD;
          end else if (nib == NIB_IDLE) begin
            if (idle_count_r != IDLE_COUNT_MAX) idle_count_nxt = idle_count_r + 1'b1;
          end else begin
            idle_count_nxt = '0;
          end
        end

        default: state_nxt = RX_HUNT;
      endcase
    end

    // Forget IDLE nibbles that a TAP reset may have cut
    if (state_r == RX_WAIT && i_tap_reset && i_src_tap) idle_count_nxt = '0;
  end

  // Track the decoder for the frame in progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_done_r  <= 1'b0;
      cw_error_r <= 1'b0;
    end else if (ctl_start || cw_flush) begin
      cw_done_r  <= 1'b0;
      cw_error_r <= 1'b0;
    end else begin
      cw_done_r  <= cw_done_r | i_cw_done;
      cw_error_r <= cw_error_r | i_cw_error;
    end
  end

  // Payload register toward the decoder
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_nib_valid_r <= 1'b0;
      cw_nib_data_r  <= NIB_IDLE;
      cw_nib_last_r  <= 1'b0;
    end else if (cw_flush) begin
      cw_nib_valid_r <= 1'b0;
    end else if (cw_push) begin
      cw_nib_valid_r <= 1'b1;
      cw_nib_data_r  <= nib;
      cw_nib_last_r  <= (count_r == '0);
    end else if (i_cw_nib_ready) begin
      cw_nib_valid_r <= 1'b0;
    end
  end

  // Hold resume wait through the fields of a RESUME until it is accepted
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= 1'b0;
    end else if (state_nxt == RX_WAIT) begin
      waiting_r <= 1'b1;
    end else if (state_r == RX_RES_CRC && state_nxt == RX_HUNT) begin
      waiting_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= RX_HUNT;
      count_r      <= '0;
      field_r      <= '0;
      check_r      <= HEADER_CHECK_SALT;
      mode_r       <= MASK_HOLD;
      index_r      <= '0;
      idle_count_r <= '0;
      crc_r        <= CRC_INIT;
      ctl_bad_r    <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      count_r      <= count_nxt;
      field_r      <= field_nxt;
      check_r      <= check_nxt;
      mode_r       <= mode_nxt;
      index_r      <= index_nxt;
      idle_count_r <= idle_count_nxt;
      crc_r        <= crc_nxt;
      ctl_bad_r    <= ctl_bad_nxt;
    end
  end

  assign o_nib_ready = can_take;
  assign o_boundary = ~in_frame;
  assign o_ring_clear = ring_clear;
  assign o_ring_step = ring_step;
  assign o_ring_inject = nib;
  assign o_load_step = load_step;
  assign o_load_index = in_codeword ? i_cw_index : index_r;
  assign o_load_last = (index_r == i_chain_len - 1'b1);
  assign o_load_abort = load_abort;
  assign o_dec_valid = dec_valid;
  assign o_dec_take = dec_take;
  assign o_dec_mode = mode_r;
  assign o_cw_flush = cw_flush;
  assign o_cw_nib_valid = cw_nib_valid_r;
  assign o_cw_nib_data = cw_nib_data_r;
  assign o_cw_nib_last = cw_nib_last_r;
  assign o_cw_start = cw_start;
  assign o_cw_ring_dest = cw_mode[0];
  assign o_ctl_start = ctl_start;
  assign o_ctl_drop = ctl_drop;
  assign o_ctl_commit = ctl_commit;
  assign o_load_error = load_error;
  assign o_frame_error = frame_error;
  assign o_control_error = control_error;
  assign o_resume_wait = waiting_r;

  // Expose the control flops
  assign o_fdm_state.frame = '{
          state: state_r,
          mode: mode_r,
          idle_count: idle_count_r,
          waiting: waiting_r
      };
  assign o_fdm_state.decode = '{
          ctl_bad: ctl_bad_r,
          cw_done: cw_done_r,
          cw_error: cw_error_r,
          cw_nib_valid: cw_nib_valid_r,
          cw_nib_last: cw_nib_last_r
      };

`ifndef SYNTHESIS
  // Assertions
  a_ring_step_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ring_step || ring_clear) |-> i_ring_free);

  a_crc_after_last_slice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dec_valid |-> !i_ring_pending);

  a_wait_only_resume :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == RX_WAIT && state_nxt != RX_WAIT |-> state_nxt == RX_RES_FIELD || !i_active);

  a_resume_after_idles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == RX_WAIT && state_nxt == RX_RES_FIELD |-> idle_count_r >= IDLE_COUNT_MAX);

  a_commit_needs_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctl_commit |-> crc_r == crc_received && cw_done_r && !cw_error_r && !ctl_bad_r);

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {dec_valid && dec_take, load_error, frame_error, control_error, ctl_commit}
  ));

  a_codeword_abort_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_abort && !in_linear |-> in_codeword && i_cw_abort_needed);

  // A clear of ATE_EN may drop the end of a frame before the decoder has
  // finished, so such a drop is checked by its flush instead
  a_codeword_end_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active && state_r == RX_CW_END && state_nxt == RX_HUNT |-> i_cw_idle && cw_done_r);

  a_codeword_drop_flushed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      in_codeword && !i_active |-> cw_flush ##1 i_cw_idle && !cw_done_r && !cw_error_r && !cw_nib_valid_r);

  a_cw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cw_nib_valid_r && !i_cw_nib_ready && !cw_flush |=> cw_nib_valid_r && $stable(
      cw_nib_data_r
  ));

  a_idle_count_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_count_r != '0 |-> state_r == RX_WAIT);

  a_resume_needs_crc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_active && state_r == RX_RES_CRC && state_nxt == RX_HUNT |-> count_r == '0 &&
      resume_match && !i_ctl_pending && !i_capture_busy);

  a_control_needs_free_stage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ctl_start |-> !i_ctl_pending);
`endif

endmodule
