// Toggle handshake unit testbench

module tb_xhs;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned WIDTH = 32;
  localparam int unsigned SYNC_STAGES = 3;
  localparam int unsigned SEED_XHS_TRAFFIC = 32'd5151;
  localparam int unsigned EPISODES_PER_SETUP = 60;
  localparam int unsigned LIVENESS_CYCLES = 800;

  // Clock setups: TCK side and core side half periods in ns
  localparam int unsigned SETUPS = 4;
  localparam real TCK_HALF[SETUPS] = '{25.0, 6.25, 18.5, 103.0};
  localparam real CORE_HALF[SETUPS] = '{6.25, 25.0, 14.5, 6.25};

  // Channel 0 sends from TCK to the core, channel 1 from the core to TCK
  localparam int unsigned CHANNELS = 2;

  typedef enum int {
    EP_TRST,
    EP_CORE,
    EP_BOTH,
    EP_TLR,
    EP_CORE_PULSE
  } episode_e;
  localparam int unsigned EPISODE_KINDS = 5;
  localparam int unsigned TAP_RESET_MIN = 3;

  // One accepted transfer still owed to the destination
  typedef struct {
    int unsigned seq;
    bit          must;
    realtime     mark_time;
    realtime     deadline;
  } entry_t;

  logic tck = 1'b0;
  logic clk = 1'b0;
  logic trst_n = 1'b1;
  logic rst_n = 1'b0;
  logic tlr_request = 1'b1;
  logic tap_reset_r;
  logic core_reset_tck;
  logic tap_reset_core;

  real tck_half = TCK_HALF[0];
  real core_half = CORE_HALF[0];
  int unsigned send_percent = 70;
  bit traffic_on = 1'b0;

  logic src_clk[CHANNELS];
  logic dst_clk[CHANNELS];
  logic src_live[CHANNELS];
  logic dst_live[CHANNELS];
  real dst_half[CHANNELS];
  logic src_valid[CHANNELS];
  logic [WIDTH-1:0] src_data[CHANNELS];
  logic src_ready[CHANNELS];
  logic dst_valid[CHANNELS];
  logic [WIDTH-1:0] dst_data[CHANNELS];

  entry_t outstanding[CHANNELS][$];
  realtime src_edge_time[CHANNELS];
  realtime core_reset_fall = 0.0;
  int unsigned next_seq[CHANNELS];
  int unsigned accepted[CHANNELS];
  int unsigned delivered[CHANNELS];
  int unsigned lost_to_reset[CHANNELS];

  // Clocks
  initial forever #(tck_half * 1ns) tck = ~tck;
  initial forever #(core_half * 1ns) clk = ~clk;

  assign src_clk[0]  = tck;
  assign dst_clk[0]  = clk;
  assign src_clk[1]  = clk;
  assign dst_clk[1]  = tck;
  assign src_live[0] = trst_n;
  assign dst_live[0] = rst_n;
  assign src_live[1] = rst_n;
  assign dst_live[1] = trst_n;

  always_comb begin
    dst_half[0] = core_half;
    dst_half[1] = tck_half;
  end

  // TAP reset flop, set by TRST and in Test-Logic-Reset
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tap_reset_r <= 1'b1;
    end else begin
      tap_reset_r <= tlr_request;
    end
  end

  // Reset indications, wired as in the top level
  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b1)
  ) u_core_reset_sync (
      .i_clk       (tck),
      .i_rst_n     (trst_n),
      .i_peer_rst_n(rst_n),
      .o_peer_reset(core_reset_tck)
  );

  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b0)
  ) u_tap_reset_sync (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_peer_rst_n(~tap_reset_r),
      .o_peer_reset(tap_reset_core)
  );

  // Request direction: TAP source, core destination
  sc_xhs #(
      .WIDTH          (WIDTH),
      .SYNC_STAGES    (SYNC_STAGES),
      .SRC_ASYNC_RESET(1'b1),
      .DST_ASYNC_RESET(1'b0)
  ) u_to_core (
      .i_src_clk       (tck),
      .i_src_rst_n     (trst_n),
      .i_src_sync_rst_n(~tap_reset_r),
      .i_src_peer_reset(core_reset_tck),
      .i_src_valid     (src_valid[0]),
      .i_src_data      (src_data[0]),
      .o_src_ready     (src_ready[0]),
      .i_dst_clk       (clk),
      .i_dst_rst_n     (rst_n),
      .i_dst_sync_rst_n(1'b1),
      .i_dst_peer_reset(tap_reset_core),
      .o_dst_valid     (dst_valid[0]),
      .o_dst_data      (dst_data[0])
  );

  // Response direction: core source, TAP destination
  sc_xhs #(
      .WIDTH          (WIDTH),
      .SYNC_STAGES    (SYNC_STAGES),
      .SRC_ASYNC_RESET(1'b0),
      .DST_ASYNC_RESET(1'b1)
  ) u_to_tap (
      .i_src_clk       (clk),
      .i_src_rst_n     (rst_n),
      .i_src_sync_rst_n(1'b1),
      .i_src_peer_reset(tap_reset_core),
      .i_src_valid     (src_valid[1]),
      .i_src_data      (src_data[1]),
      .o_src_ready     (src_ready[1]),
      .i_dst_clk       (tck),
      .i_dst_rst_n     (trst_n),
      .i_dst_sync_rst_n(~tap_reset_r),
      .i_dst_peer_reset(core_reset_tck),
      .o_dst_valid     (dst_valid[1]),
      .o_dst_data      (dst_data[1])
  );

  // Check that the TAP source side of the request direction, which has no
  // blocked flag, never raises one
  always @(posedge tck) begin
    if (u_to_core.u_src_side.o_flag !== 1'b0) begin
      $fatal(1, "xhs: request source side flag is %b at %0t, expected 0",
             u_to_core.u_src_side.o_flag, $realtime);
    end
  end

  // Mark every owed transfer as one that a reset may discard
  function automatic void reset_begins();
    for (int unsigned c = 0; c < CHANNELS; c++) begin
      foreach (outstanding[c][i]) begin
        if (outstanding[c][i].must) begin
          outstanding[c][i].must = 1'b0;
          outstanding[c][i].mark_time = $realtime;
          outstanding[c][i].deadline = $realtime + 3.0 * 2.0 * dst_half[c] * 1ns;
        end
      end
    end
  endfunction

  // Note when the core reset begins
  always @(negedge rst_n) begin
    core_reset_fall = $realtime;
  end

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    // Record accepted transfers and offer the next one
    always @(posedge src_clk[c]) begin
      if (src_live[c] && src_valid[c] && src_ready[c]) begin
        entry_t entry;
        entry.seq = src_data[c];
        entry.must = trst_n && rst_n && !tap_reset_r;
        entry.mark_time = $realtime;
        entry.deadline = $realtime + 3.0 * 2.0 * dst_half[c] * 1ns;

        // A request that the TAP accepts after a short core reset began, but
        // before it saw the indication, meets a core that may already have
        // realigned. It is dropped, or delivered once it has crossed.
        if (c == 0 && core_reset_fall > src_edge_time[c]) begin
          entry.must = 1'b0;
          entry.deadline = $realtime + (SYNC_STAGES + 3) * 2.0 * dst_half[c] * 1ns;
        end
        outstanding[c].push_back(entry);
        accepted[c]++;
        next_seq[c]++;
      end
      src_data[c]  <= WIDTH'(next_seq[c]);
      src_valid[c] <= traffic_on && ($urandom_range(99) < send_percent);
      src_edge_time[c] = $realtime;
    end

    // Check delivered transfers against the owed list
    always @(posedge dst_clk[c]) begin
      if (dst_live[c] && dst_valid[c]) begin
        int found;
        found = -1;
        foreach (outstanding[c][i]) begin
          if (found < 0 && outstanding[c][i].seq == int'(dst_data[c])) found = i;
        end
        if (found < 0) begin
          $fatal(1, "xhs: channel %0d delivered %0d, which is not owed (phantom or repeat) at %0t",
                 c, dst_data[c], $realtime);
        end
        for (int i = 0; i < found; i++) begin
          if (outstanding[c][i].must) begin
            $fatal(1, "xhs: channel %0d lost %0d, %0d delivered after it at %0t", c,
                   outstanding[c][i].seq, dst_data[c], $realtime);
          end
          lost_to_reset[c]++;
        end
        if (!outstanding[c][found].must && ($realtime > outstanding[c][found].deadline)) begin
          $fatal(1, "xhs: channel %0d delivered %0d, marked at %0t, long after a reset at %0t", c,
                 dst_data[c], outstanding[c][found].mark_time, $realtime);
        end
        repeat (found + 1) void'(outstanding[c].pop_front());
        delivered[c]++;
      end
    end
  end

  // Wait for one owed transfer per channel after the resets
  task automatic expect_recovery(int unsigned episode);
    int unsigned delivered_before[CHANNELS];
    int unsigned waited = 0;
    send_percent = 100;
    for (int unsigned c = 0; c < CHANNELS; c++) delivered_before[c] = delivered[c];
    while (delivered[0] == delivered_before[0] || delivered[1] == delivered_before[1]) begin
      @(posedge clk);
      waited++;
      if (waited > LIVENESS_CYCLES) begin
        $fatal(1, "xhs: no transfer within %0d core cycles after episode %0d (%0d, %0d)", waited,
               episode, delivered[0] - delivered_before[0], delivered[1] - delivered_before[1]);
      end
    end
  endtask

  // Apply one reset episode in the middle of traffic
  task automatic reset_episode(episode_e kind, int unsigned episode);
    real slow_half = (tck_half > core_half) ? tck_half : core_half;
    int unsigned hold_cycles = 4 + $urandom_range(16);
    realtime offset = ($urandom_range(999) / 1000.0) * 2.0 * tck_half * 1ns;

    if ($test$plusargs("verbose")) begin
      $display("xhs: episode %0d kind %0d at %0t", episode, kind, $realtime);
    end

    // Enter Test-Logic-Reset for at least TAP_RESET_MIN core cycles, without
    // TRST
    if (kind == EP_TLR) begin
      int unsigned tlr_cycles = $rtoi(
          $ceil(TAP_RESET_MIN * core_half / tck_half)
      ) + $urandom_range(
          3
      );
      @(negedge tck) tlr_request = 1'b1;
      @(posedge tck) #1ps reset_begins();
      repeat (tlr_cycles) @(posedge tck);
      @(negedge tck) tlr_request = 1'b0;
      expect_recovery(episode);
      return;
    end

    // Pulse the core reset for one or two core cycles, shorter than a TCK
    // cycle in the setups with a slow TCK
    if (kind == EP_CORE_PULSE) begin
      @(posedge clk);
      rst_n <= 1'b0;
      #1ps;
      reset_begins();
      repeat ($urandom_range(2, 1)) @(posedge clk);
      rst_n <= 1'b1;
      expect_recovery(episode);
      return;
    end

    // Assert: TRST at any time, the core reset after a core edge
    if (kind == EP_TRST || kind == EP_BOTH) begin
      #(offset);
      trst_n = 1'b0;
      reset_begins();
    end
    if (kind == EP_CORE || kind == EP_BOTH) begin
      @(posedge clk);
      rst_n <= 1'b0;
      #1ps;
      reset_begins();
    end

    // Hold, with both sources still offering transfers
    #(hold_cycles * 2.0 * slow_half * 1ns);

    // Release in random order
    if (kind == EP_BOTH && $urandom_range(1)) begin
      @(posedge clk);
      rst_n <= 1'b1;
      #(($urandom_range(999) / 100.0) * slow_half * 1ns);
      trst_n = 1'b1;
    end else begin
      if (kind != EP_CORE) begin
        #(offset);
        trst_n = 1'b1;
      end
      if (kind != EP_TRST) begin
        if (kind == EP_BOTH) #(($urandom_range(999) / 100.0) * slow_half * 1ns);
        @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    expect_recovery(episode);
  endtask

  // Stop traffic and check that every owed transfer arrives
  task automatic drain(string label);
    int unsigned waited = 0;
    traffic_on = 1'b0;
    while (outstanding[0].size() != 0 || outstanding[1].size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > LIVENESS_CYCLES) begin
        $fatal(1, "xhs: %s: transfers never delivered (%0d, %0d owed)", label,
               outstanding[0].size(), outstanding[1].size());
      end
    end
  endtask

  initial begin
    void'($urandom(SEED_XHS_TRAFFIC));

    // Give TRST a falling edge before the first clock
    #1ns;
    for (int unsigned setup = 0; setup < SETUPS; setup++) begin
      tck_half  = TCK_HALF[setup];
      core_half = CORE_HALF[setup];
      $display("xhs: setup %0d, TCK period %0.2f ns, core period %0.2f ns", setup, 2.0 * tck_half,
               2.0 * core_half);

      // Power-on reset of both sides, then leave Test-Logic-Reset
      trst_n = 1'b0;
      tlr_request = 1'b1;
      rst_n <= 1'b0;
      for (int unsigned c = 0; c < CHANNELS; c++) outstanding[c].delete();
      #(20 * 2.0 * (tck_half + core_half) * 1ns);
      trst_n = 1'b1;
      @(negedge tck) tlr_request = 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
      traffic_on = 1'b1;
      expect_recovery(0);

      // Random traffic with resets of either side
      for (int unsigned episode = 0; episode < EPISODES_PER_SETUP; episode++) begin
        episode_e kind;
        kind = episode_e'(episode % EPISODE_KINDS);
        send_percent = 10 + $urandom_range(90);
        repeat (20 + $urandom_range(200)) @(posedge clk);
        reset_episode(kind, episode);
        if (episode % 20 == 19) begin
          $display(
              "xhs: setup %0d, %0d episodes, to core %0d sent %0d delivered, to TAP %0d sent %0d delivered",
              setup, episode + 1, accepted[0], delivered[0], accepted[1], delivered[1]);
        end
      end
      drain($sformatf("setup %0d", setup));
    end
    $display(
        "xhs: to core %0d delivered, %0d lost to resets; to TAP %0d delivered, %0d lost to resets",
        delivered[0], lost_to_reset[0], delivered[1], lost_to_reset[1]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
