// Asynchronous FIFO transfer assertions

module sc_afifo_sva #(
    parameter int unsigned WIDTH = 4,
    parameter int unsigned DEPTH_LOG2 = 3,
    parameter int unsigned SYNC_STAGES = 3
) (
    input logic             i_wclk,
    input logic             i_wrst_n,
    input logic             i_wpeer_reset,
    input logic             i_wvalid,
    input logic [WIDTH-1:0] i_wdata,
    input logic             o_wready,
    input logic             i_rclk,
    input logic             i_rrst_n,
    input logic             i_rpeer_reset,
    input logic             o_rvalid,
    input logic [WIDTH-1:0] o_rdata,
    input logic             i_rready
);

  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;
  localparam int unsigned PROGRESS_BOUND = SYNC_STAGES + DEPTH - 1;
  localparam int unsigned HISTORY = 4 * DEPTH;

  // Accepted entries by sequence number. Entries below may_drop_seq were
  // pending while a side saw a reset, so they may be dropped. Entries below
  // gone_seq were pending while the read side saw one, so they must never
  // be read.
  logic [WIDTH-1:0] history[HISTORY];
  int unsigned push_seq = 0;
  int unsigned pop_seq = 0;
  int unsigned write_drop_seq = 0;
  int unsigned gone_seq = 0;
  int unsigned may_drop_seq;
  int unsigned head_seq;
  int unsigned match_seq;
  bit write_dirty = 1'b0;
  bit read_dirty = 1'b0;
  bit write_open = 1'b0;
  bit read_open = 1'b0;
  int unsigned head_wait = 0;

  bit pop_matched;
  bit pop_skipped_live;

  // Checks per property, read by the testbench
  int unsigned hits_no_phantom = 0;
  int unsigned hits_drop_allowed = 0;
  int unsigned hits_no_push_full = 0;
  int unsigned hits_progress = 0;

  logic push;
  logic pop;
  logic write_side_reset;
  logic read_side_reset;
  logic both_reset;
  logic clean;

  assign push = i_wvalid && o_wready;
  assign pop = o_rvalid && i_rready;
  assign write_side_reset = !i_wrst_n || i_wpeer_reset;
  assign read_side_reset = !i_rrst_n || i_rpeer_reset;
  assign both_reset = !i_wrst_n && !i_rrst_n;
  assign clean = !write_dirty && !read_dirty;

  // Find the read entry: skip what a reset dropped, never a live entry
  always_comb begin
    may_drop_seq = (write_drop_seq > gone_seq) ? write_drop_seq : gone_seq;
    if (write_side_reset || read_side_reset) begin
      may_drop_seq = push_seq;
    end
    head_seq = (pop_seq > gone_seq) ? pop_seq : gone_seq;
    match_seq = head_seq;
    pop_matched = 1'b0;
    pop_skipped_live = 1'b0;
    while (!pop_matched && (match_seq < push_seq)) begin
      if (history[match_seq%HISTORY] == o_rdata) begin
        pop_matched = 1'b1;
      end else begin
        pop_skipped_live = pop_skipped_live || (match_seq >= may_drop_seq);
        match_seq++;
      end
    end
  end

  // Record accepted entries and the resets the write side sees
  always @(posedge i_wclk) begin
    if (both_reset) begin
      write_dirty <= 1'b0;
      write_open  <= 1'b0;
    end else if (write_side_reset) begin
      write_drop_seq <= push_seq;
      write_dirty    <= write_dirty || write_open;
    end else begin
      write_open <= 1'b1;
    end
    if (push && i_wrst_n) begin
      history[push_seq%HISTORY] <= i_wdata;
      push_seq <= push_seq + 1;
      if (clean) begin
        hits_no_push_full <= hits_no_push_full + 1;
      end
    end
  end

  // Follow the reads and the resets the read side sees
  always @(posedge i_rclk) begin
    if (both_reset) begin
      pop_seq    <= push_seq;
      gone_seq   <= push_seq;
      read_dirty <= 1'b0;
      read_open  <= 1'b0;
    end else if (read_side_reset) begin
      gone_seq   <= push_seq;
      read_dirty <= read_dirty || read_open;
    end else begin
      read_open <= 1'b1;
    end

    if (pop && i_rrst_n) begin
      pop_seq <= match_seq + 1;
      hits_no_phantom <= hits_no_phantom + 1;
      if (match_seq != head_seq) begin
        hits_drop_allowed <= hits_drop_allowed + 1;
      end
    end

    // Count read cycles that a live entry waits with the reader ready
    if ((head_seq < push_seq) && (head_seq >= may_drop_seq) && i_rready && !(pop && (match_seq == head_seq))) begin
      head_wait <= head_wait + 1;
      hits_progress <= hits_progress + 1;
    end else begin
      head_wait <= 0;
    end
  end

  // Every read is an accepted entry that no reset has dropped, read once
  property p_no_phantom;
    @(posedge i_rclk) disable iff (!i_rrst_n) pop |-> pop_matched;
  endproperty
  a_no_phantom :
  assert property (p_no_phantom)
  else $error("sc_afifo_sva: read of an entry that was never accepted, was read or was dropped");

  // Order is kept and an entry is dropped only across a reset
  property p_no_loss;
    @(posedge i_rclk) disable iff (!i_rrst_n) pop |-> !pop_skipped_live;
  endproperty
  a_no_loss :
  assert property (p_no_loss)
  else $error("sc_afifo_sva: a live entry was skipped");

  // No write into a full FIFO
  property p_no_push_full;
    @(posedge i_wclk) disable iff (!i_wrst_n) push && clean |-> (push_seq - pop_seq) < DEPTH;
  endproperty
  a_no_push_full :
  assert property (p_no_push_full)
  else $error("sc_afifo_sva: write into a full FIFO");

  // The oldest live entry is read within PROGRESS_BOUND ready cycles
  property p_progress;
    @(posedge i_rclk) disable iff (!i_rrst_n) head_wait <= PROGRESS_BOUND;
  endproperty
  a_progress :
  assert property (p_progress)
  else $error("sc_afifo_sva: entry waited %0d ready cycles", head_wait);

endmodule
