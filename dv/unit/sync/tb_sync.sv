// Synchronizer, reset indication and clock gate unit testbench

module tb_sync;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned SEED_SYNC = 32'd2602;
  localparam int unsigned WIDTH = 4;
  localparam int unsigned STAGES = 3;
  localparam real FAST_HALF = 6.25;
  localparam real SLOW_HALF = 25.0;
  localparam int unsigned PULSES = 200;
  localparam int unsigned GATE_CYCLES = 2000;

  logic fast_clk = 1'b0;
  logic slow_clk = 1'b0;
  logic fast_rst_n = 1'b0;
  logic slow_rst_n = 1'b0;
  logic [WIDTH-1:0] sync_d = '0;
  logic [WIDTH-1:0] sync_async_q;
  logic [WIDTH-1:0] sync_sync_q;
  logic slow_sees_fast_reset;
  logic fast_sees_slow_reset;
  logic gate_en = 1'b0;
  logic gate_test_en = 1'b0;
  logic gated_clk;

  initial forever #(FAST_HALF * 1ns) fast_clk = ~fast_clk;
  initial forever #(SLOW_HALF * 1ns) slow_clk = ~slow_clk;

  sc_sync #(
      .WIDTH      (WIDTH),
      .STAGES     (STAGES),
      .RESET_VALUE(4'h9),
      .ASYNC_RESET(1'b1)
  ) u_sync_async (
      .i_clk  (fast_clk),
      .i_rst_n(fast_rst_n),
      .i_d    (sync_d),
      .o_q    (sync_async_q)
  );

  sc_sync #(
      .WIDTH      (WIDTH),
      .STAGES     (STAGES),
      .RESET_VALUE(4'h6),
      .ASYNC_RESET(1'b0)
  ) u_sync_sync (
      .i_clk  (fast_clk),
      .i_rst_n(fast_rst_n),
      .i_d    (sync_d),
      .o_q    (sync_sync_q)
  );

  // The slow side watches the fast reset and the other way round
  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b1)
  ) u_slow_indication (
      .i_clk       (slow_clk),
      .i_rst_n     (slow_rst_n),
      .i_peer_rst_n(fast_rst_n),
      .o_peer_reset(slow_sees_fast_reset)
  );

  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b0)
  ) u_fast_indication (
      .i_clk       (fast_clk),
      .i_rst_n     (fast_rst_n),
      .i_peer_rst_n(slow_rst_n),
      .o_peer_reset(fast_sees_slow_reset)
  );

  sc_clkgate u_gate (
      .i_clk    (fast_clk),
      .i_en     (gate_en),
      .i_test_en(gate_test_en),
      .o_gclk   (gated_clk)
  );

  // Check the synchronizer latency against a delay line
  logic [WIDTH-1:0] history[STAGES];
  int unsigned live_edges = 0;

  always @(posedge fast_clk) begin
    if (fast_rst_n && live_edges > STAGES && history[STAGES-1] !== sync_sync_q) begin
      $fatal(1, "sync: synchronous-reset output %h, expected %h", sync_sync_q, history[STAGES-1]);
    end
    if (fast_rst_n && live_edges > STAGES && history[STAGES-1] !== sync_async_q) begin
      $fatal(1, "sync: asynchronous-reset output %h, expected %h", sync_async_q, history[STAGES-1]);
    end
    for (int i = STAGES - 1; i > 0; i--) history[i] = history[i-1];
    history[0] = sync_d;
    live_edges = fast_rst_n ? live_edges + 1 : 0;
    sync_d <= WIDTH'($urandom());
  end

  task automatic check_sync();
    @(posedge fast_clk);
    fast_rst_n <= 1'b0;
    @(posedge fast_clk);
    #1ns;
    if (sync_async_q !== 4'h9 || sync_sync_q !== 4'h6) begin
      $fatal(1, "sync: reset values %h %h", sync_async_q, sync_sync_q);
    end
    @(posedge fast_clk);
    fast_rst_n <= 1'b1;
    repeat (500) @(posedge fast_clk);
    $display("sync: %0d-stage latency and reset values passed", STAGES);
  endtask

  // A fast reset pulse of one cycle must reach the slow side
  task automatic check_indications();
    int unsigned latency;
    for (int unsigned pulse = 0; pulse < PULSES; pulse++) begin
      repeat ($urandom_range(5, 40)) @(posedge fast_clk);
      fast_rst_n <= 1'b0;
      @(posedge fast_clk);
      fast_rst_n <= 1'b1;
      latency = 0;
      while (!slow_sees_fast_reset) begin
        @(posedge slow_clk);
        #1ns;
        latency++;
        if (latency > 3) $fatal(1, "sync: slow side missed a one-cycle fast reset");
      end
      latency = 0;
      while (slow_sees_fast_reset) begin
        @(posedge slow_clk);
        #1ns;
        latency++;
        if (latency > 4) $fatal(1, "sync: slow side indication stuck");
      end
    end

    // The slow reset, applied for two slow cycles, reaches the fast side
    for (int unsigned pulse = 0; pulse < PULSES / 4; pulse++) begin
      @(posedge slow_clk);
      #(($urandom_range(999) / 1000.0) * 2.0 * SLOW_HALF * 1ns);
      slow_rst_n = 1'b0;
      @(posedge fast_clk);
      @(posedge fast_clk);
      @(posedge fast_clk);
      #1ns;
      if (!fast_sees_slow_reset) $fatal(1, "sync: fast side did not see the slow reset");
      if (!slow_sees_fast_reset) $fatal(1, "sync: own reset does not raise the indication");
      repeat (2) @(posedge slow_clk);
      slow_rst_n = 1'b1;
      @(posedge fast_clk);
      #1ns;
      if (!fast_sees_slow_reset) $fatal(1, "sync: release reached the fast side too early");
      repeat (2) @(posedge fast_clk);
      #1ns;
      if (fast_sees_slow_reset) $fatal(1, "sync: release did not reach the fast side");
      repeat (4) @(posedge slow_clk);
    end
    $display("sync: reset indications caught %0d short pulses", PULSES);
  endtask

  // Gated clock pulses are whole high phases of the clock
  realtime rise_time;
  int unsigned gated_pulses = 0;
  bit gate_checking = 1'b0;

  always @(posedge gated_clk iff gate_checking) begin
    if (fast_clk !== 1'b1) $fatal(1, "sync: gated clock rose without the clock");
    rise_time = $realtime;
  end

  always @(negedge gated_clk iff gate_checking) begin
    if ($realtime - rise_time < FAST_HALF * 1ns - 1ps) begin
      $fatal(1, "sync: gated clock pulse of %0t is shorter than a high phase",
             $realtime - rise_time);
    end
    gated_pulses++;
  end

  // Enable changes keep clear of the clock edges, as timing closure would
  task automatic check_gate();
    int unsigned expected = 0;
    @(posedge fast_clk);
    gate_checking = 1'b1;
    for (int unsigned cycle = 0; cycle < GATE_CYCLES; cycle++) begin
      bit enable;
      @(negedge fast_clk);
      #(($urandom_range(5, 95) / 100.0) * FAST_HALF * 1ns);
      enable = $urandom_range(1);
      gate_en = enable && $urandom_range(1);
      gate_test_en = enable && !gate_en;
      @(posedge fast_clk);
      #(($urandom_range(5, 95) / 100.0) * FAST_HALF * 1ns);
      gate_en = $urandom_range(1);
      gate_test_en = $urandom_range(1);
      if (enable) expected++;
    end
    @(negedge fast_clk);
    gate_en = 1'b0;
    gate_test_en = 1'b0;
    @(negedge fast_clk);
    if (gated_pulses != expected) begin
      $fatal(1, "sync: %0d gated pulses, expected %0d", gated_pulses, expected);
    end
    $display("sync: clock gate passed %0d of %0d pulses", gated_pulses, GATE_CYCLES);
  endtask

  initial begin
    void'($urandom(SEED_SYNC));
    #100ns;
    fast_rst_n = 1'b1;
    slow_rst_n = 1'b1;
    #100ns;
    check_sync();
    check_indications();
    check_gate();
    $display("TEST PASSED");
    $finish;
  end

endmodule
