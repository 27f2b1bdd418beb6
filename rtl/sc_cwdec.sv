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

    input logic       i_flush,
    input logic       i_dict_direct,
    input load_bits_t i_load_bits,

    // Payload nibbles
    input  logic    i_nib_valid,
    input  nibble_t i_nib_data,
    input  logic    i_nib_last,
    output logic    o_nib_ready,

    // Data segments
    output logic                 o_seg_valid,
    output logic [          6:0] o_seg_len,
    output logic [SEG_WIDTH-1:0] o_seg_data,
    output logic                 o_seg_last,
    input  logic                 i_seg_ready,

    // Control codewords
    output logic           o_ctl_valid,
    output ctl_op_e        o_ctl_op,
    output logic    [31:0] o_ctl_data,
    output logic    [ 3:0] o_ctl_entry,
    output logic    [ 4:0] o_ctl_len,

    output logic o_done,
    output logic o_error,

    // Staged dictionary write
    input logic        i_dict_write,
    input logic [ 3:0] i_dict_entry,
    input logic [ 4:0] i_dict_len,
    input logic [31:0] i_dict_data,

    output logic [DICT_ENTRIES-1:0] o_dict_parity_error,

    // Fault detection partition
    output sc_fdm_pkg::fdm_cwdec_t o_fdm_state
);

  // The window holds the longest codeword (49 bits) and three more nibbles
  localparam int unsigned WINDOW_BITS = 64;
  localparam int unsigned FILL_WIDTH = $clog2(WINDOW_BITS + 1);
  localparam int unsigned CW_LEN_WIDTH = 6;
  localparam int unsigned SEG_LEN_WIDTH = 7;
  localparam int unsigned RUN_LEFT_WIDTH = RUN_LEN_BITS;
  localparam int unsigned PREFIX_BITS = 4;
  localparam int unsigned OPCODE_BITS = 4;
  localparam int unsigned MASK_BITS = 16;
  localparam int unsigned EXPECT_BITS = 32;
  localparam int unsigned CRC_FIELD_BITS = 16;

  // Bit positions, counted from the head of the window
  localparam int unsigned HEAD = WINDOW_BITS - 1;
  localparam int unsigned LIT_LEN_MSB = HEAD - PREFIX_BITS;
  localparam int unsigned LIT_DATA_MSB = LIT_LEN_MSB - LIT_LEN_BITS;
  localparam int unsigned RUN_VALUE_POS = LIT_LEN_MSB - RUN_LEN_BITS;
  localparam int unsigned OPCODE_MSB = HEAD - PREFIX_BITS;
  localparam int unsigned FIELD_MSB = OPCODE_MSB - OPCODE_BITS;
  localparam int unsigned ENTRY_MSB = FIELD_MSB;
  localparam int unsigned DW_LEN_MSB = ENTRY_MSB - DICT_INDEX_BITS;
  localparam int unsigned DW_DATA_MSB = DW_LEN_MSB - LIT_LEN_BITS;

  // Codeword lengths
  localparam logic [CW_LEN_WIDTH-1:0] LEN_SHORT = CW_LEN_WIDTH'(PREFIX_BITS);
  localparam logic [CW_LEN_WIDTH-1:0] LEN_LIT_BASE = CW_LEN_WIDTH'(PREFIX_BITS + LIT_LEN_BITS + 1);
  localparam logic [CW_LEN_WIDTH-1:0] LEN_RUN = CW_LEN_WIDTH'(PREFIX_BITS + RUN_LEN_BITS + 1);
  localparam logic [CW_LEN_WIDTH-1:0] LEN_CTL = CW_LEN_WIDTH'(PREFIX_BITS + OPCODE_BITS);
  localparam logic [CW_LEN_WIDTH-1:0] LEN_MASK = LEN_CTL + CW_LEN_WIDTH'(MASK_BITS);
  localparam logic [CW_LEN_WIDTH-1:0] LEN_EXPECT = LEN_CTL + CW_LEN_WIDTH'(EXPECT_BITS);
  localparam logic [CW_LEN_WIDTH-1:0] LEN_CRC = LEN_CTL + CW_LEN_WIDTH'(CRC_FIELD_BITS);
  localparam logic [CW_LEN_WIDTH-1:0] LEN_DW_BASE =
      LEN_CTL + CW_LEN_WIDTH'(DICT_INDEX_BITS + LIT_LEN_BITS + 1);
  localparam logic [FILL_WIDTH-1:0] NIBBLE_ROOM = FILL_WIDTH'(WINDOW_BITS - 4);
  localparam logic [SEG_LEN_WIDTH-1:0] SEG_FULL = SEG_LEN_WIDTH'(SEG_WIDTH);

  typedef enum logic [2:0] {
    KIND_DICT    = 3'd0,
    KIND_LITERAL = 3'd1,
    KIND_RUN     = 3'd2,
    KIND_CONTROL = 3'd3,
    KIND_PAD     = 3'd4
  } kind_e;

  typedef enum logic {
    ST_DECODE = 1'b0,
    ST_ERROR  = 1'b1
  } state_e;

  typedef logic [WINDOW_BITS-1:0] window_t;
  typedef logic [SEG_WIDTH-1:0] seg_data_t;

  logic                             active_r;
  state_e                           state_r;
  state_e                           state_nxt;
  window_t                          window_r;
  window_t                          window_nxt;
  logic       [     FILL_WIDTH-1:0] count_r;
  logic       [     FILL_WIDTH-1:0] count_nxt;
  logic                             last_seen_r;
  logic                             last_seen_nxt;
  logic       [ RUN_LEFT_WIDTH-1:0] run_left_r;
  logic       [ RUN_LEFT_WIDTH-1:0] run_left_nxt;
  logic                             run_value_r;
  logic                             run_value_nxt;
  logic                             seg_valid_r;
  logic                             seg_valid_nxt;
  logic       [  SEG_LEN_WIDTH-1:0] seg_len_r;
  logic       [  SEG_LEN_WIDTH-1:0] seg_len_nxt;
  seg_data_t                        seg_data_r;
  seg_data_t                        seg_data_nxt;
  logic                             ctl_valid_r;
  logic                             ctl_valid_nxt;
  ctl_op_e                          ctl_op_r;
  logic       [               31:0] ctl_data_r;
  logic       [               31:0] ctl_data_nxt;
  logic       [DICT_INDEX_BITS-1:0] ctl_entry_r;
  logic       [   LIT_LEN_BITS-1:0] ctl_len_r;
  logic                             done_r;
  logic                             done_nxt;
  logic                             error_r;
  logic                             error_nxt;
  logic                             seg_last_r;
  logic                             seg_last_nxt;
  load_bits_t                       load_left_r;
  load_bits_t                       load_left_nxt;
  logic                             crc_wait_r;
  logic                             crc_wait_nxt;
  logic                             crc_early_r;
  logic                             crc_early_nxt;
  logic                             crc_early_take;
  logic                             run_to_end;
  logic                             crc_next;

  // Load boundaries
  logic                             load_mode;
  load_bits_t                       load_left;
  logic       [  SEG_LEN_WIDTH-1:0] load_room;
  logic       [  SEG_LEN_WIDTH-1:0] data_len;
  logic                             data_overflow;
  logic                             load_control;
  logic                             is_crc;
  logic                             seg_emit;
  logic                             run_emit;

  // Head decode
  logic       [    PREFIX_BITS-1:0] prefix;
  ctl_op_e                          opcode;
  kind_e                            kind;
  logic       [   CW_LEN_WIDTH-1:0] cw_len;
  logic                             illegal;
  logic                             complete;
  logic       [   LIT_LEN_BITS-1:0] lit_len_field;
  logic       [   RUN_LEN_BITS-1:0] run_len_field;
  logic       [DICT_INDEX_BITS-1:0] dw_entry;
  logic       [   LIT_LEN_BITS-1:0] dw_len_field;
  logic       [      DICT_WORD-1:0] lit_data;
  logic       [      DICT_WORD-1:0] dw_data;
  logic       [DICT_INDEX_BITS-1:0] dict_index;
  logic       [   LIT_LEN_BITS-1:0] dict_len;
  logic       [      DICT_WORD-1:0] dict_data;
  logic       [     RUN_LEN_BITS:0] run_total;
  logic                             trailing_zero;

  // Cycle decisions
  logic                             nib_accept;
  logic                             out_free;
  logic                             run_busy;
  logic                             take_pad;
  logic                             take_data;
  logic                             take_ctl;
  logic                             take_any;
  logic                             frame_end;
  logic                             raise_error;
  logic                             raise_done;
  window_t                          window_fill;
  window_t                          window_shifted;
  logic       [     FILL_WIDTH-1:0] count_fill;

  // Dictionary write port
  logic                             dict_write;
  logic       [DICT_INDEX_BITS-1:0] dict_write_entry;
  logic       [   LIT_LEN_BITS-1:0] dict_write_len;
  logic       [      DICT_WORD-1:0] dict_write_data;

  // Ones in the low len bits
  function automatic seg_data_t low_mask(logic [SEG_LEN_WIDTH-1:0] len);
    return ~(seg_data_t'('1) << len);
  endfunction

  // Pick the header fields
  assign prefix = window_r[HEAD-:PREFIX_BITS];
  assign opcode = ctl_op_e'(window_r[OPCODE_MSB-:OPCODE_BITS]);
  assign lit_len_field = window_r[LIT_LEN_MSB-:LIT_LEN_BITS];
  assign run_len_field = window_r[LIT_LEN_MSB-:RUN_LEN_BITS];
  assign dw_entry = window_r[ENTRY_MSB-:DICT_INDEX_BITS];
  assign dw_len_field = window_r[DW_LEN_MSB-:LIT_LEN_BITS];
  assign run_total = {1'b0, run_len_field} + 1'b1;

  // Reverse data fields so that the first stream bit lands in bit 0
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DICT_WORD; bit_index++) begin
      lit_data[bit_index] = window_r[LIT_DATA_MSB-bit_index];
      dw_data[bit_index]  = window_r[DW_DATA_MSB-bit_index];
    end
    lit_data = lit_data & DICT_WORD'(low_mask(SEG_LEN_WIDTH'(lit_len_field) + 1'b1));
    dw_data  = dw_data & DICT_WORD'(low_mask(SEG_LEN_WIDTH'(dw_len_field) + 1'b1));
  end

  // Classify the head codeword and find its length
  always_comb begin
    kind       = KIND_PAD;
    cw_len     = LEN_SHORT;
    illegal    = 1'b0;
    dict_index = '0;
    if (!prefix[3]) begin
      kind       = KIND_DICT;
      dict_index = {1'b0, prefix[2:0]};
    end else if (prefix[2]) begin
      kind       = KIND_DICT;
      dict_index = {2'b10, prefix[1:0]};
    end else begin
      unique case (prefix)
        CW_LITERAL: begin
          kind   = KIND_LITERAL;
          cw_len = LEN_LIT_BASE + CW_LEN_WIDTH'(lit_len_field);
        end
        CW_RUN: begin
          kind   = KIND_RUN;
          cw_len = LEN_RUN;
        end
        CW_CONTROL: begin
          kind = KIND_CONTROL;
          unique case (opcode)
            CTL_MASK: cw_len = LEN_MASK;
            CTL_EXPECT_LO, CTL_EXPECT_HI: cw_len = LEN_EXPECT;
            CTL_MISR_RESET: cw_len = LEN_CTL;
            CTL_DICT_WRITE: begin
              cw_len  = LEN_DW_BASE + CW_LEN_WIDTH'(dw_len_field);
              illegal = dw_entry >= DICT_INDEX_BITS'(DICT_ENTRIES);
            end
            CTL_CRC: cw_len = LEN_CRC;
            default: begin
              cw_len  = LEN_CTL;
              illegal = 1'b1;
            end
          endcase
        end
        default: begin
          kind   = KIND_PAD;
          cw_len = LEN_SHORT;
        end
      endcase
    end
  end

  assign complete = count_r >= FILL_WIDTH'(cw_len);

  // A zero load_left_r starts a fresh load of i_load_bits
  assign load_mode = (i_load_bits != '0);
  assign load_left = (load_left_r == '0) ? i_load_bits : load_left_r;
  assign load_room = !load_mode ? SEG_FULL :
      (load_left >= LOAD_BITS_WIDTH'(SEG_WIDTH)) ? SEG_FULL : SEG_LEN_WIDTH'(load_left);

  // Dictionary entries and literals must fit in the load
  assign data_len = (kind == KIND_DICT) ? SEG_LEN_WIDTH'(dict_len) + 1'b1 :
      SEG_LEN_WIDTH'(lit_len_field) + 1'b1;
  assign data_overflow = load_mode & (kind != KIND_RUN) & (LOAD_BITS_WIDTH'(data_len) > load_left);

  // Control codewords allowed in a frame of loads
  assign is_crc = (kind == KIND_CONTROL) & (opcode == CTL_CRC);
  assign load_control = (opcode == CTL_MASK) | (opcode == CTL_DICT_WRITE) | (opcode == CTL_CRC);

  // Up to three trailing bits must be zero
  assign trailing_zero = (window_r[HEAD-:PREFIX_BITS] == '0);

  // Decide what this cycle consumes
  assign nib_accept = i_nib_valid & o_nib_ready;
  assign out_free = ~seg_valid_r | i_seg_ready;
  assign run_busy = run_left_r != '0;
  assign run_emit = run_busy & ~crc_wait_r & out_free;

  // A held run that will complete the load lets its CRC codeword in early
  assign run_to_end = run_busy & (LOAD_BITS_WIDTH'(run_left_r) >= load_left);
  assign crc_next = crc_wait_r | (run_to_end & ~crc_early_r);
  assign frame_end = last_seen_r & (count_r < FILL_WIDTH'(PREFIX_BITS));

  always_comb begin
    take_pad    = 1'b0;
    take_data   = 1'b0;
    take_ctl    = 1'b0;
    raise_error = 1'b0;
    raise_done  = 1'b0;
    if (state_r == ST_DECODE && !i_flush) begin
      if (load_mode && crc_next) begin
        // Only the CRC codeword may follow the codeword that completes a load
        if (complete) begin
          take_ctl    = is_crc;
          raise_error = ~is_crc;
        end else if (last_seen_r) begin
          raise_error = 1'b1;
        end
      end else if (complete && kind == KIND_PAD) begin
        // PAD produces nothing, so it never waits for the output
        take_pad = 1'b1;
      end else if (load_mode && complete && kind == KIND_CONTROL) begin
        // Take controls beside a held run; a CRC waits while a run may still reach the load end
        if (illegal || !load_control) begin
          raise_error = 1'b1;
        end else if (opcode == CTL_CRC) begin
          raise_error = ~run_busy;
        end else begin
          take_ctl = 1'b1;
        end
      end else if (!run_busy && out_free) begin
        if (frame_end) begin
          raise_done  = trailing_zero & (load_left_r == '0);
          raise_error = ~trailing_zero | (load_left_r != '0);
        end else if (complete && illegal) begin
          raise_error = 1'b1;
        end else if (complete && kind == KIND_CONTROL) begin
          take_ctl = 1'b1;
        end else if (complete && data_overflow) begin
          raise_error = 1'b1;
        end else if (complete) begin
          take_data = 1'b1;
        end else if (last_seen_r) begin
          raise_error = 1'b1;
        end
      end
    end
  end

  assign take_any = take_pad | take_data | take_ctl;

  // Refill and consume the window
  assign window_fill = window_r |
      (nib_accept ? (window_t'({i_nib_data, {(WINDOW_BITS - 4) {1'b0}}}) >> count_r) : '0);
  assign count_fill = count_r + (nib_accept ? FILL_WIDTH'(4) : '0);
  assign window_shifted = window_fill << cw_len;

  always_comb begin
    state_nxt     = state_r;
    window_nxt    = window_fill;
    count_nxt     = count_fill;
    last_seen_nxt = last_seen_r | (nib_accept & i_nib_last);
    if (take_any) begin
      window_nxt = window_shifted;
      count_nxt  = count_fill - FILL_WIDTH'(cw_len);
    end
    if (state_r == ST_ERROR) begin
      window_nxt    = '0;
      count_nxt     = '0;
      last_seen_nxt = 1'b0;
    end
    if (raise_done || raise_error) begin
      window_nxt    = '0;
      count_nxt     = '0;
      last_seen_nxt = 1'b0;
    end
    if (raise_error) begin
      state_nxt = ST_ERROR;
    end
    if (i_flush) begin
      state_nxt     = ST_DECODE;
      window_nxt    = '0;
      count_nxt     = '0;
      last_seen_nxt = 1'b0;
    end
  end

  // Produce segments from a held run or from the head codeword
  always_comb begin
    seg_valid_nxt = seg_valid_r & ~i_seg_ready;
    seg_len_nxt   = seg_len_r;
    seg_data_nxt  = seg_data_r;
    run_left_nxt  = run_left_r;
    run_value_nxt = run_value_r;
    if (run_emit) begin
      seg_valid_nxt = 1'b1;
      seg_len_nxt   = (run_left_r >= RUN_LEFT_WIDTH'(SEG_WIDTH)) ? SEG_FULL : SEG_LEN_WIDTH'(run_left_r);
      if (seg_len_nxt > load_room) seg_len_nxt = load_room;
      seg_data_nxt = {SEG_WIDTH{run_value_r}} & low_mask(seg_len_nxt);
      run_left_nxt = run_left_r - RUN_LEFT_WIDTH'(seg_len_nxt);
    end else if (take_data) begin
      seg_valid_nxt = 1'b1;
      unique case (kind)
        KIND_DICT: begin
          seg_len_nxt  = SEG_LEN_WIDTH'(dict_len) + 1'b1;
          seg_data_nxt = SEG_WIDTH'(dict_data);
        end
        KIND_LITERAL: begin
          seg_len_nxt  = SEG_LEN_WIDTH'(lit_len_field) + 1'b1;
          seg_data_nxt = SEG_WIDTH'(lit_data);
        end
        default: begin
          seg_len_nxt = (run_total >= (RUN_LEN_BITS + 1)'(SEG_WIDTH)) ? SEG_FULL :
              SEG_LEN_WIDTH'(run_total);
          if (seg_len_nxt > load_room) seg_len_nxt = load_room;
          seg_data_nxt  = {SEG_WIDTH{window_r[RUN_VALUE_POS]}} & low_mask(seg_len_nxt);
          run_left_nxt  = RUN_LEFT_WIDTH'(run_total - (RUN_LEN_BITS + 1)'(seg_len_nxt));
          run_value_nxt = window_r[RUN_VALUE_POS];
        end
      endcase
    end
    if (i_flush) begin
      seg_valid_nxt = 1'b0;
      run_left_nxt  = '0;
    end

    // An error drops the rest of a held run
    if (raise_error) run_left_nxt = '0;
  end

  // Count the bits left in the load and wait for its CRC at the end
  assign seg_emit = run_emit | take_data;
  assign crc_early_take = load_mode & take_ctl & is_crc & ~crc_wait_r;

  always_comb begin
    seg_last_nxt  = seg_last_r & ~i_seg_ready;
    load_left_nxt = load_left_r;
    crc_wait_nxt  = crc_wait_r;
    crc_early_nxt = crc_early_r | crc_early_take;
    if (seg_emit && load_mode) begin
      seg_last_nxt  = (LOAD_BITS_WIDTH'(seg_len_nxt) == load_left);
      load_left_nxt = load_left - LOAD_BITS_WIDTH'(seg_len_nxt);
      if (seg_last_nxt) begin
        crc_wait_nxt  = ~crc_early_nxt;
        crc_early_nxt = 1'b0;
      end
    end
    if (take_ctl && crc_wait_r) crc_wait_nxt = 1'b0;
    if (i_flush || raise_done || raise_error || state_r == ST_ERROR) begin
      seg_last_nxt  = 1'b0;
      load_left_nxt = '0;
      crc_wait_nxt  = 1'b0;
      crc_early_nxt = 1'b0;
    end
  end

  // Report control codewords
  always_comb begin
    unique case (opcode)
      CTL_MASK: ctl_data_nxt = 32'(window_r[FIELD_MSB-:MASK_BITS]);
      CTL_EXPECT_LO, CTL_EXPECT_HI: ctl_data_nxt = window_r[FIELD_MSB-:EXPECT_BITS];
      CTL_DICT_WRITE: ctl_data_nxt = dw_data;
      CTL_CRC: ctl_data_nxt = 32'(window_r[FIELD_MSB-:CRC_FIELD_BITS]);
      default: ctl_data_nxt = '0;
    endcase
  end

  assign ctl_valid_nxt = take_ctl;
  assign done_nxt = raise_done;
  assign error_nxt = raise_error;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      state_r     <= ST_DECODE;
      window_r    <= '0;
      count_r     <= '0;
      last_seen_r <= 1'b0;
      run_left_r  <= '0;
      run_value_r <= 1'b0;
      seg_valid_r <= 1'b0;
      seg_len_r   <= '0;
      seg_data_r  <= '0;
      ctl_valid_r <= 1'b0;
      ctl_op_r    <= CTL_MASK;
      ctl_data_r  <= '0;
      ctl_entry_r <= '0;
      ctl_len_r   <= '0;
      done_r      <= 1'b0;
      error_r     <= 1'b0;
      seg_last_r  <= 1'b0;
      load_left_r <= '0;
      crc_wait_r  <= 1'b0;
      crc_early_r <= 1'b0;
    end else begin
      active_r    <= 1'b1;
      state_r     <= state_nxt;
      window_r    <= window_nxt;
      count_r     <= count_nxt;
      last_seen_r <= last_seen_nxt;
      run_left_r  <= run_left_nxt;
      run_value_r <= run_value_nxt;
      seg_valid_r <= seg_valid_nxt;
      seg_len_r   <= seg_len_nxt;
      seg_data_r  <= seg_data_nxt;
      ctl_valid_r <= ctl_valid_nxt & ~i_flush;
      done_r      <= done_nxt;
      error_r     <= error_nxt;
      seg_last_r  <= seg_last_nxt;
      load_left_r <= load_left_nxt;
      crc_wait_r  <= crc_wait_nxt;
      crc_early_r <= crc_early_nxt;
      if (take_ctl) begin
        ctl_op_r    <= opcode;
        ctl_data_r  <= ctl_data_nxt;
        ctl_entry_r <= (opcode == CTL_DICT_WRITE) ? dw_entry : '0;
        ctl_len_r   <= (opcode == CTL_DICT_WRITE) ? dw_len_field : '0;
      end
    end
  end

  // Staged writes from the port take precedence over a direct write
  always_comb begin
    dict_write       = i_dict_write;
    dict_write_entry = i_dict_entry;
    dict_write_len   = i_dict_len;
    dict_write_data  = i_dict_data & DICT_WORD'(low_mask(SEG_LEN_WIDTH'(i_dict_len) + 1'b1));
    if (!i_dict_write && take_ctl && opcode == CTL_DICT_WRITE && i_dict_direct) begin
      dict_write       = 1'b1;
      dict_write_entry = dw_entry;
      dict_write_len   = dw_len_field;
      dict_write_data  = dw_data;
    end
  end

  sc_cwdec_dict u_dict (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (dict_write),
      .i_write_entry (dict_write_entry),
      .i_write_len   (dict_write_len),
      .i_write_data  (dict_write_data),
      .i_read_entry  (dict_index),
      .o_read_len    (dict_len),
      .o_read_data   (dict_data),
      .o_parity_error(o_dict_parity_error)
  );

  // Take no nibble while in reset
  assign o_nib_ready = active_r & ((state_r == ST_ERROR) | (~last_seen_r & (count_r <= NIBBLE_ROOM)));
  assign o_seg_valid = seg_valid_r;
  assign o_seg_len = seg_len_r;
  assign o_seg_data = seg_data_r;
  assign o_seg_last = seg_last_r;
  assign o_ctl_valid = ctl_valid_r;
  assign o_ctl_op = ctl_op_r;
  assign o_ctl_data = ctl_data_r;
  assign o_ctl_entry = ctl_entry_r;
  assign o_ctl_len = ctl_len_r;
  assign o_done = done_r;
  assign o_error = error_r;

  // Expose the control flops
  assign o_fdm_state = '{
          active: active_r,
          state: state_r,
          last_seen: last_seen_r,
          seg_valid: seg_valid_r,
          ctl_valid: ctl_valid_r,
          ctl_op: ctl_op_r,
          done: done_r,
          error: error_r,
          seg_last: seg_last_r,
          crc_wait: crc_wait_r,
          crc_early: crc_early_r
      };

`ifndef SYNTHESIS
  // Window bounds
  a_window_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FILL_WIDTH'(WINDOW_BITS))
  else $error("bit window overfilled");

  a_nibble_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      nib_accept && state_r == ST_DECODE |-> count_r <= NIBBLE_ROOM)
  else $error("nibble accepted without room");

  // A waiting segment holds still
  a_segment_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seg_valid && !i_seg_ready && !i_flush |=> o_seg_valid && $stable(
      o_seg_len
  ) && $stable(
      o_seg_data
  ))
  else $error("segment changed while waiting for ready");

  a_segment_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seg_valid |-> o_seg_len >= 1 && o_seg_len <= SEG_LEN_WIDTH'(SEG_WIDTH))
  else $error("segment length out of range");

  // A load ends exactly on a segment and is never overrun
  a_load_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_emit && load_mode |-> LOAD_BITS_WIDTH'(seg_len_nxt) <= load_left)
  else $error("segment crosses the load end");

  a_crc_early_needs_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_early_r |-> run_busy)
  else $error("early CRC without a run reaching the load end");

  a_crc_wait_holds_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_wait_r |-> !seg_emit)
  else $error("output while the CRC codeword is expected");

  // A held run only follows a run codeword in the decode state
  a_run_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_busy |-> state_r == ST_DECODE)
  else $error("run held in the error state");

  // Frame results are exclusive and come after every output
  a_done_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && o_error))
  else $error("done and error together");

  a_done_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done |-> !o_seg_valid && !run_busy && !o_ctl_valid)
  else $error("done before the last segment");

`endif

endmodule
