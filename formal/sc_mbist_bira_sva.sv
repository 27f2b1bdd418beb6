// Redundancy decision assertions at a reduced geometry

module sc_mbist_bira_sva
  import sc_mbist_pkg::*;
#(
    parameter int unsigned ROW_BITS = 2,
    parameter int unsigned DATA_WIDTH = 4,
    localparam int unsigned IO_BITS = $clog2(DATA_WIDTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic [SPARE_ROWS-1:0]               i_initial_row_valid,
    input logic [SPARE_ROWS-1:0][ROW_BITS-1:0] i_initial_row,
    input logic [ SPARE_IOS-1:0]               i_initial_io_valid,
    input logic [ SPARE_IOS-1:0][ IO_BITS-1:0] i_initial_io,

    input logic                  i_fail_valid,
    input logic [  ROW_BITS-1:0] i_fail_row,
    input logic [DATA_WIDTH-1:0] i_fail_mask,

    input logic [ANALYZERS-1:0]                                o_overflow,
    input logic [ANALYZERS-1:0][SPARE_ROWS-1:0]                o_row_new,
    input logic [ANALYZERS-1:0][SPARE_ROWS-1:0][ROW_BITS-1:0] o_row,
    input logic [ANALYZERS-1:0][ SPARE_IOS-1:0]                o_io_new,
    input logic [ANALYZERS-1:0][ SPARE_IOS-1:0][ IO_BITS-1:0] o_io
);

  localparam int unsigned ROWS = 1 << ROW_BITS;

  typedef logic [ROWS-1:0] row_set_t;
  typedef logic [DATA_WIDTH-1:0] io_set_t;

  // Initial repair and fail map since the clear
  row_set_t initial_rows = '0;
  io_set_t initial_ios = '0;
  int unsigned initial_row_count = 0;
  int unsigned initial_io_count = 0;
  io_set_t fail_map[ROWS];
  bit repairable;
  bit [ANALYZERS-1:0] covers;

  initial begin
    for (int r = 0; r < ROWS; r++) fail_map[r] = '0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      initial_rows <= '0;
      initial_ios <= '0;
      initial_row_count <= 0;
      initial_io_count <= 0;
      for (int r = 0; r < ROWS; r++) fail_map[r] <= '0;
      if (i_rst_n) begin
        for (int k = 0; k < SPARE_ROWS; k++) begin
          if (i_initial_row_valid[k]) initial_rows[i_initial_row[k]] <= 1'b1;
        end
        for (int k = 0; k < SPARE_IOS; k++) begin
          if (i_initial_io_valid[k]) initial_ios[i_initial_io[k]] <= 1'b1;
        end
        initial_row_count <= $countones(i_initial_row_valid);
        initial_io_count <= $countones(i_initial_io_valid);
      end
    end else if (i_fail_valid) begin
      fail_map[i_fail_row] <= fail_map[i_fail_row] | i_fail_mask;
    end
  end

  // Search every set of new rows and IOs that the free spares allow
  always_comb begin
    repairable = 1'b0;
    for (int rows = 0; rows < (1 << ROWS); rows++) begin
      for (int ios = 0; ios < (1 << DATA_WIDTH); ios++) begin
        bit fits;
        fits = ($countones(rows) + initial_row_count <= SPARE_ROWS) &&
            ($countones(ios) + initial_io_count <= SPARE_IOS) &&
            ((row_set_t'(rows) & initial_rows) == '0) && ((io_set_t'(ios) & initial_ios) == '0);
        for (int r = 0; r < ROWS; r++) begin
          if (!rows[r] && (fail_map[r] & ~io_set_t'(ios)) != '0) fits = 1'b0;
        end
        repairable |= fits;
      end
    end
  end

  // New spares of each sub-analyzer against the fail map
  always_comb begin
    for (int a = 0; a < ANALYZERS; a++) begin
      row_set_t rows;
      io_set_t ios;
      rows = '0;
      ios  = '0;
      for (int k = 0; k < SPARE_ROWS; k++) begin
        if (o_row_new[a][k]) rows[o_row[a][k]] = 1'b1;
      end
      for (int k = 0; k < SPARE_IOS; k++) begin
        if (o_io_new[a][k]) ios[o_io[a][k]] = 1'b1;
      end
      covers[a] = ((rows & initial_rows) == '0) && ((ios & initial_ios) == '0);
      for (int r = 0; r < ROWS; r++) begin
        if (!rows[r] && (fail_map[r] & ~ios) != '0) covers[a] = 1'b0;
      end
    end
  end

  // The six sub-analyzers decide as the exhaustive search
  a_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (&o_overflow) == !repairable)
  else $error("overflow %b while the exhaustive search says repairable %0b", o_overflow,
              repairable);

  // A sub-analyzer without overflow covers every failing cell with new spares
  for (genvar a = 0; a < ANALYZERS; a++) begin : g_repair
    a_repair_covers :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_overflow[a] |-> covers[a])
    else $error("sub-analyzer %0d leaves a failing cell uncovered", a);
  end

endmodule
