// Asynchronous FIFO proof harness

module sc_afifo_props #(
    parameter int unsigned DEPTH_LOG2 = 2,
    parameter int unsigned SYNC_STAGES = 3,
    parameter int unsigned TAP_RESET_MIN = 3,
    parameter int unsigned TAP_NIBBLE_GAP = 8,
    parameter logic [2:0] CHECKS = 3'b111
) (
    input logic       i_wclk,
    input logic       i_rclk,
    input logic       i_trst_n,
    input logic       i_tlr,
    input logic       i_core_rst_n,
    input logic       i_wvalid,
    input logic [1:0] i_wdata,
    input logic       i_rready
);

  localparam int unsigned WIDTH = 2;
  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;
  localparam int unsigned COUNT_WIDTH = DEPTH_LOG2 + 2;
  localparam int unsigned PROGRESS_BOUND = SYNC_STAGES + DEPTH - 1;
  localparam int unsigned WAIT_WIDTH = $clog2(PROGRESS_BOUND + 2);
  localparam int unsigned TLR_WIDTH = $clog2(TAP_RESET_MIN + 1);
  localparam int unsigned GAP_WIDTH = $clog2(TAP_NIBBLE_GAP + 1);

  // Property groups
  localparam int unsigned CHECK_ENTRIES = 0;
  localparam int unsigned CHECK_PROGRESS = 1;
  localparam int unsigned CHECK_LEVEL = 2;

  // Data values: filler, two watched entries and one that is never written
  localparam logic [WIDTH-1:0] FIRST = 2'd1;
  localparam logic [WIDTH-1:0] SECOND = 2'd2;
  localparam logic [WIDTH-1:0] NEVER = 2'd3;

  typedef logic [COUNT_WIDTH-1:0] count_t;

  // TAP reset flop and core reset synchronizer output
  logic tlr_r;
  logic rst_n_r = 1'b0;
  logic tap_reset_core;
  logic core_reset_tck;

  // Ghost state
  logic w_started_r = 1'b0;
  logic r_started_r = 1'b0;
  logic w_open_r = 1'b0;
  logic r_open_r = 1'b0;
  logic clean_w_r = 1'b1;
  logic clean_r_r = 1'b1;
  count_t push_count_r = '0;
  count_t pop_count_r = '0;
  logic first_pushed_r = 1'b0;
  logic second_pushed_r = 1'b0;
  logic first_popped_r = 1'b0;
  logic second_popped_r = 1'b0;
  logic first_dropped_w_r = 1'b0;
  logic first_dropped_r_r = 1'b0;
  logic second_dropped_r_r = 1'b0;
  logic [WAIT_WIDTH-1:0] first_wait_r = '0;
  logic [TLR_WIDTH-1:0] tlr_edges_r = '0;
  logic [GAP_WIDTH-1:0] tap_run_edges_r = '0;

  logic wready;
  logic rvalid;
  logic [WIDTH-1:0] rdata;
  logic push;
  logic pop;
  logic first_pending;
  logic second_pending;
  logic write_side_reset;
  logic read_side_reset;
  logic first_dropped;
  logic first_live;
  logic clean;
  count_t level;

  // Model the TAP reset flop, set by TRST and by Test-Logic-Reset
  always_ff @(posedge i_wclk or negedge i_trst_n) begin
    if (!i_trst_n) begin
      tlr_r <= 1'b1;
    end else begin
      tlr_r <= i_tlr;
    end
  end

  // Model the core reset synchronizer; the first core edge is in reset
  always_ff @(posedge i_rclk) begin
    rst_n_r <= i_core_rst_n && r_started_r;
  end

  // Reset indications, wired as in the top level
  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b0)
  ) u_tap_reset_sync (
      .i_clk       (i_rclk),
      .i_rst_n     (rst_n_r),
      .i_peer_rst_n(~tlr_r),
      .o_peer_reset(tap_reset_core)
  );

  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b1)
  ) u_core_reset_sync (
      .i_clk       (i_wclk),
      .i_rst_n     (i_trst_n),
      .i_peer_rst_n(rst_n_r),
      .o_peer_reset(core_reset_tck)
  );

  sc_afifo #(
      .WIDTH            (WIDTH),
      .DEPTH_LOG2       (DEPTH_LOG2),
      .SYNC_STAGES      (SYNC_STAGES),
      .WRITE_ASYNC_RESET(1'b1),
      .READ_ASYNC_RESET (1'b0)
  ) u_dut (
      .i_wclk       (i_wclk),
      .i_wrst_n     (i_trst_n),
      .i_wpeer_reset(core_reset_tck),
      .i_wvalid     (i_wvalid),
      .i_wdata      (i_wdata),
      .o_wready     (wready),
      .i_rclk       (i_rclk),
      .i_rrst_n     (rst_n_r),
      .i_rpeer_reset(tap_reset_core),
      .o_rvalid     (rvalid),
      .o_rdata      (rdata),
      .i_rready     (i_rready)
  );

  assign push = i_wvalid && wready;
  assign pop = rvalid && i_rready;
  assign first_pending = first_pushed_r && !first_popped_r;
  assign second_pending = second_pushed_r && !second_popped_r;
  assign clean = clean_w_r && clean_r_r;
  assign level = push_count_r - pop_count_r;

  // An entry pending while either side sees a reset may be dropped. The flags
  // keep what each side saw at its clock edges, and the current terms cover a
  // side whose clock has not ticked since.
  assign write_side_reset = tlr_r || core_reset_tck;
  assign read_side_reset = !rst_n_r || tap_reset_core;
  assign first_dropped = first_dropped_w_r || first_dropped_r_r ||
      (first_pending && (write_side_reset || read_side_reset));
  assign first_live = first_pending && !first_dropped;

  // Track the write side
  always_ff @(posedge i_wclk) begin
    w_started_r <= 1'b1;
    if (push) begin
      push_count_r <= push_count_r + count_t'(1);
    end
    if (push && (i_wdata == FIRST)) begin
      first_pushed_r <= 1'b1;
    end
    if (push && (i_wdata == SECOND)) begin
      second_pushed_r <= 1'b1;
    end
    if (write_side_reset && first_pending) begin
      first_dropped_w_r <= 1'b1;
    end

    // Count TCK cycles since Test-Logic-Reset
    if (tlr_r) begin
      tap_run_edges_r <= '0;
    end else if (tap_run_edges_r != GAP_WIDTH'(TAP_NIBBLE_GAP)) begin
      tap_run_edges_r <= tap_run_edges_r + 1'b1;
    end

    // Level checks hold until the first reset after start-up
    if (!write_side_reset) begin
      w_open_r <= 1'b1;
    end
    if (w_open_r && write_side_reset) begin
      clean_w_r <= 1'b0;
    end
  end

  // Track the read side
  always_ff @(posedge i_rclk) begin
    r_started_r <= 1'b1;
    if (pop) begin
      pop_count_r <= pop_count_r + count_t'(1);
    end
    if (pop && (rdata == FIRST)) begin
      first_popped_r <= 1'b1;
    end
    if (pop && (rdata == SECOND)) begin
      second_popped_r <= 1'b1;
    end
    if (read_side_reset && first_pending) begin
      first_dropped_r_r <= 1'b1;
    end
    if (read_side_reset && second_pending) begin
      second_dropped_r_r <= 1'b1;
    end

    if (!read_side_reset) begin
      r_open_r <= 1'b1;
    end
    if (r_open_r && read_side_reset) begin
      clean_r_r <= 1'b0;
    end

    // Count read cycles that the first entry waits with the reader ready
    if (CHECKS[CHECK_PROGRESS] && first_live && i_rready && !(pop && (rdata == FIRST))) begin
      if (first_wait_r != '1) begin
        first_wait_r <= first_wait_r + 1'b1;
      end
    end else begin
      first_wait_r <= '0;
    end

    // Count read cycles of a TAP-side reset
    if (!tlr_r) begin
      tlr_edges_r <= '0;
    end else if (tlr_edges_r != TLR_WIDTH'(TAP_RESET_MIN)) begin
      tlr_edges_r <= tlr_edges_r + 1'b1;
    end
  end

  // Environment
  always_comb begin
    // Start with the TAP side in reset until its first clock edge
    if (!w_started_r) begin
      assume (!i_trst_n);
    end

    // Write each watched value once, FIRST before SECOND, and NEVER not at all
    if (i_wvalid && (i_wdata == FIRST)) begin
      assume (!first_pushed_r);
    end
    if (i_wvalid && (i_wdata == SECOND)) begin
      assume (first_pushed_r && !second_pushed_r);
    end
    assume (!(i_wvalid && (i_wdata == NEVER)));

    // The first CWDATA nibble after Test-Logic-Reset is complete no earlier
    // than TAP_NIBBLE_GAP TCK cycles later (four to reach Shift-DR, four bits)
    assume (!(i_wvalid && (tlr_r || (tap_run_edges_r < GAP_WIDTH'(TAP_NIBBLE_GAP)))));

    // A TAP-side reset lasts TAP_RESET_MIN core cycles
    if (tlr_r && !i_tlr) begin
      assume (tlr_edges_r == TLR_WIDTH'(TAP_RESET_MIN));
    end
  end

  // Reachable cases, so that no proof above holds vacuously
  always_comb begin
    cover (pop && (rdata == SECOND) && first_popped_r);
    cover (pop && (rdata == SECOND) && first_dropped_w_r && !first_popped_r);
    cover (pop && (rdata == SECOND) && first_dropped_r_r && !first_popped_r);
    cover (clean && (level == count_t'(DEPTH)));
    cover (first_wait_r == WAIT_WIDTH'(PROGRESS_BOUND));
  end

  // Properties
  always_comb begin
    if (CHECKS[CHECK_ENTRIES]) begin
      // No phantom or repeated entry, and nothing read after a reset dropped it
      if (pop && (rdata == FIRST)) begin
        assert (first_pending && !first_dropped_r_r);
      end
      if (pop && (rdata == SECOND)) begin
        assert (second_pending && !second_dropped_r_r);
      end
      assert (!(pop && (rdata == NEVER)));

      // Order kept
      if (pop && (rdata == FIRST)) begin
        assert (!second_popped_r);
      end

      // Nothing lost except across a reset
      if (pop && (rdata == SECOND)) begin
        assert (first_popped_r || first_dropped);
      end
    end

    // An entry waits at most PROGRESS_BOUND read cycles with the reader ready
    if (CHECKS[CHECK_PROGRESS]) begin
      assert (first_wait_r <= WAIT_WIDTH'(PROGRESS_BOUND));
    end

    // No read from empty and no write into full
    if (CHECKS[CHECK_LEVEL]) begin
      if (clean && pop) begin
        assert (level != '0);
      end
      if (clean && push) begin
        assert (level < count_t'(DEPTH));
      end
    end
  end

endmodule
