// LBIST start and abort detection

module sc_lbist_seq_abort
  import sc_pkg::*;
  import sc_lbist_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Run control
    input  lbist_state_e  i_state,
    input  logic          i_run_end,
    input  logic          i_seed_enter,
    input  logic          i_request,
    input  logic          i_requested,
    input  logic          i_owned,
    output logic          o_abort,
    output lbist_cause_e  o_cause,
    output lbist_result_e o_result,
    output logic          o_request_settled,
    output logic          o_quiesce_timeout,
    output logic          o_withdraw,

    // Register file
    input  logic                      i_start,
    output logic                      o_start,
    input  logic                      i_stop,
    input  logic [ TIMEOUT_WIDTH-1:0] i_quiesce_timeout,
    input  logic [WATCHDOG_WIDTH-1:0] i_watchdog,

    // Functional side
    input logic i_lbist_start,
    input logic i_wake_req,
    input logic i_quiesce_ack,
    input logic i_alarm,

    // Clock controller
    input logic   i_path_ready,
    input owner_e i_owner,
    input owner_e i_holder,
    input logic   i_lbist_refused,

    // Fault detection partitions
    output sc_fdm_pkg::fdm_lb_seq_abort_t o_fdm_state
);

  // An abort before the clock controller has taken the request waits this
  // many request cycles, so that a tie lost to the tester is refused and
  // flagged also when the run is aborted in it. An abort after it, or a
  // quiesce timeout, does not wait, as no acknowledge may be taken after it.
  localparam int unsigned REQUEST_SETTLE = 3;
  localparam int unsigned REQUEST_AGE_WIDTH = $clog2(REQUEST_SETTLE + 1);
  localparam logic [REQUEST_AGE_WIDTH-1:0] REQUEST_AGE_MAX = REQUEST_AGE_WIDTH'(REQUEST_SETTLE);
  localparam logic [TIMEOUT_WIDTH-1:0] QUIESCE_EDGE_FIRST = TIMEOUT_WIDTH'(1);

  // The wait in NEXT for the load side to drain ends within one capture window
  // and a few shifts, far below this limit. Reaching it takes a corrupted
  // control flop, so the run is aborted as by the watchdog.
  localparam int unsigned NEXT_LIMIT = 255;
  localparam int unsigned NEXT_WAIT_WIDTH = $clog2(NEXT_LIMIT + 1);
  localparam logic [NEXT_WAIT_WIDTH-1:0] NEXT_WAIT_MAX = NEXT_WAIT_WIDTH'(NEXT_LIMIT);

  logic         [REQUEST_AGE_WIDTH-1:0] request_age_r;
  logic         [REQUEST_AGE_WIDTH-1:0] request_age_nxt;
  logic         [    TIMEOUT_WIDTH-1:0] quiesce_edge_r;
  logic         [    TIMEOUT_WIDTH-1:0] quiesce_edge_nxt;
  logic                                 ack_seen_r;
  logic                                 ack_seen_nxt;
  logic         [   WATCHDOG_WIDTH-1:0] watchdog_count_r;
  logic         [   WATCHDOG_WIDTH-1:0] watchdog_count_nxt;
  logic         [  NEXT_WAIT_WIDTH-1:0] next_wait_r;
  logic         [  NEXT_WAIT_WIDTH-1:0] next_wait_nxt;
  logic                                 abort_pending_r;
  logic                                 abort_pending_nxt;
  lbist_cause_e                         cause_r;
  lbist_cause_e                         cause_nxt;
  logic                                 lbist_start_prev_r;

  logic                                 start_event;
  logic                                 run_start;
  logic                                 path_ours;
  logic                                 holder_ours;
  logic                                 in_session;
  logic                                 abortable;
  logic                                 request_settled;
  logic                                 quiesce_watch;
  logic                                 quiesce_sample;
  logic                                 quiesce_timeout;
  logic                                 ack_lost;
  logic                                 watchdog_hit;
  logic                                 next_overrun;
  logic                                 path_lost;
  logic                                 abort_event;
  lbist_cause_e                         abort_cause;

  // Decode run events
  assign start_event = i_start | (i_lbist_start & ~lbist_start_prev_r);
  assign run_start = (i_state == LB_ST_IDLE) & start_event;
  assign path_ours = i_path_ready & (i_owner == OWNER_LBIST);
  assign holder_ours = i_holder == OWNER_LBIST;
  assign in_session = (i_state == LB_ST_SEED) | (i_state == LB_ST_SHIFT) |
      (i_state == LB_ST_CAPTURE) | (i_state == LB_ST_FLUSH) | (i_state == LB_ST_COMPARE);
  assign abortable = (i_state == LB_ST_QUIESCE) | (i_state == LB_ST_NEXT) | in_session;
  assign request_settled = request_age_r == REQUEST_AGE_MAX;
  assign quiesce_watch = (i_state == LB_ST_QUIESCE) & i_requested;

  // Mark the edges at which the clock controller holds o_quiesce_req for this
  // run. The holder tells it apart from a request of the tester, which wins a
  // tie and is refused only one cycle later.
  assign quiesce_sample = i_requested & holder_ours;

  // Detect the abort causes
  assign quiesce_timeout = (i_state == LB_ST_QUIESCE) & quiesce_sample & ~ack_seen_r &
      ~i_quiesce_ack & (quiesce_edge_r >= i_quiesce_timeout);
  assign ack_lost = (i_state == LB_ST_QUIESCE) & ack_seen_r & ~path_ours & ~i_quiesce_ack;
  assign watchdog_hit = in_session & (watchdog_count_r == i_watchdog);
  assign next_overrun = (i_state == LB_ST_NEXT) & (next_wait_r == NEXT_WAIT_MAX);
  assign path_lost = i_owned & ~path_ours & ((i_state == LB_ST_NEXT) | in_session);

  always_comb begin
    abort_event = abortable;
    abort_cause = CAUSE_NONE;
    if (i_alarm) begin
      abort_cause = CAUSE_ALARM;
    end else if ((i_state == LB_ST_QUIESCE) && i_requested && i_lbist_refused) begin
      abort_cause = CAUSE_REFUSED;
    end else if (i_wake_req) begin
      abort_cause = CAUSE_WAKE;
    end else if (i_stop) begin
      abort_cause = CAUSE_STOP;
    end else if (watchdog_hit || next_overrun) begin
      abort_cause = CAUSE_WATCHDOG;
    end else if (quiesce_timeout || ack_lost || path_lost) begin
      abort_cause = CAUSE_QUIESCE;
    end else begin
      abort_event = 1'b0;
    end
  end

  // Count the request cycles, the quiesce edges and the session cycles
  always_comb begin
    request_age_nxt    = request_age_r;
    quiesce_edge_nxt   = quiesce_edge_r;
    ack_seen_nxt       = ack_seen_r;
    watchdog_count_nxt = watchdog_count_r;
    next_wait_nxt      = '0;
    abort_pending_nxt  = abort_pending_r | abort_event;
    cause_nxt          = cause_r;

    // Keep the first cause of an abort
    if (!abort_pending_r && abort_event) begin
      cause_nxt = abort_cause;
    end
    if (in_session) begin
      watchdog_count_nxt = watchdog_count_r + 1'b1;
    end
    if (i_state == LB_ST_NEXT) begin
      next_wait_nxt = next_overrun ? next_wait_r : next_wait_r + 1'b1;
    end
    if (quiesce_watch) begin
      if (!request_settled) begin
        request_age_nxt = request_age_r + 1'b1;
      end
      if (quiesce_sample && quiesce_edge_r != '1) begin
        quiesce_edge_nxt = quiesce_edge_r + 1'b1;
      end
      if (quiesce_sample && i_quiesce_ack) begin
        ack_seen_nxt = 1'b1;
      end
    end

    if (run_start) begin
      request_age_nxt   = '0;
      quiesce_edge_nxt  = QUIESCE_EDGE_FIRST;
      ack_seen_nxt      = 1'b0;
      abort_pending_nxt = 1'b0;
      cause_nxt         = CAUSE_NONE;
    end
    if (i_seed_enter) begin
      watchdog_count_nxt = '0;
    end
  end

  // Register the counters and the abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_age_r      <= '0;
      quiesce_edge_r     <= QUIESCE_EDGE_FIRST;
      ack_seen_r         <= 1'b0;
      watchdog_count_r   <= '0;
      next_wait_r        <= '0;
      abort_pending_r    <= 1'b0;
      cause_r            <= CAUSE_NONE;
      lbist_start_prev_r <= 1'b1;
    end else begin
      request_age_r      <= request_age_nxt;
      quiesce_edge_r     <= quiesce_edge_nxt;
      ack_seen_r         <= ack_seen_nxt;
      watchdog_count_r   <= watchdog_count_nxt;
      next_wait_r        <= next_wait_nxt;
      abort_pending_r    <= i_run_end ? 1'b0 : abort_pending_nxt;
      cause_r            <= cause_nxt;
      lbist_start_prev_r <= i_lbist_start;
    end
  end

  // Drive the outputs
  assign o_abort = abort_pending_r | abort_event;
  assign o_cause = cause_r;
  assign o_result = (cause_r == CAUSE_ALARM) ? RES_FAIL : RES_ABORTED;
  assign o_start = start_event;
  assign o_request_settled = request_settled;
  assign o_quiesce_timeout = quiesce_timeout;

  // Withdraw the request in the cycle of a wake, stop or alarm once the clock
  // controller holds it, so that an acknowledge of the same cycle raises no
  // scan enable
  assign o_withdraw = (i_state == LB_ST_QUIESCE) & i_request & holder_ours &
      (abort_pending_r | i_alarm | i_wake_req | i_stop);

  // Expose the control flops
  assign o_fdm_state = '{
          abort_pending: abort_pending_r,
          ack_seen: ack_seen_r,
          request_age: request_age_r
      };

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Check the abort bookkeeping
  a_cause_kept :
  assert property (abort_pending_r && !run_start |=> $stable(cause_r))
  else $error("abort cause changed after the first abort");

  a_cause_set :
  assert property (abort_pending_r |-> cause_r != CAUSE_NONE)
  else $error("abort pending without a cause");

  a_withdraw_abort :
  assert property (o_withdraw |-> o_abort)
  else $error("request withdrawn without an abort");
`endif

endmodule
