// Redundancy decision assertions under random fail sequences

module tb_mbist_bira_sva;
  import sc_mbist_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned ROW_BITS = 2;
  localparam int unsigned DATA_WIDTH = 4;
  localparam int unsigned IO_BITS = $clog2(DATA_WIDTH);
  localparam int unsigned SEQUENCES = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic [SPARE_ROWS-1:0] initial_row_valid = '0;
  logic [SPARE_ROWS-1:0][ROW_BITS-1:0] initial_row = '0;
  logic [SPARE_IOS-1:0] initial_io_valid = '0;
  logic [SPARE_IOS-1:0][IO_BITS-1:0] initial_io = '0;
  logic [SPARE_ROWS-1:0] held_row_valid = '0;
  logic [SPARE_ROWS-1:0][ROW_BITS-1:0] held_row = '0;
  logic [SPARE_IOS-1:0] held_io_valid = '0;
  logic [SPARE_IOS-1:0][IO_BITS-1:0] held_io = '0;
  logic [DATA_WIDTH-1:0] held_io_mask;
  logic fail_valid = 1'b0;
  logic [ROW_BITS-1:0] fail_row = '0;
  logic [DATA_WIDTH-1:0] fail_mask = '0;
  logic restart_r = 1'b0;
  sc_mbist_bira_pkg::bira_sub_state_t [ANALYZERS-1:0] state;
  logic [ANALYZERS-1:0] overflow;
  logic [ANALYZERS-1:0][SPARE_ROWS-1:0] row_new;
  logic [ANALYZERS-1:0][SPARE_ROWS-1:0][ROW_BITS-1:0] row;
  logic [ANALYZERS-1:0][SPARE_IOS-1:0] io_new;
  logic [ANALYZERS-1:0][SPARE_IOS-1:0][IO_BITS-1:0] io;
  int unsigned repairable_ends = 0;
  int unsigned overflow_ends = 0;

  initial forever #6.25 clk = ~clk;

  // Start the sub-analyzers from empty in the cycle after a clear, as the
  // analyzer does after it loads a memory's initial repair
  always @(posedge clk) begin
    restart_r <= rst_n && clear;
  end

  // Hold the initial repair from the clear on, as the analyzer does
  always @(posedge clk) begin
    if (!rst_n) begin
      held_row_valid <= '0;
      held_row <= '0;
      held_io_valid <= '0;
      held_io <= '0;
    end else if (clear) begin
      held_row_valid <= initial_row_valid;
      held_row <= initial_row;
      held_io_valid <= initial_io_valid;
      held_io <= initial_io;
    end
  end

  always_comb begin
    held_io_mask = '0;
    for (int k = 0; k < SPARE_IOS; k++) begin
      if (held_io_valid[k]) held_io_mask[held_io[k]] = 1'b1;
    end
  end

  for (genvar a = 0; a < ANALYZERS; a++) begin : g_sub
    sc_mbist_bira_sub #(
        .ORDER     (SPARE_ORDER[a]),
        .DATA_WIDTH(DATA_WIDTH),
        .ROW_BITS  (ROW_BITS)
    ) u_sub (
        .i_clk              (clk),
        .i_rst_n            (rst_n),
        .i_restart          (restart_r),
        .i_initial_row_valid(held_row_valid),
        .i_initial_row      (held_row),
        .i_initial_io_valid (held_io_valid),
        .i_initial_io_mask  (held_io_mask),
        .i_fail_valid       (fail_valid),
        .i_fail_row         (fail_row),
        .i_fail_mask        (fail_mask),
        .o_overflow         (),
        .o_row_new          (),
        .o_row              (row[a]),
        .o_io_new           (),
        .o_io               (io[a]),
        .o_state            (state[a])
    );

    // Take the spares as the analysis sees them, empty in the restart cycle
    assign overflow[a] = state[a].overflow;
    assign row_new[a]  = state[a].row_new;
    assign io_new[a]   = state[a].io_new;
  end

  sc_mbist_bira_sva #(
      .ROW_BITS  (ROW_BITS),
      .DATA_WIDTH(DATA_WIDTH)
  ) u_sva (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_clear            (clear),
      .i_initial_row_valid(initial_row_valid),
      .i_initial_row      (initial_row),
      .i_initial_io_valid (initial_io_valid),
      .i_initial_io       (initial_io),
      .i_fail_valid       (fail_valid),
      .i_fail_row         (fail_row),
      .i_fail_mask        (fail_mask),
      .o_overflow         (overflow),
      .o_row_new          (row_new),
      .o_row              (row),
      .o_io_new           (io_new),
      .o_io               (io)
  );

  // Random sequences of up to 12 words after a clear with a random initial
  // repair; sparse masks, so that many sequences stay repairable
  initial begin
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int s = 0; s < SEQUENCES; s++) begin
      clear = 1'b1;
      initial_row_valid = ($urandom % 3 == 0) ? SPARE_ROWS'($urandom) : '0;
      initial_row = (SPARE_ROWS * ROW_BITS)'($urandom);
      initial_io_valid = ($urandom % 3 == 0) ? SPARE_IOS'($urandom) : '0;
      initial_io = (SPARE_IOS * IO_BITS)'($urandom);
      @(negedge clk);
      clear = 1'b0;
      for (int w = 0; w < 1 + $urandom % 12; w++) begin
        fail_valid = $urandom % 4 != 0;
        fail_row = ROW_BITS'($urandom);
        fail_mask = DATA_WIDTH'($urandom) & DATA_WIDTH'($urandom);
        if ($urandom % 200 == 0) rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      fail_valid = 1'b0;
      @(negedge clk);
      if (&overflow) overflow_ends++;
      else repairable_ends++;
      if ((s + 1) % 10000 == 0)
        $display("%0d sequences: %0d end repairable, %0d overflowed", s + 1, repairable_ends,
                 overflow_ends);
    end
    if (repairable_ends == 0 || overflow_ends == 0) $fatal(1, "one decision never reached");
    $display("TEST PASSED");
    $finish;
  end

endmodule
