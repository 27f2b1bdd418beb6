// Clock controller ownership, pulse and CUT reset assertions

module sc_occ_sva
  import sc_pkg::*;
  import sc_lbist_pkg::RESET_CYCLES_WIDTH;
#(
    parameter int unsigned SHIFT_BOUND   = 2,
    parameter int unsigned RELEASE_BOUND = 2
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_ate_req,
    input logic                                  i_lbist_req,
    input logic                                  i_mbist_req,
    input logic                                  o_mbist_grant,
    input logic                                  o_mbist_held,
    input logic                                  o_mbist_refused,
    input owner_e                                o_owner,
    input owner_e                                o_holder,
    input logic                                  o_path_ready,
    input logic                                  o_path_drop,
    input logic                                  o_lbist_refused,
    input logic                                  o_idle,
    input logic                                  o_quiesce_req,
    input logic                                  i_quiesce_ack,
    input capture_cfg_t                          i_capture_cfg,
    input logic         [RESET_CYCLES_WIDTH-1:0] i_reset_cycles,
    input logic                                  i_slice_valid,
    input logic                                  o_shift_pulse,
    input logic                                  i_capture_start,
    input logic                                  o_capture_done,
    input logic                                  o_cut_clk,
    input logic                                  o_scan_en,
    input logic                                  o_cut_rst_n,
    input logic                                  o_check_error
);

  localparam int unsigned SETTLE_MAX = 15;

  // CUT clock edges, compared at the next core edge. Every check therefore
  // looks at the cycle before the previous core edge, the pulse at that edge
  // and the ghost state up to it, as the proof harness does in one step.
  int unsigned cut_edges = 0;
  int unsigned cut_seen = 0;
  bit cut_pulse;

  // The cycle before the previous core edge
  bit started = 1'b0;
  bit rst_n = 1'b0;
  owner_e owner = OWNER_NONE;
  owner_e holder = OWNER_NONE;
  bit path_ready = 1'b0;
  bit path_drop = 1'b0;
  bit lbist_refused = 1'b0;
  bit mbist_grant = 1'b0;
  bit mbist_held = 1'b0;
  bit mbist_refused = 1'b0;
  bit capture_done = 1'b0;
  bit idle = 1'b0;
  bit quiesce_req = 1'b0;
  bit scan_en = 1'b0;
  bit cut_rst_n = 1'b0;
  bit check_error = 1'b0;
  bit shift_pulse = 1'b0;
  bit ate_req = 1'b0;
  bit lbist_req = 1'b0;
  bit mbist_req = 1'b0;
  bit ack = 1'b0;
  bit slice_valid = 1'b0;
  bit capture_start = 1'b0;
  capture_cfg_t cfg = '0;
  logic [RESET_CYCLES_WIDTH-1:0] reset_cycles = '0;

  // Ghost state, one cycle further back
  bit rst_n_prev = 1'b0;
  owner_e last_owner = OWNER_NONE;
  owner_e owner_prev = OWNER_NONE;
  owner_e holder_prev = OWNER_NONE;
  bit idle_since_owner = 1'b0;
  bit ate_req_prev = 1'b0;
  bit lbist_req_prev = 1'b0;
  bit lbist_refused_prev = 1'b0;
  bit mbist_req_prev = 1'b0;
  bit mbist_refused_prev = 1'b0;
  bit mbist_grant_prev = 1'b0;
  bit mbist_release_prev = 1'b0;
  bit mbist_released_prev = 1'b0;
  bit ate_free_prev = 1'b0;
  bit lbist_free_prev = 1'b0;
  bit mbist_free_prev = 1'b0;
  bit ack_prev = 1'b0;
  bit quiesce_prev = 1'b0;
  bit path_drop_prev = 1'b0;
  bit scan_en_prev = 1'b0;
  bit cut_rst_n_prev = 1'b0;
  bit shift_prev = 1'b0;
  capture_cfg_t cfg_prev = '0;
  bit rose = 1'b0;
  bit tested = 1'b0;
  bit capture_prev = 1'b0;
  int unsigned window_pulses = 0;
  int unsigned scan_en_age_prev = 0;
  int unsigned shift_wait = 0;
  bit sequence_prev = 1'b0;
  int unsigned sequence_count_prev = 0;
  bit sequence_done = 1'b0;
  int unsigned release_wait = 0;

  // Refused requests: made while another owner holds the path, until withdrawn
  bit ate_blocked = 1'b0;
  bit lbist_blocked = 1'b0;
  bit mbist_blocked = 1'b0;

  bit checking;
  bit capture_pulse;
  int unsigned scan_en_age;
  bit holder_req_prev;
  bit sequence_now;
  bit sequence_start;
  bit sequence_end;
  int unsigned sequence_count;
  bit quiesce_drop;

  // Checks per property, read by the testbench
  int unsigned hits_owner_change = 0;
  int unsigned hits_scan_en_rise = 0;
  int unsigned hits_shift_pulse = 0;
  int unsigned hits_pair = 0;
  int unsigned hits_pair_drop = 0;
  int unsigned hits_shift_wait = 0;
  int unsigned hits_reset_sequence = 0;
  int unsigned hits_release_no_rise = 0;
  int unsigned hits_lbist_refused = 0;
  int unsigned hits_mbist_grant = 0;
  int unsigned hits_mbist_release = 0;
  int unsigned hits_mbist_refused = 0;
  int unsigned hits_mbist_refuses = 0;
  int unsigned hits_mbist_priority = 0;

  always @(posedge o_cut_clk) begin
    cut_edges <= cut_edges + 1;
  end

  // Derive the pulses and the CUT reset sequence
  assign cut_pulse = (cut_edges != cut_seen);
  assign checking = started && rst_n;
  assign capture_pulse = cut_pulse && !scan_en && tested && quiesce_req && cut_rst_n;
  assign scan_en_age = (scan_en != scan_en_prev) ? 1 :
      (scan_en_age_prev >= SETTLE_MAX) ? SETTLE_MAX : scan_en_age_prev + 1;
  assign holder_req_prev = (holder_prev == OWNER_LBIST) ? lbist_req_prev :
      (holder_prev == OWNER_MBIST) ? mbist_req_prev : ate_req_prev;
  assign sequence_now = !cut_rst_n && rst_n_prev && (cut_rst_n_prev || sequence_prev);
  assign sequence_start = sequence_now && cut_rst_n_prev;
  assign sequence_end = cut_rst_n && sequence_prev;
  assign sequence_count = !sequence_now ? 0 : sequence_start ? 1 : sequence_count_prev + 1;
  assign quiesce_drop = quiesce_prev && !quiesce_req && rst_n_prev;

  // Track the previous cycles
  always @(posedge i_clk) begin
    cut_seen <= cut_edges;
    started <= 1'b1;
    rst_n <= i_rst_n;
    owner <= o_owner;
    holder <= o_holder;
    path_ready <= o_path_ready;
    path_drop <= o_path_drop;
    lbist_refused <= o_lbist_refused;
    mbist_grant <= o_mbist_grant;
    mbist_held <= o_mbist_held;
    mbist_refused <= o_mbist_refused;
    capture_done <= o_capture_done;
    mbist_req <= i_mbist_req;
    idle <= o_idle;
    quiesce_req <= o_quiesce_req;
    scan_en <= o_scan_en;
    cut_rst_n <= o_cut_rst_n;
    check_error <= o_check_error;
    shift_pulse <= o_shift_pulse;
    ate_req <= i_ate_req;
    lbist_req <= i_lbist_req;
    ack <= i_quiesce_ack;
    slice_valid <= i_slice_valid;
    capture_start <= i_capture_start;
    cfg <= i_capture_cfg;
    reset_cycles <= i_reset_cycles;

    rst_n_prev <= rst_n;
    owner_prev <= owner;
    holder_prev <= holder;
    ate_req_prev <= ate_req;
    lbist_req_prev <= lbist_req;
    lbist_refused_prev <= lbist_refused;
    mbist_req_prev <= mbist_req;
    mbist_refused_prev <= mbist_refused;
    mbist_grant_prev <= mbist_grant;
    mbist_release_prev <= rst_n && mbist_grant && !(mbist_req && ack);
    mbist_released_prev <= mbist_release_prev;
    ate_free_prev <= ate_req && !ate_blocked;
    lbist_free_prev <= lbist_req && !lbist_blocked;
    mbist_free_prev <= mbist_req && !mbist_blocked;
    if (!rst_n) begin
      ate_blocked   <= 1'b0;
      lbist_blocked <= 1'b0;
      mbist_blocked <= 1'b0;
    end else begin
      ate_blocked <= ate_req && (ate_blocked || ((holder != OWNER_NONE) && (holder != OWNER_ATE)));
      lbist_blocked <= lbist_req &&
          (lbist_blocked || ((holder != OWNER_NONE) && (holder != OWNER_LBIST)));
      mbist_blocked <= mbist_req &&
          (mbist_blocked || ((holder != OWNER_NONE) && (holder != OWNER_MBIST)));
    end
    ack_prev <= ack;
    quiesce_prev <= quiesce_req;
    path_drop_prev <= path_drop;
    scan_en_prev <= scan_en;
    cut_rst_n_prev <= cut_rst_n;
    shift_prev <= shift_pulse;
    cfg_prev <= cfg;
    scan_en_age_prev <= scan_en_age;
    sequence_prev <= sequence_now;
    sequence_count_prev <= sequence_count;

    // A core reset at the first pulse ends the test and may cut the pair
    capture_prev <= capture_pulse && rst_n;

    if (owner != OWNER_NONE) begin
      if ((last_owner != OWNER_NONE) && (owner != last_owner)) begin
        hits_owner_change <= hits_owner_change + 1;
      end
      last_owner <= owner;
      idle_since_owner <= 1'b0;
    end else if (!quiesce_req) begin
      idle_since_owner <= 1'b1;
    end

    if (!rst_n || !quiesce_req) begin
      rose <= 1'b0;
    end else if (scan_en) begin
      rose <= 1'b1;
    end

    // A test ends where the path is idle again or the CUT reset starts
    if (!rst_n || !quiesce_req || !cut_rst_n) begin
      tested <= 1'b0;
    end else if (scan_en) begin
      tested <= 1'b1;
    end

    if (scan_en || !tested || !quiesce_req) begin
      window_pulses <= 0;
    end else if (capture_pulse) begin
      window_pulses <= window_pulses + 1;
      hits_pair <= hits_pair + 1;
    end
    if (checking && capture_pulse && capture_prev && (holder == OWNER_LBIST) && lbist_req_prev &&
        !lbist_req) begin
      hits_pair_drop <= hits_pair_drop + 1;
    end

    if (rst_n && path_ready && scan_en && (scan_en_age_prev >= cfg_prev.rise_settle) &&
        slice_valid && !capture_start && !shift_pulse) begin
      shift_wait <= shift_wait + 1;
      hits_shift_wait <= hits_shift_wait + 1;
    end else begin
      shift_wait <= 0;
    end

    if (!rst_n || !quiesce_req) begin
      sequence_done <= 1'b0;
    end else if (sequence_end) begin
      sequence_done <= 1'b1;
    end

    if (rst_n && quiesce_req && (sequence_done || sequence_end)) begin
      release_wait <= release_wait + 1;
    end else begin
      release_wait <= 0;
    end

    if (checking && sequence_end) begin
      hits_reset_sequence <= hits_reset_sequence + 1;
    end
    if (checking && quiesce_drop && (holder_prev == OWNER_LBIST) && !rose) begin
      hits_release_no_rise <= hits_release_no_rise + 1;
    end
    if (checking && lbist_refused && !lbist_refused_prev) begin
      hits_lbist_refused <= hits_lbist_refused + 1;
    end
    if (checking && scan_en && !scan_en_prev) begin
      hits_scan_en_rise <= hits_scan_en_rise + 1;
    end
    if (checking && shift_pulse) begin
      hits_shift_pulse <= hits_shift_pulse + 1;
    end
    if (checking && mbist_grant) begin
      hits_mbist_grant <= hits_mbist_grant + 1;
    end
    if (checking && rst_n_prev && mbist_release_prev) begin
      hits_mbist_release <= hits_mbist_release + 1;
    end
    if (checking && mbist_refused && !mbist_refused_prev) begin
      hits_mbist_refused <= hits_mbist_refused + 1;
    end
    if (checking && (holder == OWNER_MBIST) && lbist_refused && !lbist_refused_prev) begin
      hits_mbist_refuses <= hits_mbist_refuses + 1;
    end
    if (checking && rst_n_prev && (holder_prev == OWNER_NONE) && (holder != OWNER_NONE) &&
        (int'(ate_free_prev) + int'(lbist_free_prev) + int'(mbist_free_prev) > 1)) begin
      hits_mbist_priority <= hits_mbist_priority + 1;
    end
  end

  // One owner, and only while it asks for the path. The memory BIST owns the
  // path exactly while it has the grant, which implies the acknowledge.
  a_mbist_owner_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking |-> (owner == OWNER_MBIST) == mbist_grant);
  a_mbist_grant_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && mbist_grant |-> mbist_req_prev && ack_prev && (holder == OWNER_MBIST) &&
      !path_ready);
  a_path_ready_scan_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && path_ready |-> (owner == OWNER_ATE) || (owner == OWNER_LBIST));
  a_mbist_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking |-> mbist_held == (holder == OWNER_MBIST));
  a_ate_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && (owner == OWNER_ATE) |-> ate_req_prev);
  a_lbist_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && (owner == OWNER_LBIST) |-> lbist_req_prev);
  a_owner_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && (owner != OWNER_NONE) |-> owner == holder);
  a_path_ready_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && path_ready |-> owner != OWNER_NONE);

  // The holder keeps the path from its request to the end of the release
  a_holder_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking |-> (holder != OWNER_NONE) == quiesce_req);
  a_holder_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && (holder != OWNER_NONE) && (holder_prev != OWNER_NONE) |-> holder == holder_prev);
  a_ate_takes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && (holder == OWNER_ATE) && (holder_prev == OWNER_NONE) |-> ate_req_prev);
  a_lbist_takes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && (holder == OWNER_LBIST) && (holder_prev == OWNER_NONE)
      |-> lbist_req_prev && !lbist_refused_prev);
  a_mbist_takes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && (holder == OWNER_MBIST) && (holder_prev == OWNER_NONE)
      |-> mbist_req_prev && !mbist_refused_prev);

  // The tester takes a free path first, then the memory BIST, then LBIST
  a_priority :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && rst_n_prev && (holder_prev == OWNER_NONE) && (holder != OWNER_NONE)
      |-> ate_free_prev ? (holder == OWNER_ATE) :
      mbist_free_prev ? (holder == OWNER_MBIST) : (holder == OWNER_LBIST));

  // The refused flags are exactly the refused requests, and the memory BIST
  // is refused only by another holder
  a_lbist_refused_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking |-> lbist_refused == lbist_blocked);
  a_mbist_refused_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking |-> mbist_refused == mbist_blocked);
  a_mbist_refused_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && rst_n_prev && mbist_refused && !mbist_refused_prev
      |-> (holder_prev == OWNER_ATE) || (holder_prev == OWNER_LBIST));

  // Scan enable never rises while the memory BIST holds the path, the CUT
  // clock passes, and the release hands the path back one cycle after the
  // grant falls
  a_mbist_scan_en_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && (holder == OWNER_MBIST) |-> !scan_en && cut_rst_n);
  a_mbist_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && (holder == OWNER_MBIST) |-> cut_pulse && !shift_pulse && !capture_done);
  a_mbist_grant_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && rst_n_prev && mbist_grant_prev && mbist_req_prev && ack_prev |-> mbist_grant);
  a_mbist_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && rst_n_prev && mbist_release_prev
      |-> !mbist_grant && (holder == OWNER_MBIST) && quiesce_req);
  a_mbist_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && rst_n_prev && mbist_released_prev |-> (holder == OWNER_NONE) && !quiesce_req);

  a_idle_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && idle |-> (holder == OWNER_NONE) && !quiesce_req && !scan_en);

  // A refused LBIST request stays refused until it is withdrawn
  a_lbist_refused_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && lbist_refused |-> lbist_req_prev);
  a_lbist_refused_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && rst_n_prev && lbist_refused_prev && lbist_req_prev |-> lbist_refused);

  // The owner leaves exactly at the edge after a path drop
  a_path_drop_leaves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && rst_n_prev && path_drop_prev |-> (owner_prev != OWNER_NONE) &&
      (owner == OWNER_NONE));
  a_leave_by_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && rst_n_prev && (owner_prev != OWNER_NONE) && (owner == OWNER_NONE)
      |-> path_drop_prev);

  // The owner changes only through idle
  a_owner_through_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && (owner != OWNER_NONE) && (last_owner != OWNER_NONE) && (owner != last_owner)
      |-> idle_since_owner);

  // Scan enable rises only after the acknowledge under the holder's request,
  // is high only with the quiesce request and never in CUT reset
  a_scan_en_rise_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && scan_en && !scan_en_prev |-> ack_prev && holder_req_prev);
  a_scan_en_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking && scan_en |-> quiesce_req);
  a_scan_en_cut_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking && !cut_rst_n |-> !scan_en);

  // The two timers of the CUT reset agree without a fault
  a_cut_reset_timers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking |-> !check_error);

  // The CUT reset sequence follows only an LBIST ownership in which scan
  // enable rose, lasts exactly i_reset_cycles cycles and ends before the
  // quiesce request drops
  a_sequence_lbist :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && sequence_start |-> (holder == OWNER_LBIST) && rose && quiesce_req);
  a_sequence_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && sequence_now |-> quiesce_req && (sequence_count <= reset_cycles));
  a_sequence_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && sequence_end |-> sequence_count_prev == reset_cycles);
  a_drop_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && quiesce_drop |-> cut_rst_n_prev &&
      (sequence_done == ((holder_prev == OWNER_LBIST) && rose)));

  // Shift pulses are at least two cycles apart, and with scan enable high
  // inside a test the CUT clock pulses exactly with them
  a_shift_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking |-> !(shift_pulse && shift_prev));
  a_shift_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && tested && scan_en |-> cut_pulse == shift_pulse);

  // After scan enable fell in an ownership, the CUT clock waits FALL_SETTLE
  // cycles, and it runs while the CUT is in reset
  a_fall_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && cut_pulse && !scan_en && rose |-> scan_en_age >= cfg_prev.fall_settle);
  a_cut_reset_clock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking && !cut_rst_n |-> cut_pulse);

  // At most a launch-capture pair per window, never split
  a_pair_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && tested && quiesce_req |-> window_pulses <= (cfg_prev.double_pulse ? 2 : 1));
  a_pair_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking && capture_prev && (window_pulses == 1) && cfg_prev.double_pulse |-> capture_pulse);

  // A slice on a settled, owned path is shifted within SHIFT_BOUND cycles,
  // and the quiesce request drops within RELEASE_BOUND cycles of the end of
  // the CUT reset sequence
  a_shift_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checking |-> shift_wait < SHIFT_BOUND);
  a_release_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checking |-> release_wait < RELEASE_BOUND);

endmodule
