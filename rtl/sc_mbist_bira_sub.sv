// Redundancy sub-analyzer for one spare order

module sc_mbist_bira_sub
  import sc_mbist_pkg::*;
  import sc_mbist_bira_pkg::*;
#(
    parameter spare_order_t ORDER = SPARE_ORDER[0],
    parameter int unsigned DATA_WIDTH = MEM_DATA_WIDTH,
    parameter int unsigned ROW_BITS = ROW_WIDTH,
    localparam int unsigned IO_BITS = $clog2(DATA_WIDTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Start from empty while the flops still hold a finished memory
    input logic i_restart,

    // Initial repair, held from the restart on
    input logic [SPARE_ROWS-1:0]               i_initial_row_valid,
    input logic [SPARE_ROWS-1:0][ROW_BITS-1:0] i_initial_row,
    input logic [ SPARE_IOS-1:0]               i_initial_io_valid,
    input logic [DATA_WIDTH-1:0]               i_initial_io_mask,

    input logic                  i_fail_valid,
    input logic [  ROW_BITS-1:0] i_fail_row,
    input logic [DATA_WIDTH-1:0] i_fail_mask,

    // New spares in the free slots of the initial repair
    output logic                                           o_overflow,
    output logic            [SPARE_ROWS-1:0]               o_row_new,
    output logic            [SPARE_ROWS-1:0][ROW_BITS-1:0] o_row,
    output logic            [ SPARE_IOS-1:0]               o_io_new,
    output logic            [ SPARE_IOS-1:0][ IO_BITS-1:0] o_io,
    output bira_sub_state_t                                o_state
);

  localparam int unsigned COUNT_BITS = $clog2(SPARES + 1);
  localparam int unsigned STEP_SPARES = 3;
  localparam int unsigned STEP_BITS = $clog2(STEP_SPARES);

  typedef logic [DATA_WIDTH-1:0] mask_t;
  typedef logic [COUNT_BITS-1:0] count_t;

  // Kinds of the next free positions of the order
  typedef struct packed {
    logic [STEP_SPARES-1:0] exists;
    logic [STEP_SPARES-1:0] io;
  } next_t;

  // Find the free positions after the first rows_used row positions and
  // the first ios_used IO positions, in order
  function automatic next_t next_positions(count_t rows_used, count_t ios_used);
    next_t positions;
    count_t rows;
    count_t ios;
    logic [STEP_BITS-1:0] found;
    positions = '0;
    rows = '0;
    ios = '0;
    found = '0;
    for (int unsigned p = 0; p < SPARES; p++) begin
      if (ORDER[p] == SPARE_IO) begin
        if (ios >= ios_used && 32'(found) < STEP_SPARES) begin
          positions.exists[found] = 1'b1;
          positions.io[found] = 1'b1;
          found = found + 1'b1;
        end
        ios = ios + 1'b1;
      end else begin
        if (rows >= rows_used && 32'(found) < STEP_SPARES) begin
          positions.exists[found] = 1'b1;
          found = found + 1'b1;
        end
        rows = rows + 1'b1;
      end
    end
    return positions;
  endfunction

  // Bits whose index has bit k set
  function automatic mask_t index_bit(int unsigned k);
    mask_t bits;
    for (int unsigned i = 0; i < DATA_WIDTH; i++) begin
      bits[i] = ((i >> k) & 1) != 0;
    end
    return bits;
  endfunction

  logic                                  overflow_r;
  logic                                  overflow_nxt;
  logic   [SPARE_ROWS-1:0]               row_new_r;
  logic   [SPARE_ROWS-1:0]               row_new_nxt;
  logic   [SPARE_ROWS-1:0][ROW_BITS-1:0] row_r;
  logic   [SPARE_ROWS-1:0][ROW_BITS-1:0] row_nxt;
  logic   [ SPARE_IOS-1:0]               io_new_r;
  logic   [ SPARE_IOS-1:0]               io_new_nxt;
  logic   [ SPARE_IOS-1:0][ IO_BITS-1:0] io_r;
  logic   [ SPARE_IOS-1:0][ IO_BITS-1:0] io_nxt;

  logic                                  overflow_now;
  logic   [SPARE_ROWS-1:0]               row_new_now;
  logic   [ SPARE_IOS-1:0]               io_new_now;
  logic   [SPARE_ROWS-1:0]               row_taken;
  logic   [ SPARE_IOS-1:0]               io_taken;
  count_t                                used_rows;
  count_t                                used_ios;
  next_t                                 next;
  logic                                  row_covered;
  logic                                  row_initial;
  mask_t                                 io_covered;
  mask_t                                 uncovered;
  mask_t                                 prefix_any;
  mask_t                                 prefix_many;
  mask_t                                 below_any;
  mask_t                                 below_many;
  mask_t                                 first_bit;
  mask_t                                 second_bit;
  logic                                  any_fail;
  logic                                  two_fails;
  logic                                  three_fails;
  logic                                  first_initial;
  logic   [   IO_BITS-1:0]               first_io;
  logic   [   IO_BITS-1:0]               second_io;
  logic                                  take_row;
  logic                                  take_first_io;
  logic                                  take_second_io;
  logic                                  step_overflow;
  logic                                  accept;

  // Read the flops as empty in the cycle after a memory ends. The finished
  // memory's spares stay in the flops for that cycle, for its result.
  assign overflow_now = overflow_r & ~i_restart;
  assign row_new_now = row_new_r & ~{SPARE_ROWS{i_restart}};
  assign io_new_now = io_new_r & ~{SPARE_IOS{i_restart}};

  // Count the occupied slots, which give the used positions of the order
  assign row_taken = i_initial_row_valid | row_new_now;
  assign io_taken = i_initial_io_valid | io_new_now;
  assign used_rows = count_t'($countones(row_taken));
  assign used_ios = count_t'($countones(io_taken));
  assign next = next_positions(used_rows, used_ios);

  // Compare the row with the new and the initial spare rows
  always_comb begin
    row_covered = 1'b0;
    row_initial = 1'b0;
    for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
      row_covered |= row_new_now[k] && (row_r[k] == i_fail_row);
      row_initial |= i_initial_row_valid[k] && (i_initial_row[k] == i_fail_row);
    end
  end

  // Decode the new spare IOs
  always_comb begin
    io_covered = '0;
    for (int unsigned k = 0; k < SPARE_IOS; k++) begin
      if (io_new_now[k]) begin
        io_covered[io_r[k]] = 1'b1;
      end
    end
  end

  assign uncovered = row_covered ? '0 : (i_fail_mask & ~io_covered);

  // Count the uncovered bits up to each bit, saturated at two, with a
  // parallel prefix whose depth grows with the log of the width
  always_comb begin
    prefix_any  = uncovered;
    prefix_many = '0;
    for (int unsigned level = 0; level < IO_BITS; level++) begin
      prefix_many = prefix_many | (prefix_many << (1 << level)) |
          (prefix_any & (prefix_any << (1 << level)));
      prefix_any = prefix_any | (prefix_any << (1 << level));
    end
  end

  assign below_any = prefix_any << 1;
  assign below_many = prefix_many << 1;

  // Pick the two lowest uncovered bits
  assign first_bit = uncovered & ~below_any;
  assign second_bit = uncovered & below_any & ~below_many;
  assign any_fail = prefix_any[DATA_WIDTH-1];
  assign two_fails = prefix_many[DATA_WIDTH-1];
  assign three_fails = |(uncovered & below_many);
  assign first_initial = |(first_bit & i_initial_io_mask);

  // Encode the one-hot bits
  for (genvar k = 0; k < IO_BITS; k++) begin : g_encode
    localparam mask_t INDEX_BIT = index_bit(k);
    assign first_io[k]  = |(first_bit & INDEX_BIT);
    assign second_io[k] = |(second_bit & INDEX_BIT);
  end

  // Walk the next positions of the order. Two free IO positions mean that
  // the initial repair has no IO, so the second bit needs no check against
  // it, and after two new IOs only a row position can be left.
  always_comb begin
    take_row       = 1'b0;
    take_first_io  = 1'b0;
    take_second_io = 1'b0;
    step_overflow  = 1'b0;
    if (any_fail) begin
      if (!next.exists[0]) begin
        step_overflow = 1'b1;
      end else if (!next.io[0]) begin
        step_overflow = row_initial;
        take_row      = !row_initial;
      end else if (first_initial) begin
        step_overflow = 1'b1;
      end else begin
        take_first_io = 1'b1;
        if (two_fails) begin
          if (!next.exists[1]) begin
            step_overflow = 1'b1;
          end else if (!next.io[1]) begin
            step_overflow = row_initial;
            take_row      = !row_initial;
          end else begin
            take_second_io = 1'b1;
            if (three_fails) begin
              step_overflow = !next.exists[2] || row_initial;
              take_row      = next.exists[2] && !row_initial;
            end
          end
        end
      end
    end
  end

  assign accept = i_fail_valid && !overflow_now;

  // Fill the lowest free slots; an overflowing step keeps no spare
  always_comb begin
    overflow_nxt = overflow_now;
    row_new_nxt  = row_new_now;
    row_nxt      = row_r;
    io_new_nxt   = io_new_now;
    io_nxt       = io_r;
    if (accept && step_overflow) begin
      overflow_nxt = 1'b1;
    end else if (accept) begin
      if (take_row) begin
        if (!row_taken[0]) begin
          row_new_nxt[0] = 1'b1;
          row_nxt[0]     = i_fail_row;
        end else begin
          row_new_nxt[1] = 1'b1;
          row_nxt[1]     = i_fail_row;
        end
      end
      if (take_second_io) begin
        io_new_nxt = '1;
        io_nxt[0]  = first_io;
        io_nxt[1]  = second_io;
      end else if (take_first_io) begin
        if (!io_taken[0]) begin
          io_new_nxt[0] = 1'b1;
          io_nxt[0]     = first_io;
        end else begin
          io_new_nxt[1] = 1'b1;
          io_nxt[1]     = first_io;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overflow_r <= 1'b0;
      row_new_r  <= '0;
      row_r      <= '0;
      io_new_r   <= '0;
      io_r       <= '0;
    end else begin
      overflow_r <= overflow_nxt;
      row_new_r  <= row_new_nxt;
      row_r      <= row_nxt;
      io_new_r   <= io_new_nxt;
      io_r       <= io_nxt;
    end
  end

  assign o_overflow = overflow_r;
  assign o_row_new = row_new_r;
  assign o_row = row_r;
  assign o_io_new = io_new_r;
  assign o_io = io_r;
  assign o_state = '{overflow: overflow_now, io_new: io_new_now, row_new: row_new_now};

`ifndef SYNTHESIS
  logic  [  ROW_BITS-1:0] fail_row_q;
  mask_t                  fail_mask_q;
  mask_t                  io_covered_q;
  logic                   word_covered_q;
  logic  [SPARE_ROWS-1:0] row_new_initial;

  // Keep the last word, to check the state that it left
  always_ff @(posedge i_clk) begin
    fail_row_q  <= i_fail_row;
    fail_mask_q <= i_fail_mask;
  end

  // Take the spares that the last step left, restart or not
  always_comb begin
    io_covered_q = '0;
    for (int unsigned k = 0; k < SPARE_IOS; k++) begin
      if (io_new_r[k]) begin
        io_covered_q[io_r[k]] = 1'b1;
      end
    end
  end

  always_comb begin
    word_covered_q = (fail_mask_q & ~io_covered_q) == '0;
    for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
      word_covered_q |= row_new_r[k] && (row_r[k] == fail_row_q);
    end
  end

  // Mark new rows that equal a row of the initial repair
  always_comb begin
    row_new_initial = '0;
    for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
      for (int unsigned j = 0; j < SPARE_ROWS; j++) begin
        row_new_initial[k] |= row_new_now[k] && i_initial_row_valid[j] &&
            (i_initial_row[j] == row_r[k]);
      end
    end
  end

  // An overflowed sub-analyzer keeps its spares until the restart
  a_overflow_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overflow_now |=> overflow_r && $stable(
      row_new_r
  ) && $stable(
      row_r
  ) && $stable(
      io_new_r
  ) && $stable(
      io_r
  ))
  else $error("overflowed sub-analyzer changed its spares");

  // A new spare sits in a slot that the initial repair leaves free
  a_slots_disjoint :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (row_new_now & i_initial_row_valid) == '0 && (io_new_now & i_initial_io_valid) == '0)
  else $error("new spare in a slot of the initial repair");

  // New rows and IOs are never those of the initial repair
  a_row_not_initial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) row_new_initial == '0)
  else $error("new spare row is a row of the initial repair");

  for (genvar k = 0; k < SPARE_IOS; k++) begin : g_io_check
    a_io_not_initial :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        io_new_now[k] |-> !i_initial_io_mask[io_r[k]] && (32'(io_r[k]) < DATA_WIDTH))
    else $error("new spare IO %0d is an IO of the initial repair", k);
  end

  // New spares and the initial repair fit the spare positions
  a_positions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      used_rows <= count_t'(SPARE_ROWS) && used_ios <= count_t'(SPARE_IOS))
  else $error("more spares used than the memory has");

  // The initial repair changes only with a restart
  a_initial_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$stable(
      i_initial_row_valid
  ) || !$stable(
      i_initial_row
  ) || !$stable(
      i_initial_io_valid
  ) || !$stable(
      i_initial_io_mask
  ) |-> i_restart || !$past(
      i_rst_n
  ))
  else $error("initial repair changed without a restart");

  // Two new IOs in one step only where the initial repair has no IO
  a_two_ios_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_second_io |-> i_initial_io_valid == '0 && i_initial_io_mask == '0)
  else $error("two IOs taken in one step beside an initial IO");

  // A step that takes two IOs leaves at most a row position
  a_third_is_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_second_io && three_fails && next.exists[2] |-> !next.io[2])
  else $error("third spare of a step is not a row");

  // Every accepted step covers its word or overflows
  a_step_covers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && !step_overflow |=> word_covered_q)
  else $error("accepted fail word left uncovered");
`endif

endmodule
