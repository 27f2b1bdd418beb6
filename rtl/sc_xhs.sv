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

  // Source side
  logic             req_r;
  logic             req_nxt;
  logic [WIDTH-1:0] src_data_r;
  logic             src_flag;
  logic             src_enable;
  logic             src_realign;
  logic             unused_src_open;
  logic             ack_src_sync;
  logic             send;

  // Destination side
  logic             ack_r;
  logic             ack_nxt;
  logic             dst_valid_r;
  logic             dst_valid_nxt;
  logic [WIDTH-1:0] dst_data_r;
  logic             dst_flag;
  logic             dst_open;
  logic             dst_enable;
  logic             dst_realign;
  logic             req_dst_sync;
  logic             take;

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

  // Hold and realign each side. Only the core side realigns: after its own
  // reset and after the peer indication falls it loads its toggle from the
  // synchronized peer toggle, which ends any transfer in flight without
  // delivering it. By default the side with the synchronous reset is taken as
  // the core side. A realigning source loads the acknowledge, which the
  // destination can still move, so it first waits for the destination's
  // blocked flag.
  sc_xside #(
      .SYNC_STAGES (SYNC_STAGES),
      .ASYNC_RESET (SRC_ASYNC_RESET),
      .REALIGN     (SRC_REALIGN),
      .BLOCKED_FLAG(SRC_REALIGN)
  ) u_src_side (
      .i_clk       (i_src_clk),
      .i_rst_n     (i_src_rst_n),
      .i_sync_rst_n(i_src_sync_rst_n),
      .i_peer_reset(i_src_peer_reset),
      .i_peer_flag (dst_flag),
      .o_flag      (src_flag),
      .o_open      (unused_src_open),
      .o_enable    (src_enable),
      .o_realign   (src_realign)
  );

  sc_xside #(
      .SYNC_STAGES (SYNC_STAGES),
      .ASYNC_RESET (DST_ASYNC_RESET),
      .REALIGN     (!SRC_REALIGN),
      .BLOCKED_FLAG(SRC_REALIGN)
  ) u_dst_side (
      .i_clk       (i_dst_clk),
      .i_rst_n     (i_dst_rst_n),
      .i_sync_rst_n(i_dst_sync_rst_n),
      .i_peer_reset(i_dst_peer_reset),
      .i_peer_flag (src_flag),
      .o_flag      (dst_flag),
      .o_open      (dst_open),
      .o_enable    (dst_enable),
      .o_realign   (dst_realign)
  );

  // Send from the source
  assign o_src_ready = src_enable && (req_r == ack_src_sync);
  assign send = i_src_valid && o_src_ready;

  always_comb begin
    req_nxt = req_r;
    if (send) begin
      req_nxt = ~req_r;
    end
    if (src_realign) begin
      req_nxt = ack_src_sync;
    end

    // Clear the toggle on the synchronous reset
    if (!i_src_sync_rst_n) begin
      req_nxt = 1'b0;
    end
  end

  if (SRC_ASYNC_RESET) begin : g_src_async
    always_ff @(posedge i_src_clk or negedge i_src_rst_n) begin
      if (!i_src_rst_n) begin
        req_r <= 1'b0;
      end else begin
        req_r <= req_nxt;
      end
    end
  end else begin : g_src_sync
    always_ff @(posedge i_src_clk) begin
      if (!i_src_rst_n) begin
        req_r <= 1'b0;
      end else begin
        req_r <= req_nxt;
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
    ack_nxt       = ack_r;
    dst_valid_nxt = take;
    if (take) begin
      ack_nxt = req_dst_sync;
    end
    if (dst_realign) begin
      ack_nxt = req_dst_sync;
    end

    // Clear the side on its synchronous reset
    if (!i_dst_sync_rst_n) begin
      ack_nxt       = 1'b0;
      dst_valid_nxt = 1'b0;
    end
  end

  if (DST_ASYNC_RESET) begin : g_dst_async
    always_ff @(posedge i_dst_clk or negedge i_dst_rst_n) begin
      if (!i_dst_rst_n) begin
        ack_r       <= 1'b0;
        dst_valid_r <= 1'b0;
      end else begin
        ack_r       <= ack_nxt;
        dst_valid_r <= dst_valid_nxt;
      end
    end
  end else begin : g_dst_sync
    always_ff @(posedge i_dst_clk) begin
      if (!i_dst_rst_n) begin
        ack_r       <= 1'b0;
        dst_valid_r <= 1'b0;
      end else begin
        ack_r       <= ack_nxt;
        dst_valid_r <= dst_valid_nxt;
      end
    end
  end

  // Capture the held source data; it is stable while the request is in flight
  always_ff @(posedge i_dst_clk) begin
    if (take) begin
      dst_data_r <= src_data_r;
    end
  end

  assign o_dst_valid = dst_valid_r && dst_open;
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
