// Receiver and hybrid controller unit test

module tb_lpct;
  import sc_pkg::*;
  import tb_lpct_ref_pkg::*;

  localparam int unsigned STREAM_SEED = 32'h1a9c_7001;
  localparam int TIMEOUT_CYCLES = 200000;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic tap_reset;
  logic fifo_valid;
  nibble_t fifo_data;
  logic fifo_ready;
  logic req_valid;
  reg_req_t req;
  logic rsp_valid;
  reg_rsp_t rsp;
  logic rsp_ready;
  logic snap_valid;
  status_t snap;
  logic snap_ready;
  nibble_t chan;
  logic [1:0] resp;
  logic lbist_req_valid;
  reg_req_t lbist_req;
  logic lbist_rsp_valid;
  reg_rsp_t lbist_rsp;
  logic cw_flush;
  logic cw_dict_direct;
  logic cw_nib_valid;
  nibble_t cw_nib_data;
  logic cw_nib_last;
  logic cw_nib_ready;
  logic cw_seg_valid;
  logic cw_ctl_valid;
  ctl_op_e cw_ctl_op;
  logic [31:0] cw_ctl_data;
  logic [3:0] cw_ctl_entry;
  logic [4:0] cw_ctl_len;
  logic cw_done;
  logic cw_error;
  logic cw_dict_write;
  logic [3:0] cw_dict_entry;
  logic [4:0] cw_dict_len;
  logic [31:0] cw_dict_data;
  logic ring_clear;
  logic ring_step;
  nibble_t ring_inject;
  logic [RING_WIDTH-1:0] ring_state;
  slice_t ring_slice;
  mask_t ring_mask_bits;
  slice_t chain_si;
  logic ate_req;
  owner_e owner;
  logic path_ready;
  logic lbist_path;
  capture_cfg_t capture_cfg;
  logic slice_valid;
  logic shift_pulse;
  logic capture_start;
  logic capture_decide;
  logic capture_take;
  logic capture_owed;
  logic capture_pulsed;
  logic capture_done;
  len_t unload_index;
  logic unload_has_response;
  logic unload_last;
  logic mask_write;
  mask_t mask_value;
  mask_t mask_r;
  logic [2:0] diag_sel0;
  logic [2:0] diag_sel1;
  logic misr_clear;
  logic misr_clear_signature;
  logic misr_compare;
  logic [MISR_WIDTH-1:0] misr_expected;
  logic misr_fail;
  logic [5:0] cfg_parity_error;
  logic occ_stall;
  logic cw_backpressure;
  int occ_pulses;
  int occ_decisions;
  int occ_suppressed;
  logic release_start = 1'b0;
  logic release_done;
  int release_errors;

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
      .i_snap_ready           (snap_ready),
      .i_chan                 (chan),
      .o_resp                 (resp),
      .o_lbist_req_valid      (lbist_req_valid),
      .o_lbist_req            (lbist_req),
      .i_lbist_rsp_valid      (lbist_rsp_valid),
      .i_lbist_rsp            (lbist_rsp),
      .o_cw_flush             (cw_flush),
      .o_cw_dict_direct       (cw_dict_direct),
      .o_cw_load_bits         (),
      .o_cw_nib_valid         (cw_nib_valid),
      .o_cw_nib_data          (cw_nib_data),
      .o_cw_nib_last          (cw_nib_last),
      .i_cw_nib_ready         (cw_nib_ready),
      .i_cw_seg_valid         (cw_seg_valid),
      .i_cw_seg_len           (7'd0),
      .i_cw_seg_data          ('0),
      .i_cw_seg_last          (1'b0),
      .o_cw_seg_ready         (),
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
      .i_lbist_path           (lbist_path),
      .i_path_ready           (path_ready),
      .i_path_drop            (1'b0),
      .i_refused              (1'b0),
      .o_capture_cfg          (capture_cfg),
      .o_slice_valid          (slice_valid),
      .i_shift_pulse          (shift_pulse),
      .o_capture_start        (capture_start),
      .o_capture_decide       (capture_decide),
      .o_capture_take         (capture_take),
      .o_capture_owed         (capture_owed),
      .i_capture_pulsed       (capture_pulsed),
      .i_capture_done         (capture_done),
      .o_unload_index         (unload_index),
      .o_unload_has_response  (unload_has_response),
      .o_unload_last          (unload_last),
      .o_mask_write           (mask_write),
      .o_mask_value           (mask_value),
      .i_mask                 (mask_r),
      .o_diag_sel0            (diag_sel0),
      .o_diag_sel1            (diag_sel1),
      .i_diag                 (2'b10),
      .o_misr_clear           (misr_clear),
      .o_misr_clear_signature (misr_clear_signature),
      .o_misr_compare         (misr_compare),
      .o_misr_expected        (misr_expected),
      .i_misr_signature       (64'h0123_4567_89ab_cdef),
      .i_misr_compare_done    (1'b0),
      .i_misr_fail            (misr_fail),
      .i_misr_first_fail_index(16'd0),
      .i_misr_mismatch_count  (16'd0),
      .i_alarm                (1'b0),
      .o_cfg_parity_error     (cfg_parity_error)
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

  // Tester release with the clock controller, run at the end
  tb_lpct_release u_release (
      .i_start (release_start),
      .o_done  (release_done),
      .o_errors(release_errors)
  );

  tb_lpct_cwdec u_cwdec (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_flush       (cw_flush),
      .i_backpressure(cw_backpressure),
      .i_nib_valid   (cw_nib_valid),
      .i_nib_data    (cw_nib_data),
      .i_nib_last    (cw_nib_last),
      .o_nib_ready   (cw_nib_ready),
      .o_seg_valid   (cw_seg_valid),
      .o_ctl_valid   (cw_ctl_valid),
      .o_ctl_op      (cw_ctl_op),
      .o_ctl_data    (cw_ctl_data),
      .o_ctl_entry   (cw_ctl_entry),
      .o_ctl_len     (cw_ctl_len),
      .o_done        (cw_done),
      .o_error       (cw_error)
  );

  // LBIST register file stand-in
  int       lbist_delay = 0;
  int       lbist_count = -1;
  reg_req_t lbist_seen;

  always_ff @(posedge clk) begin
    if (lbist_req_valid) begin
      lbist_seen  <= lbist_req;
      lbist_count <= lbist_delay - 1;
    end else if (lbist_count >= 0) begin
      lbist_count <= lbist_count - 1;
    end
  end
  assign lbist_rsp_valid = (lbist_req_valid && lbist_delay == 0) || lbist_count == 0;

  // Mask register of the unload side
  always_ff @(posedge clk) begin
    if (!rst_n) mask_r <= '0;
    else if (mask_write) mask_r <= mask_value;
  end


  // ---------------------------------------------------------------------
  // Expected chain traffic and events

  typedef struct {
    slice_t data;
    int     index;
    logic   last;
    logic   response;
    int     pattern;
  } shift_t;

  shift_t expected_shifts    [$];
  int     shift_count = 0;
  int     first_shift_cycles [$];
  string  events             [$];
  int     event_cycles       [$];

  // An aborted load shifts the slices of the nibbles already taken, then zero slices
  int     pattern_count = 0;
  int     abort_target = -1;
  int     abort_pattern = -1;
  int     zero_index = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.load_abort) begin
      zero_index    <= int'(u_dut.load_index);
      abort_pattern <= abort_target;
    end
  end

  // Check every load shift against the expected slice and tags
  always @(posedge clk) begin
    if (rst_n && shift_pulse) begin
      shift_t exp_shift;
      if (!slice_valid) $fatal(1, "shift pulse without a slice at cycle %0d", cycle);
      if (expected_shifts.size() == 0) $fatal(1, "unexpected shift at cycle %0d", cycle);
      exp_shift = expected_shifts.pop_front();
      if (exp_shift.pattern == abort_pattern && exp_shift.index >= zero_index) exp_shift.data = '0;
      if (chain_si !== exp_shift.data) begin
        $fatal(1, "shift %0d slice %h, expected %h", shift_count, chain_si, exp_shift.data);
      end
      if (int'(unload_index) != exp_shift.index || unload_last !== exp_shift.last ||
          unload_has_response !== exp_shift.response) begin
        $fatal(1, "shift %0d tags index %0d last %0b response %0b, expected %0d %0b %0b",
               shift_count, unload_index, unload_last, unload_has_response, exp_shift.index,
               exp_shift.last, exp_shift.response);
      end
      if (unload_index == '0) begin
        first_shift_cycles.push_back(cycle);
        events.push_back("first_shift");
        event_cycles.push_back(cycle);
      end
      shift_count <= shift_count + 1;
    end
  end

  // Log stream effects in order
  always @(posedge clk) begin
    if (rst_n) begin
      if (capture_decide) begin
        events.push_back(capture_take ? "take" : "skip");
        event_cycles.push_back(cycle);
      end
      if (mask_write) begin
        events.push_back($sformatf("mask %h", mask_value));
        event_cycles.push_back(cycle);
      end
      if (misr_compare) begin
        events.push_back($sformatf("compare %h", misr_expected));
        event_cycles.push_back(cycle);
      end
      if (misr_clear) begin
        events.push_back("misr_clear");
        event_cycles.push_back(cycle);
      end
      if (misr_clear_signature) begin
        events.push_back("misr_reset");
        event_cycles.push_back(cycle);
      end
      if (cw_dict_write) begin
        events.push_back($sformatf("dict %0d %0d %h", cw_dict_entry, cw_dict_len, cw_dict_data));
        event_cycles.push_back(cycle);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Channel and TAP FIFO drivers

  nibble_t chan_queue [$];
  nibble_t tap_queue  [$];
  logic    chan_phase;
  int      tap_gap;

  // The receiver samples when its phase register, reset to 0, is 1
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
      if ((!fifo_valid || fifo_ready) && tap_queue.size() != 0 && ($urandom() % 4 >= tap_gap)) begin
        fifo_valid <= 1'b1;
        fifo_data  <= tap_queue.pop_front();
      end
    end
  end

  // ---------------------------------------------------------------------
  // Frame builders

  int   cfg_len = 1200;
  int   cfg_warm = 8;
  logic next_response = 1'b0;
  int   ref_capture_count = 0;
  int   ref_commit_count = 0;

  // Build a LINEAR frame and, if it is to be captured, its expected shifts
  task automatic linear_frame(input mask_mode_e mode, input bit bad_crc, ref nibble_t q[$],
                              output logic [15:0] mask_bits);
    logic    [63:0] r;
    logic    [15:0] crc;
    nibble_t        nib;
    r   = '0;
    crc = 16'hffff;
    q.push_back(
        mode == MASK_HOLD ? NIB_LINEAR_HOLD : mode == MASK_NEW ? NIB_LINEAR_NEW : NIB_LINEAR_FULL);
    for (int w = 0; w < cfg_warm; w++) begin
      nib = 4'($urandom());
      q.push_back(nib);
      r = ring_next(r, nib);
    end
    for (int j = 0; j < cfg_len; j++) begin
      shift_t s;
      nib = 4'($urandom());
      q.push_back(nib);
      r = ring_next(r, nib);
      for (int c = 0; c < NUM_CHAINS; c++) s.data[c] = phase_out(r, c);
      for (int c = 0; c < NUM_CHAINS; c++) crc = crc_bit(crc, s.data[c]);
      s.index    = j;
      s.last     = (j == cfg_len - 1);
      s.response = next_response;
      s.pattern  = pattern_count;
      expected_shifts.push_back(s);
    end
    for (int g = 0; g < NUM_GROUPS; g++) mask_bits[g] = phase_out(r, NUM_CHAINS + g);
    if (bad_crc) crc ^= 16'h0100;
    for (int k = 3; k >= 0; k--) q.push_back(crc[4*k+:4]);
    next_response = !bad_crc;
    if (!bad_crc) ref_capture_count++;
    pattern_count++;
  endtask

  // Append a value to a bit stream, most significant bit first
  function automatic void put_bits(ref bit b[$], input logic [31:0] value, input int width);
    for (int k = width - 1; k >= 0; k--) b.push_back(value[k]);
  endfunction

  function automatic void cw_control(ref bit b[$], input int op);
    put_bits(b, 4'b1010, 4);
    put_bits(b, op, 4);
  endfunction

  // Build a CONTROL frame from codeword bits, padded with zero bits
  task automatic control_frame(input bit bits[$], input bit bad_crc, input bit bad_check,
                               ref nibble_t q[$]);
    logic    [15:0] crc;
    nibble_t        check;
    int             count;
    while (bits.size() % 4 != 0) bits.push_back(1'b0);
    count = bits.size() / 4;
    crc   = 16'hffff;
    foreach (bits[k]) crc = crc_bit(crc, bits[k]);
    if (bad_crc) crc ^= 16'h0010;
    check = NIB_CONTROL ^ NIB_CONTROL ^ HEADER_CHECK_SALT;
    q.push_back(NIB_CONTROL);
    for (int k = 2; k >= 0; k--) begin
      q.push_back(4'(count >> (4 * k)));
      check ^= 4'(count >> (4 * k));
    end
    q.push_back(bad_check ? ~check : check);
    for (int n = 0; n < count; n++) begin
      q.push_back({bits[4*n], bits[4*n+1], bits[4*n+2], bits[4*n+3]});
    end
    for (int k = 3; k >= 0; k--) q.push_back(crc[4*k+:4]);
  endtask

  // Build a RESUME frame after its IDLE preamble, with a CRC that can be flipped
  task automatic resume_frame(input int index, input int control, ref nibble_t q[$],
                              input logic [15:0] crc_flip = '0);
    logic [23:0] fields;
    logic [15:0] crc;
    fields = {16'(index), 8'(control)};
    crc    = resume_crc(16'(index), 8'(control)) ^ crc_flip;
    repeat (RESUME_PREAMBLE) q.push_back(NIB_IDLE);
    q.push_back(NIB_RESUME);
    for (int k = 5; k >= 0; k--) q.push_back(fields[4*k+:4]);
    for (int k = 3; k >= 0; k--) q.push_back(crc[4*k+:4]);
  endtask

  // Build a RESUME frame with a 4-bit XOR check in place of the CRC, which the
  // receiver must refuse
  task automatic nibble_check_resume_frame(input int index, input int control, ref nibble_t q[$]);
    nibble_t check;
    logic [23:0] fields;
    fields = {16'(index), 8'(control)};
    check  = HEADER_CHECK_SALT;
    repeat (RESUME_PREAMBLE) q.push_back(NIB_IDLE);
    q.push_back(NIB_RESUME);
    for (int k = 5; k >= 0; k--) begin
      q.push_back(fields[4*k+:4]);
      check ^= fields[4*k+:4];
    end
    q.push_back(check);
  endtask

  // Build a CODEWORD frame whose payload is PAD codewords only
  task automatic codeword_frame(input int length, input nibble_t mode, ref nibble_t q[$]);
    nibble_t check;
    logic [19:0] fields;
    fields = {mode, 16'(length)};
    check  = HEADER_CHECK_SALT;
    q.push_back(NIB_CODEWORD);
    for (int k = 4; k >= 0; k--) begin
      q.push_back(fields[4*k+:4]);
      check ^= fields[4*k+:4];
    end
    q.push_back(check);
    for (int n = 0; n < length; n++) q.push_back(CW_PAD);
  endtask

  // ---------------------------------------------------------------------
  // Register access through the core side of the crossing

  task automatic reg_access(input reg_target_e target, input bit write, input int addr,
                            input logic [31:0] wdata, output reg_rsp_t result);
    int wait_cycles;
    @(negedge clk);
    req_valid = 1'b1;
    req = '{target: target, write: write, addr: 6'(addr), wdata: wdata};
    @(negedge clk);
    req_valid   = 1'b0;
    wait_cycles = 0;
    while (!rsp_valid) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 100) $fatal(1, "register access to %h gets no response", addr);
    end
    repeat ($urandom() % 3) begin
      @(negedge clk);
      if (!rsp_valid) $fatal(1, "response dropped before it was taken");
    end
    result = rsp;
    rsp_ready = 1'b1;
    @(negedge clk);
    rsp_ready = 1'b0;
    if (rsp_valid) $fatal(1, "response still valid after it was taken");
  endtask

  task automatic reg_write(input int addr, input logic [31:0] wdata, input bit expect_error);
    reg_rsp_t r;
    reg_access(TARGET_CONFIG, 1'b1, addr, wdata, r);
    if (r.error !== expect_error) begin
      $fatal(1, "write %h to %h: error %0b, expected %0b", wdata, addr, r.error, expect_error);
    end
  endtask

  task automatic reg_read(input int addr, input logic [31:0] expected, input bit expect_error);
    reg_rsp_t r;
    reg_access(TARGET_CONFIG, 1'b0, addr, '0, r);
    if (r.error !== expect_error) $fatal(1, "read %h: error %0b", addr, r.error);
    if (!expect_error && r.rdata !== expected) begin
      $fatal(1, "read %h: %h, expected %h", addr, r.rdata, expected);
    end
  endtask

  // One CONFIG write in the cycle of a release of the LBIST hold. With held set
  // the hold lasts through the access cycle, else it ends just before it.
  task automatic write_at_release(input int addr, input logic [31:0] wdata, input bit held,
                                  output reg_rsp_t result);
    @(negedge clk);
    lbist_path = held;
    req_valid = 1'b1;
    req = '{target: TARGET_CONFIG, write: 1'b1, addr: 6'(addr), wdata: wdata};
    @(negedge clk);
    req_valid  = 1'b0;
    lbist_path = 1'b0;
    while (!rsp_valid) @(negedge clk);
    result = rsp;
    rsp_ready = 1'b1;
    @(negedge clk);
    rsp_ready = 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // Waiting helpers

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_drained(input int limit);
    int waited;
    waited = 0;
    while (chan_queue.size() != 0 || tap_queue.size() != 0 || expected_shifts.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        foreach (events[e]) $display("  event %s at %0d", events[e], event_cycles[e]);
        $display("  errors load %0d frame %0d control %0d", snap.load_error_count,
                 snap.frame_error_count, snap.control_error_count);
        $fatal(1, "stream did not drain: %0d channel, %0d TAP nibbles, %0d shifts left",
               chan_queue.size(), tap_queue.size(), expected_shifts.size());
      end
    end
    wait_cycles(80);
  endtask

  task automatic check_counts(input int load_errors, input int frame_errors,
                              input int control_errors);
    if (int'(snap.capture_count) != (ref_capture_count % 65536)) begin
      $fatal(1, "capture count %0d, expected %0d", snap.capture_count, ref_capture_count);
    end
    if (int'(snap.control_commit_count) != (ref_commit_count % 256)) begin
      $fatal(1, "commit count %0d, expected %0d", snap.control_commit_count, ref_commit_count);
    end
    if (int'(snap.load_error_count) != load_errors) begin
      $fatal(1, "load errors %0d, expected %0d", snap.load_error_count, load_errors);
    end
    if (int'(snap.frame_error_count) != frame_errors) begin
      $fatal(1, "frame errors %0d, expected %0d", snap.frame_error_count, frame_errors);
    end
    if (int'(snap.control_error_count) != control_errors) begin
      $fatal(1, "control errors %0d, expected %0d", snap.control_error_count, control_errors);
    end
    if (snap.load_error !== (load_errors != 0) || snap.frame_error !== (frame_errors != 0) ||
        snap.control_error !== (control_errors != 0)) begin
      $fatal(1, "sticky error flags do not match the counts");
    end
  endtask

  task automatic expect_resume_wait(input bit value);
    if (snap.resume_wait !== value || resp[0] !== value) begin
      $fatal(1, "resume wait %0b, pin %0b, expected %0b", snap.resume_wait, resp[0], value);
    end
  endtask

  // Clear the counters, flags and MISR through CTRL.CLEAR
  task automatic clear_status(input logic [31:0] ctrl);
    reg_write(CFG_CTRL, ctrl | 32'h8, 1'b0);
    wait_cycles(2);
    ref_capture_count = 0;
    ref_commit_count  = 0;
  endtask

  // ---------------------------------------------------------------------
  // Test sequence

  initial begin
    int unsigned        seed;
    logic        [15:0] mask_bits;
    logic        [15:0] mask_list      [$];
    mask_mode_e         modes          [$];
    bit                 payload        [$];
    int                 load_errors;
    int                 frame_errors;
    int                 control_errors;
    int                 seq_before;
    reg_rsp_t           r;

    seed = STREAM_SEED;
    void'($urandom(seed));
    tap_reset       = 1'b0;
    req_valid       = 1'b0;
    req             = '0;
    rsp_ready       = 1'b0;
    snap_ready      = 1'b0;
    lbist_rsp       = '0;
    misr_fail       = 1'b0;
    occ_stall       = 1'b0;
    lbist_path      = 1'b0;
    cw_backpressure = 1'b0;
    tap_gap         = 0;
    load_errors     = 0;
    frame_errors    = 0;
    control_errors  = 0;

    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(3);

    // Reset values and the register bank
    $display("[%0d] register bank", cycle);
    reg_read(CFG_CTRL, 32'h0, 1'b0);
    reg_read(CFG_CHAIN_LEN, 32'd1200, 1'b0);
    reg_read(CFG_WARMUP, 32'd8, 1'b0);
    reg_read(CFG_CAPTURE, 32'h144, 1'b0);
    reg_read(CFG_DIAG, 32'h0, 1'b0);
    reg_read(CFG_MASK, 32'h0, 1'b0);
    reg_read(CFG_VERSION, 32'h0001_0000, 1'b0);
    reg_read(6'h06, 32'h0, 1'b1);
    reg_read(6'h3e, 32'h0, 1'b1);
    reg_write(CFG_VERSION, 32'h1, 1'b1);
    reg_write(6'h10, 32'h1, 1'b1);
    reg_write(CFG_CHAIN_LEN, 32'd0, 1'b1);
    reg_write(CFG_CHAIN_LEN, 32'd1201, 1'b1);
    reg_write(CFG_WARMUP, 32'd0, 1'b1);
    reg_write(CFG_CAPTURE, 32'h105, 1'b1);
    reg_write(CFG_CAPTURE, 32'h150, 1'b1);
    reg_read(CFG_CHAIN_LEN, 32'd1200, 1'b0);
    reg_write(CFG_CHAIN_LEN, 32'd1, 1'b0);
    reg_read(CFG_CHAIN_LEN, 32'd1, 1'b0);
    reg_write(CFG_DIAG, 32'hffff_ff75, 1'b0);
    reg_read(CFG_DIAG, 32'h75, 1'b0);
    if (diag_sel0 != 3'd5 || diag_sel1 != 3'd7) $fatal(1, "diagnostic selects not driven");
    reg_write(CFG_MASK, 32'h1234_a5c3, 1'b0);
    reg_read(CFG_MASK, 32'ha5c3, 1'b0);
    if (cfg_parity_error != '0) $fatal(1, "parity error %b on clean registers", cfg_parity_error);

    // Diagnostic routing on the response pins
    reg_write(CFG_CTRL, 32'h4, 1'b0);
    wait_cycles(2);
    if (resp !== 2'b10) $fatal(1, "response pins %b with DIAG_EN, expected 10", resp);
    reg_write(CFG_CTRL, 32'h0, 1'b0);
    wait_cycles(2);
    if (resp !== 2'b00) $fatal(1, "response pins %b without DIAG_EN", resp);

    // Accesses to the LBIST target are forwarded, answered in the same cycle or later
    lbist_rsp   = '{error: 1'b1, rdata: 32'hcafe_0042};
    lbist_delay = 0;
    reg_access(TARGET_LBIST, 1'b1, 6'h21, 32'hfeed_0001, r);
    if (r.error !== 1'b1 || r.rdata !== 32'hcafe_0042) $fatal(1, "LBIST response not returned");
    if (lbist_seen.addr != 6'h21 || lbist_seen.wdata != 32'hfeed_0001 || !lbist_seen.write) begin
      $fatal(1, "LBIST request not forwarded");
    end
    lbist_rsp   = '{error: 1'b0, rdata: 32'h0000_5a5a};
    lbist_delay = 3;
    reg_access(TARGET_LBIST, 1'b0, 6'h02, 32'h0, r);
    if (r.error !== 1'b0 || r.rdata !== 32'h0000_5a5a) $fatal(1, "late LBIST response lost");

    // Snapshots are numbered as they are taken
    seq_before = snap.snapshot_seq;
    @(negedge clk);
    snap_ready = 1'b1;
    repeat (5) @(negedge clk);
    snap_ready = 1'b0;
    if (int'(snap.snapshot_seq) != seq_before + 5) $fatal(1, "snapshot sequence did not count");
    if (!snap.core_ready || snap.owned) $fatal(1, "core ready or owned wrong before ownership");

    // Configure a short chain and take the path on the channels
    cfg_len  = 24;
    cfg_warm = 8;
    reg_write(CFG_CHAIN_LEN, cfg_len, 1'b0);
    reg_write(CFG_WARMUP, cfg_warm, 1'b0);
    reg_write(CFG_CAPTURE, 32'h144, 1'b0);
    reg_write(CFG_CTRL, 32'h3, 1'b0);
    reg_write(CFG_CHAIN_LEN, 32'd30, 1'b1);
    reg_write(CFG_WARMUP, 32'd9, 1'b1);
    reg_write(CFG_CAPTURE, 32'h155, 1'b1);
    wait_cycles(10);
    if (!snap.owned) $fatal(1, "path not owned");

    // Back-to-back LINEAR frames on continuous channels
    $display("[%0d] continuous LINEAR frames, L %0d W %0d", cycle, cfg_len, cfg_warm);
    first_shift_cycles.delete();
    events.delete();
    event_cycles.delete();
    modes = '{MASK_HOLD, MASK_NEW, MASK_FULL, MASK_NEW, MASK_HOLD, MASK_NEW};
    foreach (modes[m]) begin
      linear_frame(modes[m], 1'b0, chan_queue, mask_bits);
      if (modes[m] == MASK_NEW) mask_list.push_back(mask_bits);
      else if (modes[m] == MASK_FULL) mask_list.push_back(16'hffff);
    end
    wait_drained(20000);
    for (int k = 1; k < first_shift_cycles.size(); k++) begin
      int period;
      period = first_shift_cycles[k] - first_shift_cycles[k-1];
      $display("  pattern %0d period %0d cycles", k, period);
      if (period != 2 * (cfg_len + 5 + cfg_warm)) begin
        $fatal(1, "pattern period %0d, expected %0d", period, 2 * (cfg_len + 5 + cfg_warm));
      end
    end
    if (first_shift_cycles.size() != modes.size()) $fatal(1, "missing patterns");
    if (occ_decisions != modes.size() || occ_suppressed != 0) $fatal(1, "capture decisions wrong");
    if (occ_pulses != 2 * modes.size()) $fatal(1, "capture pulses %0d", occ_pulses);
    begin
      int mask_index;
      mask_index = 0;
      foreach (events[e]) begin
        if (events[e].substr(0, 3) == "mask") begin
          if (events[e] != $sformatf("mask %h", mask_list[mask_index])) begin
            $fatal(1, "event %s, expected mask %h", events[e], mask_list[mask_index]);
          end
          mask_index++;
        end
      end
      if (mask_index != mask_list.size()) $fatal(1, "mask writes %0d", mask_index);
    end
    check_counts(0, 0, 0);
    expect_resume_wait(1'b0);

    // A second capture window, again with W = C + 3
    reg_write(CFG_CTRL, 32'h0, 1'b0);
    wait_cycles(10);
    next_response = 1'b0;
    cfg_warm = 10;
    reg_write(CFG_WARMUP, cfg_warm, 1'b0);
    reg_write(CFG_CAPTURE, 32'h166, 1'b0);
    reg_write(CFG_CTRL, 32'h3, 1'b0);
    wait_cycles(10);
    $display("[%0d] continuous LINEAR frames, L %0d W %0d", cycle, cfg_len, cfg_warm);
    first_shift_cycles.delete();
    repeat (4) linear_frame(MASK_HOLD, 1'b0, chan_queue, mask_bits);
    wait_drained(20000);
    if (first_shift_cycles.size() != 4) $fatal(1, "missing patterns");
    for (int k = 1; k < first_shift_cycles.size(); k++) begin
      if (first_shift_cycles[k] - first_shift_cycles[k-1] != 2 * (cfg_len + 5 + cfg_warm)) begin
        $fatal(1, "pattern period %0d, expected %0d",
               first_shift_cycles[k] - first_shift_cycles[k-1], 2 * (cfg_len + 5 + cfg_warm));
      end
    end
    $display("  period %0d cycles for 4 patterns", 2 * (cfg_len + 5 + cfg_warm));
    check_counts(0, 0, 0);

    // The longest settle windows with the largest warm-up still keep the period
    reg_write(CFG_CTRL, 32'h0, 1'b0);
    wait_cycles(10);
    next_response = 1'b0;
    cfg_warm = 15;
    reg_write(CFG_WARMUP, cfg_warm, 1'b0);
    reg_write(CFG_CAPTURE, 32'h1ff, 1'b0);
    reg_write(CFG_CTRL, 32'h3, 1'b0);
    wait_cycles(10);
    $display("[%0d] continuous LINEAR frames, settle 15, L %0d W %0d", cycle, cfg_len, cfg_warm);
    first_shift_cycles.delete();
    repeat (4) linear_frame(MASK_FULL, 1'b0, chan_queue, mask_bits);
    wait_drained(20000);
    if (first_shift_cycles.size() != 4) $fatal(1, "missing patterns");
    for (int k = 1; k < first_shift_cycles.size(); k++) begin
      if (first_shift_cycles[k] - first_shift_cycles[k-1] != 2 * (cfg_len + 5 + cfg_warm)) begin
        $fatal(1, "pattern period %0d, expected %0d",
               first_shift_cycles[k] - first_shift_cycles[k-1], 2 * (cfg_len + 5 + cfg_warm));
      end
    end
    $display("  period %0d cycles for 4 patterns", 2 * (cfg_len + 5 + cfg_warm));
    check_counts(0, 0, 0);

    // Full-length chains at the budget of L + C + 8 shift cycles, C = 5
    reg_write(CFG_CTRL, 32'h0, 1'b0);
    wait_cycles(10);
    next_response = 1'b0;
    cfg_len = 1200;
    cfg_warm = 8;
    reg_write(CFG_CHAIN_LEN, cfg_len, 1'b0);
    reg_write(CFG_WARMUP, cfg_warm, 1'b0);
    reg_write(CFG_CAPTURE, 32'h144, 1'b0);
    reg_write(CFG_CTRL, 32'h3, 1'b0);
    wait_cycles(10);
    $display("[%0d] continuous LINEAR frames, L %0d W %0d", cycle, cfg_len, cfg_warm);
    first_shift_cycles.delete();
    repeat (3) linear_frame(MASK_NEW, 1'b0, chan_queue, mask_bits);
    wait_drained(20000);
    if (first_shift_cycles.size() != 3) $fatal(1, "missing patterns");
    for (int k = 1; k < first_shift_cycles.size(); k++) begin
      if (first_shift_cycles[k] - first_shift_cycles[k-1] != 2 * (cfg_len + 5 + cfg_warm)) begin
        $fatal(1, "pattern period %0d, expected %0d",
               first_shift_cycles[k] - first_shift_cycles[k-1], 2 * (cfg_len + 5 + cfg_warm));
      end
    end
    $display("  period %0d cycles, %0d shift cycles", 2 * (cfg_len + 5 + cfg_warm),
             cfg_len + 5 + cfg_warm);
    check_counts(0, 0, 0);
    cfg_len = 24;
    reg_write(CFG_CTRL, 32'h0, 1'b0);
    wait_cycles(10);
    reg_write(CFG_CHAIN_LEN, cfg_len, 1'b0);

    // Back to W = C + 3 with C = 5 for the error cases
    reg_write(CFG_CTRL, 32'h0, 1'b0);
    wait_cycles(10);
    next_response = 1'b0;
    cfg_warm = 8;
    reg_write(CFG_WARMUP, cfg_warm, 1'b0);
    reg_write(CFG_CAPTURE, 32'h144, 1'b0);
    reg_write(CFG_CTRL, 32'h3, 1'b0);
    wait_cycles(10);

    // A CONFIG write to MASK in the cycle of a stream mask update loses
    $display("[%0d] MASK write against a stream update", cycle);
    linear_frame(MASK_FULL, 1'b0, chan_queue, mask_bits);
    fork
      begin
        // The decision leaves the receiver two cycles before the stream write
        @(posedge clk iff u_dut.dec_valid);
        @(negedge clk);
        req_valid = 1'b1;
        req = '{target: TARGET_CONFIG, write: 1'b1, addr: CFG_MASK, wdata: 32'h0000_1234};
        @(negedge clk);
        req_valid = 1'b0;
        if (!(mask_write && u_dut.cfg_mask_write)) $fatal(1, "the two mask writes did not meet");
        if (mask_value != 16'hffff)
          $fatal(1, "mask write %h, the stream's ffff expected", mask_value);
        @(negedge clk);
        if (!rsp_valid || rsp.error) $fatal(1, "the MASK write was not answered");
        rsp_ready = 1'b1;
        @(negedge clk);
        rsp_ready = 1'b0;
      end
    join
    wait_drained(4000);
    if (mask_r != 16'hffff) $fatal(1, "mask %h after the conflict, expected ffff", mask_r);

    // CRC mismatch: no capture, resume wait, frames in flight dropped
    $display("[%0d] CRC mismatch and resume", cycle);
    linear_frame(MASK_FULL, 1'b0, chan_queue, mask_bits);
    linear_frame(MASK_FULL, 1'b1, chan_queue, mask_bits);
    begin
      nibble_t dropped[$];
      int      keep;
      keep = expected_shifts.size();
      linear_frame(MASK_HOLD, 1'b0, dropped, mask_bits);
      ref_capture_count--;
      while (expected_shifts.size() > keep) void'(expected_shifts.pop_back());
      next_response = 1'b0;
      chan_queue = {chan_queue, dropped};
    end
    wait_drained(20000);
    load_errors++;
    check_counts(load_errors, 0, 0);
    expect_resume_wait(1'b1);
    if (occ_suppressed != 1) $fatal(1, "suppressed captures %0d, expected 1", occ_suppressed);

    // A RESUME with a wrong index is a frame error, the right one leaves resume wait
    resume_frame(ref_capture_count + 1, ref_commit_count, chan_queue);
    wait_drained(2000);
    frame_errors++;
    check_counts(load_errors, frame_errors, 0);
    expect_resume_wait(1'b1);

    // A RESUME with matching counts and one CRC bit flipped is a frame error
    for (int b = 0; b < 16; b += 5) begin
      resume_frame(ref_capture_count, ref_commit_count, chan_queue, 16'(1) << b);
      wait_drained(2000);
      frame_errors++;
      check_counts(load_errors, frame_errors, 0);
      expect_resume_wait(1'b1);
    end

    // A RESUME with a 4-bit check in place of the CRC takes the IDLE nibbles
    // after it as its CRC and fails
    nibble_check_resume_frame(ref_capture_count, ref_commit_count, chan_queue);
    repeat (3) chan_queue.push_back(NIB_IDLE);
    wait_drained(2000);
    frame_errors++;
    check_counts(load_errors, frame_errors, 0);
    expect_resume_wait(1'b1);
    chan_queue.push_back(NIB_CONTROL);
    resume_frame(ref_capture_count, ref_commit_count, chan_queue);
    wait_drained(2000);
    check_counts(load_errors, frame_errors, 0);
    expect_resume_wait(1'b0);
    linear_frame(MASK_HOLD, 1'b0, chan_queue, mask_bits);
    wait_drained(20000);
    check_counts(load_errors, frame_errors, 0);

    // A header nibble outside the code
    $display("[%0d] frame errors", cycle);
    chan_queue.push_back(4'h7);
    chan_queue.push_back(NIB_IDLE);
    linear_frame(MASK_HOLD, 1'b0, chan_queue, mask_bits);
    ref_capture_count--;
    expected_shifts.delete();
    next_response = 1'b1;
    wait_drained(20000);
    frame_errors++;
    check_counts(load_errors, frame_errors, 0);
    expect_resume_wait(1'b1);
    resume_frame(ref_capture_count, ref_commit_count, chan_queue);
    wait_drained(2000);
    expect_resume_wait(1'b0);

    // A CONTROL frame commits in payload order after the preceding capture
    $display("[%0d] CONTROL frame commit", cycle);
    events.delete();
    event_cycles.delete();
    payload.delete();
    cw_control(payload, CTL_EXPECT_LO);
    put_bits(payload, 32'h89ab_cdef, 32);
    cw_control(payload, CTL_EXPECT_HI);
    put_bits(payload, 32'h0123_4567, 32);
    put_bits(payload, 4'b1011, 4);
    cw_control(payload, CTL_MISR_RESET);
    cw_control(payload, CTL_MASK);
    put_bits(payload, 16'h0ff0, 16);
    cw_control(payload, CTL_DICT_WRITE);
    put_bits(payload, 4'd9, 4);
    put_bits(payload, 5'd11, 5);
    put_bits(payload, 12'habc, 12);
    linear_frame(MASK_FULL, 1'b0, chan_queue, mask_bits);
    control_frame(payload, 1'b0, 1'b0, chan_queue);
    linear_frame(MASK_HOLD, 1'b0, chan_queue, mask_bits);
    cw_backpressure = 1'b1;
    wait_drained(20000);
    cw_backpressure = 1'b0;
    ref_commit_count++;
    check_counts(load_errors, frame_errors, 0);
    begin
      string expected_events[$];
      expected_events = '{
          "first_shift",
          "take",
          "mask ffff",
          "compare 0123456789abcdef",
          "misr_reset",
          "mask 0ff0",
          "dict 9 11 00000abc",
          "first_shift",
          "take"
      };
      if (events.size() != expected_events.size()) begin
        foreach (events[e]) $display("  event %s at %0d", events[e], event_cycles[e]);
        $fatal(1, "%0d events, expected %0d", events.size(), expected_events.size());
      end
      foreach (events[e]) begin
        $display("  event %s at %0d", events[e], event_cycles[e]);
        if (events[e] != expected_events[e]) begin
          $fatal(1, "event %0d is %s, expected %s", e, events[e], expected_events[e]);
        end
      end
    end

    // A CONTROL frame with a CRC error commits nothing and leaves the unload alone
    $display("[%0d] CONTROL errors", cycle);
    events.delete();
    event_cycles.delete();
    control_frame(payload, 1'b1, 1'b0, chan_queue);
    wait_drained(4000);
    control_errors++;
    check_counts(load_errors, frame_errors, control_errors);
    expect_resume_wait(1'b1);
    if (events.size() != 0) $fatal(1, "a failed CONTROL frame had effects");
    resume_frame(ref_capture_count, ref_commit_count, chan_queue);
    linear_frame(MASK_HOLD, 1'b0, chan_queue, mask_bits);
    wait_drained(20000);
    check_counts(load_errors, frame_errors, control_errors);

    // A fifth DICT_WRITE, then a CRC codeword, are control errors
    payload.delete();
    repeat (5) begin
      cw_control(payload, CTL_DICT_WRITE);
      put_bits(payload, 4'd1, 4);
      put_bits(payload, 5'd0, 5);
      put_bits(payload, 1'b1, 1);
    end
    events.delete();
    control_frame(payload, 1'b0, 1'b0, chan_queue);
    wait_drained(4000);
    control_errors++;
    check_counts(load_errors, frame_errors, control_errors);
    if (events.size() != 0) $fatal(1, "a rejected CONTROL frame had effects");
    resume_frame(ref_capture_count, ref_commit_count, chan_queue);
    payload.delete();
    cw_control(payload, CTL_CRC);
    put_bits(payload, 16'h1234, 16);
    control_frame(payload, 1'b0, 1'b0, chan_queue);
    wait_drained(4000);
    control_errors++;
    check_counts(load_errors, frame_errors, control_errors);
    resume_frame(ref_capture_count, ref_commit_count, chan_queue);
    payload.delete();
    cw_control(payload, CTL_DICT_WRITE);
    put_bits(payload, 4'd12, 4);
    put_bits(payload, 5'd0, 5);
    put_bits(payload, 1'b1, 1);
    control_frame(payload, 1'b0, 1'b0, chan_queue);
    wait_drained(4000);
    control_errors++;
    check_counts(load_errors, frame_errors, control_errors);
    resume_frame(ref_capture_count, ref_commit_count, chan_queue);

    // A CONTROL header with a bad check is a frame error
    control_frame(payload, 1'b0, 1'b1, chan_queue);
    wait_drained(4000);
    frame_errors++;
    check_counts(load_errors, frame_errors, control_errors);
    resume_frame(ref_capture_count, ref_commit_count, chan_queue);
    wait_drained(4000);
    expect_resume_wait(1'b0);

    // A CODEWORD frame of PAD codewords carries no load and is taken quietly
    $display("[%0d] CODEWORD frame without a load", cycle);
    codeword_frame(40, 4'h0, chan_queue);
    wait_drained(4000);
    check_counts(load_errors, frame_errors, control_errors);
    expect_resume_wait(1'b0);

    // Mask mode 3 fails the CODEWORD header check
    $display("[%0d] CODEWORD header with mask mode 3", cycle);
    codeword_frame(40, 4'hc, chan_queue);
    wait_drained(4000);
    frame_errors++;
    check_counts(load_errors, frame_errors, control_errors);
    expect_resume_wait(1'b1);
    resume_frame(ref_capture_count, ref_commit_count, chan_queue);
    wait_drained(4000);
    expect_resume_wait(1'b0);

    // Channel FIFO overflow in mid-load finishes the load with zero slices
    $display("[%0d] channel FIFO overflow", cycle);
    linear_frame(MASK_HOLD, 1'b0, chan_queue, mask_bits);
    abort_target = pattern_count - 1;
    wait_cycles(2 * (1 + cfg_warm + 6) + 8);
    occ_stall = 1'b1;
    wait_cycles(60);
    occ_stall = 1'b0;
    next_response = 1'b0;
    ref_capture_count--;
    chan_queue.delete();
    wait_drained(4000);
    load_errors++;
    if (zero_index == 0 || zero_index >= cfg_len) $fatal(1, "overflow outside the load");
    check_counts(load_errors, frame_errors, control_errors);
    expect_resume_wait(1'b1);
    resume_frame(ref_capture_count, ref_commit_count, chan_queue);
    linear_frame(MASK_HOLD, 1'b0, chan_queue, mask_bits);
    wait_drained(20000);
    check_counts(load_errors, frame_errors, control_errors);

    // TAP-sourced frames, then a TAP reset in mid-load
    $display("[%0d] TAP-sourced frames and TAP reset", cycle);
    reg_write(CFG_CTRL, 32'h1, 1'b0);
    tap_gap = 2;
    linear_frame(MASK_NEW, 1'b0, tap_queue, mask_bits);
    wait_drained(20000);
    check_counts(load_errors, frame_errors, control_errors);
    linear_frame(MASK_HOLD, 1'b0, tap_queue, mask_bits);
    abort_target = pattern_count - 1;
    while (shift_count == 0 || expected_shifts.size() > cfg_len / 2) @(posedge clk);
    @(negedge clk);
    tap_reset = 1'b1;
    tap_queue.delete();
    next_response = 1'b0;
    ref_capture_count--;
    wait_cycles(6);
    @(negedge clk);
    tap_reset = 1'b0;
    wait_drained(4000);
    load_errors++;
    if (zero_index == 0 || zero_index >= cfg_len) $fatal(1, "TAP reset outside the load");
    check_counts(load_errors, frame_errors, control_errors);
    expect_resume_wait(1'b1);
    resume_frame(ref_capture_count, ref_commit_count, tap_queue);
    linear_frame(MASK_HOLD, 1'b0, tap_queue, mask_bits);
    wait_drained(20000);
    check_counts(load_errors, frame_errors, control_errors);

    // Clearing ATE_EN aborts a frame without further shifts
    $display("[%0d] ownership dropped in mid-load", cycle);
    linear_frame(MASK_HOLD, 1'b0, tap_queue, mask_bits);
    while (expected_shifts.size() > cfg_len / 2) @(posedge clk);
    reg_write(CFG_CTRL, 32'h0, 1'b0);
    expected_shifts.delete();
    ref_capture_count--;
    next_response = 1'b0;
    wait_cycles(20);
    if (slice_valid || snap.owned) $fatal(1, "slices still offered without ownership");
    tap_queue.delete();

    // CTRL.CLEAR clears the counters and flags and the MISR
    $display("[%0d] clear", cycle);
    fork
      begin
        @(posedge clk iff misr_clear);
      end
      begin
        clear_status(32'h0);
      end
    join
    load_errors    = 0;
    frame_errors   = 0;
    control_errors = 0;
    check_counts(0, 0, 0);
    if (snap.overrun) $fatal(1, "overrun not cleared");
    reg_read(CFG_CTRL, 32'h0, 1'b0);

    // Data without ownership is dropped with the overrun flag
    tap_queue.push_back(NIB_IDLE);
    wait_cycles(20);
    if (!snap.overrun) $fatal(1, "overrun not flagged for data without ownership");

    // TAP data is dropped with the overrun flag while the channels are selected
    reg_write(CFG_CTRL, 32'h3, 1'b0);
    wait_cycles(10);
    clear_status(32'h3);
    if (snap.overrun) $fatal(1, "overrun not cleared");
    tap_queue.push_back(NIB_IDLE);
    wait_cycles(20);
    if (!snap.overrun) $fatal(1, "overrun not flagged for TAP data with the channels selected");
    reg_write(CFG_CTRL, 32'h0, 1'b0);
    wait_cycles(10);

    // Take the path again on the TAP FIFO for the remaining stream cases
    reg_write(CFG_CTRL, 32'h1, 1'b0);
    wait_cycles(10);
    next_response = 1'b0;
    tap_gap = 0;

    // A RESUME outside resume wait is a no-op when it matches
    $display("[%0d] RESUME outside resume wait", cycle);
    linear_frame(MASK_HOLD, 1'b0, tap_queue, mask_bits);
    resume_frame(ref_capture_count, ref_commit_count, tap_queue);
    wait_drained(4000);
    check_counts(0, 0, 0);
    expect_resume_wait(1'b0);
    resume_frame(ref_capture_count, ref_commit_count + 1, tap_queue);
    wait_drained(4000);
    check_counts(0, 1, 0);
    expect_resume_wait(1'b1);
    resume_frame(ref_capture_count, ref_commit_count, tap_queue);
    wait_drained(4000);
    expect_resume_wait(1'b0);

    // A TAP reset in a TAP-sourced CONTROL frame is a control error and commits nothing
    $display("[%0d] TAP reset in a CONTROL frame", cycle);
    payload.delete();
    repeat (6) begin
      cw_control(payload, CTL_MASK);
      put_bits(payload, 16'h5555, 16);
    end
    events.delete();
    tap_gap = 3;
    control_frame(payload, 1'b0, 1'b0, tap_queue);
    while (tap_queue.size() > 20) @(posedge clk);
    @(negedge clk);
    tap_reset = 1'b1;
    tap_queue.delete();
    wait_cycles(5);
    @(negedge clk);
    tap_reset = 1'b0;
    wait_cycles(40);
    check_counts(0, 1, 1);
    expect_resume_wait(1'b1);
    if (events.size() != 0) $fatal(1, "an aborted CONTROL frame had effects");

    // A TAP reset in the warm-up of a LINEAR frame unloads the previous response with zero slices
    $display("[%0d] TAP reset in a warm-up", cycle);
    resume_frame(ref_capture_count, ref_commit_count, tap_queue);
    linear_frame(MASK_HOLD, 1'b0, tap_queue, mask_bits);
    wait_drained(4000);
    tap_gap = 3;
    linear_frame(MASK_HOLD, 1'b0, tap_queue, mask_bits);
    ref_capture_count--;
    abort_target  = pattern_count - 1;
    next_response = 1'b0;
    while (tap_queue.size() > cfg_len + 4 + cfg_warm - 3) @(posedge clk);
    @(negedge clk);
    tap_reset = 1'b1;
    tap_queue.delete();
    wait_cycles(5);
    @(negedge clk);
    tap_reset = 1'b0;
    tap_gap   = 0;
    wait_drained(4000);
    check_counts(1, 1, 1);
    expect_resume_wait(1'b1);
    if (zero_index != 0) $fatal(1, "abort came at load nibble %0d, not in the warm-up", zero_index);
    tap_gap = 0;
    resume_frame(ref_capture_count, ref_commit_count, tap_queue);
    wait_drained(4000);
    expect_resume_wait(1'b0);

    // The capture count wraps at 65,536 and RESUME compares the wrapped count
    $display("[%0d] capture count wrap", cycle);
    // Hold the assertions off around the force, which is not a count step
    $assertoff;
    force u_dut.u_regs.capture_count_r = 16'hfffe;
    #1;
    release u_dut.u_regs.capture_count_r;
    wait_cycles(2);
    $asserton;
    ref_capture_count = 65534;
    linear_frame(MASK_HOLD, 1'b0, tap_queue, mask_bits);
    linear_frame(MASK_HOLD, 1'b0, tap_queue, mask_bits);
    wait_drained(8000);
    check_counts(1, 1, 1);
    if (snap.capture_count != 16'h0000)
      $fatal(1, "capture count %h after the wrap", snap.capture_count);
    resume_frame(ref_capture_count, ref_commit_count, tap_queue);
    wait_drained(4000);
    check_counts(1, 1, 1);
    expect_resume_wait(1'b0);
    ref_capture_count = ref_capture_count % 65536;

    // The commit count wraps at 256 and the control error count saturates
    $display("[%0d] commit count wrap and control error saturation", cycle);
    payload.delete();
    put_bits(payload, 4'b1011, 4);
    for (int k = 0; k < 260; k++) begin
      control_frame(payload, 1'b0, 1'b0, tap_queue);
      ref_commit_count++;
    end
    wait_drained(40000);
    check_counts(1, 1, 1);
    for (int k = 0; k < 260; k++) begin
      control_frame(payload, 1'b1, 1'b0, tap_queue);
      resume_frame(ref_capture_count, ref_commit_count, tap_queue);
    end
    wait_drained(60000);
    check_counts(1, 1, 255);

    // A 16-bit counter saturates
    $display("[%0d] counter saturation", cycle);
    force u_dut.u_regs.frame_error_count_r = 16'hfffe;
    #1;
    release u_dut.u_regs.frame_error_count_r;
    repeat (3) begin
      tap_queue.push_back(4'h7);
      resume_frame(ref_capture_count, ref_commit_count, tap_queue);
    end
    wait_drained(4000);
    if (snap.frame_error_count != 16'hffff) begin
      $fatal(1, "frame error count %h, expected saturation", snap.frame_error_count);
    end

    // A flipped configuration bit shows as a parity error of its register
    $display("[%0d] configuration parity", cycle);
    force u_dut.u_regs.warmup_r = 4'(cfg_warm ^ 1);
    #1;
    if (cfg_parity_error != 6'b000100)
      $fatal(1, "parity error %b after a WARMUP flip", cfg_parity_error);
    force u_dut.u_regs.warmup_r = 4'(cfg_warm);
    #1;
    release u_dut.u_regs.warmup_r;
    force u_dut.u_regs.capture_r.double_pulse = 1'b0;
    #1;
    if (cfg_parity_error != 6'b001000)
      $fatal(1, "parity error %b after a CAPTURE flip", cfg_parity_error);
    force u_dut.u_regs.capture_r.double_pulse = 1'b1;
    #1;
    release u_dut.u_regs.capture_r.double_pulse;
    #1;
    if (cfg_parity_error != '0) $fatal(1, "parity error %b after release", cfg_parity_error);

    // Commands that reach the MISR or the mask while the LBIST manager holds the path
    $display("[%0d] tester commands during an LBIST hold", cycle);
    reg_write(CFG_CTRL, 32'h0, 1'b0);
    wait_cycles(10);
    clear_status(32'h0);
    load_errors    = 0;
    frame_errors   = 0;
    control_errors = 0;
    reg_write(CFG_MASK, 32'h00c3, 1'b0);
    events.delete();

    // Refused in the last cycle of the hold, accepted in the first cycle after it
    lbist_path = 1'b1;
    write_at_release(CFG_CTRL, 32'h8, 1'b1, r);
    wait_cycles(2);
    if (!r.error || events.size() != 0 || !snap.refused)
      $fatal(
          1,
          "CTRL.CLEAR in the last cycle of the hold: error %0b, %0d events, refused %0b",
          r.error,
          events.size(),
          snap.refused
      );
    lbist_path = 1'b1;
    write_at_release(CFG_MASK, 32'hffff, 1'b1, r);
    wait_cycles(2);
    if (!r.error || events.size() != 0 || mask_r != 16'h00c3)
      $fatal(
          1,
          "MASK in the last cycle of the hold: error %0b, %0d events, mask %h",
          r.error,
          events.size(),
          mask_r
      );
    lbist_path = 1'b1;
    write_at_release(CFG_CTRL, 32'h8, 1'b0, r);
    wait_cycles(2);
    if (r.error || events.size() != 1 || events[0] != "misr_clear" || snap.refused)
      $fatal(
          1,
          "CTRL.CLEAR after the hold: error %0b, %0d events, refused %0b",
          r.error,
          events.size(),
          snap.refused
      );
    events.delete();
    lbist_path = 1'b1;
    write_at_release(CFG_MASK, 32'hffff, 1'b0, r);
    wait_cycles(2);
    if (r.error || mask_r != 16'hffff) $fatal(1, "MASK after the hold not written");

    // Other writes pass, and only a channel nibble other than IDLE is flagged
    lbist_path = 1'b1;
    reg_write(CFG_CTRL, 32'h2, 1'b0);
    reg_write(CFG_DIAG, 32'h0, 1'b0);
    wait_cycles(40);
    if (snap.refused) $fatal(1, "refused flag set by IDLE channel nibbles");
    chan_queue.push_back(4'h5);
    wait_cycles(8);
    if (!snap.refused || events.size() != 1)
      $fatal(
          1, "channel nibble during the hold: refused %0b, %0d events", snap.refused, events.size()
      );
    lbist_path = 1'b0;
    reg_write(CFG_CTRL, 32'h8, 1'b0);
    wait_cycles(2);
    ref_capture_count = 0;
    ref_commit_count  = 0;

    // CONTROL effects still pending when the hold starts are dropped and flagged
    reg_write(CFG_CTRL, 32'h1, 1'b0);
    wait_cycles(10);
    next_response = 1'b0;
    payload.delete();
    cw_control(payload, CTL_MASK);
    put_bits(payload, 16'h0f0f, 16);
    cw_control(payload, CTL_EXPECT_LO);
    put_bits(payload, 32'h0, 32);
    cw_control(payload, CTL_EXPECT_HI);
    put_bits(payload, 32'h0, 32);
    cw_control(payload, CTL_MISR_RESET);
    force u_dut.seq_idle = 1'b0;
    events.delete();
    control_frame(payload, 1'b0, 1'b0, tap_queue);
    while (!u_dut.ctl_pending) @(posedge clk);
    @(negedge clk);
    req_valid = 1'b1;
    req = '{target: TARGET_CONFIG, write: 1'b1, addr: CFG_CTRL, wdata: 32'h0};
    @(negedge clk);
    req_valid  = 1'b0;
    lbist_path = 1'b1;
    release u_dut.seq_idle;
    while (!rsp_valid) @(negedge clk);
    rsp_ready = 1'b1;
    @(negedge clk);
    rsp_ready = 1'b0;
    wait_cycles(20);
    ref_commit_count++;
    check_counts(0, 0, 0);
    if (events.size() != 0 || !snap.refused || mask_r != 16'hffff)
      $fatal(
          1,
          "CONTROL effects in the hold: %0d events, refused %0b, mask %h",
          events.size(),
          snap.refused,
          mask_r
      );
    lbist_path = 1'b0;
    reg_write(CFG_CTRL, 32'h1, 1'b0);
    wait_cycles(10);
    next_response = 1'b0;

    // A TAP reset drops an answer the crossing has not taken
    $display("[%0d] TAP reset with an answer pending", cycle);
    @(negedge clk);
    req_valid = 1'b1;
    req = '{target: TARGET_CONFIG, write: 1'b0, addr: CFG_WARMUP, wdata: '0};
    @(negedge clk);
    req_valid = 1'b0;
    @(negedge clk);
    if (!rsp_valid) $fatal(1, "no answer to a read");
    tap_reset = 1'b1;
    @(negedge clk);
    tap_reset = 1'b0;
    if (rsp_valid) $fatal(1, "answer kept through a TAP reset");
    reg_read(CFG_WARMUP, 32'(cfg_warm), 1'b0);

    // Core reset in mid-load, then an access in the first cycle out of reset
    $display("[%0d] core reset in mid-load", cycle);
    linear_frame(MASK_HOLD, 1'b0, tap_queue, mask_bits);
    while (shift_count == 0 || expected_shifts.size() > cfg_len / 2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    tap_queue.delete();
    expected_shifts.delete();
    next_response = 1'b0;
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    req_valid = 1'b1;
    req = '{target: TARGET_CONFIG, write: 1'b0, addr: CFG_WARMUP, wdata: '0};
    @(negedge clk);
    req_valid = 1'b0;
    if (!rsp_valid || rsp.error || rsp.rdata != 32'd8) $fatal(1, "first access after reset failed");
    rsp_ready = 1'b1;
    @(negedge clk);
    rsp_ready = 1'b0;
    if (ate_req || slice_valid || snap.capture_count != 0 || snap.resume_wait) begin
      $fatal(1, "state survived the core reset");
    end
    reg_read(CFG_CHAIN_LEN, 32'd1200, 1'b0);

    $display("[%0d] %0d shifts checked", cycle, shift_count);

    // Clear ATE_EN at every cycle of a capture window
    $display("[%0d] ATE_EN cleared over the capture window", cycle);
    release_start = 1'b1;
    wait (release_done);
    if (release_errors != 0) $fatal(1, "%0d release errors", release_errors);
    $display("TEST PASSED");
    $finish;
  end

  // Guard against a hang
  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $fatal(1, "timeout");
  end

endmodule
