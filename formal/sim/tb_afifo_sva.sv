// Asynchronous FIFO assertions under random traffic and resets

module tb_afifo_sva;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned WIDTH = 4;
  localparam int unsigned DEPTH_LOG2 = 3;
  localparam int unsigned CORE_CYCLES = 40000;
  localparam int unsigned TAP_NIBBLE_GAP = 8;

  logic tck = 1'b0;
  logic clk = 1'b0;
  logic trst_n = 1'b0;
  logic tlr_r;
  logic tlr_next = 1'b1;
  logic rst_n = 1'b0;
  logic tap_reset_core;
  logic core_reset_tck;
  logic wvalid = 1'b0;
  logic [WIDTH-1:0] wdata = '0;
  logic wready;
  logic rvalid;
  logic [WIDTH-1:0] rdata;
  logic rready = 1'b0;
  int unsigned tap_run = 0;
  real tck_half = 25.0;
  bit done = 1'b0;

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

  sc_afifo #(
      .WIDTH            (WIDTH),
      .DEPTH_LOG2       (DEPTH_LOG2),
      .SYNC_STAGES      (3),
      .WRITE_ASYNC_RESET(1'b1),
      .READ_ASYNC_RESET (1'b0)
  ) u_dut (
      .i_wclk       (tck),
      .i_wrst_n     (trst_n),
      .i_wpeer_reset(core_reset_tck),
      .i_wvalid     (wvalid),
      .i_wdata      (wdata),
      .o_wready     (wready),
      .i_rclk       (clk),
      .i_rrst_n     (rst_n),
      .i_rpeer_reset(tap_reset_core),
      .o_rvalid     (rvalid),
      .o_rdata      (rdata),
      .i_rready     (rready)
  );

  bind sc_afifo sc_afifo_sva #(
      .WIDTH      (WIDTH),
      .DEPTH_LOG2 (DEPTH_LOG2),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_sva (.*);

  // Write a running count, never from Test-Logic-Reset or the TCK cycles after it
  always @(posedge tck) begin
    tap_run <= tlr_r ? 0 : tap_run + 1;
    if (wvalid && wready) begin
      wdata <= wdata + 1'b1;
    end
    wvalid <= !tlr_r && (tap_run >= TAP_NIBBLE_GAP) && ($urandom_range(99) < 70);
  end

  // Read with random backpressure
  always @(posedge clk) begin
    rready <= ($urandom_range(99) < 75);
  end

  // Reset one side alone at random times
  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    #100ns trst_n = 1'b1;
    repeat (20) @(posedge tck);
    tlr_next = 1'b0;
    for (int event_index = 0; event_index < CORE_CYCLES / 200; event_index++) begin
      repeat ($urandom_range(300, 80)) @(posedge clk);
      tck_half = 25.0 + 5.0 * $urandom_range(8);
      if (event_index % 50 == 0) begin
        $display("tb_afifo_sva: reset event %0d at %0t", event_index, $time);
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
    $display("tb_afifo_sva: %0d reads checked, %0d after a drop, %0d writes checked, %0d waits",
             u_dut.u_sva.hits_no_phantom, u_dut.u_sva.hits_drop_allowed,
             u_dut.u_sva.hits_no_push_full, u_dut.u_sva.hits_progress);
    if ((u_dut.u_sva.hits_no_phantom == 0) || (u_dut.u_sva.hits_drop_allowed == 0) ||
        (u_dut.u_sva.hits_no_push_full == 0) || (u_dut.u_sva.hits_progress == 0)) begin
      $error("tb_afifo_sva: a property was never exercised");
      $finish;
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
