// Load and capture sequencer

module sc_lpct_seq
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_active,
    input logic i_owned,
    input logic i_path_drop,
    input len_t i_chain_len,

    // Receiver
    input  logic                       i_ring_clear,
    input  logic                       i_load_step,
    input  len_t                       i_load_index,
    input  logic                       i_load_last,
    input  logic                       i_load_abort,
    output logic                       o_ring_free,
    output logic                       o_ring_pending,
    output logic                       o_abort_busy,
    output logic       [CRC_WIDTH-1:0] o_load_crc,
    input  logic                       i_dec_valid,
    input  logic                       i_dec_take,
    input  mask_mode_e                 i_dec_mode,
    input  logic                       i_dec_mask_valid,
    input  mask_t                      i_dec_mask,

    // Ring outputs after the last step
    input slice_t i_ring_slice,
    input mask_t  i_ring_mask_bits,

    // Control commit ordering
    input  logic i_commit_busy,
    output logic o_idle,

    // Chains and clock controller
    output slice_t o_chain_si,
    output logic   o_slice_valid,
    input  logic   i_shift_pulse,
    output logic   o_capture_start,
    output logic   o_capture_decide,
    output logic   o_capture_take,
    output logic   o_capture_owed,
    output logic   o_capture_busy,
    input  logic   i_capture_done,

    // Unload tags
    output len_t o_unload_index,
    output logic o_unload_has_response,
    output logic o_unload_last,

    // Mask mode of a captured pattern
    output logic  o_mask_write,
    output mask_t o_mask_value,

    // Fault detection partitions
    output sc_fdm_pkg::fdm_seq_t o_fdm_state
);

  // A commit waits this long after the last shift, so the unload has passed the
  // mask, compactor and MISR registers before an EXPECT_HI compare
  localparam int unsigned DRAIN_CYCLES = 4;
  localparam int unsigned DRAIN_WIDTH = $clog2(DRAIN_CYCLES + 1);

  typedef enum logic [1:0] {
    CAP_IDLE    = 2'd0,
    CAP_LOADING = 2'd1,
    CAP_STARTED = 2'd2,
    CAP_WINDOW  = 2'd3
  } cap_state_e;

  logic                         ring_pending_r;
  len_t                         ring_index_r;
  logic                         ring_last_r;
  logic                         chain_valid_r;
  slice_t                       chain_r;
  len_t                         chain_index_r;
  logic                         chain_last_r;
  logic                         chain_response_r;
  logic                         fill_r;
  len_t                         fill_index_r;
  logic       [  CRC_WIDTH-1:0] crc_r;
  logic       [  CRC_WIDTH-1:0] crc_seed;
  logic       [  CRC_WIDTH-1:0] crc_next;
  mask_t                        mask_latched_r;
  cap_state_e                   cap_state_r;
  logic                         dec_valid_r;
  logic                         dec_take_r;
  mask_mode_e                   dec_mode_r;
  logic                         dec_mask_valid_r;
  mask_t                        dec_mask_r;
  logic                         response_r;
  logic                         capture_start_r;
  logic                         capture_decide_r;
  logic                         capture_take_r;
  logic                         mask_write_r;
  mask_t                        mask_value_r;
  logic       [DRAIN_WIDTH-1:0] drain_r;
  logic                         chain_free;
  logic                         start_ok;
  logic                         take_ring;
  logic                         take_fill;
  logic                         shifted;
  logic                         shifted_last;
  logic                         decide_now;
  logic                         owed;
  logic                         decide_mask_write;
  mask_t                        decide_mask_value;
  logic                         owed_r;
  logic                         suppress_r;

  assign chain_free = ~chain_valid_r | i_shift_pulse;
  assign shifted = chain_valid_r & i_shift_pulse;
  assign shifted_last = shifted & chain_last_r;

  // The first slice of a pattern waits for the previous capture window and any commit
  assign start_ok = (cap_state_r == CAP_IDLE) & ~dec_valid_r & ~i_commit_busy;

  // An aborted load first shifts the slice it still owes from the ring, then zero slices
  assign take_ring = i_active & ring_pending_r & (~fill_r | owed_r) & chain_free &
                     ((ring_index_r != '0) | start_ok);
  assign take_fill = i_active & fill_r & ~owed_r & chain_free & ((fill_index_r != '0) | start_ok);

  // The receiver decides every pattern before the next header, so a suppressed
  // pattern is the one that reaches the capture without a decision
  assign decide_now = (cap_state_r == CAP_STARTED) & (dec_valid_r | suppress_r);

  // A take decision after the last load shift is owed to the clock
  // controller, which holds the path for it, so it is handed over even when
  // ATE_EN has just cleared
  assign owed = (cap_state_r == CAP_STARTED) & dec_valid_r & dec_take_r;

  // Mask mode of a taken load; a MASK codeword of the load wins
  assign decide_mask_write = dec_valid_r & dec_take_r & (dec_mask_valid_r | (dec_mode_r != MASK_HOLD));
  assign decide_mask_value = dec_mask_valid_r ? dec_mask_r :
                             (dec_mode_r == MASK_NEW) ? mask_latched_r : '1;

  // CRC over the slices of the pattern, chain 0 first
  assign crc_seed = (ring_index_r == '0) ? CRC_INIT : crc_r;

  sc_crc16 #(
      .DATA_WIDTH(NUM_CHAINS)
  ) u_load_crc (
      .i_crc (crc_seed),
      .i_data(i_ring_slice),
      .o_crc (crc_next)
  );

  // Slice waiting in the ring
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_pending_r <= 1'b0;
      ring_index_r   <= '0;
      ring_last_r    <= 1'b0;
    end else if (!i_active) begin
      ring_pending_r <= 1'b0;
    end else if (i_load_step) begin
      ring_pending_r <= 1'b1;
      ring_index_r   <= i_load_index;
      ring_last_r    <= i_load_last;
    end else if (take_ring) begin
      ring_pending_r <= 1'b0;
    end
  end

  // Chain register, its tags and the load CRC
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_valid_r    <= 1'b0;
      chain_r          <= '0;
      chain_index_r    <= '0;
      chain_last_r     <= 1'b0;
      chain_response_r <= 1'b0;
      fill_r           <= 1'b0;
      fill_index_r     <= '0;
      owed_r           <= 1'b0;
      crc_r            <= CRC_INIT;
      mask_latched_r   <= '0;
    end else if (!i_active) begin
      chain_valid_r <= 1'b0;
      chain_r       <= '0;
      fill_r        <= 1'b0;
      owed_r        <= 1'b0;
    end else begin
      if (take_ring) begin
        chain_valid_r    <= 1'b1;
        chain_r          <= i_ring_slice;
        chain_index_r    <= ring_index_r;
        chain_last_r     <= ring_last_r;
        chain_response_r <= response_r;
        crc_r            <= crc_next;
        if (ring_last_r) mask_latched_r <= i_ring_mask_bits;
      end else if (take_fill) begin
        chain_valid_r    <= 1'b1;
        chain_r          <= '0;
        chain_index_r    <= fill_index_r;
        chain_last_r     <= (fill_index_r == i_chain_len - 1'b1);
        chain_response_r <= response_r;
      end else if (shifted) begin
        chain_valid_r <= 1'b0;
      end

      // Zero slices finish an aborted load from the receiver's next index
      if (i_load_abort) begin
        fill_r       <= (i_load_index != i_chain_len);
        fill_index_r <= i_load_index;
        owed_r       <= ring_pending_r & ~take_ring;
      end else if (take_ring) begin
        owed_r <= 1'b0;
      end else if (take_fill) begin
        fill_index_r <= fill_index_r + 1'b1;
        if (fill_index_r == i_chain_len - 1'b1) fill_r <= 1'b0;
      end

      // Clear the chain inputs on the edge that takes the path away
      if (i_path_drop) chain_r <= '0;
    end
  end

  // Capture handshake and the decision of the receiver
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_state_r      <= CAP_IDLE;
      dec_valid_r      <= 1'b0;
      suppress_r       <= 1'b0;
      dec_take_r       <= 1'b0;
      dec_mode_r       <= MASK_HOLD;
      dec_mask_valid_r <= 1'b0;
      dec_mask_r       <= '0;
      response_r       <= 1'b0;
      capture_start_r  <= 1'b0;
      capture_decide_r <= 1'b0;
      capture_take_r   <= 1'b0;
      mask_write_r     <= 1'b0;
      mask_value_r     <= '0;
      drain_r          <= '0;
    end else if (!i_active) begin
      cap_state_r      <= CAP_IDLE;
      dec_valid_r      <= 1'b0;
      suppress_r       <= 1'b0;
      response_r       <= 1'b0;
      capture_start_r  <= 1'b0;
      capture_decide_r <= 1'b0;
      capture_take_r   <= 1'b0;
      mask_write_r     <= 1'b0;
      drain_r          <= '0;

      // Hand over an owed decision while the owner is still the tester. The
      // flops take the values of an ordinary decision, and the next cycle
      // without the path clears them.
      if (owed && i_owned) begin
        cap_state_r      <= CAP_WINDOW;
        response_r       <= 1'b1;
        capture_decide_r <= 1'b1;
        capture_take_r   <= 1'b1;
        mask_write_r     <= decide_mask_write;
        if (decide_mask_write) mask_value_r <= decide_mask_value;
      end
    end else begin
      capture_start_r  <= 1'b0;
      capture_decide_r <= 1'b0;
      mask_write_r     <= 1'b0;

      if ((take_ring && ring_index_r == '0) || (take_fill && fill_index_r == '0)) begin
        cap_state_r <= CAP_LOADING;
      end

      if (shifted_last) begin
        capture_start_r <= 1'b1;
        cap_state_r     <= CAP_STARTED;
      end

      if (i_dec_valid) begin
        dec_valid_r <= 1'b1;
        dec_take_r <= i_dec_take;
        dec_mode_r <= i_dec_mode;
        dec_mask_valid_r <= i_dec_mask_valid;
        dec_mask_r <= i_dec_mask;
      end
      if (i_load_abort) suppress_r <= 1'b1;

      // Decide, apply the mask mode and mark the next unload
      if (decide_now) begin
        capture_decide_r <= 1'b1;
        capture_take_r   <= dec_valid_r & dec_take_r;
        response_r       <= dec_valid_r & dec_take_r;
        cap_state_r      <= CAP_WINDOW;
        if (dec_valid_r) dec_valid_r <= 1'b0;
        else suppress_r <= 1'b0;
        mask_write_r <= decide_mask_write;
        if (decide_mask_write) mask_value_r <= decide_mask_value;
      end

      if (cap_state_r == CAP_WINDOW && i_capture_done) cap_state_r <= CAP_IDLE;

      // Count the cycles the unload path needs after the last shift
      if (shifted) drain_r <= DRAIN_WIDTH'(DRAIN_CYCLES);
      else if (drain_r != '0) drain_r <= drain_r - 1'b1;
    end
  end

  assign o_ring_free = ~ring_pending_r | take_ring;
  assign o_ring_pending = ring_pending_r;
  assign o_abort_busy = suppress_r;
  assign o_load_crc = crc_r;
  assign o_idle = (cap_state_r == CAP_IDLE) & ~dec_valid_r & ~suppress_r & ~chain_valid_r & ~fill_r &
                  (drain_r == '0) & ~capture_start_r & ~capture_decide_r;

  assign o_chain_si = chain_r;
  assign o_slice_valid = chain_valid_r & i_active;
  assign o_capture_start = capture_start_r;
  assign o_capture_decide = capture_decide_r;
  assign o_capture_take = capture_take_r;
  assign o_capture_owed = owed;
  assign o_capture_busy = dec_valid_r | (cap_state_r == CAP_STARTED) | (cap_state_r == CAP_WINDOW);
  assign o_unload_index = chain_index_r;
  assign o_unload_has_response = chain_response_r;
  assign o_unload_last = chain_last_r;
  assign o_mask_write = mask_write_r;
  assign o_mask_value = mask_value_r;

  // Expose the control flops
  assign o_fdm_state.load = '{
          ring_pending: ring_pending_r,
          ring_last: ring_last_r,
          chain_valid: chain_valid_r,
          chain_last: chain_last_r,
          chain_response: chain_response_r,
          fill: fill_r,
          owed: owed_r,
          drain: drain_r
      };
  assign o_fdm_state.capture = '{
          cap_state: cap_state_r,
          dec_valid: dec_valid_r,
          dec_take: dec_take_r,
          dec_mode: dec_mode_r,
          suppress: suppress_r,
          response: response_r,
          capture_start: capture_start_r,
          capture_decide: capture_decide_r,
          capture_take: capture_take_r,
          mask_write: mask_write_r
      };

`ifndef SYNTHESIS
  // Assertions
  a_slice_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_active)
      chain_valid_r && !i_shift_pulse |=> chain_valid_r && $stable(
      chain_r
  ) && $stable(
      chain_index_r
  ));

  a_no_shift_in_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_slice_valid |-> cap_state_r == CAP_LOADING);

  a_no_step_over_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_step |-> !ring_pending_r || take_ring);

  a_clear_over_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ring_clear |-> !ring_pending_r || take_ring);

  a_one_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> !dec_valid_r);

  a_one_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_abort |-> !suppress_r && !fill_r && !owed_r);

  a_fill_after_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_fill |-> !ring_pending_r);

  a_decide_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_decide_r |-> $past(
      cap_state_r
  ) == CAP_STARTED);

  a_no_start_while_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_ring && ring_index_r == '0 |-> !i_commit_busy);

  a_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chain_valid_r |-> chain_index_r < i_chain_len);

  // An owed decision always reaches the clock controller
  a_owed_handed_over :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owed && i_owned |=> capture_decide_r && capture_take_r);
`endif

endmodule
