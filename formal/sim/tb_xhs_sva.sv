// Toggle handshake assertions under random traffic and resets

module tb_xhs_sva #(
    parameter bit TAP_TO_CORE = 1'b1
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned WIDTH = 8;
  localparam int unsigned CORE_CYCLES = 200000;

  logic tck = 1'b0;
  logic clk = 1'b0;
  logic trst_n = 1'b1;
  logic tlr_r;
  logic tlr_next = 1'b1;
  logic rst_n = 1'b0;
  logic tap_reset_core;
  logic core_reset_tck;
  int unsigned hits_delivered;
  int unsigned hits_dropped;
  int unsigned hits_waits;
  int unsigned hits_ready;
  real tck_half = 25.0;
  bit done = 1'b0;

  // Source and destination of the crossing under test
  logic src_valid = 1'b0;
  logic [WIDTH-1:0] src_data = '0;
  logic src_ready;
  logic dst_valid;
  logic [WIDTH-1:0] dst_data;
  logic src_clk;
  logic dst_clk;

  // Core clock at 80 MHz and TCK at 20 MHz or slower
  initial forever #6.25 clk = ~clk;
  initial begin
    while (!done) begin
      #(tck_half * 1ns) tck = ~tck;
    end
  end

  // TAP reset flop, set by TRST and Test-Logic-Reset
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tlr_r <= 1'b1;
    end else begin
      tlr_r <= tlr_next;
    end
  end

  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b0)
  ) u_tap_reset_sync (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_peer_rst_n(~tlr_r),
      .o_peer_reset(tap_reset_core)
  );

  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b1)
  ) u_core_reset_sync (
      .i_clk       (tck),
      .i_rst_n     (trst_n),
      .i_peer_rst_n(rst_n),
      .o_peer_reset(core_reset_tck)
  );

  // Wire the request direction (TAP to core) or the response direction
  if (TAP_TO_CORE) begin : g_request
    assign src_clk = tck;
    assign dst_clk = clk;

    sc_xhs #(
        .WIDTH          (WIDTH),
        .SYNC_STAGES    (3),
        .SRC_ASYNC_RESET(1'b1),
        .DST_ASYNC_RESET(1'b0)
    ) u_dut (
        .i_src_clk       (tck),
        .i_src_rst_n     (trst_n),
        .i_src_sync_rst_n(!tlr_r),
        .i_src_peer_reset(core_reset_tck),
        .i_src_valid     (src_valid),
        .i_src_data      (src_data),
        .o_src_ready     (src_ready),
        .i_dst_clk       (clk),
        .i_dst_rst_n     (rst_n),
        .i_dst_sync_rst_n(1'b1),
        .i_dst_peer_reset(tap_reset_core),
        .o_dst_valid     (dst_valid),
        .o_dst_data      (dst_data)
    );
  end else begin : g_response
    assign src_clk = clk;
    assign dst_clk = tck;

    sc_xhs #(
        .WIDTH          (WIDTH),
        .SYNC_STAGES    (3),
        .SRC_ASYNC_RESET(1'b0),
        .DST_ASYNC_RESET(1'b1)
    ) u_dut (
        .i_src_clk       (clk),
        .i_src_rst_n     (rst_n),
        .i_src_sync_rst_n(1'b1),
        .i_src_peer_reset(tap_reset_core),
        .i_src_valid     (src_valid),
        .i_src_data      (src_data),
        .o_src_ready     (src_ready),
        .i_dst_clk       (tck),
        .i_dst_rst_n     (trst_n),
        .i_dst_sync_rst_n(!tlr_r),
        .i_dst_peer_reset(core_reset_tck),
        .o_dst_valid     (dst_valid),
        .o_dst_data      (dst_data)
    );
  end

  // Read the checks of the bound assertions
  if (TAP_TO_CORE) begin : g_request_hits
    assign hits_delivered = g_request.u_dut.u_sva.hits_no_phantom;
    assign hits_dropped = g_request.u_dut.u_sva.hits_drop_allowed;
    assign hits_waits = g_request.u_dut.u_sva.hits_progress;
    assign hits_ready = g_request.u_dut.u_sva.hits_ready;
  end else begin : g_response_hits
    assign hits_delivered = g_response.u_dut.u_sva.hits_no_phantom;
    assign hits_dropped = g_response.u_dut.u_sva.hits_drop_allowed;
    assign hits_waits = g_response.u_dut.u_sva.hits_progress;
    assign hits_ready = g_response.u_dut.u_sva.hits_ready;
  end

  bind sc_xhs sc_xhs_sva #(
      .WIDTH          (WIDTH),
      .SYNC_STAGES    (SYNC_STAGES),
      .SRC_ASYNC_RESET(SRC_ASYNC_RESET),
      .DST_ASYNC_RESET(DST_ASYNC_RESET),
      .SRC_REALIGN    (SRC_REALIGN)
  ) u_sva (.*);

  // Send a running count, also while a side is in reset
  always @(posedge src_clk) begin
    if (src_valid && src_ready) begin
      src_data <= src_data + 1'b1;
    end
    src_valid <= ($urandom_range(99) < 60);
  end

  // Reset one side alone, or both, at random times
  initial begin
    // Give TRST a falling edge before the first clock, so that the
    // asynchronous resets act on the random initial state
    #1ns trst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    #100ns trst_n = 1'b1;
    repeat (20) @(posedge tck);
    tlr_next = 1'b0;
    for (int event_index = 0; event_index < CORE_CYCLES / 200; event_index++) begin
      repeat ($urandom_range(300, 80)) @(posedge clk);
      tck_half = 25.0 + 5.0 * $urandom_range(8);
      if (event_index % 50 == 0) begin
        $display("tb_xhs_sva: reset event %0d at %0t", event_index, $time);
      end
      case ($urandom_range(
          3
      ))
        0: begin
          trst_n = 1'b0;
          repeat ($urandom_range(12, 3)) @(posedge clk);
          trst_n = 1'b1;
          repeat ($urandom_range(3, 1)) @(posedge tck);
          tlr_next = 1'b0;
        end
        1: begin
          @(negedge tck) tlr_next = 1'b1;
          repeat ($urandom_range(3, 1)) @(posedge tck);
          @(negedge tck) tlr_next = 1'b0;
        end
        2: begin
          @(negedge clk) rst_n = 1'b0;
          repeat ($urandom_range(6, 1)) @(posedge clk);
          @(negedge clk) rst_n = 1'b1;
        end
        default: begin
          @(negedge clk) rst_n = 1'b0;
          trst_n = 1'b0;
          repeat ($urandom_range(12, 3)) @(posedge clk);
          @(negedge clk) rst_n = 1'b1;
          trst_n = 1'b1;
          repeat ($urandom_range(3, 1)) @(posedge tck);
          tlr_next = 1'b0;
        end
      endcase
    end
    repeat (200) @(posedge clk);
    done = 1'b1;

    // Every property must have been exercised
    $display("tb_xhs_sva: %0d delivered, %0d after a drop, %0d waits, %0d source waits",
             hits_delivered, hits_dropped, hits_waits, hits_ready);
    if ((hits_delivered == 0) || (hits_dropped == 0) || (hits_waits == 0) ||
        (!TAP_TO_CORE && (hits_ready == 0))) begin
      $error("tb_xhs_sva: a property was never exercised");
      $finish;
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
