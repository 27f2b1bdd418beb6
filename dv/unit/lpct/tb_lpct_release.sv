// Tester release against the capture count

module tb_lpct_release
  import sc_pkg::*;
  import tb_lpct_ref_pkg::*;
(
    input  logic i_start,
    output logic o_done,
    output int   o_errors
);

  localparam int CHAIN_LEN = 2;
  localparam int WARMUP = 6;
  localparam int FALL_SETTLE = 15;
  localparam int RISE_SETTLE = 2;
  localparam int MAX_DELAY = 32;
  localparam int TAIL_IDLES = 40;
  localparam logic [31:0] CTRL_ATE_CHAN = 32'h3;
  localparam logic [31:0] CTRL_CHAN = 32'h2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Receiver ports
  logic                          req_valid;
  reg_req_t                      req;
  logic                          rsp_valid;
  reg_rsp_t                      rsp;
  logic                          rsp_ready;
  nibble_t                       chan;
  logic                          ring_clear;
  logic                          ring_step;
  nibble_t                       ring_inject;
  slice_t                        ring_slice;
  mask_t                         ring_mask_bits;
  logic         [RING_WIDTH-1:0] ring_state;
  slice_t                        chain_si;
  logic                          ate_req;
  capture_cfg_t                  capture_cfg;
  logic                          slice_valid;
  logic                          capture_start;
  logic                          capture_decide;
  logic                          capture_take;
  logic                          capture_owed;
  logic                          unload_last;
  mask_t                         mask_r;
  logic                          mask_write;
  mask_t                         mask_value;

  // Clock controller ports
  owner_e                        owner;
  logic                          path_ready;
  logic                          path_drop;
  logic                          refused;
  logic                          quiesce_req;
  logic                          quiesce_ack;
  logic                          shift_pulse;
  logic                          capture_pulsed;
  logic                          capture_done;
  logic                          cut_clk;
  logic                          scan_en;

  sc_lpct u_lpct (
      .i_clk                  (clk),
      .i_rst_n                (rst_n),
      .i_tap_reset            (1'b0),
      .i_fifo_valid           (1'b0),
      .i_fifo_data            ('0),
      .o_fifo_ready           (),
      .i_req_valid            (req_valid),
      .i_req                  (req),
      .o_rsp_valid            (rsp_valid),
      .o_rsp                  (rsp),
      .i_rsp_ready            (rsp_ready),
      .o_snap_valid           (),
      .o_snap                 (),
      .i_snap_ready           (1'b0),
      .i_chan                 (chan),
      .o_resp                 (),
      .o_lbist_req_valid      (),
      .o_lbist_req            (),
      .i_lbist_rsp_valid      (1'b0),
      .i_lbist_rsp            ('0),
      .o_cw_flush             (),
      .o_cw_dict_direct       (),
      .o_cw_load_bits         (),
      .o_cw_nib_valid         (),
      .o_cw_nib_data          (),
      .o_cw_nib_last          (),
      .i_cw_nib_ready         (1'b1),
      .i_cw_seg_valid         (1'b0),
      .i_cw_seg_len           (7'd0),
      .i_cw_seg_data          ('0),
      .i_cw_seg_last          (1'b0),
      .o_cw_seg_ready         (),
      .i_cw_ctl_valid         (1'b0),
      .i_cw_ctl_op            (ctl_op_e'('0)),
      .i_cw_ctl_data          ('0),
      .i_cw_ctl_entry         ('0),
      .i_cw_ctl_len           ('0),
      .i_cw_done              (1'b0),
      .i_cw_error             (1'b0),
      .o_cw_dict_write        (),
      .o_cw_dict_entry        (),
      .o_cw_dict_len          (),
      .o_cw_dict_data         (),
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
      .i_path_drop            (path_drop),
      .i_refused              (refused),
      .o_capture_cfg          (capture_cfg),
      .o_slice_valid          (slice_valid),
      .i_shift_pulse          (shift_pulse),
      .o_capture_start        (capture_start),
      .o_capture_decide       (capture_decide),
      .o_capture_take         (capture_take),
      .o_capture_owed         (capture_owed),
      .i_capture_pulsed       (capture_pulsed),
      .i_capture_done         (capture_done),
      .o_unload_index         (),
      .o_unload_has_response  (),
      .o_unload_last          (unload_last),
      .o_mask_write           (mask_write),
      .o_mask_value           (mask_value),
      .i_mask                 (mask_r),
      .o_diag_sel0            (),
      .o_diag_sel1            (),
      .i_diag                 (2'b00),
      .o_misr_clear           (),
      .o_misr_clear_signature (),
      .o_misr_compare         (),
      .o_misr_expected        (),
      .i_misr_signature       ('0),
      .i_misr_compare_done    (1'b0),
      .i_misr_fail            (1'b0),
      .i_misr_first_fail_index(16'd0),
      .i_misr_mismatch_count  (16'd0),
      .i_alarm                (1'b0),
      .o_cfg_parity_error     (),
      .o_fdm_state            ()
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

  sc_occ u_occ (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ate_req       (ate_req),
      .i_lbist_req     (1'b0),
      .i_mbist_req     (1'b0),
      .o_mbist_grant   (),
      .o_mbist_held    (),
      .o_mbist_refused (),
      .o_owner         (owner),
      .o_holder        (),
      .o_path_ready    (path_ready),
      .o_path_drop     (path_drop),
      .o_refused       (refused),
      .o_lbist_refused (),
      .o_idle          (),
      .o_quiesce_req   (quiesce_req),
      .i_quiesce_ack   (quiesce_ack),
      .i_capture_cfg   (capture_cfg),
      .i_reset_cycles  ('0),
      .i_slice_valid   (slice_valid),
      .o_shift_pulse   (shift_pulse),
      .i_capture_start (capture_start),
      .i_capture_decide(capture_decide),
      .i_capture_take  (capture_take),
      .i_capture_owed  (capture_owed),
      .o_capture_pulsed(capture_pulsed),
      .o_capture_done  (capture_done),
      .o_cut_clk       (cut_clk),
      .o_scan_en       (scan_en),
      .o_cut_rst_n     (),
      .o_fdm_state     (),
      .o_check_error   (),
      .o_gate_en       ()
  );

  // Acknowledge the quiesce request one cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) quiesce_ack <= 1'b0;
    else quiesce_ack <= quiesce_req;
  end

  // Mask register of the unload side
  always_ff @(posedge clk) begin
    if (!rst_n) mask_r <= '0;
    else if (mask_write) mask_r <= mask_value;
  end

  // Drive one channel nibble every second cycle
  nibble_t chan_queue[$];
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

  // Watch the CUT as a flop would, with scan enable and the request taken in
  // the low phase: load shifts, then capture pulses until the release ends
  logic last_shifted = 1'b0;
  logic scan_en_half;
  logic quiesce_req_half;
  int   capture_pulses = 0;

  always @(negedge clk) begin
    scan_en_half     <= scan_en;
    quiesce_req_half <= quiesce_req;
  end

  always @(posedge clk) begin
    if (rst_n && shift_pulse && unload_last) last_shifted = 1'b1;
    #1;
    if (rst_n && last_shifted && quiesce_req_half && cut_clk && !scan_en_half) capture_pulses++;
  end

  // Write one CONFIG register and take the response
  task automatic reg_write(input logic [5:0] addr, input logic [31:0] wdata);
    @(negedge clk);
    req_valid = 1'b1;
    req = '{target: TARGET_CONFIG, write: 1'b1, addr: addr, wdata: wdata};
    @(negedge clk);
    req_valid = 1'b0;
    while (!rsp_valid) @(negedge clk);
    if (rsp.error) $fatal(1, "release: write %h to %h refused", wdata, addr);
    rsp_ready = 1'b1;
    @(negedge clk);
    rsp_ready = 1'b0;
  endtask

  // Queue one LINEAR frame with its CRC, then IDLE nibbles
  task automatic queue_pattern();
    logic    [63:0] ring;
    logic    [15:0] crc;
    nibble_t        nib;
    slice_t         slice;
    ring = '0;
    crc  = 16'hffff;
    chan_queue.push_back(NIB_LINEAR_HOLD);
    for (int w = 0; w < WARMUP; w++) begin
      nib = 4'($urandom());
      chan_queue.push_back(nib);
      ring = ring_next(ring, nib);
    end
    for (int j = 0; j < CHAIN_LEN; j++) begin
      nib = 4'($urandom());
      chan_queue.push_back(nib);
      ring = ring_next(ring, nib);
      for (int c = 0; c < NUM_CHAINS; c++) slice[c] = phase_out(ring, c);
      for (int c = 0; c < NUM_CHAINS; c++) crc = crc_bit(crc, slice[c]);
    end
    for (int k = 3; k >= 0; k--) chan_queue.push_back(crc[4*k+:4]);
    repeat (TAIL_IDLES) chan_queue.push_back(NIB_IDLE);
  endtask

  // Run one pattern and clear ATE_EN a given number of cycles after its last shift
  task automatic release_after(input int delay, output int count, output int pulses);
    int waited;
    rst_n = 1'b0;
    chan_queue.delete();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    last_shifted = 1'b0;
    capture_pulses = 0;
    reg_write(CFG_CHAIN_LEN, 32'(CHAIN_LEN));
    reg_write(CFG_WARMUP, 32'(WARMUP));
    reg_write(CFG_CAPTURE, 32'((RISE_SETTLE << 4) | FALL_SETTLE));
    reg_write(CFG_CTRL, CTRL_ATE_CHAN);
    while (!path_ready) @(posedge clk);
    queue_pattern();

    // Clear ATE_EN, then wait for the end of the release
    waited = 0;
    while (!last_shifted) begin
      @(posedge clk);
      if (++waited > 2000) $fatal(1, "release: no last load shift");
    end
    repeat (delay) @(posedge clk);
    reg_write(CFG_CTRL, CTRL_CHAN);
    waited = 0;
    while (quiesce_req) begin
      @(posedge clk);
      if (++waited > 2000) $fatal(1, "release: the path was not released");
    end
    repeat (4) @(posedge clk);
    count  = int'(u_lpct.u_regs.capture_count_r);
    pulses = capture_pulses;
  endtask

  // Sweep the write over the capture window of the pattern
  initial begin
    int count;
    int pulses;
    int captured;
    req_valid = 1'b0;
    req       = '0;
    rsp_ready = 1'b0;
    o_done    = 1'b0;
    o_errors  = 0;
    wait (i_start);
    captured = 0;
    for (int delay = 0; delay <= MAX_DELAY; delay++) begin
      release_after(delay, count, pulses);
      $display(
          "[%0d] release: ATE_EN cleared %0d cycles after the last shift, count %0d, pulses %0d",
          cycle, delay, count, pulses);
      if (count != pulses) begin
        $display("ERROR release: capture count %0d with %0d capture pulses", count, pulses);
        o_errors++;
      end
      if (pulses > 1) begin
        $display("ERROR release: %0d capture pulses for one single-pulse pattern", pulses);
        o_errors++;
      end
      captured += pulses;
    end
    if (captured == 0 || captured > MAX_DELAY) begin
      $display("ERROR release: the sweep did not cross the capture, %0d captured", captured);
      o_errors++;
    end
    o_done = 1'b1;
  end

endmodule
