// Clock controller ownership and pulse assertions

module sc_occ_sva
  import sc_pkg::*;
#(
    parameter int unsigned SHIFT_BOUND = 2
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_ate_req,
    input logic         i_lbist_req,
    input owner_e       o_owner,
    input logic         o_path_ready,
    input logic         o_quiesce_req,
    input logic         i_quiesce_ack,
    input capture_cfg_t i_capture_cfg,
    input logic         i_slice_valid,
    input logic         o_shift_pulse,
    input logic         i_capture_start,
    input logic         o_cut_clk,
    input logic         o_scan_en
);

  localparam int unsigned SETTLE_WIDTH = 4;

  // CUT clock edges, compared at the next core edge
  int unsigned cut_edges = 0;
  int unsigned cut_seen = 0;
  logic cut_pulse_prev;

  owner_e last_owner = OWNER_NONE;
  bit idle_since_owner = 1'b0;
  bit tested = 1'b0;
  bit tested_prev = 1'b0;
  bit quiesce_prev = 1'b0;
  bit scan_en_prev = 1'b0;
  bit shift_prev = 1'b0;
  bit double_prev = 1'b0;
  bit capture_prev = 1'b0;
  bit rst_n_prev = 1'b0;
  int unsigned window_pulses = 0;
  int unsigned scan_en_age = 0;
  int unsigned shift_wait = 0;
  logic capture_pulse_prev;

  // Checks per property, read by the testbench
  int unsigned hits_owner_change = 0;
  int unsigned hits_scan_en_rise = 0;
  int unsigned hits_shift_pulse = 0;
  int unsigned hits_pair = 0;
  int unsigned hits_shift_wait = 0;

  always @(posedge o_cut_clk) begin
    cut_edges <= cut_edges + 1;
  end

  // The CUT clock pulsed at the previous core edge
  assign cut_pulse_prev = (cut_edges != cut_seen);
  assign capture_pulse_prev = cut_pulse_prev && !scan_en_prev && tested_prev && quiesce_prev;

  // Track the previous cycle
  always @(posedge i_clk) begin
    cut_seen <= cut_edges;
    tested_prev <= tested;
    quiesce_prev <= o_quiesce_req;
    scan_en_prev <= o_scan_en;
    shift_prev <= o_shift_pulse;
    double_prev <= i_capture_cfg.double_pulse;
    rst_n_prev <= i_rst_n;

    // A core reset at the first pulse ends the test and may cut the pair
    capture_prev <= capture_pulse_prev && rst_n_prev;

    if (o_owner != OWNER_NONE) begin
      if ((last_owner != OWNER_NONE) && (o_owner != last_owner)) begin
        hits_owner_change <= hits_owner_change + 1;
      end
      last_owner <= o_owner;
      idle_since_owner <= 1'b0;
    end else if (!o_quiesce_req) begin
      idle_since_owner <= 1'b1;
    end

    if (!i_rst_n || !o_quiesce_req) begin
      tested <= 1'b0;
    end else if (o_scan_en) begin
      tested <= 1'b1;
    end

    if (scan_en_prev || !tested_prev || !quiesce_prev) begin
      window_pulses <= 0;
    end else if (capture_pulse_prev) begin
      window_pulses <= window_pulses + 1;
      hits_pair <= hits_pair + 1;
    end

    if (o_scan_en != scan_en_prev) begin
      scan_en_age <= 1;
    end else begin
      scan_en_age <= scan_en_age + 1;
    end

    if (i_rst_n && o_path_ready && o_scan_en && (scan_en_age >= i_capture_cfg.rise_settle) &&
        i_slice_valid && !i_capture_start && !o_shift_pulse) begin
      shift_wait <= shift_wait + 1;
      hits_shift_wait <= hits_shift_wait + 1;
    end else begin
      shift_wait <= 0;
    end

    if (o_scan_en && !scan_en_prev) begin
      hits_scan_en_rise <= hits_scan_en_rise + 1;
    end
    if (o_shift_pulse) begin
      hits_shift_pulse <= hits_shift_pulse + 1;
    end
  end

  // At most one owner, and only while it asks for the path
  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_owner != owner_e'(2'b11));
  a_ate_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_owner == OWNER_ATE |-> $past(
      i_ate_req
  ));
  a_lbist_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_owner == OWNER_LBIST |-> $past(
      i_lbist_req
  ));
  a_path_ready_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_path_ready |-> o_owner != OWNER_NONE);

  // The owner changes only through idle
  a_owner_through_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_owner != OWNER_NONE) && (last_owner != OWNER_NONE) && (o_owner != last_owner)
      |-> idle_since_owner);

  // Scan enable rises only after the acknowledge and only under the request
  a_scan_en_rise_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_scan_en
  ) |-> $past(
      i_quiesce_ack
  ));
  a_scan_en_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_scan_en |-> o_quiesce_req);

  // Shift pulses are at least two cycles apart, and with scan enable high
  // inside a test the CUT clock pulses exactly with them
  a_shift_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_shift_pulse |=> !o_shift_pulse);
  a_shift_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tested_prev && scan_en_prev |-> cut_pulse_prev == shift_prev);

  // At most a launch-capture pair per window, never split
  a_pair_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tested_prev && quiesce_prev |-> window_pulses <= (double_prev ? 2 : 1));
  a_pair_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_prev && (window_pulses == 1) && double_prev |-> capture_pulse_prev);

  // A slice on a settled, owned path is shifted within SHIFT_BOUND cycles
  a_shift_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shift_wait < SHIFT_BOUND);

endmodule
