// Redundancy analyzer proof harness

module sc_mbist_bira_props
  import sc_mbist_pkg::*;
#(
    parameter int unsigned ROW_BITS = 2,
    parameter int unsigned DATA_WIDTH = 4,
    parameter logic [1:0] CHECKS = 2'b11,
    parameter bit ASSUME_INVARIANT = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic [SPARE_ROWS-1:0]                      i_initial_row_valid,
    input logic [SPARE_ROWS-1:0][ROW_BITS-1:0]        i_initial_row,
    input logic [ SPARE_IOS-1:0]                      i_initial_io_valid,
    input logic [ SPARE_IOS-1:0][$clog2(DATA_WIDTH)-1:0] i_initial_io,

    input logic                  i_fail_valid,
    input logic [  ROW_BITS-1:0] i_fail_row,
    input logic [DATA_WIDTH-1:0] i_fail_mask,

    // Set of new rows that the invariant is checked for, taken once
    input logic [(1<<ROW_BITS)-1:0] i_chosen_rows
);

  localparam int unsigned ROWS = 1 << ROW_BITS;
  localparam int unsigned IO_BITS = $clog2(DATA_WIDTH);

  // Property groups: the inductive invariant, and the decision that it implies
  localparam int unsigned CHECK_INVARIANT = 0;
  localparam int unsigned CHECK_DECISION = 1;

  typedef logic [ROWS-1:0] row_set_t;
  typedef logic [DATA_WIDTH-1:0] io_set_t;
  typedef logic [ROWS-1:0][DATA_WIDTH-1:0] fail_map_t;

  logic started_r = 1'b0;
  row_set_t chosen_rows_r;
  logic [SPARE_ROWS-1:0] initial_row_valid_r;
  logic [SPARE_ROWS-1:0][ROW_BITS-1:0] initial_row_r;
  logic [SPARE_IOS-1:0] initial_io_valid_r;
  logic [SPARE_IOS-1:0][IO_BITS-1:0] initial_io_r;
  fail_map_t fail_map_r;

  io_set_t initial_io_mask;
  row_set_t initial_rows;
  logic restart_r = 1'b0;
  sc_mbist_bira_pkg::bira_sub_state_t [ANALYZERS-1:0] state;
  logic [ANALYZERS-1:0] overflow;
  logic [ANALYZERS-1:0][SPARE_ROWS-1:0] row_new;
  logic [ANALYZERS-1:0][SPARE_ROWS-1:0][ROW_BITS-1:0] row;
  logic [ANALYZERS-1:0][SPARE_IOS-1:0] io_new;
  logic [ANALYZERS-1:0][SPARE_IOS-1:0][IO_BITS-1:0] io;
  logic repairable;
  logic [ANALYZERS-1:0] covers;

  // Start the sub-analyzers from empty in the cycle after a clear, as the
  // analyzer does after it loads a memory's initial repair
  always_ff @(posedge i_clk) begin
    restart_r <= i_rst_n && i_clear;
  end

  // Pick the set of new rows at the start and hold it
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      chosen_rows_r <= i_chosen_rows;
    end
  end

  // Initial repair register and fail map, as seen by the analyzer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r           <= 1'b1;
      initial_row_valid_r <= '0;
      initial_row_r       <= '0;
      initial_io_valid_r  <= '0;
      initial_io_r        <= '0;
      fail_map_r          <= '0;
    end else if (i_clear) begin
      initial_row_valid_r <= i_initial_row_valid;
      initial_row_r       <= i_initial_row;
      initial_io_valid_r  <= i_initial_io_valid;
      initial_io_r        <= i_initial_io;
      fail_map_r          <= '0;
    end else if (i_fail_valid) begin
      fail_map_r[i_fail_row] <= fail_map_r[i_fail_row] | i_fail_mask;
    end
  end

  // Decode the initial spares
  always_comb begin
    initial_io_mask = '0;
    initial_rows = '0;
    for (int unsigned k = 0; k < SPARE_IOS; k++) begin
      if (initial_io_valid_r[k]) begin
        initial_io_mask[initial_io_r[k]] = 1'b1;
      end
    end
    for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
      if (initial_row_valid_r[k]) begin
        initial_rows[initial_row_r[k]] = 1'b1;
      end
    end
  end

  for (genvar a = 0; a < ANALYZERS; a++) begin : g_sub
    sc_mbist_bira_sub #(
        .ORDER     (SPARE_ORDER[a]),
        .DATA_WIDTH(DATA_WIDTH),
        .ROW_BITS  (ROW_BITS)
    ) u_sub (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_restart          (restart_r),
        .i_initial_row_valid(initial_row_valid_r),
        .i_initial_row      (initial_row_r),
        .i_initial_io_valid (initial_io_valid_r),
        .i_initial_io_mask  (initial_io_mask),
        .i_fail_valid       (i_fail_valid),
        .i_fail_row         (i_fail_row),
        .i_fail_mask        (i_fail_mask),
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

  // Search every set of new rows and IOs that the free spares allow
  always_comb begin
    logic covered;
    repairable = 1'b0;
    for (int unsigned rows = 0; rows < (1 << ROWS); rows++) begin
      for (int unsigned ios = 0; ios < (1 << DATA_WIDTH); ios++) begin
        covered = ($countones(rows) + $countones(initial_row_valid_r) <= SPARE_ROWS) &&
            ($countones(ios) + $countones(initial_io_valid_r) <= SPARE_IOS) &&
            ((row_set_t'(rows) & initial_rows) == '0) &&
            ((io_set_t'(ios) & initial_io_mask) == '0);
        for (int unsigned r = 0; r < ROWS; r++) begin
          if (!rows[r] && ((fail_map_r[r] & ~io_set_t'(ios)) != '0)) begin
            covered = 1'b0;
          end
        end
        repairable |= covered;
      end
    end
  end

  // Check the new spares of every sub-analyzer against the fail map
  always_comb begin
    for (int unsigned a = 0; a < ANALYZERS; a++) begin
      covers[a] = 1'b1;
      for (int unsigned r = 0; r < ROWS; r++) begin
        logic row_spare;
        io_set_t io_spares;
        row_spare = 1'b0;
        io_spares = '0;
        for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
          row_spare |= row_new[a][k] && (32'(row[a][k]) == r);
        end
        for (int unsigned k = 0; k < SPARE_IOS; k++) begin
          if (io_new[a][k]) begin
            io_spares[io[a][k]] = 1'b1;
          end
        end
        if (!row_spare && ((fail_map_r[r] & ~io_spares) != '0)) begin
          covers[a] = 1'b0;
        end
        if (row_spare && initial_rows[r]) begin
          covers[a] = 1'b0;
        end
        if ((io_spares & initial_io_mask) != '0) begin
          covers[a] = 1'b0;
        end
      end
    end
  end


  // Allocation histories: a history is the kinds of the new spares so far,
  // bit i the kind of the i-th (1 = IO). The sub-analyzers whose free
  // positions start with a history form its group. Induction needs the
  // group invariant below: for every valid repair of the fail map, some
  // history has a group whose members agree, have not overflowed, and hold
  // only spares of that repair.
  localparam int unsigned HISTORIES = 1 << (SPARES + 1);

  logic [ANALYZERS-1:0][SPARES-1:0] free_kinds;
  logic [ANALYZERS-1:0][2:0] free_count;
  logic [ANALYZERS-1:0][ROWS-1:0] new_row_set;
  logic [ANALYZERS-1:0][DATA_WIDTH-1:0] new_io_set;
  logic [HISTORIES-1:0] group_ok;
  logic [HISTORIES-1:0][ROWS-1:0] group_rows;
  logic [HISTORIES-1:0][DATA_WIDTH-1:0] group_ios;
  logic history_found;
  logic history_found_chosen;
  logic [ANALYZERS-1:0] consistent;
  logic invariant;
  logic invariant_all;
  logic decision;

  // Free positions of each order after the initial repair
  always_comb begin
    for (int unsigned a = 0; a < ANALYZERS; a++) begin
      int unsigned rows_seen;
      int unsigned ios_seen;
      int unsigned found;
      rows_seen = 0;
      ios_seen = 0;
      found = 0;
      free_kinds[a] = '0;
      for (int unsigned p = 0; p < SPARES; p++) begin
        if (SPARE_ORDER[a][p]) begin
          if (ios_seen >= $countones(initial_io_valid_r)) begin
            free_kinds[a][found] = 1'b1;
            found++;
          end
          ios_seen++;
        end else begin
          if (rows_seen >= $countones(initial_row_valid_r)) begin
            found++;
          end
          rows_seen++;
        end
      end
      free_count[a] = 3'(found);
    end
  end

  // New spares of each sub-analyzer as sets
  always_comb begin
    for (int unsigned a = 0; a < ANALYZERS; a++) begin
      new_row_set[a] = '0;
      new_io_set[a] = '0;
      for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
        if (row_new[a][k]) begin
          new_row_set[a][row[a][k]] = 1'b1;
        end
      end
      for (int unsigned k = 0; k < SPARE_IOS; k++) begin
        if (io_new[a][k]) begin
          new_io_set[a][io[a][k]] = 1'b1;
        end
      end
    end
  end

  // Check each group. History h carries a leading one above its kinds.
  always_comb begin
    for (int unsigned h = 1; h < HISTORIES; h++) begin
      int unsigned length;
      int unsigned kinds;
      int unsigned ios;
      logic member_seen;
      length = 0;
      for (int unsigned i = 0; i <= SPARES; i++) begin
        if (h >= (1 << i)) length = i;
      end
      kinds = h & ((1 << length) - 1);
      ios = $countones(kinds);
      member_seen = 1'b0;
      group_ok[h] = 1'b1;
      group_rows[h] = '0;
      group_ios[h] = '0;
      for (int unsigned a = 0; a < ANALYZERS; a++) begin
        if (free_count[a] >= 3'(length) &&
            (int'(free_kinds[a]) & ((1 << length) - 1)) == kinds) begin
          if (overflow[a] || $countones(io_new[a]) != ios ||
              $countones(row_new[a]) != length - ios ||
              $countones(new_io_set[a]) != ios || $countones(new_row_set[a]) != length - ios) begin
            group_ok[h] = 1'b0;
          end
          if (member_seen && (new_row_set[a] != group_rows[h] || new_io_set[a] != group_ios[h])) begin
            group_ok[h] = 1'b0;
          end
          if (!member_seen) begin
            group_rows[h] = new_row_set[a];
            group_ios[h] = new_io_set[a];
          end
          member_seen = 1'b1;
        end
      end
      if (!member_seen) begin
        group_ok[h] = 1'b0;
      end
    end
    group_ok[0] = 1'b0;
    group_rows[0] = '0;
    group_ios[0] = '0;
  end

  // Each sub-analyzer holds distinct new spares in free slots, none of the
  // initial repair, as many of each kind as its order gives so far
  always_comb begin
    for (int unsigned a = 0; a < ANALYZERS; a++) begin
      int unsigned taken;
      int unsigned ios;
      taken = $countones(row_new[a]) + $countones(io_new[a]);
      ios = 0;
      for (int unsigned i = 0; i < SPARES; i++) begin
        if (i < taken && free_kinds[a][i]) ios++;
      end
      consistent[a] = ((row_new[a] & initial_row_valid_r) == '0) &&
          ((io_new[a] & initial_io_valid_r) == '0) &&
          ((new_row_set[a] & initial_rows) == '0) && ((new_io_set[a] & initial_io_mask) == '0) &&
          ($countones(new_row_set[a]) == $countones(row_new[a])) &&
          ($countones(new_io_set[a]) == $countones(io_new[a])) &&
          (taken <= int'(free_count[a])) && (ios == $countones(io_new[a]));
    end
  end

  // Every valid repair of the fail map keeps a group. Each set of new rows
  // is taken with the fewest IOs that complete it, which suffices because
  // a group that fits a repair fits every larger one. The check for one set
  // of rows is inductive on its own, so the invariant proof takes a single
  // set, chosen freely at the start; the decision proof assumes every set.
  always_comb begin
    history_found = 1'b1;
    history_found_chosen = 1'b1;
    for (int unsigned rows = 0; rows < (1 << ROWS); rows++) begin
      io_set_t ios;
      logic valid;
      logic kept;
      ios = '0;
      for (int unsigned r = 0; r < ROWS; r++) begin
        if (!rows[r]) ios |= fail_map_r[r];
      end
      valid = ($countones(rows) + $countones(initial_row_valid_r) <= SPARE_ROWS) &&
          ($countones(ios) + $countones(initial_io_valid_r) <= SPARE_IOS) &&
          ((row_set_t'(rows) & initial_rows) == '0) && ((ios & initial_io_mask) == '0);
      kept = 1'b0;
      for (int unsigned h = 1; h < HISTORIES; h++) begin
        kept |= group_ok[h] && ((group_rows[h] & ~row_set_t'(rows)) == '0) &&
            ((group_ios[h] & ~ios) == '0);
      end
      if (valid && !kept) begin
        history_found = 1'b0;
        if (row_set_t'(rows) == chosen_rows_r) begin
          history_found_chosen = 1'b0;
        end
      end
    end
  end

  // Environment: start in reset
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Properties. The invariant holds every non-overflowed sub-analyzer to a
  // repair of the fail map and keeps a group for every valid repair; it
  // goes in one assertion so that a prover takes its parts together.
  assign invariant = history_found_chosen && (&consistent) && ((overflow | covers) == '1);
  assign invariant_all = history_found && (&consistent) && ((overflow | covers) == '1);
  assign decision = (&overflow) == !repairable;

  always_comb begin
    if (started_r && i_rst_n) begin
      if (CHECKS[CHECK_INVARIANT]) begin
        assert (invariant);
      end
      if (CHECKS[CHECK_DECISION]) begin
        assert (decision);
      end
      if (ASSUME_INVARIANT) begin
        assume (invariant_all);
      end
    end
  end

  // Reachable cases
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (repairable && (overflow == 6'b011111));
      cover (repairable && (initial_row_valid_r == 2'b11) && (fail_map_r != '0));
      cover (!repairable && (fail_map_r[0] == '1));
    end
  end

endmodule
