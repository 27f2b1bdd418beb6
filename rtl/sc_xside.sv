// Crossing side reset and realignment

module sc_xside #(
    parameter int unsigned SYNC_STAGES = 3,
    parameter bit ASYNC_RESET = 1'b0,
    parameter bit REALIGN = 1'b0,
    parameter bit BLOCKED_FLAG = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_sync_rst_n,
    input  logic i_peer_reset,
    // Settled flag out of the side that realigns, blocked flag out of the
    // other. A realigning side without the blocked handoff reads none.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic i_peer_flag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_flag,
    output logic o_open,
    output logic o_enable,
    output logic o_realign
);

  localparam int unsigned SETTLED_STAGES = SYNC_STAGES + 1;

  // A side waits HOLD cycles after its own reset or the peer indication
  // ends. The indication releases through two stages and the pointers,
  // toggles and flags through SYNC_STAGES or more, so a value launched before
  // the peer left reset can still be in flight when the indication falls.
  // HOLD covers those stages plus one cycle of metastability skew.
  localparam int unsigned HOLD = SYNC_STAGES + 2;
  localparam int unsigned HOLD_WIDTH = $clog2(HOLD + 1);
  localparam logic [HOLD_WIDTH-1:0] HOLD_LOAD = HOLD_WIDTH'(HOLD);

  typedef logic [HOLD_WIDTH-1:0] hold_t;

  hold_t hold_r;
  hold_t hold_nxt;
  // The synchronous reset of a side can also clear a flop of the other domain
  // asynchronously (the TAP reset flop does so in the top level)
  /* verilator lint_off SYNCASYNCNET */
  logic  live;
  /* verilator lint_on SYNCASYNCNET */

  // Block the side in reset; an asynchronous reset already holds the flops.
  // The synchronous reset lets the TAP side follow Test-Logic-Reset as it
  // follows TRST.
  if (ASYNC_RESET) begin : g_live_async
    assign live = i_sync_rst_n;
  end else begin : g_live_sync
    assign live = i_rst_n && i_sync_rst_n;
  end

  assign o_open = live && !i_peer_reset;

  // Count the hold down
  always_comb begin
    hold_nxt = hold_r;
    if (i_peer_reset) begin
      hold_nxt = HOLD_LOAD;
    end else if (hold_r != '0) begin
      hold_nxt = hold_r - hold_t'(1);
    end

    // Restart the hold on the synchronous reset. The synchronizers keep their
    // stages, but the hold outlasts them, so nothing sampled before the reset
    // ended is used.
    if (!i_sync_rst_n) begin
      hold_nxt = HOLD_LOAD;
    end
  end

  if (ASYNC_RESET) begin : g_hold_async
    always_ff @(posedge i_clk or negedge i_rst_n) begin
      if (!i_rst_n) begin
        hold_r <= HOLD_LOAD;
      end else begin
        hold_r <= hold_nxt;
      end
    end
  end else begin : g_hold_sync
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hold_r <= HOLD_LOAD;
      end else begin
        hold_r <= hold_nxt;
      end
    end
  end

  // The realigning side loads its pointer or toggle from the synchronized
  // peer value when the hold ends, then reports itself settled. The other
  // side keeps its own and waits for the settled flag.
  if (REALIGN) begin : g_realign
    logic settled_r;
    logic settled_nxt;

    // Without the blocked handoff the side realigns in the last hold cycle.
    // A realigning source of a handshake loads the acknowledge, which the
    // destination can still move with a take of an older request until it
    // sees the reset indication. After its own reset that side therefore
    // realigns only once it has seen the peer blocked. The peer is blocked
    // while its hold runs, which covers every cycle in which it sees the
    // indication, and the indication restarts that hold, so a value loaded
    // after the flag was seen is final. The flag stays high for the hold
    // after the indication falls, so it is sampled even when the peer clock
    // runs faster.
    if (BLOCKED_FLAG) begin : g_blocked_seen
      logic blocked_sync;
      logic blocked_seen_r;
      logic blocked_seen_nxt;

      sc_sync #(
          .WIDTH      (1),
          .STAGES     (SETTLED_STAGES),
          .RESET_VALUE(1'b0),
          .ASYNC_RESET(ASYNC_RESET)
      ) u_blocked_sync (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_d    (i_peer_flag),
          .o_q    (blocked_sync)
      );

      // Remember the peer blocked since the last reset
      assign blocked_seen_nxt = blocked_seen_r || blocked_sync;

      if (ASYNC_RESET) begin : g_async
        always_ff @(posedge i_clk or negedge i_rst_n) begin
          if (!i_rst_n) begin
            blocked_seen_r <= 1'b0;
          end else begin
            blocked_seen_r <= blocked_seen_nxt;
          end
        end
      end else begin : g_sync
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            blocked_seen_r <= 1'b0;
          end else begin
            blocked_seen_r <= blocked_seen_nxt;
          end
        end
      end

      assign o_realign = !i_peer_reset && (hold_r == '0) && !settled_r && blocked_seen_r;
    end else begin : g_hold_end
      assign o_realign = !i_peer_reset && (hold_r == hold_t'(1));
    end

    // Settle at the realignment, unsettle on the peer indication
    always_comb begin
      settled_nxt = settled_r;
      if (i_peer_reset) begin
        settled_nxt = 1'b0;
      end
      if (o_realign) begin
        settled_nxt = 1'b1;
      end
    end

    if (ASYNC_RESET) begin : g_settled_async
      always_ff @(posedge i_clk or negedge i_rst_n) begin
        if (!i_rst_n) begin
          settled_r <= 1'b0;
        end else begin
          settled_r <= settled_nxt;
        end
      end
    end else begin : g_settled_sync
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          settled_r <= 1'b0;
        end else begin
          settled_r <= settled_nxt;
        end
      end
    end

    assign o_flag   = settled_r;
    assign o_enable = o_open && settled_r;
  end else begin : g_wait
    logic settled_sync;

    // The settled flag crosses one stage later than the pointers and toggles,
    // so a realigned value has always arrived before the flag that follows it
    sc_sync #(
        .WIDTH      (1),
        .STAGES     (SETTLED_STAGES),
        .RESET_VALUE(1'b0),
        .ASYNC_RESET(ASYNC_RESET)
    ) u_settled_sync (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (i_peer_flag),
        .o_q    (settled_sync)
    );

    // Report the hold as the blocked flag where the realigning peer waits for it
    if (BLOCKED_FLAG) begin : g_blocked
      logic blocked_r;

      if (ASYNC_RESET) begin : g_async
        always_ff @(posedge i_clk or negedge i_rst_n) begin
          if (!i_rst_n) begin
            blocked_r <= 1'b1;
          end else begin
            blocked_r <= (hold_nxt != '0);
          end
        end
      end else begin : g_sync
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            blocked_r <= 1'b1;
          end else begin
            blocked_r <= (hold_nxt != '0);
          end
        end
      end

      assign o_flag = blocked_r;
    end else begin : g_no_blocked
      assign o_flag = 1'b0;
    end

    assign o_enable  = o_open && (hold_r == '0) && settled_sync;
    assign o_realign = 1'b0;
  end

  // Assertions
`ifndef SYNTHESIS

  bit checked;

  if (ASYNC_RESET) begin : g_checked_async
    always_ff @(posedge i_clk or negedge i_rst_n) begin
      if (!i_rst_n) begin
        checked <= 1'b0;
      end else begin
        checked <= 1'b1;
      end
    end
  end else begin : g_checked_sync
    always_ff @(posedge i_clk) begin
      checked <= i_rst_n;
    end
  end

  property p_idle_in_peer_reset;
    @(posedge i_clk) i_peer_reset |-> !o_enable && !o_realign;
  endproperty
  a_idle_in_peer_reset :
  assert property (p_idle_in_peer_reset);

  property p_idle_in_sync_reset;
    @(posedge i_clk) !i_sync_rst_n |-> !o_enable;
  endproperty
  a_idle_in_sync_reset :
  assert property (p_idle_in_sync_reset);

  property p_enable_after_hold;
    @(posedge i_clk) disable iff (!checked) o_enable |-> (hold_r == '0);
  endproperty
  a_enable_after_hold :
  assert property (p_enable_after_hold);

  property p_realign_once;
    @(posedge i_clk) disable iff (!checked) o_realign |=> !o_realign;
  endproperty
  a_realign_once :
  assert property (p_realign_once);

  // Only the side that does without a synchronous reset realigns
  if (REALIGN) begin : g_sync_reset_unused
    property p_sync_reset_unused;
      @(posedge i_clk) i_sync_rst_n;
    endproperty
    a_sync_reset_unused :
    assert property (p_sync_reset_unused);
  end

  if (!REALIGN && BLOCKED_FLAG) begin : g_blocked_check
    property p_blocked_in_hold;
      @(posedge i_clk) disable iff (!checked) o_flag == (hold_r != '0);
    endproperty
    a_blocked_in_hold :
    assert property (p_blocked_in_hold);
  end
`endif

endmodule
