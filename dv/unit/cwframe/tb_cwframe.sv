// CODEWORD frame test with the real decoder

module tb_cwframe;
  import sc_pkg::*;
  import tb_lpct_ref_pkg::*;

  localparam int unsigned STREAM_SEED = 32'h5c1a_cc0d;
  localparam int FALL_SETTLE = 4;
  localparam int RISE_SETTLE = 4;
  localparam int CHAIN_DRAIN = 128;
  localparam int CHAIN_BUCKET = 256;
  localparam int CHAIN_PAUSE = FALL_SETTLE + RISE_SETTLE + 8;
  localparam int RING_DRAIN = 4;
  localparam int RING_BUCKET = 32;
  localparam int RING_PAUSE_BASE = FALL_SETTLE + RISE_SETTLE + 16;
  localparam int RUN_COUNT = 128;
  localparam int RUN_MAX = 2048;
  localparam int MEASURE_FRAMES = 12;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic                tap_reset;
  logic                fifo_valid;
  nibble_t             fifo_data;
  logic                fifo_ready;
  logic                req_valid;
  reg_req_t            req;
  logic                rsp_valid;
  reg_rsp_t            rsp;
  logic                rsp_ready;
  logic                snap_valid;
  status_t             snap;
  nibble_t             chan;
  logic         [ 1:0] resp;
  logic                lbist_req_valid;
  reg_req_t            lbist_req;
  logic                cw_flush;
  logic                cw_dict_direct;
  load_bits_t          cw_load_bits;
  logic                cw_nib_valid;
  nibble_t             cw_nib_data;
  logic                cw_nib_last;
  logic                cw_nib_ready;
  logic                cw_seg_valid;
  logic         [ 6:0] cw_seg_len;
  logic         [63:0] cw_seg_data;
  logic                cw_seg_last;
  logic                cw_seg_ready;
  logic                cw_ctl_valid;
  ctl_op_e             cw_ctl_op;
  logic         [31:0] cw_ctl_data;
  logic         [ 3:0] cw_ctl_entry;
  logic         [ 4:0] cw_ctl_len;
  logic                cw_done;
  logic                cw_error;
  logic                cw_dict_write;
  logic         [ 3:0] cw_dict_entry;
  logic         [ 4:0] cw_dict_len;
  logic         [31:0] cw_dict_data;
  logic                ring_clear;
  logic                ring_step;
  nibble_t             ring_inject;
  logic         [63:0] ring_state;
  slice_t              ring_slice;
  mask_t               ring_mask_bits;
  slice_t              chain_si;
  logic                ate_req;
  owner_e              owner;
  logic                path_ready;
  capture_cfg_t        capture_cfg;
  logic                slice_valid;
  logic                shift_pulse;
  logic                capture_start;
  logic                capture_decide;
  logic                capture_take;
  logic                capture_pulsed;
  logic                capture_done;
  len_t                unload_index;
  logic                unload_has_response;
  logic                unload_last;
  logic                mask_write;
  mask_t               mask_value;
  mask_t               mask_r;
  logic                misr_clear;
  logic                misr_clear_signature;
  logic                misr_compare;
  logic         [63:0] misr_expected;
  logic         [ 5:0] cfg_parity_error;
  logic         [11:0] dict_parity_error;
  logic                occ_stall;
  int                  occ_pulses;
  int                  occ_decisions;
  int                  occ_suppressed;

  sc_lpct u_dut (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_tap_reset            (tap_reset),
      .i_fifo_valid           (fifo_valid),
      .i_fifo_data            (fifo_data),
      .o_fifo_ready           (fifo_ready),
      .i_req_valid            (req_valid),
      .i_req                  (req),
      .o_rsp_valid            (rsp_valid),
      .o_rsp                  (rsp),
      .i_rsp_ready            (rsp_ready),
      .o_snap_valid           (snap_valid),
      .o_snap                 (snap),
      .i_snap_ready           (1'b0),
      .i_chan                 (chan),
      .o_resp                 (resp),
      .o_lbist_req_valid      (lbist_req_valid),
      .o_lbist_req            (lbist_req),
      .i_lbist_rsp_valid      (1'b0),
      .i_lbist_rsp            ('0),
      .o_cw_flush             (cw_flush),
      .o_cw_dict_direct       (cw_dict_direct),
      .o_cw_load_bits         (cw_load_bits),
      .o_cw_nib_valid         (cw_nib_valid),
      .o_cw_nib_data          (cw_nib_data),
      .o_cw_nib_last          (cw_nib_last),
      .i_cw_nib_ready         (cw_nib_ready),
      .i_cw_seg_valid         (cw_seg_valid),
      .i_cw_seg_len           (cw_seg_len),
      .i_cw_seg_data          (cw_seg_data),
      .i_cw_seg_last          (cw_seg_last),
      .o_cw_seg_ready         (cw_seg_ready),
      .i_cw_ctl_valid         (cw_ctl_valid),
      .i_cw_ctl_op            (cw_ctl_op),
      .i_cw_ctl_data          (cw_ctl_data),
      .i_cw_ctl_entry         (cw_ctl_entry),
      .i_cw_ctl_len           (cw_ctl_len),
      .i_cw_done              (cw_done),
      .i_cw_error             (cw_error),
      .o_cw_dict_write        (cw_dict_write),
      .o_cw_dict_entry        (cw_dict_entry),
      .o_cw_dict_len          (cw_dict_len),
      .o_cw_dict_data         (cw_dict_data),
      .o_ring_clear           (ring_clear),
      .o_ring_step            (ring_step),
      .o_ring_inject          (ring_inject),
      .i_ring_slice           (ring_slice),
      .i_ring_mask_bits       (ring_mask_bits),
      .o_chain_si             (chain_si),
      .o_ate_req              (ate_req),
      .i_owner                (owner),
      .i_lbist_path           (1'b0),
      .i_path_ready           (path_ready),
      .i_path_drop            (1'b0),
      .i_refused              (1'b0),
      .o_capture_cfg          (capture_cfg),
      .o_slice_valid          (slice_valid),
      .i_shift_pulse          (shift_pulse),
      .o_capture_start        (capture_start),
      .o_capture_decide       (capture_decide),
      .o_capture_take         (capture_take),
      .o_capture_owed         (),
      .i_capture_pulsed       (capture_pulsed),
      .i_capture_done         (capture_done),
      .o_unload_index         (unload_index),
      .o_unload_has_response  (unload_has_response),
      .o_unload_last          (unload_last),
      .o_mask_write           (mask_write),
      .o_mask_value           (mask_value),
      .i_mask                 (mask_r),
      .o_diag_sel0            (),
      .o_diag_sel1            (),
      .i_diag                 (2'b00),
      .o_misr_clear           (misr_clear),
      .o_misr_clear_signature (misr_clear_signature),
      .o_misr_compare         (misr_compare),
      .o_misr_expected        (misr_expected),
      .i_misr_signature       ('0),
      .i_misr_compare_done    (1'b0),
      .i_misr_fail            (1'b0),
      .i_misr_first_fail_index(16'd0),
      .i_misr_mismatch_count  (16'd0),
      .i_alarm                (1'b0),
      .o_cfg_parity_error     (cfg_parity_error)
  );

  sc_cwdec u_cwdec (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_flush            (cw_flush),
      .i_dict_direct      (cw_dict_direct),
      .i_load_bits        (cw_load_bits),
      .i_nib_valid        (cw_nib_valid),
      .i_nib_data         (cw_nib_data),
      .i_nib_last         (cw_nib_last),
      .o_nib_ready        (cw_nib_ready),
      .o_seg_valid        (cw_seg_valid),
      .o_seg_len          (cw_seg_len),
      .o_seg_data         (cw_seg_data),
      .o_seg_last         (cw_seg_last),
      .i_seg_ready        (cw_seg_ready),
      .o_ctl_valid        (cw_ctl_valid),
      .o_ctl_op           (cw_ctl_op),
      .o_ctl_data         (cw_ctl_data),
      .o_ctl_entry        (cw_ctl_entry),
      .o_ctl_len          (cw_ctl_len),
      .o_done             (cw_done),
      .o_error            (cw_error),
      .i_dict_write       (cw_dict_write),
      .i_dict_entry       (cw_dict_entry),
      .i_dict_len         (cw_dict_len),
      .i_dict_data        (cw_dict_data),
      .o_dict_parity_error(dict_parity_error)
  );

  sc_ring u_ring (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_clear    (ring_clear),
      .i_seed_load(1'b0),
      .i_seed     ('0),
      .i_step     (ring_step),
      .i_inject   (ring_inject),
      .o_state    (ring_state),
      .o_slice    (ring_slice),
      .o_mask_bits(ring_mask_bits)
  );

  tb_lpct_occ u_occ (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ate_req       (ate_req),
      .o_owner         (owner),
      .o_path_ready    (path_ready),
      .i_capture_cfg   (capture_cfg),
      .i_stall         (occ_stall),
      .i_slice_valid   (slice_valid),
      .o_shift_pulse   (shift_pulse),
      .i_capture_start (capture_start),
      .i_capture_decide(capture_decide),
      .i_capture_take  (capture_take),
      .o_capture_pulsed(capture_pulsed),
      .o_capture_done  (capture_done),
      .o_capture_pulses(occ_pulses),
      .o_decisions     (occ_decisions),
      .o_suppressed    (occ_suppressed)
  );

  // Mask register of the unload side
  always_ff @(posedge clk) begin
    if (!rst_n) mask_r <= '0;
    else if (mask_write) mask_r <= mask_value;
  end


  // ---------------------------------------------------------------------
  // Expected chain traffic

  typedef struct {
    slice_t data;
    int     index;
    logic   last;
    logic   response;
    int     pattern;
  } shift_t;

  shift_t expected_shifts      [$];
  mask_t  expected_masks       [$];
  int     shift_count = 0;
  int     pattern_count = 0;
  int     abort_pattern = -1;
  int     zero_index = 0;
  int     abort_target = -1;
  logic   next_response = 1'b0;
  logic   check_shifts = 1'b1;
  int     error_pattern = -1;
  logic   error_response;
  int     error_issued = -1;

  // Slices of the failing load issued when the error hit
  always @(posedge clk) begin
    if (rst_n && u_dut.ev_load_error) error_issued <= int'(u_dut.u_slice.issued_r);
  end

  // An aborted load shifts the slices issued so far, then zero slices
  always @(posedge clk) begin
    if (rst_n && u_dut.load_abort) begin
      zero_index    <= int'(u_dut.load_index);
      abort_pattern <= abort_target;
    end
  end

  always @(posedge clk) begin
    if (rst_n && shift_pulse && !check_shifts) begin
      shift_count <= shift_count + 1;
    end else if (rst_n && shift_pulse) begin
      shift_t exp_shift;
      if (!slice_valid) $fatal(1, "shift pulse without a slice at cycle %0d", cycle);
      if (expected_shifts.size() == 0) $fatal(1, "unexpected shift at cycle %0d", cycle);
      exp_shift = expected_shifts.pop_front();
      if (exp_shift.pattern == abort_pattern && exp_shift.index >= zero_index) exp_shift.data = '0;
      if (chain_si !== exp_shift.data) begin
        $fatal(1, "shift %0d (pattern %0d index %0d) slice %h, expected %h", shift_count,
               exp_shift.pattern, exp_shift.index, chain_si, exp_shift.data);
      end
      if (int'(unload_index) != exp_shift.index || unload_last !== exp_shift.last ||
          unload_has_response !== exp_shift.response) begin
        $fatal(1, "shift %0d tags index %0d last %0b response %0b, expected %0d %0b %0b",
               shift_count, unload_index, unload_last, unload_has_response, exp_shift.index,
               exp_shift.last, exp_shift.response);
      end
      shift_count <= shift_count + 1;
    end
  end

  // Mask writes from captured loads arrive in order
  always @(posedge clk) begin
    if (rst_n && mask_write) begin
      if (expected_masks.size() == 0)
        $fatal(1, "unexpected mask write %h at %0d", mask_value, cycle);
      if (mask_value !== expected_masks[0]) begin
        $fatal(1, "mask write %h, expected %h", mask_value, expected_masks[0]);
      end
      void'(expected_masks.pop_front());
    end
  end

  // Stream effects other than loads never happen in CODEWORD frames
  always @(posedge clk) begin
    if (rst_n && (misr_compare || misr_clear_signature)) begin
      $fatal(1, "MISR effect from a CODEWORD frame at %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------
  // Backpressure measurement

  int   run_crossings = 0;
  int   long_runs = 0;
  int   dict_writes = 0;
  int   masks_decoded = 0;
  int   decoder_stalls = 0;
  int   receiver_stalls = 0;
  int   overflows = 0;
  int   fifo_peak = 0;
  int   slice_peak = 0;
  logic measuring = 1'b0;

  always @(posedge clk) begin
    if (rst_n && measuring) begin
      if (u_cwdec.take_ctl && u_cwdec.is_crc && u_cwdec.run_busy)
        run_crossings <= run_crossings + 1;
      if (u_cwdec.take_data && u_cwdec.prefix == CW_RUN && u_cwdec.run_total == 12'd2048)
        long_runs <= long_runs + 1;
      if (cw_ctl_valid && cw_ctl_op == CTL_DICT_WRITE) dict_writes <= dict_writes + 1;
      if (cw_ctl_valid && cw_ctl_op == CTL_MASK) masks_decoded <= masks_decoded + 1;
      if (cw_nib_valid && !cw_nib_ready) decoder_stalls <= decoder_stalls + 1;
      if (int'(u_dut.u_slice.level) > slice_peak) slice_peak <= int'(u_dut.u_slice.level);
      if (u_dut.nib_valid && !u_dut.nib_ready) begin
        receiver_stalls <= receiver_stalls + 1;
        $display("[%0d] receiver stall in state %s on nibble %h, load %0d of the frame", cycle,
                 u_dut.u_rx.state_r.name(), u_dut.nib_data, u_dut.u_slice.issued_r);
      end
      if (u_dut.src_overflow) overflows <= overflows + 1;
      if (int'(u_dut.u_src.wr_ptr_r - u_dut.u_src.rd_ptr_r) > fifo_peak)
        fifo_peak <= int'(u_dut.u_src.wr_ptr_r - u_dut.u_src.rd_ptr_r);
    end
  end

  // ---------------------------------------------------------------------
  // Channel and TAP FIFO drivers

  nibble_t chan_queue[$];
  nibble_t tap_queue [$];
  logic    chan_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_phase <= 1'b0;
      chan       <= NIB_IDLE;
    end else begin
      chan_phase <= ~chan_phase;
      if (!chan_phase) chan <= (chan_queue.size() != 0) ? chan_queue.pop_front() : NIB_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_valid <= 1'b0;
      fifo_data  <= '0;
    end else begin
      if (fifo_valid && fifo_ready) fifo_valid <= 1'b0;
      if ((!fifo_valid || fifo_ready) && tap_queue.size() != 0 && ($urandom() % 4 == 0)) begin
        fifo_valid <= 1'b1;
        fifo_data  <= tap_queue.pop_front();
      end
    end
  end

  // ---------------------------------------------------------------------
  // Compressor: dictionary model, rate rule and codeword writer

  int cfg_len = 64;
  int cfg_warm = 8;
  int ref_capture_count = 0;
  int ref_commit_count = 0;

  int dict_len[12];
  logic [31:0] dict_data[12];

  typedef struct {
    int     bits;
    int     cur;
    int     bucket;
    int     pause;
    int     run_rest;
    int     run_last;
    longint counted;
    longint load_end;
    int     drain;
    int     limit;
    int     pause_len;
    int     load_size;
  } rate_t;

  function automatic void dict_reset();
    for (int e = 0; e < 12; e++) begin
      dict_len[e]  = 32;
      dict_data[e] = (e % 2 == 1) ? '1 : '0;
    end
  endfunction

  function automatic void put_bits(ref bit b[$], input logic [31:0] value, input int width);
    for (int k = width - 1; k >= 0; k--) b.push_back(value[k]);
  endfunction

  // Count bits toward the load end and start a pause after it
  function automatic void rate_count(ref rate_t s, input int amount);
    s.counted += amount;
    s.bucket += amount;
    if (s.counted >= s.load_end) begin
      s.pause = s.pause_len;
      s.load_end += s.load_size;
    end
  endfunction

  // Advance one nibble with no codeword ending in it
  function automatic bit rate_step(ref rate_t s);
    int part;
    s.cur++;
    if (s.pause > 0) s.pause--;
    else s.bucket = (s.bucket > s.drain) ? s.bucket - s.drain : 0;
    part = (s.run_rest > RUN_COUNT) ? RUN_COUNT : s.run_rest;
    if (part > 0) begin
      s.run_rest -= part;
      rate_count(s, part);
      if (s.run_rest == 0) s.run_last = s.cur;
    end
    return s.bucket <= s.limit;
  endfunction

  // Try a codeword of len stream bits and out output bits; keep the state only if it fits
  function automatic bit rate_try(ref rate_t s, input int len, input int out, input bit is_run);
    rate_t t;
    rate_t u;
    int    last_nibble;
    int    part;
    t = s;
    t.bits += len;
    last_nibble = (t.bits - 1) / 4;
    while (t.cur < last_nibble) if (!rate_step(t)) return 0;
    if (out > 0 && !is_run && (t.run_rest > 0 || t.run_last >= last_nibble)) return 0;
    if (is_run) begin
      if (t.run_rest > 0) return 0;
      part = (out > RUN_COUNT) ? RUN_COUNT : out;
      t.run_rest = out - part;
      rate_count(t, part);
      if (t.run_rest == 0) t.run_last = t.cur;
    end else if (out > 0) begin
      rate_count(t, out);
    end
    if (t.bucket > t.limit) return 0;
    u = t;
    while (u.run_rest > 0) if (!rate_step(u)) return 0;
    s = t;
    return 1;
  endfunction

  // Append a zero-output codeword
  function automatic void emit_control(ref bit pay[$], ref rate_t s, input bit cw[$]);
    if (!rate_try(s, cw.size(), 0, 1'b0)) $fatal(1, "control codeword refused by the rate rule");
    foreach (cw[k]) pay.push_back(cw[k]);
  endfunction

  // Append a data codeword, padding with PAD codewords until the rule holds
  function automatic bit emit_data(ref bit pay[$], ref rate_t s, input bit cw[$], input int out,
                                   input bit is_run, input int pad_limit);
    for (int pads = 0; pads <= pad_limit; pads++) begin
      if (rate_try(s, cw.size(), out, is_run)) begin
        foreach (cw[k]) pay.push_back(cw[k]);
        return 1;
      end
      if (!rate_try(s, 4, 0, 1'b0)) $fatal(1, "PAD refused by the rate rule");
      put_bits(pay, CW_PAD, 4);
    end
    if (!is_run) $fatal(1, "data codeword of %0d bits never fits the rate rule", out);
    return 0;
  endfunction

  // Codeword bit strings
  function automatic void make_crc(ref bit cw[$], input logic [15:0] crc);
    cw.delete();
    put_bits(cw, 4'b1010, 4);
    put_bits(cw, CTL_CRC, 4);
    put_bits(cw, crc, 16);
  endfunction

  function automatic void make_mask(ref bit cw[$], input logic [15:0] mask);
    cw.delete();
    put_bits(cw, 4'b1010, 4);
    put_bits(cw, CTL_MASK, 4);
    put_bits(cw, mask, 16);
  endfunction

  function automatic void make_dict_write(ref bit cw[$], input int entry, input int len,
                                          input logic [31:0] data);
    cw.delete();
    put_bits(cw, 4'b1010, 4);
    put_bits(cw, CTL_DICT_WRITE, 4);
    put_bits(cw, entry, 4);
    put_bits(cw, len - 1, 5);
    for (int k = 0; k < len; k++) cw.push_back(data[k]);
  endfunction

  function automatic void make_entry(ref bit cw[$], input int entry);
    cw.delete();
    if (entry < 8) put_bits(cw, entry, 4);
    else put_bits(cw, 4'b1100 | (entry - 8), 4);
  endfunction

  // ---------------------------------------------------------------------
  // Load contents and expected shifts

  typedef enum int {
    STYLE_RUNS,
    STYLE_SHORT,
    STYLE_DICT32,
    STYLE_RANDOM,
    STYLE_MIXED
  } style_e;

  // Fill a load with a mix of the worst cases for the decoder
  function automatic void make_load(ref bit b[$], input int size, input style_e style,
                                    input bit zero_edges);
    int start;
    logic value;
    logic [31:0] word;
    start = b.size();
    word  = $urandom();
    while (b.size() - start < size) begin
      int     left;
      style_e pick;
      left = size - (b.size() - start);
      pick = (style == STYLE_MIXED) ? style_e'($urandom_range(0, 3)) : style;
      unique case (pick)
        STYLE_RUNS: begin
          value = $urandom_range(0, 1);
          repeat ($urandom_range(1, RUN_MAX)) b.push_back(value);
        end
        STYLE_SHORT: repeat ($urandom_range(8, 64)) b.push_back($urandom_range(0, 1));
        STYLE_DICT32:
        repeat ($urandom_range(1, 12)) for (int k = 0; k < 32; k++) b.push_back(word[k]);
        default: repeat ($urandom_range(1, 96)) b.push_back($urandom_range(0, 1));
      endcase
    end
    while (b.size() - start > size) void'(b.pop_back());
    if (zero_edges) begin
      for (int k = 0; k < 300 && k < size; k++) begin
        b[start+k] = 1'b0;
        b[start+size-1-k] = 1'b0;
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Frame writer

  typedef struct {
    bit         ring;
    mask_mode_e mode;
    int         loads;
    style_e     style;
    int         mask_every;
    int         short_entries;
    bit         bad_crc_last;
    bit         drop_crc_last;
    bit         illegal_mid;
    bit         truncate;
    bit         overflow_lit;
  } frame_cfg_t;

  // Build a CODEWORD frame, queue its nibbles and its expected shifts
  task automatic codeword_frame(input frame_cfg_t f, ref nibble_t q[$], output int error_load);
    bit             stream       [$];
    bit             pay          [$];
    bit             cw           [$];
    int             load_size;
    int             total;
    int             pos;
    int             load;
    int             next_end;
    rate_t          s;
    logic    [15:0] crc          [$];
    mask_t          load_mask    [$];
    bit             load_masked  [$];
    logic    [19:0] fields;
    nibble_t        check;
    int             nibbles;
    int             forced_entry;
    bit             stop;

    error_load = -1;
    load_size  = f.ring ? (cfg_warm + cfg_len) * 4 : cfg_len * NUM_CHAINS;
    for (int k = 0; k < f.loads; k++)
      make_load(stream, load_size, f.style, !f.ring && !f.overflow_lit);
    total = stream.size();

    // Expected slices, CRC and mask bits of every load
    for (int k = 0; k < f.loads; k++) begin
      logic  [63:0] r;
      logic  [15:0] c;
      mask_t        ring_mask;
      r = '0;
      c = 16'hffff;
      for (int j = 0; j < cfg_len; j++) begin
        shift_t sh;
        if (f.ring) begin
          if (j == 0) begin
            for (int w = 0; w < cfg_warm; w++) begin
              nibble_t nib;
              for (int b = 0; b < 4; b++) nib[b] = stream[k*load_size+4*w+b];
              r = ring_next(r, nib);
            end
          end
          begin
            nibble_t nib;
            for (int b = 0; b < 4; b++) nib[b] = stream[k*load_size+4*(cfg_warm+j)+b];
            r = ring_next(r, nib);
          end
          for (int ch = 0; ch < NUM_CHAINS; ch++) sh.data[ch] = phase_out(r, ch);
        end else begin
          for (int ch = 0; ch < NUM_CHAINS; ch++) sh.data[ch] = stream[k*load_size+j*NUM_CHAINS+ch];
        end
        for (int ch = 0; ch < NUM_CHAINS; ch++) c = crc_bit(c, sh.data[ch]);
        sh.index   = j;
        sh.last    = (j == cfg_len - 1);
        sh.pattern = pattern_count + k;
        expected_shifts.push_back(sh);
      end
      for (int g = 0; g < NUM_GROUPS; g++) ring_mask[g] = phase_out(r, NUM_CHAINS + g);
      crc.push_back(c);
      load_mask.push_back(ring_mask);
      load_masked.push_back(1'b0);
    end

    // Rate rule state: a pause at the first payload nibble
    s = '{
        bits: 0,
        cur: -1,
        bucket: 0,
        pause: 0,
        run_rest: 0,
        run_last: -1,
        counted: 0,
        load_end: load_size,
        drain: f.ring ? RING_DRAIN : CHAIN_DRAIN,
        limit: f.ring ? RING_BUCKET : CHAIN_BUCKET,
        pause_len: f.ring ? RING_PAUSE_BASE + cfg_warm : CHAIN_PAUSE,
        load_size: load_size
    };
    s.pause = s.pause_len;

    // Short dictionary entries for the shortest codewords: 0, 1, 01 and 10
    for (int e = 0; e < f.short_entries; e++) begin
      dict_len[e]  = (e < 2) ? 1 : 2;
      dict_data[e] = (e < 2) ? 32'(e) : 32'(e - 1);
      make_dict_write(cw, e, dict_len[e], dict_data[e]);
      emit_control(pay, s, cw);
    end

    pos = 0;
    load = 0;
    next_end = load_size;
    forced_entry = -1;
    stop = 1'b0;
    while (pos < total && !stop) begin
      int          left;
      int          run;
      int          best;
      int          best_len;
      logic [31:0] word;

      left = next_end - pos;

      // Overflow a load with a literal longer than what is left
      if (f.overflow_lit && load == f.loads - 1 && left < 32 && left > 1) begin
        cw.delete();
        put_bits(cw, CW_LITERAL, 4);
        put_bits(cw, 31, 5);
        repeat (32) cw.push_back(1'b0);
        void'(emit_data(pay, s, cw, 0, 1'b0, 0));
        error_load = load;
        stop = 1'b1;
        continue;
      end

      // Give the load a MASK codeword now and then
      if (f.mask_every != 0 && pos == next_end - load_size && (load % f.mask_every) == 0 &&
          !load_masked[load]) begin
        load_mask[load]   = $urandom();
        load_masked[load] = 1'b1;
        make_mask(cw, load_mask[load]);
        emit_control(pay, s, cw);
      end

      // Runs, possibly across one load end
      run = 0;
      while (pos + run < total && run < RUN_MAX && stream[pos+run] == stream[pos] &&
             pos + run < next_end + load_size)
      run++;
      if (f.ring && run > RING_BUCKET) run = RING_BUCKET;
      if (run >= 24) begin
        bit placed;
        placed = 1'b0;
        while (!placed) begin
          cw.delete();
          put_bits(cw, CW_RUN, 4);
          put_bits(cw, run - 1, 11);
          cw.push_back(stream[pos]);
          placed = emit_data(pay, s, cw, run, 1'b1, 64);
          if (!placed) begin
            // Try a short crossing of the load end before halving
            if (pos + run > next_end + 96) run = next_end + 96 - pos;
            else run = run / 2;
            if (run < 1) $fatal(1, "no run fits the rate rule");
          end
        end
        pos += run;
      end else begin
        // Longest dictionary match that fits, else a literal
        best = -1;
        best_len = 0;
        for (int e = 0; e < 12; e++) begin
          bit match;
          if (dict_len[e] > left || dict_len[e] <= best_len) continue;
          match = 1'b1;
          for (int k = 0; k < dict_len[e]; k++) if (stream[pos+k] != dict_data[e][k]) match = 1'b0;
          if (match) begin
            best = e;
            best_len = dict_len[e];
          end
        end
        if (forced_entry >= 0) begin
          best = forced_entry;
          best_len = dict_len[forced_entry];
          forced_entry = -1;
        end else if (best_len < 8 && left >= 32 && $urandom_range(0, 3) == 0) begin
          // Write the next 32 bits into an entry and read it in the next codeword
          int entry;
          entry = $urandom_range(f.short_entries, 11);
          for (int k = 0; k < 32; k++) word[k] = stream[pos+k];
          make_dict_write(cw, entry, 32, word);
          emit_control(pay, s, cw);
          dict_len[entry] = 32;
          dict_data[entry] = word;
          best = entry;
          best_len = 32;
        end
        if (best >= 0 && (best_len >= 4 || f.short_entries != 0 || best_len >= left)) begin
          make_entry(cw, best);
          void'(emit_data(pay, s, cw, best_len, 1'b0, 64));
          pos += best_len;
        end else begin
          int n;
          n = (left < 32) ? left : 32;
          if (f.overflow_lit && n > 20) n = $urandom_range(20, n);
          cw.delete();
          put_bits(cw, CW_LITERAL, 4);
          put_bits(cw, n - 1, 5);
          for (int k = 0; k < n; k++) cw.push_back(stream[pos+k]);
          void'(emit_data(pay, s, cw, n, 1'b0, 64));
          pos += n;
        end
      end

      // An illegal codeword in the middle of the last load
      if (f.illegal_mid && load == f.loads - 1 && pos >= next_end - load_size / 2) begin
        cw.delete();
        put_bits(cw, 4'b1010, 4);
        put_bits(cw, CTL_EXPECT_LO, 4);
        put_bits(cw, 32'h0, 32);
        emit_control(pay, s, cw);
        error_load = load;
        stop = 1'b1;
        continue;
      end

      // Stop in the middle of the last load
      if (f.truncate && load == f.loads - 1 && pos >= next_end - load_size / 2) begin
        error_load = load;
        stop = 1'b1;
        continue;
      end

      // CRC codeword right after the codeword that completes the load
      if (pos >= next_end) begin
        if (f.drop_crc_last && load == f.loads - 1) begin
          cw.delete();
          put_bits(cw, CW_PAD, 4);
          emit_control(pay, s, cw);
          error_load = load;
          stop = 1'b1;
          continue;
        end
        make_crc(cw, (f.bad_crc_last && load == f.loads - 1) ? crc[load] ^ 16'h0004 : crc[load]);
        emit_control(pay, s, cw);
        if (f.bad_crc_last && load == f.loads - 1) error_load = load;
        load++;
        next_end += load_size;
      end
    end

    // Whole nibbles, the header and the nibbles
    while (pay.size() % 4 != 0) pay.push_back(1'b0);
    nibbles = pay.size() / 4;
    if (nibbles > 65535) $fatal(1, "payload of %0d nibbles is too long", nibbles);
    fields = {
      {f.mode == MASK_FULL ? 2'd2 : f.mode == MASK_NEW ? 2'd1 : 2'd0, 1'b0, f.ring}, 16'(nibbles)
    };
    check = HEADER_CHECK_SALT;
    q.push_back(NIB_CODEWORD);
    for (int k = 4; k >= 0; k--) begin
      q.push_back(fields[4*k+:4]);
      check ^= fields[4*k+:4];
    end
    q.push_back(check);
    for (int n = 0; n < nibbles; n++) q.push_back({pay[4*n], pay[4*n+1], pay[4*n+2], pay[4*n+3]});
    repeat (s.pause_len + 2) q.push_back(NIB_IDLE);

    // Response flags, expected masks and counts of the loads that are captured
    for (int k = 0; k < f.loads; k++) begin
      int first;
      first = expected_shifts.size() - (f.loads - k) * cfg_len;
      for (int j = 0; j < cfg_len; j++) expected_shifts[first+j].response = next_response;
      if (error_load >= 0 && k > error_load) begin
        // Loads behind an error are never shifted
        for (int j = 0; j < cfg_len; j++) void'(expected_shifts.pop_back());
        continue;
      end
      if (k == error_load) begin
        if (!f.bad_crc_last) abort_target = pattern_count + k;
        error_pattern  = pattern_count + k;
        error_response = next_response;
        next_response  = 1'b0;
        continue;
      end
      next_response = 1'b1;
      ref_capture_count++;
      if (load_masked[k]) expected_masks.push_back(load_mask[k]);
      else if (f.mode == MASK_FULL) expected_masks.push_back('1);
      else if (f.mode == MASK_NEW && f.ring) expected_masks.push_back(load_mask[k]);
    end
    pattern_count += f.loads;
  endtask

  // ---------------------------------------------------------------------
  // Register access and status

  task automatic reg_write(input int addr, input logic [31:0] wdata);
    int waited;
    @(negedge clk);
    req_valid = 1'b1;
    req = '{target: TARGET_CONFIG, write: 1'b1, addr: 6'(addr), wdata: wdata};
    @(negedge clk);
    req_valid = 1'b0;
    waited = 0;
    while (!rsp_valid) begin
      @(negedge clk);
      if (++waited > 100) $fatal(1, "register write to %h gets no response", addr);
    end
    if (rsp.error) $fatal(1, "register write %h to %h refused", wdata, addr);
    rsp_ready = 1'b1;
    @(negedge clk);
    rsp_ready = 1'b0;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained(input int limit);
    int waited;
    waited = 0;
    while (chan_queue.size() != 0 || tap_queue.size() != 0 || expected_shifts.size() != 0) begin
      @(posedge clk);
      if (++waited > limit) begin
        $fatal(
            1,
            "stream did not drain: %0d channel, %0d TAP nibbles, %0d shifts left (load errors %0d)",
            chan_queue.size(), tap_queue.size(), expected_shifts.size(), snap.load_error_count);
      end
    end
    wait_cycles(200);
  endtask

  task automatic check_counts(input int load_errors, input int frame_errors);
    if (int'(snap.capture_count) != ref_capture_count)
      $fatal(1, "capture count %0d, expected %0d", snap.capture_count, ref_capture_count);
    if (int'(snap.load_error_count) != load_errors)
      $fatal(1, "load errors %0d, expected %0d", snap.load_error_count, load_errors);
    if (int'(snap.frame_error_count) != frame_errors)
      $fatal(1, "frame errors %0d, expected %0d", snap.frame_error_count, frame_errors);
    if (expected_masks.size() != 0) $fatal(1, "%0d mask writes missing", expected_masks.size());
  endtask

  task automatic expect_resume_wait(input bit value);
    if (snap.resume_wait !== value || resp[0] !== value)
      $fatal(1, "resume wait %0b, pin %0b, expected %0b", snap.resume_wait, resp[0], value);
  endtask

  task automatic resume_frame(ref nibble_t q[$]);
    logic [23:0] fields;
    logic [15:0] crc;
    fields = {16'(ref_capture_count), 8'(ref_commit_count)};
    crc    = resume_crc(16'(ref_capture_count), 8'(ref_commit_count));
    repeat (RESUME_PREAMBLE) q.push_back(NIB_IDLE);
    q.push_back(NIB_RESUME);
    for (int k = 5; k >= 0; k--) q.push_back(fields[4*k+:4]);
    for (int k = 3; k >= 0; k--) q.push_back(crc[4*k+:4]);
    repeat (4) q.push_back(NIB_IDLE);
  endtask

  // Run one error frame and resume after it
  task automatic error_case(input string name, input frame_cfg_t f, inout int load_errors);
    int error_load;
    $display("[%0d] %s", cycle, name);
    error_issued = -1;
    codeword_frame(f, chan_queue, error_load);
    if (error_load < 0) $fatal(1, "%s: the frame carries no error", name);
    while (int'(snap.load_error_count) == load_errors) @(posedge clk);
    wait_cycles(20);

    // An error before the first slice of the load leaves the chains alone
    if (error_issued == 0 && !f.bad_crc_last) begin
      int kept;
      kept = 0;
      foreach (expected_shifts[k]) if (expected_shifts[k].pattern != error_pattern) kept++;
      while (expected_shifts.size() > kept) void'(expected_shifts.pop_back());
      next_response = error_response;
      $display("[%0d] error before the first slice of the load, nothing shifted", cycle);
    end
    wait_drained(400000);
    load_errors++;
    check_counts(load_errors, 0);
    expect_resume_wait(1'b1);
    if (u_cwdec.count_r != '0 || u_cwdec.run_left_r != '0 || u_dut.u_slice.fill_r != '0)
      $fatal(1, "%s: decoder window, held run or partial slice left over", name);
    resume_frame(chan_queue);
    wait_drained(4000);
    expect_resume_wait(1'b0);
    abort_target  = -1;
    abort_pattern = -1;
  endtask

  // Break a frame in mid-flight by stopping the chains or by a TAP reset
  task automatic unchecked_frame(input frame_cfg_t f, ref nibble_t q[$], input int delay,
                                 input bit by_tap_reset, inout int load_errors);
    int error_load;
    int shifts_before;
    int captured_before;
    int frame_nibbles;
    check_shifts    = 1'b0;
    shifts_before   = shift_count;
    captured_before = int'(snap.capture_count);
    codeword_frame(f, q, error_load);
    frame_nibbles = q.size();
    expected_shifts.delete();
    expected_masks.delete();
    if (by_tap_reset) begin
      // Reset when half the frame has been sent, so the reset always hits it
      while (q.size() > frame_nibbles / 2) @(posedge clk);
      tap_reset = 1'b1;
      wait_cycles(4);
      tap_reset = 1'b0;
    end else begin
      wait_cycles(delay);
      occ_stall = 1'b1;
      wait_cycles(600);
      occ_stall = 1'b0;
    end
    q.delete();
    wait_cycles(5000);
    load_errors++;
    if (int'(snap.load_error_count) != load_errors) $fatal(1, "no load error");
    expect_resume_wait(1'b1);
    if (u_cwdec.count_r != '0 || u_cwdec.run_left_r != '0 || u_dut.u_slice.fill_r != '0 ||
        u_dut.u_slice.level != '0)
      $fatal(1, "decoder window, held run or slice buffer left over");
    if ((shift_count - shifts_before) % cfg_len != 0)
      $fatal(1, "%0d shifts, not whole loads of %0d", shift_count - shifts_before, cfg_len);
    if (int'(snap.capture_count) < captured_before) $fatal(1, "capture count went back");
    $display("[%0d] aborted after %0d whole loads shifted, %0d captured", cycle,
             (shift_count - shifts_before) / cfg_len, int'(snap.capture_count) - captured_before);
    ref_capture_count = int'(snap.capture_count);
    check_shifts = 1'b1;
    next_response = 1'b0;
    resume_frame(q);
    wait_drained(40000);
    expect_resume_wait(1'b0);
  endtask

  // ---------------------------------------------------------------------
  // Test sequence

  initial begin
    frame_cfg_t f;
    int         load_errors;
    int         error_load;

    void'($urandom(STREAM_SEED));
    tap_reset   = 1'b0;
    req_valid   = 1'b0;
    req         = '0;
    rsp_ready   = 1'b0;
    occ_stall   = 1'b0;
    load_errors = 0;
    dict_reset();

    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(3);

    reg_write(CFG_CHAIN_LEN, cfg_len);
    reg_write(CFG_WARMUP, cfg_warm);
    reg_write(CFG_CAPTURE, 32'h100 | (RISE_SETTLE << 4) | FALL_SETTLE);
    reg_write(CFG_CTRL, 32'h3);
    wait_cycles(40);

    // Long conforming streams of worst-case mixes, a capture after every load
    $display("[%0d] measurement: %0d chain frames, L = %0d", cycle, MEASURE_FRAMES, cfg_len);
    measuring = 1'b1;
    for (int frame = 0; frame < MEASURE_FRAMES; frame++) begin
      f = '{
          ring: 1'b0,
          mode: MASK_HOLD,
          loads: 6,
          style: style_e'(frame % 5),
          mask_every: 3,
          short_entries: (frame % 5 == STYLE_SHORT) ? 4 : 0,
          bad_crc_last: 1'b0,
          drop_crc_last: 1'b0,
          illegal_mid: 1'b0,
          truncate: 1'b0,
          overflow_lit: 1'b0
      };
      if (frame == 4) f.mode = MASK_FULL;
      codeword_frame(f, chan_queue, error_load);
    end
    wait_drained(2000000);
    check_counts(0, 0);
    expect_resume_wait(1'b0);
    $display("[%0d] chain frames: %0d loads captured, %0d shifts checked", cycle,
             ref_capture_count, shift_count);

    // Ring destination, with mask mode new and MASK codewords
    for (int frame = 0; frame < 4; frame++) begin
      f = '{
          ring: 1'b1,
          mode: (frame % 2) ? MASK_NEW : MASK_HOLD,
          loads: 3,
          style: (frame < 2) ? STYLE_RANDOM : STYLE_MIXED,
          mask_every: 2,
          short_entries: 0,
          bad_crc_last: 1'b0,
          drop_crc_last: 1'b0,
          illegal_mid: 1'b0,
          truncate: 1'b0,
          overflow_lit: 1'b0
      };
      codeword_frame(f, chan_queue, error_load);
    end
    wait_drained(2000000);
    check_counts(0, 0);
    $display("[%0d] ring frames: %0d loads captured in all, %0d shifts checked", cycle,
             ref_capture_count, shift_count);

    // Full-length loads
    measuring = 1'b0;
    wait_cycles(10);
    reg_write(CFG_CTRL, 32'h0);
    wait_cycles(20);
    cfg_len = 1200;
    reg_write(CFG_CHAIN_LEN, cfg_len);
    reg_write(CFG_CTRL, 32'h3);
    next_response = 1'b0;
    wait_cycles(40);
    measuring = 1'b1;
    $display("[%0d] measurement: 2 chain frames, L = %0d", cycle, cfg_len);
    for (int frame = 0; frame < 2; frame++) begin
      f = '{
          ring: 1'b0,
          mode: MASK_HOLD,
          loads: 3,
          style: STYLE_MIXED,
          mask_every: 2,
          short_entries: 4 * frame,
          bad_crc_last: 1'b0,
          drop_crc_last: 1'b0,
          illegal_mid: 1'b0,
          truncate: 1'b0,
          overflow_lit: 1'b0
      };
      codeword_frame(f, chan_queue, error_load);
    end
    wait_drained(4000000);
    check_counts(0, 0);
    measuring = 1'b0;

    $display(
        "unit-cwframe: backpressure cycles: decoder %0d, receiver %0d; FIFO overflows %0d; FIFO peak %0d of 16",
        decoder_stalls, receiver_stalls, overflows, fifo_peak);
    $display("unit-cwframe: slice buffer peak %0d of %0d", slice_peak, SLICE_BUFFER_DEPTH);
    $display(
        "unit-cwframe: %0d runs across a load end, %0d runs of 2048 bits, %0d DICT_WRITE, %0d MASK",
        run_crossings, long_runs, dict_writes, masks_decoded);
    if (decoder_stalls != 0 || receiver_stalls != 0 || overflows != 0)
      $fatal(1, "TEST FAILED: the stream was backpressured");
    if (run_crossings == 0 || long_runs == 0 || dict_writes == 0 || masks_decoded == 0)
      $fatal(1, "TEST FAILED: the worst-case mix was not exercised");

    // Errors inside CODEWORD frames
    wait_cycles(10);
    reg_write(CFG_CTRL, 32'h0);
    wait_cycles(20);
    cfg_len = 32;
    reg_write(CFG_CHAIN_LEN, cfg_len);
    reg_write(CFG_CTRL, 32'h3);
    next_response = 1'b0;
    wait_cycles(40);
    f = '{
        ring: 1'b0,
        mode: MASK_HOLD,
        loads: 3,
        style: STYLE_MIXED,
        mask_every: 0,
        short_entries: 0,
        bad_crc_last: 1'b0,
        drop_crc_last: 1'b0,
        illegal_mid: 1'b0,
        truncate: 1'b0,
        overflow_lit: 1'b0
    };
    f.bad_crc_last = 1'b1;
    error_case("CRC mismatch on the last load", f, load_errors);
    f.bad_crc_last  = 1'b0;
    f.drop_crc_last = 1'b1;
    error_case("missing CRC codeword", f, load_errors);
    f.drop_crc_last = 1'b0;
    f.illegal_mid   = 1'b1;
    error_case("illegal control codeword in mid-load", f, load_errors);
    f.illegal_mid = 1'b0;
    f.truncate = 1'b1;
    error_case("payload ends in mid-load", f, load_errors);
    f.truncate = 1'b0;
    f.overflow_lit = 1'b1;
    f.style = STYLE_RANDOM;
    error_case("literal overflows the load", f, load_errors);
    f.style = STYLE_MIXED;
    f.overflow_lit = 1'b0;
    f.ring = 1'b1;
    f.truncate = 1'b1;
    error_case("ring frame ends in mid-load", f, load_errors);
    f.truncate = 1'b0;
    f.ring = 1'b0;

    // FIFO overflow: the chains stop, the slice buffer and the FIFO fill
    $display("[%0d] FIFO overflow in a CODEWORD frame", cycle);
    f.style = STYLE_RANDOM;
    f.loads = 2;
    unchecked_frame(f, chan_queue, 300, 1'b0, load_errors);

    // TAP reset in a TAP-sourced CODEWORD frame
    $display("[%0d] TAP reset in a TAP-sourced CODEWORD frame", cycle);
    reg_write(CFG_CTRL, 32'h1);
    wait_cycles(20);
    f.style = STYLE_MIXED;
    unchecked_frame(f, tap_queue, 900, 1'b1, load_errors);

    $display("[%0d] %0d shifts in all, %0d load errors", cycle, shift_count, load_errors);
    $display("TEST PASSED");
    $finish;
  end

  // Hard limit on the run time
  initial begin
    #(200_000_000);
    $fatal(1, "TEST FAILED: timeout");
  end

endmodule
