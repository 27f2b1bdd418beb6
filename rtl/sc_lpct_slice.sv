// CODEWORD payload path

module sc_lpct_slice
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration and ownership
    input logic    i_active,
    input len_t    i_chain_len,
    input nibble_t i_warmup,

    // Frame control from the receiver
    input  logic       i_start,
    input  logic       i_ring_dest,
    input  logic       i_flush,
    output logic       o_frame,
    output logic       o_idle,
    output load_bits_t o_load_bits,

    // Decoder segments and control codewords
    input  logic                    i_seg_valid,
    input  logic    [          6:0] i_seg_len,
    input  logic    [SEG_WIDTH-1:0] i_seg_data,
    input  logic                    i_seg_last,
    output logic                    o_seg_ready,
    input  logic                    i_ctl_valid,
    input  ctl_op_e                 i_ctl_op,
    input  logic    [         31:0] i_ctl_data,

    // Ring and load sequencer
    output logic                    o_ring_clear,
    output logic                    o_ring_step,
    output nibble_t                 o_ring_inject,
    output logic                    o_load_step,
    output logic                    o_chain_step,
    output len_t                    o_load_index,
    output logic                    o_load_last,
    output slice_t                  o_slice,
    input  logic                    i_ring_free,
    input  logic                    i_ring_pending,
    input  logic                    i_abort_busy,
    input  logic    [CRC_WIDTH-1:0] i_load_crc,

    // Capture decision of each load
    output logic  o_dec_valid,
    output logic  o_dec_take,
    output logic  o_dec_mask_valid,
    output mask_t o_dec_mask,
    output logic  o_fail,
    output logic  o_abort_needed,

    // Fault detection partition
    output sc_fdm_pkg::fdm_slice_t o_fdm_state
);

  localparam int unsigned DEPTH = SLICE_BUFFER_DEPTH;
  localparam int unsigned PTR_WIDTH = $clog2(DEPTH);
  localparam int unsigned FILL_WIDTH = $clog2(NUM_CHAINS);
  localparam int unsigned NIBBLE_SLOTS = NUM_CHAINS / 4;
  localparam int unsigned NIB_PTR_WIDTH = $clog2(NIBBLE_SLOTS);
  localparam int unsigned PATTERN_WIDTH = LEN_WIDTH + 1;
  localparam int unsigned CHAIN_SHIFT = $clog2(NUM_CHAINS);

  typedef logic [2*NUM_CHAINS-1:0] spill_t;

  // Frame
  logic                           frame_r;
  logic                           ring_r;
  load_bits_t                     load_bits_r;
  logic       [PATTERN_WIDTH-1:0] pattern_nibbles_r;

  // Assembler and slice buffer
  slice_t                         part_r;
  logic       [   FILL_WIDTH-1:0] fill_r;
  slice_t                         mem_r              [DEPTH];
  logic       [      PTR_WIDTH:0] wr_ptr_r;
  logic       [      PTR_WIDTH:0] rd_ptr_r;
  logic       [      PTR_WIDTH:0] level;
  logic                           empty;
  logic                           seg_take;
  logic       [    SEG_WIDTH-1:0] seg_bits;
  spill_t                         spill;
  slice_t                         merged;
  logic       [     FILL_WIDTH:0] end_pos;
  logic                           push_one;
  logic                           push_two;
  logic                           pop;
  slice_t                         head;

  // Issue toward the sequencer
  len_t                           issued_r;
  slice_t                         slice_r;
  logic                           load_open;
  logic                           chain_step;
  logic                           ring_clear;
  logic                           ring_step;
  logic                           started_r;
  logic       [PATTERN_WIDTH-1:0] nibble_count_r;
  logic       [NIB_PTR_WIDTH-1:0] nib_ptr_r;
  logic                           warm;
  logic                           pattern_end;
  logic                           flow;
  logic                           in_frame;

  // Decision
  logic                           crc_in;
  logic                           mask_in;
  logic                           crc_pend_r;
  logic       [    CRC_WIDTH-1:0] crc_value_r;
  logic                           pend_mask_valid_r;
  mask_t                          pend_mask_r;
  logic                           stage_mask_valid_r;
  mask_t                          stage_mask_r;
  logic                           complete;
  logic                           decide;
  logic                           take;
  logic                           rate_error;
  logic       [             15:0] unused_ctl_data;

  // Decisions do not look at the flush, which depends on them
  assign in_frame = i_active & frame_r;
  assign flow = in_frame & ~i_flush;

  // Merge a segment into the partial slice, spilling past bit 127
  assign seg_bits = i_seg_data & ~({SEG_WIDTH{1'b1}} << i_seg_len);
  assign spill = spill_t'(seg_bits) << fill_r;
  assign merged = part_r | spill[NUM_CHAINS-1:0];
  assign end_pos = {1'b0, fill_r} + (FILL_WIDTH + 1)'(i_seg_len);

  assign level = wr_ptr_r - rd_ptr_r;
  assign empty = (level == '0);
  // A segment taken in the cycle of a flush is dropped with the frame
  assign o_seg_ready = in_frame & (level <= (PTR_WIDTH + 1)'(DEPTH - 2));
  assign seg_take = i_seg_valid & o_seg_ready & ~i_flush;

  // A ring load ends in a new slice, so its last segment can fill two entries
  assign push_one = seg_take & (i_seg_last | end_pos[FILL_WIDTH]);
  assign push_two = push_one & i_seg_last & (end_pos > (FILL_WIDTH + 1)'(NUM_CHAINS));
  assign head = mem_r[rd_ptr_r[PTR_WIDTH-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_r   <= '0;
      fill_r   <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else if (!flow) begin
      part_r   <= '0;
      fill_r   <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
    end else begin
      if (seg_take) begin
        if (i_seg_last) begin
          part_r <= '0;
          fill_r <= '0;
        end else if (end_pos[FILL_WIDTH]) begin
          part_r <= spill[2*NUM_CHAINS-1:NUM_CHAINS];
          fill_r <= end_pos[FILL_WIDTH-1:0];
        end else begin
          part_r <= merged;
          fill_r <= end_pos[FILL_WIDTH-1:0];
        end
      end
      wr_ptr_r <= wr_ptr_r + (PTR_WIDTH + 1)'(push_one) + (PTR_WIDTH + 1)'(push_two);
      if (pop) rd_ptr_r <= rd_ptr_r + 1'b1;
    end
  end

  // Slice buffer storage, data only
  always_ff @(posedge i_clk) begin
    if (push_one) mem_r[wr_ptr_r[PTR_WIDTH-1:0]] <= merged;
    if (push_two) mem_r[wr_ptr_r[PTR_WIDTH-1:0]+1'b1] <= spill[2*NUM_CHAINS-1:NUM_CHAINS];
  end

  // Issue chain slices while the load is open
  assign load_open = (issued_r != i_chain_len);
  assign chain_step = flow & ~ring_r & ~empty & i_ring_free & load_open;

  // Play ring loads nibble by nibble, clearing the ring once the last load is decided
  assign warm = (nibble_count_r < PATTERN_WIDTH'(i_warmup));
  assign pattern_end = (nibble_count_r == pattern_nibbles_r);
  assign ring_clear = flow & ring_r & ~started_r & ~empty & (issued_r == '0) & i_ring_free &
                      ~i_abort_busy;
  assign ring_step = flow & ring_r & started_r & ~empty & i_ring_free;
  assign pop = chain_step | (ring_step & ((nib_ptr_r == '1) | pattern_end));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slice_r <= '0;
    end else if (chain_step) begin
      slice_r <= head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r      <= 1'b0;
      nibble_count_r <= '0;
      nib_ptr_r      <= '0;
    end else if (!flow) begin
      started_r      <= 1'b0;
      nibble_count_r <= '0;
      nib_ptr_r      <= '0;
    end else if (ring_clear) begin
      started_r <= 1'b1;
    end else if (ring_step) begin
      nib_ptr_r      <= nib_ptr_r + 1'b1;
      nibble_count_r <= nibble_count_r + 1'b1;
      if (pattern_end) begin
        started_r      <= 1'b0;
        nibble_count_r <= '0;
        nib_ptr_r      <= '0;
      end
    end
  end

  // Record the CRC codeword of each load and the MASK codewords before it
  assign crc_in = in_frame & i_ctl_valid & (i_ctl_op == CTL_CRC);
  assign mask_in = in_frame & i_ctl_valid & (i_ctl_op == CTL_MASK);

  // Decide once the last slice of the load has left the pending slot
  assign complete = (issued_r == i_chain_len) & ~i_ring_pending;
  assign decide = in_frame & crc_pend_r & complete;
  assign take = (crc_value_r == i_load_crc);
  assign rate_error = crc_in & crc_pend_r & ~decide;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_pend_r         <= 1'b0;
      crc_value_r        <= '0;
      pend_mask_valid_r  <= 1'b0;
      pend_mask_r        <= '0;
      stage_mask_valid_r <= 1'b0;
      stage_mask_r       <= '0;
      issued_r           <= '0;
    end else if (!flow) begin
      crc_pend_r         <= 1'b0;
      pend_mask_valid_r  <= 1'b0;
      stage_mask_valid_r <= 1'b0;
      issued_r           <= '0;
    end else begin
      if (decide) crc_pend_r <= 1'b0;
      if (crc_in) begin
        crc_pend_r         <= 1'b1;
        crc_value_r        <= i_ctl_data[CRC_WIDTH-1:0];
        pend_mask_valid_r  <= stage_mask_valid_r;
        pend_mask_r        <= stage_mask_r;
        stage_mask_valid_r <= 1'b0;
      end
      if (mask_in) begin
        stage_mask_valid_r <= 1'b1;
        stage_mask_r       <= i_ctl_data[NUM_GROUPS-1:0];
      end
      if (decide) issued_r <= '0;
      else if (chain_step || (ring_step && !warm)) issued_r <= issued_r + 1'b1;
    end
  end

  // Frame setup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r           <= 1'b0;
      ring_r            <= 1'b0;
      load_bits_r       <= '0;
      pattern_nibbles_r <= '0;
    end else if (i_start) begin
      frame_r           <= 1'b1;
      ring_r            <= i_ring_dest;
      pattern_nibbles_r <= PATTERN_WIDTH'(i_warmup) + PATTERN_WIDTH'(i_chain_len) - 1'b1;
      if (i_ring_dest) begin
        load_bits_r <= (LOAD_BITS_WIDTH'(i_warmup) + LOAD_BITS_WIDTH'(i_chain_len)) << 2;
      end else begin
        load_bits_r <= LOAD_BITS_WIDTH'(i_chain_len) << CHAIN_SHIFT;
      end
    end else if (i_flush || !i_active) begin
      frame_r     <= 1'b0;
      load_bits_r <= '0;
    end
  end

  assign unused_ctl_data = i_ctl_data[31:16];

  assign o_frame = frame_r;
  assign o_idle = empty & (fill_r == '0) & ~crc_pend_r & (issued_r == '0) & ~started_r;
  assign o_load_bits = load_bits_r;

  assign o_ring_clear = ring_clear;
  assign o_ring_step = ring_step;
  assign o_ring_inject = head[4*nib_ptr_r+:4];
  assign o_load_step = chain_step | (ring_step & ~warm);
  assign o_chain_step = chain_step;
  assign o_load_index = issued_r;
  assign o_load_last = (issued_r == i_chain_len - 1'b1);
  assign o_slice = slice_r;

  assign o_dec_valid = decide;
  assign o_dec_take = take;
  assign o_dec_mask_valid = pend_mask_valid_r;
  assign o_dec_mask = pend_mask_r;
  assign o_fail = (decide & ~take) | rate_error;
  assign o_abort_needed = (issued_r != '0) & ~decide;

  // Expose the control flops
  assign o_fdm_state = '{
          frame: frame_r,
          ring: ring_r,
          started: started_r,
          crc_pend: crc_pend_r,
          pend_mask_valid: pend_mask_valid_r,
          stage_mask_valid: stage_mask_valid_r
      };

`ifndef SYNTHESIS
  // Assertions
  a_no_overfill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level <= (PTR_WIDTH + 1)'(DEPTH))
  else $error("slice buffer overfilled");

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> !empty)
  else $error("slice buffer popped while empty");

  a_chain_load_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_take && i_seg_last && !ring_r |-> end_pos == (FILL_WIDTH + 1)'(NUM_CHAINS))
  else $error("chain load does not end on a slice boundary");

  a_step_on_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ring_step || ring_clear || chain_step) |-> i_ring_free)
  else $error("step over a pending slice");

  a_issue_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issued_r <= i_chain_len)
  else $error("more slices issued than the load holds");

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(chain_step && (ring_step || ring_clear)))
  else $error("chain and ring issue together");

  a_decide_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) decide |=> !decide)
  else $error("two decisions in a row");
`endif

endmodule
