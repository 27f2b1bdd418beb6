// Toggle handshake proof harness

module sc_xhs_props #(
    parameter bit TAP_TO_CORE = 1'b1,
    parameter int unsigned SYNC_STAGES = 3,
    parameter int unsigned TAP_RESET_MIN = 3,
    parameter int unsigned CORE_PER_TCK = 0,
    parameter logic [1:0] CHECKS = 2'b11
) (
    input logic       i_step,
    input logic       i_tck,
    input logic       i_clk,
    input logic       i_trst_n,
    input logic       i_tlr,
    input logic       i_core_rst_n,
    input logic       i_src_valid,
    input logic [1:0] i_src_data
);

  localparam int unsigned WIDTH = 2;
  // The core side waits for the crossing and takes. The TAP side may first
  // wait for the hold after a core reset indication falls (SYNC_STAGES + 2).
  localparam int unsigned PROGRESS_BOUND = TAP_TO_CORE ? SYNC_STAGES + 1 : SYNC_STAGES + 3;
  localparam int unsigned WAIT_WIDTH = $clog2(PROGRESS_BOUND + 2);
  // In the response direction the core source is ready again within
  // READY_BOUND TCK cycles once neither side sees a reset. A transfer it sent
  // meanwhile waits for the TAP's hold (SYNC_STAGES + 2), the take and the
  // acknowledge crossing back.
  localparam int unsigned READY_BOUND = SYNC_STAGES + 4;
  localparam int unsigned READY_WIDTH = $clog2(READY_BOUND + 2);
  localparam int unsigned TLR_WIDTH = $clog2(TAP_RESET_MIN + 1);

  // Property groups
  localparam int unsigned CHECK_TRANSFERS = 0;
  localparam int unsigned CHECK_PROGRESS = 1;

  // Data values: filler, two watched transfers and one that is never sent
  localparam logic [WIDTH-1:0] FIRST = 2'd1;
  localparam logic [WIDTH-1:0] SECOND = 2'd2;
  localparam logic [WIDTH-1:0] NEVER = 2'd3;

  // TRST, TAP reset flop and core reset synchronizer output
  logic trst_n_r = 1'b0;
  logic tlr_r;
  logic rst_n_r = 1'b0;
  logic tap_reset_core;
  logic core_reset_tck;

  // Ghost state
  logic tck_started_r = 1'b0;
  logic clk_started_r = 1'b0;
  logic first_sent_r = 1'b0;
  logic second_sent_r = 1'b0;
  logic first_delivered_r = 1'b0;
  logic second_delivered_r = 1'b0;
  logic first_dropped_src_r = 1'b0;
  logic first_dropped_dst_r = 1'b0;
  logic first_in_tlr_r = 1'b0;
  logic second_dropped_dst_r = 1'b0;
  logic [WAIT_WIDTH-1:0] first_wait_r = '0;
  logic [READY_WIDTH-1:0] ready_wait_r = '0;
  logic ready_in_tck_r = 1'b0;
  logic [TLR_WIDTH-1:0] tlr_edges_r = '0;
  logic [TLR_WIDTH-1:0] trst_edges_r = '0;
  logic [2:0] core_since_tck_r = '0;
  logic tlr_alone_r;

  // Sides of the handshake
  logic src_clk;
  logic src_rst_n;
  logic src_sync_rst_n;
  logic src_peer_reset;
  logic dst_clk;
  logic dst_rst_n;
  logic dst_sync_rst_n;
  logic dst_peer_reset;
  logic src_ready;
  logic dst_valid;
  logic [WIDTH-1:0] dst_data;

  logic send;
  logic first_pending;
  logic second_pending;
  logic src_side_reset;
  logic dst_side_reset;
  logic dst_drop_event;
  logic first_dropped;
  logic first_live;

  // Drive TRST from the formal step, so that its length can be constrained
  always_ff @(posedge i_step) begin
    trst_n_r <= i_trst_n;

    // Count TCK cycles in which the core source is never ready outside every
    // reset, looking at every step since the source runs faster
    if (i_tck) begin
      ready_in_tck_r <= 1'b0;
      if (!TAP_TO_CORE && !ready_in_tck_r && !src_ready && !src_side_reset && !dst_side_reset) begin
        if (ready_wait_r != '1) begin
          ready_wait_r <= ready_wait_r + 1'b1;
        end
      end else begin
        ready_wait_r <= '0;
      end
    end else if (src_ready) begin
      ready_in_tck_r <= 1'b1;
    end
    if (i_tck) begin
      core_since_tck_r <= '0;
    end else if (i_clk && (core_since_tck_r != '1)) begin
      core_since_tck_r <= core_since_tck_r + 1'b1;
    end
  end

  // Model the TAP reset flop, set by TRST and by Test-Logic-Reset
  always_ff @(posedge i_tck or negedge trst_n_r) begin
    if (!trst_n_r) begin
      tlr_r <= 1'b1;
    end else begin
      tlr_r <= i_tlr;
    end
  end

  // Model the core reset synchronizer; the first core edge is in reset
  always_ff @(posedge i_clk) begin
    rst_n_r <= i_core_rst_n && clk_started_r;
  end

  // Reset indications, wired as in the top level
  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b0)
  ) u_tap_reset_sync (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n_r),
      .i_peer_rst_n(~tlr_r),
      .o_peer_reset(tap_reset_core)
  );

  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b1)
  ) u_core_reset_sync (
      .i_clk       (i_tck),
      .i_rst_n     (trst_n_r),
      .i_peer_rst_n(rst_n_r),
      .o_peer_reset(core_reset_tck)
  );

  // Mark a TAP reset that began in Test-Logic-Reset without TRST
  always_ff @(posedge i_tck or negedge trst_n_r) begin
    if (!trst_n_r) begin
      tlr_alone_r <= 1'b0;
    end else if (!tlr_r) begin
      tlr_alone_r <= i_tlr;
    end
  end

  // Connect the request direction (TAP to core) or the response direction.
  // A side sees a reset through its own reset and its peer indication. The
  // TAP side takes the TAP reset flop as its synchronous reset. The core side
  // realigns, so it drops whatever is in flight while it sees a reset. The
  // TAP side keeps its toggle through a core reset and drops a transfer only
  // for a TAP reset while it is in flight. It may see a core reset late,
  // after the core has realigned and sent again, so that indication drops
  // nothing there. The TAP reset flop is set by TRST and cleared only at a
  // TCK edge, so at each TCK edge it also shows a TRST since the last one.
  if (TAP_TO_CORE) begin : g_tap_to_core
    assign src_clk = i_tck;
    assign src_rst_n = trst_n_r;
    assign src_sync_rst_n = !tlr_r;
    assign src_peer_reset = core_reset_tck;
    assign dst_clk = i_clk;
    assign dst_rst_n = rst_n_r;
    assign dst_sync_rst_n = 1'b1;
    assign dst_peer_reset = tap_reset_core;
    assign src_side_reset = !trst_n_r || tlr_r || core_reset_tck;
    assign dst_side_reset = !rst_n_r || tap_reset_core;
    assign dst_drop_event = dst_side_reset;
  end else begin : g_core_to_tap
    assign src_clk = i_clk;
    assign src_rst_n = rst_n_r;
    assign src_sync_rst_n = 1'b1;
    assign src_peer_reset = tap_reset_core;
    assign dst_clk = i_tck;
    assign dst_rst_n = trst_n_r;
    assign dst_sync_rst_n = !tlr_r;
    assign dst_peer_reset = core_reset_tck;
    assign src_side_reset = !rst_n_r || tap_reset_core;
    assign dst_side_reset = !trst_n_r || tlr_r || core_reset_tck;
    assign dst_drop_event = tlr_r;
  end

  sc_xhs #(
      .WIDTH          (WIDTH),
      .SYNC_STAGES    (SYNC_STAGES),
      .SRC_ASYNC_RESET(TAP_TO_CORE),
      .DST_ASYNC_RESET(!TAP_TO_CORE)
  ) u_dut (
      .i_src_clk       (src_clk),
      .i_src_rst_n     (src_rst_n),
      .i_src_sync_rst_n(src_sync_rst_n),
      .i_src_peer_reset(src_peer_reset),
      .i_src_valid     (i_src_valid),
      .i_src_data      (i_src_data),
      .o_src_ready     (src_ready),
      .i_dst_clk       (dst_clk),
      .i_dst_rst_n     (dst_rst_n),
      .i_dst_sync_rst_n(dst_sync_rst_n),
      .i_dst_peer_reset(dst_peer_reset),
      .o_dst_valid     (dst_valid),
      .o_dst_data      (dst_data)
  );

  assign send = i_src_valid && src_ready;
  assign first_pending = first_sent_r && !first_delivered_r;
  assign second_pending = second_sent_r && !second_delivered_r;

  // A transfer in flight while either side sees a reset may be dropped
  assign first_dropped = first_dropped_src_r || first_dropped_dst_r ||
      (first_pending && (src_side_reset || dst_side_reset));
  assign first_live = first_pending && !first_dropped;

  // Track the source side
  always_ff @(posedge src_clk) begin
    if (send && (i_src_data == FIRST)) begin
      first_sent_r <= 1'b1;
    end
    if (send && (i_src_data == SECOND)) begin
      second_sent_r <= 1'b1;
    end
    if (src_side_reset && first_pending) begin
      first_dropped_src_r <= 1'b1;
    end
  end

  // Track the destination side
  always_ff @(posedge dst_clk) begin
    if (dst_valid && (dst_data == FIRST)) begin
      first_delivered_r <= 1'b1;
    end
    if (dst_valid && (dst_data == SECOND)) begin
      second_delivered_r <= 1'b1;
    end
    if (dst_drop_event && first_pending) begin
      first_dropped_dst_r <= 1'b1;
    end
    if (dst_drop_event && second_pending) begin
      second_dropped_dst_r <= 1'b1;
    end
    if (tlr_alone_r && first_pending) begin
      first_in_tlr_r <= 1'b1;
    end

    // Count destination cycles that the first transfer waits
    if (CHECKS[CHECK_PROGRESS] && first_live && !(dst_valid && (dst_data == FIRST))) begin
      if (first_wait_r != '1) begin
        first_wait_r <= first_wait_r + 1'b1;
      end
    end else begin
      first_wait_r <= '0;
    end
  end

  // Track the TAP side
  always_ff @(posedge i_tck) begin
    tck_started_r <= 1'b1;
  end

  // Track the core side
  always_ff @(posedge i_clk) begin
    clk_started_r <= 1'b1;

    // Count core cycles of TRST and of a TAP-side reset
    if (trst_n_r) begin
      trst_edges_r <= '0;
    end else if (trst_edges_r != TLR_WIDTH'(TAP_RESET_MIN)) begin
      trst_edges_r <= trst_edges_r + 1'b1;
    end
    if (!tlr_r) begin
      tlr_edges_r <= '0;
    end else if (tlr_edges_r != TLR_WIDTH'(TAP_RESET_MIN)) begin
      tlr_edges_r <= tlr_edges_r + 1'b1;
    end
  end

  // Environment
  always_comb begin
    // Every step is a step of the formal clock
    assume (i_step);

    // Start with the TAP side in reset until its first clock edge
    if (!tck_started_r) begin
      assume (!i_trst_n);
    end

    // TCK is slower than the core clock by CORE_PER_TCK where it is set
    if (i_tck) begin
      assume (core_since_tck_r >= 3'(CORE_PER_TCK));
    end

    // TRST lasts TAP_RESET_MIN core cycles, as the crossing requires
    if (!trst_n_r && i_trst_n) begin
      assume (trst_edges_r == TLR_WIDTH'(TAP_RESET_MIN));
    end

    // Send each watched value once, FIRST before SECOND, and NEVER not at all
    if (i_src_valid && (i_src_data == FIRST)) begin
      assume (!first_sent_r);
    end
    if (i_src_valid && (i_src_data == SECOND)) begin
      assume (first_sent_r && !second_sent_r);
    end
    assume (!(i_src_valid && (i_src_data == NEVER)));

    // A TAP-side reset lasts TAP_RESET_MIN core cycles
    if (tlr_r && !i_tlr) begin
      assume (tlr_edges_r == TLR_WIDTH'(TAP_RESET_MIN));
    end
  end

  // Reachable cases, so that no proof above holds vacuously
  always_comb begin
    cover (dst_valid && (dst_data == SECOND) && first_delivered_r);
    cover (dst_valid && (dst_data == SECOND) && first_dropped && !first_delivered_r);
    cover (dst_valid && (dst_data == SECOND) && first_in_tlr_r && !first_delivered_r);
    cover (first_wait_r == WAIT_WIDTH'(PROGRESS_BOUND));
    cover (TAP_TO_CORE || (ready_wait_r == READY_WIDTH'(READY_BOUND)));
  end

  // Properties
  always_comb begin
    if (CHECKS[CHECK_TRANSFERS]) begin
      // Delivered once, with its data, and never after a reset dropped it
      if (dst_valid && (dst_data == FIRST)) begin
        assert (first_pending && !first_dropped_dst_r);
      end
      if (dst_valid && (dst_data == SECOND)) begin
        assert (second_pending && !second_dropped_dst_r);
      end
      assert (!(dst_valid && (dst_data == NEVER)));

      // Order kept and nothing lost except across a reset
      if (dst_valid && (dst_data == FIRST)) begin
        assert (!second_delivered_r);
      end
      if (dst_valid && (dst_data == SECOND)) begin
        assert (first_delivered_r || first_dropped);
      end
    end

    // A transfer is delivered within PROGRESS_BOUND destination cycles
    if (CHECKS[CHECK_PROGRESS]) begin
      assert (first_wait_r <= WAIT_WIDTH'(PROGRESS_BOUND));
      assert (ready_wait_r <= READY_WIDTH'(READY_BOUND));
    end
  end

endmodule
