// Toggle handshake transfer assertions

module sc_xhs_sva #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned SYNC_STAGES = 3,
    parameter bit SRC_ASYNC_RESET = 1'b0,
    parameter bit DST_ASYNC_RESET = 1'b0,
    parameter bit SRC_REALIGN = !SRC_ASYNC_RESET && DST_ASYNC_RESET
) (
    input logic             i_src_clk,
    input logic             i_src_rst_n,
    input logic             i_src_sync_rst_n,
    input logic             i_src_peer_reset,
    input logic             i_src_valid,
    input logic [WIDTH-1:0] i_src_data,
    input logic             o_src_ready,
    input logic             i_dst_clk,
    input logic             i_dst_rst_n,
    input logic             i_dst_sync_rst_n,
    input logic             i_dst_peer_reset,
    input logic             o_dst_valid,
    input logic [WIDTH-1:0] o_dst_data
);

  localparam int unsigned PROGRESS_BOUND = SYNC_STAGES + 3;
  localparam int unsigned READY_BOUND = SYNC_STAGES + 4;
  localparam int unsigned HISTORY = 16;

  // Accepted transfers by sequence number, as in sc_afifo_sva. The side that
  // realigns drops whatever is in flight while it sees a reset; the other
  // side drops a transfer only for its own reset while it is in flight.
  logic [WIDTH-1:0] history[HISTORY];
  int unsigned send_seq = 0;
  int unsigned take_seq = 0;
  int unsigned src_drop_seq = 0;
  int unsigned gone_seq = 0;
  int unsigned may_drop_seq;
  int unsigned head_seq;
  int unsigned match_seq;
  int unsigned head_wait = 0;
  int unsigned ready_count = 0;
  int unsigned ready_count_seen = 0;
  int unsigned ready_wait = 0;
  bit dst_reset_r = 1'b0;
  bit take_matched;
  bit take_skipped_live;

  // Checks per property, read by the testbench
  int unsigned hits_no_phantom = 0;
  int unsigned hits_drop_allowed = 0;
  int unsigned hits_progress = 0;
  int unsigned hits_ready = 0;

  logic send;
  logic src_own_reset;
  logic dst_own_reset;
  logic src_side_reset;
  logic dst_side_reset;
  logic dst_drop_event;
  logic both_reset;

  assign send = i_src_valid && o_src_ready;
  assign src_own_reset = !i_src_rst_n || !i_src_sync_rst_n;
  assign dst_own_reset = !i_dst_rst_n || !i_dst_sync_rst_n;
  assign src_side_reset = src_own_reset || i_src_peer_reset;
  assign dst_side_reset = dst_own_reset || i_dst_peer_reset;
  assign both_reset = src_own_reset && dst_own_reset;
  assign dst_drop_event = SRC_REALIGN ? (dst_own_reset && !dst_reset_r) : dst_side_reset;

  // Find the delivered transfer: skip what a reset dropped, never a live one
  always_comb begin
    may_drop_seq = (src_drop_seq > gone_seq) ? src_drop_seq : gone_seq;
    if (src_side_reset || dst_side_reset) begin
      may_drop_seq = send_seq;
    end
    head_seq = (take_seq > gone_seq) ? take_seq : gone_seq;
    match_seq = head_seq;
    take_matched = 1'b0;
    take_skipped_live = 1'b0;
    while (!take_matched && (match_seq < send_seq)) begin
      if (history[match_seq%HISTORY] == o_dst_data) begin
        take_matched = 1'b1;
      end else begin
        take_skipped_live = take_skipped_live || (match_seq >= may_drop_seq);
        match_seq++;
      end
    end
  end

  // Record accepted transfers and the resets the source sees
  always @(posedge i_src_clk) begin
    if (o_src_ready) begin
      ready_count <= ready_count + 1;
    end
    if (src_side_reset && !both_reset) begin
      src_drop_seq <= send_seq;
    end
    if (send && !src_own_reset) begin
      history[send_seq%HISTORY] <= i_src_data;
      send_seq <= send_seq + 1;
    end
  end

  // Follow the deliveries and the resets the destination sees
  always @(posedge i_dst_clk) begin
    dst_reset_r <= dst_own_reset;
    if (both_reset) begin
      take_seq <= send_seq;
      gone_seq <= send_seq;
    end else if (dst_drop_event) begin
      gone_seq <= send_seq;
    end

    if (o_dst_valid) begin
      take_seq <= match_seq + 1;
      hits_no_phantom <= hits_no_phantom + 1;
      if (match_seq != head_seq) begin
        hits_drop_allowed <= hits_drop_allowed + 1;
      end
    end

    // Count destination cycles in which a realigning source is never ready
    // outside every reset
    ready_count_seen <= ready_count;
    if (SRC_REALIGN && (ready_count == ready_count_seen) && !src_side_reset && !dst_side_reset) begin
      ready_wait <= ready_wait + 1;
      hits_ready <= hits_ready + 1;
    end else begin
      ready_wait <= 0;
    end

    // Count destination cycles that a live transfer waits
    if ((head_seq < send_seq) && (head_seq >= may_drop_seq) && !(o_dst_valid && (match_seq == head_seq))) begin
      head_wait <= head_wait + 1;
      hits_progress <= hits_progress + 1;
    end else begin
      head_wait <= 0;
    end
  end

  // Every delivery is an accepted transfer that no reset dropped, delivered once
  property p_no_phantom;
    @(posedge i_dst_clk) o_dst_valid |-> take_matched;
  endproperty
  a_no_phantom :
  assert property (p_no_phantom)
  else $error("sc_xhs_sva: delivery of a transfer never accepted, delivered before or dropped");

  // Order is kept and a transfer is dropped only across a reset
  property p_no_loss;
    @(posedge i_dst_clk) o_dst_valid |-> !take_skipped_live;
  endproperty
  a_no_loss :
  assert property (p_no_loss)
  else $error("sc_xhs_sva: a live transfer was skipped");

  // A live transfer is delivered within PROGRESS_BOUND destination cycles
  property p_progress;
    @(posedge i_dst_clk) disable iff (!i_dst_rst_n) head_wait <= PROGRESS_BOUND;
  endproperty
  a_progress :
  assert property (p_progress)
  else $error("sc_xhs_sva: transfer waited %0d cycles", head_wait);

  // A realigning source is ready again within READY_BOUND destination cycles
  property p_ready;
    @(posedge i_dst_clk) ready_wait <= READY_BOUND;
  endproperty
  a_ready :
  assert property (p_ready)
  else $error("sc_xhs_sva: source not ready for %0d cycles", ready_wait);

endmodule
