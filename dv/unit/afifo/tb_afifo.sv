// Asynchronous FIFO unit testbench

module tb_afifo;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned DEPTH_LOG2 = 3;
  localparam int unsigned DEPTH = 1 << DEPTH_LOG2;
  localparam int unsigned SYNC_STAGES = 3;
  localparam int unsigned SEED_AFIFO_TRAFFIC = 32'd4242;
  localparam int unsigned EPISODES_PER_SETUP = 60;
  localparam int unsigned LIVENESS_SLOW_CYCLES = 200;

  // Clock setups: write (TCK side) and read (core side) half periods in ns
  localparam int unsigned SETUPS = 3;
  localparam real WRITE_HALF[SETUPS] = '{25.0, 6.25, 18.5};
  localparam real READ_HALF[SETUPS] = '{6.25, 25.0, 14.5};

  typedef enum int {
    EP_TRST,
    EP_CORE,
    EP_BOTH
  } episode_e;

  // One accepted entry still owed to the reader
  typedef struct {
    int unsigned seq;
    bit          must;
    realtime     mark_time;
  } entry_t;

  logic wclk = 1'b0;
  logic rclk = 1'b0;
  logic wrst_n = 1'b0;
  logic rrst_n = 1'b0;
  logic wpeer_reset;
  logic rpeer_reset;
  logic wvalid = 1'b0;
  logic [WIDTH-1:0] wdata = '0;
  logic wready;
  logic rvalid;
  logic [WIDTH-1:0] rdata;
  logic rready = 1'b0;

  real write_half = WRITE_HALF[0];
  real read_half = READ_HALF[0];
  int unsigned write_percent = 70;
  int unsigned read_percent = 70;
  bit traffic_on = 1'b0;

  entry_t outstanding[$];
  int unsigned next_seq = 0;
  int unsigned accepted = 0;
  int unsigned delivered = 0;
  int unsigned lost_to_reset = 0;
  int unsigned max_level = 0;
  int unsigned full_seen = 0;
  realtime last_delivery = 0;

  // Clocks
  initial forever #(write_half * 1ns) wclk = ~wclk;
  initial forever #(read_half * 1ns) rclk = ~rclk;

  // Reset indications, wired as in the top level
  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b1)
  ) u_write_side_indication (
      .i_clk       (wclk),
      .i_rst_n     (wrst_n),
      .i_peer_rst_n(rrst_n),
      .o_peer_reset(wpeer_reset)
  );

  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b0)
  ) u_read_side_indication (
      .i_clk       (rclk),
      .i_rst_n     (rrst_n),
      .i_peer_rst_n(wrst_n),
      .o_peer_reset(rpeer_reset)
  );

  sc_afifo #(
      .WIDTH            (WIDTH),
      .DEPTH_LOG2       (DEPTH_LOG2),
      .SYNC_STAGES      (SYNC_STAGES),
      .WRITE_ASYNC_RESET(1'b1),
      .READ_ASYNC_RESET (1'b0)
  ) u_dut (
      .i_wclk       (wclk),
      .i_wrst_n     (wrst_n),
      .i_wpeer_reset(wpeer_reset),
      .i_wvalid     (wvalid),
      .i_wdata      (wdata),
      .o_wready     (wready),
      .i_rclk       (rclk),
      .i_rrst_n     (rrst_n),
      .i_rpeer_reset(rpeer_reset),
      .o_rvalid     (rvalid),
      .o_rdata      (rdata),
      .i_rready     (rready)
  );

  // Check that the write side, which has no blocked flag, never raises one
  always @(posedge wclk) begin
    if (u_dut.u_write_side.o_flag !== 1'b0) begin
      $fatal(1, "afifo: write side flag is %b at %0t, expected 0", u_dut.u_write_side.o_flag,
             $realtime);
    end
  end

  // Mark every owed entry as one that a reset may discard
  function automatic void reset_begins();
    foreach (outstanding[i]) begin
      if (outstanding[i].must) begin
        outstanding[i].must = 1'b0;
        outstanding[i].mark_time = $realtime;
      end
    end
  endfunction

  // Record accepted entries and drive the next one
  always @(posedge wclk) begin
    if (wvalid && wready) begin
      entry_t entry;
      entry.seq = wdata;
      entry.must = wrst_n && rrst_n;
      entry.mark_time = $realtime;
      outstanding.push_back(entry);
      accepted++;
      next_seq++;
      if (outstanding.size() > max_level) max_level = outstanding.size();
    end
    wdata  <= WIDTH'(next_seq);
    wvalid <= traffic_on && ($urandom_range(99) < write_percent);
  end

  // Check delivered entries against the owed list
  always @(posedge rclk) begin
    if (rrst_n && rvalid && rready) begin
      int found;
      found = -1;
      foreach (outstanding[i]) begin
        if (found < 0 && outstanding[i].seq == int'(rdata)) found = i;
      end
      if (found < 0) begin
        $fatal(1, "afifo: entry %0d delivered but not owed (phantom or duplicate) at %0t", rdata,
               $realtime);
      end
      for (int i = 0; i < found; i++) begin
        if (outstanding[i].must) begin
          $fatal(1, "afifo: entry %0d lost, %0d delivered after it at %0t", outstanding[i].seq,
                 rdata, $realtime);
        end
        lost_to_reset++;
      end
      if (!outstanding[found].must &&
          ($realtime - outstanding[found].mark_time) > 2.0 * 2.0 * read_half * 1ns) begin
        $fatal(1, "afifo: stale entry %0d, marked at %0t, delivered after a reset at %0t", rdata,
               outstanding[found].mark_time, $realtime);
      end
      repeat (found + 1) void'(outstanding.pop_front());
      delivered++;
      last_delivery = $realtime;
    end
    if (!wready && rrst_n && outstanding.size() == DEPTH) full_seen++;
    rready <= (traffic_on || outstanding.size() != 0) && ($urandom_range(99) < read_percent);
  end

  // Run random traffic without resets for a while
  task automatic run_traffic(int unsigned slow_cycles);
    repeat (slow_cycles) @(posedge (write_half > read_half ? wclk : rclk));
  endtask

  // Wait until an entry accepted after the resets has been delivered
  task automatic expect_recovery(int unsigned episode);
    int unsigned delivered_before = delivered;
    int unsigned waited = 0;
    write_percent = 100;
    read_percent  = 100;
    while (delivered == delivered_before || outstanding.size() != 0 && !outstanding[0].must) begin
      @(posedge rclk);
      waited++;
      if (waited > LIVENESS_SLOW_CYCLES * 4) begin
        $fatal(1, "afifo: no delivery within %0d read cycles after episode %0d", waited, episode);
      end
    end
  endtask

  // Apply one reset episode in the middle of traffic
  task automatic reset_episode(episode_e kind, int unsigned episode);
    real slow_half = (write_half > read_half) ? write_half : read_half;
    int unsigned hold_cycles = 4 + $urandom_range(16);
    realtime offset = ($urandom_range(999) / 1000.0) * 2.0 * write_half * 1ns;

    if ($test$plusargs("verbose"))
      $display("afifo: episode %0d kind %0d at %0t", episode, kind, $realtime);

    // Assert: TRST at any time, the core reset after a core edge
    if (kind == EP_TRST || kind == EP_BOTH) begin
      #(offset);
      wrst_n = 1'b0;
      reset_begins();
    end
    if (kind == EP_CORE || kind == EP_BOTH) begin
      @(posedge rclk);
      rrst_n <= 1'b0;
      #1ps;
      reset_begins();
    end

    // Hold, with the writer still offering entries
    #(hold_cycles * 2.0 * slow_half * 1ns);

    // Release in random order
    if (kind == EP_BOTH && $urandom_range(1)) begin
      @(posedge rclk);
      rrst_n <= 1'b1;
      #(($urandom_range(999) / 100.0) * slow_half * 1ns);
      wrst_n = 1'b1;
    end else begin
      if (kind != EP_CORE) begin
        #(offset);
        wrst_n = 1'b1;
      end
      if (kind != EP_TRST) begin
        if (kind == EP_BOTH) #(($urandom_range(999) / 100.0) * slow_half * 1ns);
        @(posedge rclk);
        rrst_n <= 1'b1;
      end
    end
    expect_recovery(episode);
  endtask

  // Stop traffic and check that every owed entry arrives
  task automatic drain(string label);
    int unsigned waited = 0;
    traffic_on   = 1'b0;
    read_percent = 100;
    while (outstanding.size() != 0) begin
      @(posedge rclk);
      waited++;
      if (waited > 1000) begin
        $fatal(1, "afifo: %s: %0d entries never delivered, first %0d must=%0d", label,
               outstanding.size(), outstanding[0].seq, outstanding[0].must);
      end
    end
    repeat (40) @(posedge rclk);
    if (rvalid) $fatal(1, "afifo: %s: read valid on an empty FIFO", label);
  endtask

  initial begin
    void'($urandom(SEED_AFIFO_TRAFFIC));
    for (int unsigned setup = 0; setup < SETUPS; setup++) begin
      write_half = WRITE_HALF[setup];
      read_half  = READ_HALF[setup];
      $display("afifo: setup %0d, write period %0.2f ns, read period %0.2f ns", setup,
               2.0 * write_half, 2.0 * read_half);

      // Power-on reset of both sides
      wrst_n = 1'b0;
      rrst_n <= 1'b0;
      outstanding.delete();
      #(20 * 2.0 * (write_half + read_half) * 1ns);
      wrst_n = 1'b1;
      @(posedge rclk);
      rrst_n <= 1'b1;
      traffic_on = 1'b1;

      // Fill the FIFO with the reader stalled, then drain it
      read_percent = 0;
      write_percent = 100;
      run_traffic(60);
      if (outstanding.size() != DEPTH) begin
        $fatal(1, "afifo: stalled reader left %0d entries, expected %0d", outstanding.size(),
               DEPTH);
      end
      read_percent = 100;
      run_traffic(60);
      $display("afifo: fill and drain passed, %0d entries held with the reader stalled", DEPTH);

      // Random traffic with resets of either side
      for (int unsigned episode = 0; episode < EPISODES_PER_SETUP; episode++) begin
        episode_e kind;
        kind = episode_e'(episode % 3);
        write_percent = 20 + $urandom_range(80);
        read_percent = 10 + $urandom_range(90);
        run_traffic(10 + $urandom_range(60));
        reset_episode(kind, episode);
        if (episode % 20 == 19) begin
          $display(
              "afifo: setup %0d, %0d episodes, %0d accepted, %0d delivered, %0d lost to resets",
              setup, episode + 1, accepted, delivered, lost_to_reset);
        end
      end
      drain($sformatf("setup %0d", setup));
    end
    if (full_seen == 0) $fatal(1, "afifo: the FIFO never reported full");
    $display("afifo: %0d accepted, %0d delivered, %0d lost to resets, full seen %0d cycles",
             accepted, delivered, lost_to_reset, full_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
