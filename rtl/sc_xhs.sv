// Toggle handshake with held data across clock domains

module sc_xhs #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned SYNC_STAGES = 3,
    parameter bit SRC_ASYNC_RESET = 1'b0,
    parameter bit DST_ASYNC_RESET = 1'b0,
    parameter bit SRC_REALIGN = !SRC_ASYNC_RESET && DST_ASYNC_RESET
) (
    // Source side
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic             i_src_sync_rst_n,
    input  logic             i_src_peer_reset,
    input  logic             i_src_valid,
    input  logic [WIDTH-1:0] i_src_data,
    output logic             o_src_ready,

    // Destination side
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    input  logic             i_dst_sync_rst_n,
    input  logic             i_dst_peer_reset,
    output logic             o_dst_valid,
    output logic [WIDTH-1:0] o_dst_data
);

  localparam int unsigned SETTLED_STAGES = SYNC_STAGES + 1;

  // Hold after a reset or a peer indication ends, as in sc_afifo: the toggles
  // and the settled flag cross in SYNC_STAGES or more stages and the
  // indication in two, plus one cycle of metastability skew.
  localparam int unsigned HOLD = SYNC_STAGES + 2;
  localparam int unsigned HOLD_WIDTH = $clog2(HOLD + 1);
  localparam logic [HOLD_WIDTH-1:0] HOLD_LOAD = HOLD_WIDTH'(HOLD);

  typedef logic [HOLD_WIDTH-1:0] hold_t;

  // Source side
  logic              req_r;
  logic              req_nxt;
  logic  [WIDTH-1:0] src_data_r;
  hold_t             src_hold_r;
  hold_t             src_hold_nxt;
  logic              src_settled_r;
  logic              src_settled_nxt;
  logic              src_blocked_seen_r;
  logic              src_blocked_seen_nxt;
  logic              blocked_src_sync;
  logic              src_realign;
  logic              src_enable;
  logic              ack_src_sync;
  logic              send;
  // The synchronous reset of a side can also clear a flop of the other domain
  // asynchronously (the TAP reset flop does so in the top level)
  /* verilator lint_off SYNCASYNCNET */
  logic              src_live;
  /* verilator lint_on SYNCASYNCNET */

  // Destination side
  logic              ack_r;
  logic              ack_nxt;
  logic              dst_valid_r;
  logic              dst_valid_nxt;
  logic  [WIDTH-1:0] dst_data_r;
  hold_t             dst_hold_r;
  hold_t             dst_hold_nxt;
  logic              dst_settled_r;
  logic              dst_settled_nxt;
  logic              dst_realign;
  logic              dst_enable;
  logic              req_dst_sync;
  logic              take;
  logic              dst_live;

  // Block a side in reset; an asynchronous reset already holds the flops.
  // The synchronous reset lets the TAP side follow Test-Logic-Reset as it
  // follows TRST.
  if (SRC_ASYNC_RESET) begin : g_src_live_async
    assign src_live = i_src_sync_rst_n;
  end else begin : g_src_live_sync
    assign src_live = i_src_rst_n && i_src_sync_rst_n;
  end

  if (DST_ASYNC_RESET) begin : g_dst_live_async
    assign dst_live = i_dst_sync_rst_n;
  end else begin : g_dst_live_sync
    assign dst_live = i_dst_rst_n && i_dst_sync_rst_n;
  end

  // Cross the toggles
  sc_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0),
      .ASYNC_RESET(SRC_ASYNC_RESET)
  ) u_ack_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_d    (ack_r),
      .o_q    (ack_src_sync)
  );

  sc_sync #(
      .WIDTH      (1),
      .STAGES     (SYNC_STAGES),
      .RESET_VALUE(1'b0),
      .ASYNC_RESET(DST_ASYNC_RESET)
  ) u_req_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(i_dst_rst_n),
      .i_d    (req_r),
      .o_q    (req_dst_sync)
  );

  // Only the core side realigns: after its own reset and after the peer
  // indication falls it loads its toggle from the synchronized peer toggle,
  // which ends any transfer in flight without delivering it. The other side
  // keeps its toggle and waits for the settled flag, which crosses one stage
  // later than the toggles. By default the side with the synchronous reset
  // is taken as the core side.
  //
  // A realigning source loads the acknowledge, which the destination can
  // still move with a take of an older request until it sees the reset
  // indication. After its own reset the source therefore waits until it has
  // seen the destination blocked. The destination is blocked while its hold
  // runs, which covers every cycle in which it sees the indication. A blocked
  // destination takes nothing before its hold ends, and the indication
  // restarts the hold, so an acknowledge that the source loads after seeing
  // the flag is final. The flag crosses one stage later than the acknowledge
  // and stays high for the hold after the indication falls, so the source
  // samples it even when TCK runs faster than the core clock.
  if (SRC_REALIGN) begin : g_src_realigns
    logic src_settled_dst_sync;
    logic dst_blocked_r;

    if (DST_ASYNC_RESET) begin : g_blocked_async
      always_ff @(posedge i_dst_clk or negedge i_dst_rst_n) begin
        if (!i_dst_rst_n) begin
          dst_blocked_r <= 1'b1;
        end else begin
          dst_blocked_r <= (dst_hold_nxt != '0);
        end
      end
    end else begin : g_blocked_sync
      always_ff @(posedge i_dst_clk) begin
        if (!i_dst_rst_n) begin
          dst_blocked_r <= 1'b1;
        end else begin
          dst_blocked_r <= (dst_hold_nxt != '0);
        end
      end
    end

    sc_sync #(
        .WIDTH      (1),
        .STAGES     (SETTLED_STAGES),
        .RESET_VALUE(1'b0),
        .ASYNC_RESET(SRC_ASYNC_RESET)
    ) u_blocked_sync (
        .i_clk  (i_src_clk),
        .i_rst_n(i_src_rst_n),
        .i_d    (dst_blocked_r),
        .o_q    (blocked_src_sync)
    );

    sc_sync #(
        .WIDTH      (1),
        .STAGES     (SETTLED_STAGES),
        .RESET_VALUE(1'b0),
        .ASYNC_RESET(DST_ASYNC_RESET)
    ) u_settled_sync (
        .i_clk  (i_dst_clk),
        .i_rst_n(i_dst_rst_n),
        .i_d    (src_settled_r),
        .o_q    (src_settled_dst_sync)
    );

    assign src_realign = !i_src_peer_reset && (src_hold_r == '0) && !src_settled_r && src_blocked_seen_r;
    assign dst_realign = 1'b0;
    assign src_enable = src_live && !i_src_peer_reset && src_settled_r;
    assign dst_enable = dst_live && !i_dst_peer_reset && (dst_hold_r == '0) && src_settled_dst_sync;
  end else begin : g_dst_realigns
    logic dst_settled_src_sync;

    sc_sync #(
        .WIDTH      (1),
        .STAGES     (SETTLED_STAGES),
        .RESET_VALUE(1'b0),
        .ASYNC_RESET(SRC_ASYNC_RESET)
    ) u_settled_sync (
        .i_clk  (i_src_clk),
        .i_rst_n(i_src_rst_n),
        .i_d    (dst_settled_r),
        .o_q    (dst_settled_src_sync)
    );

    assign blocked_src_sync = 1'b0;
    assign src_realign = 1'b0;
    assign dst_realign = !i_dst_peer_reset && (dst_hold_r == hold_t'(1));
    assign src_enable = src_live && !i_src_peer_reset && (src_hold_r == '0) && dst_settled_src_sync;
    assign dst_enable = dst_live && !i_dst_peer_reset && dst_settled_r;
  end

  // Send from the source
  assign o_src_ready = src_enable && (req_r == ack_src_sync);
  assign send = i_src_valid && o_src_ready;

  always_comb begin
    req_nxt              = req_r;
    src_hold_nxt         = src_hold_r;
    src_settled_nxt      = src_settled_r;
    src_blocked_seen_nxt = src_blocked_seen_r || blocked_src_sync;
    if (send) begin
      req_nxt = ~req_r;
    end
    if (i_src_peer_reset) begin
      src_hold_nxt    = HOLD_LOAD;
      src_settled_nxt = 1'b0;
    end else if (src_hold_r != '0) begin
      src_hold_nxt = src_hold_r - hold_t'(1);
    end
    if (src_realign) begin
      req_nxt         = ack_src_sync;
      src_settled_nxt = 1'b1;
    end

    // Clear the side on its synchronous reset. The synchronizers keep their
    // stages, but the hold outlasts them, so nothing sampled before the
    // reset ended is used.
    if (!i_src_sync_rst_n) begin
      req_nxt              = 1'b0;
      src_hold_nxt         = HOLD_LOAD;
      src_settled_nxt      = 1'b0;
      src_blocked_seen_nxt = 1'b0;
    end
  end

  if (SRC_ASYNC_RESET) begin : g_src_async
    always_ff @(posedge i_src_clk or negedge i_src_rst_n) begin
      if (!i_src_rst_n) begin
        req_r              <= 1'b0;
        src_hold_r         <= HOLD_LOAD;
        src_settled_r      <= 1'b0;
        src_blocked_seen_r <= 1'b0;
      end else begin
        req_r              <= req_nxt;
        src_hold_r         <= src_hold_nxt;
        src_settled_r      <= src_settled_nxt;
        src_blocked_seen_r <= src_blocked_seen_nxt;
      end
    end
  end else begin : g_src_sync
    always_ff @(posedge i_src_clk) begin
      if (!i_src_rst_n) begin
        req_r              <= 1'b0;
        src_hold_r         <= HOLD_LOAD;
        src_settled_r      <= 1'b0;
        src_blocked_seen_r <= 1'b0;
      end else begin
        req_r              <= req_nxt;
        src_hold_r         <= src_hold_nxt;
        src_settled_r      <= src_settled_nxt;
        src_blocked_seen_r <= src_blocked_seen_nxt;
      end
    end
  end

  // Hold the data while the transfer is in flight
  always_ff @(posedge i_src_clk) begin
    if (send) begin
      src_data_r <= i_src_data;
    end
  end

  // Take at the destination
  assign take = dst_enable && (req_dst_sync != ack_r);

  always_comb begin
    ack_nxt         = ack_r;
    dst_valid_nxt   = take;
    dst_hold_nxt    = dst_hold_r;
    dst_settled_nxt = dst_settled_r;
    if (take) begin
      ack_nxt = req_dst_sync;
    end
    if (i_dst_peer_reset) begin
      dst_hold_nxt    = HOLD_LOAD;
      dst_settled_nxt = 1'b0;
    end else if (dst_hold_r != '0) begin
      dst_hold_nxt = dst_hold_r - hold_t'(1);
    end
    if (dst_realign) begin
      ack_nxt         = req_dst_sync;
      dst_settled_nxt = 1'b1;
    end

    // Clear the side on its synchronous reset
    if (!i_dst_sync_rst_n) begin
      ack_nxt         = 1'b0;
      dst_valid_nxt   = 1'b0;
      dst_hold_nxt    = HOLD_LOAD;
      dst_settled_nxt = 1'b0;
    end
  end

  if (DST_ASYNC_RESET) begin : g_dst_async
    always_ff @(posedge i_dst_clk or negedge i_dst_rst_n) begin
      if (!i_dst_rst_n) begin
        ack_r         <= 1'b0;
        dst_valid_r   <= 1'b0;
        dst_hold_r    <= HOLD_LOAD;
        dst_settled_r <= 1'b0;
      end else begin
        ack_r         <= ack_nxt;
        dst_valid_r   <= dst_valid_nxt;
        dst_hold_r    <= dst_hold_nxt;
        dst_settled_r <= dst_settled_nxt;
      end
    end
  end else begin : g_dst_sync
    always_ff @(posedge i_dst_clk) begin
      if (!i_dst_rst_n) begin
        ack_r         <= 1'b0;
        dst_valid_r   <= 1'b0;
        dst_hold_r    <= HOLD_LOAD;
        dst_settled_r <= 1'b0;
      end else begin
        ack_r         <= ack_nxt;
        dst_valid_r   <= dst_valid_nxt;
        dst_hold_r    <= dst_hold_nxt;
        dst_settled_r <= dst_settled_nxt;
      end
    end
  end

  // Capture the held source data; it is stable while the request is in flight
  always_ff @(posedge i_dst_clk) begin
    if (take) begin
      dst_data_r <= src_data_r;
    end
  end

  assign o_dst_valid = dst_valid_r && dst_live && !i_dst_peer_reset;
  assign o_dst_data  = dst_data_r;

  // Assertions
`ifndef SYNTHESIS

  bit src_checked;

  if (SRC_ASYNC_RESET) begin : g_src_checked_async
    always_ff @(posedge i_src_clk or negedge i_src_rst_n) begin
      if (!i_src_rst_n) begin
        src_checked <= 1'b0;
      end else begin
        src_checked <= 1'b1;
      end
    end
  end else begin : g_src_checked_sync
    always_ff @(posedge i_src_clk) begin
      src_checked <= i_src_rst_n;
    end
  end

  bit dst_checked;

  if (DST_ASYNC_RESET) begin : g_dst_checked_async
    always_ff @(posedge i_dst_clk or negedge i_dst_rst_n) begin
      if (!i_dst_rst_n) begin
        dst_checked <= 1'b0;
      end else begin
        dst_checked <= 1'b1;
      end
    end
  end else begin : g_dst_checked_sync
    always_ff @(posedge i_dst_clk) begin
      dst_checked <= i_dst_rst_n;
    end
  end

  property p_src_data_held;
    @(posedge i_src_clk) disable iff (!src_checked) (req_r != ack_src_sync) |=> $stable(
        src_data_r
    );
  endproperty
  a_src_data_held :
  assert property (p_src_data_held);

  property p_src_idle_in_peer_reset;
    @(posedge i_src_clk) i_src_peer_reset |-> !o_src_ready;
  endproperty
  a_src_idle_in_peer_reset :
  assert property (p_src_idle_in_peer_reset);

  property p_dst_idle_in_peer_reset;
    @(posedge i_dst_clk) i_dst_peer_reset |-> !o_dst_valid;
  endproperty
  a_dst_idle_in_peer_reset :
  assert property (p_dst_idle_in_peer_reset);

  property p_src_idle_in_sync_reset;
    @(posedge i_src_clk) !i_src_sync_rst_n |-> !o_src_ready;
  endproperty
  a_src_idle_in_sync_reset :
  assert property (p_src_idle_in_sync_reset);

  property p_dst_idle_in_sync_reset;
    @(posedge i_dst_clk) !i_dst_sync_rst_n |-> !o_dst_valid;
  endproperty
  a_dst_idle_in_sync_reset :
  assert property (p_dst_idle_in_sync_reset);

  // Only the side that realigns does without a synchronous reset
  if (SRC_REALIGN) begin : g_src_sync_reset_unused
    property p_src_sync_reset_unused;
      @(posedge i_src_clk) i_src_sync_rst_n;
    endproperty
    a_src_sync_reset_unused :
    assert property (p_src_sync_reset_unused);
  end else begin : g_dst_sync_reset_unused
    property p_dst_sync_reset_unused;
      @(posedge i_dst_clk) i_dst_sync_rst_n;
    endproperty
    a_dst_sync_reset_unused :
    assert property (p_dst_sync_reset_unused);
  end

  property p_dst_valid_pulse;
    @(posedge i_dst_clk) disable iff (!dst_checked) o_dst_valid |=> !o_dst_valid;
  endproperty
  a_dst_valid_pulse :
  assert property (p_dst_valid_pulse);

  property p_dst_realign_silent;
    @(posedge i_dst_clk) disable iff (!dst_checked) dst_realign |-> !take;
  endproperty
  a_dst_realign_silent :
  assert property (p_dst_realign_silent);

  property p_src_realign_silent;
    @(posedge i_src_clk) disable iff (!src_checked) src_realign |-> !send;
  endproperty
  a_src_realign_silent :
  assert property (p_src_realign_silent);
`endif

endmodule
