// Redundancy analysis of one memory

module sc_mbist_bira
  import sc_mbist_pkg::*;
  import sc_mbist_bira_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_clear,
    input repair_t i_initial,

    input logic      i_fail_valid,
    input row_t      i_fail_row,
    input mem_data_t i_fail_mask,

    output logic    o_overflow,
    output repair_t o_repair,
    output logic    o_new_spares,
    output logic    o_initial_error,

    // Fault detection partitions
    output bira_fdm_state_t o_fdm_state
);

  repair_t                                                        initial_r;
  repair_t                                                        initial_nxt;
  logic                                                           initial_parity_r;
  logic                                                           initial_parity_nxt;
  mem_data_t                                                      initial_io_mask;

  logic            [ANALYZERS-1:0]                                sub_overflow;
  logic            [ANALYZERS-1:0]                                selected;
  logic            [ANALYZERS-1:0][SPARE_ROWS-1:0]                row_new;
  logic            [ANALYZERS-1:0][SPARE_ROWS-1:0][ROW_WIDTH-1:0] row;
  logic            [ANALYZERS-1:0][ SPARE_IOS-1:0]                io_new;
  logic            [ANALYZERS-1:0][ SPARE_IOS-1:0][ IO_WIDTH-1:0] io;
  bira_sub_state_t [ANALYZERS-1:0]                                sub_state;

  // Take the initial repair and its parity with the clear
  assign initial_nxt = i_clear ? i_initial : initial_r;
  assign initial_parity_nxt = i_clear ? ^i_initial : initial_parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      initial_r        <= '0;
      initial_parity_r <= 1'b0;
    end else begin
      initial_r        <= initial_nxt;
      initial_parity_r <= initial_parity_nxt;
    end
  end

  // Check the initial repair in every cycle. The soft repair writes it back
  // with the new spares, so a flip would otherwise become a repair word.
  assign o_initial_error = initial_parity_r ^ (^initial_r);

  // Decode the initial spare IOs
  always_comb begin
    initial_io_mask = '0;
    for (int unsigned k = 0; k < SPARE_IOS; k++) begin
      if (initial_r.io_valid[k]) begin
        initial_io_mask[initial_r.io[k]] = 1'b1;
      end
    end
  end

  // One sub-analyzer per spare order
  for (genvar a = 0; a < ANALYZERS; a++) begin : g_sub
    sc_mbist_bira_sub #(
        .ORDER     (SPARE_ORDER[a]),
        .DATA_WIDTH(MEM_DATA_WIDTH),
        .ROW_BITS  (ROW_WIDTH)
    ) u_sub (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_clear            (i_clear),
        .i_initial_row_valid(initial_r.row_valid),
        .i_initial_row      (initial_r.row),
        .i_initial_io_valid (initial_r.io_valid),
        .i_initial_io_mask  (initial_io_mask),
        .i_fail_valid       (i_fail_valid),
        .i_fail_row         (i_fail_row),
        .i_fail_mask        (i_fail_mask),
        .o_overflow         (sub_overflow[a]),
        .o_row_new          (row_new[a]),
        .o_row              (row[a]),
        .o_io_new           (io_new[a]),
        .o_io               (io[a]),
        .o_state            (sub_state[a])
    );
  end

  // Select the lowest sub-analyzer without overflow
  always_comb begin
    selected = '0;
    for (int unsigned a = ANALYZERS; a > 0; a--) begin
      if (!sub_overflow[a-1]) begin
        selected = '0;
        selected[a-1] = 1'b1;
      end
    end
  end

  // Merge its new spares into the initial repair
  always_comb begin
    o_repair = initial_r;
    o_new_spares = 1'b0;
    for (int unsigned a = 0; a < ANALYZERS; a++) begin
      if (selected[a]) begin
        for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
          if (row_new[a][k]) begin
            o_repair.row_valid[k] = 1'b1;
            o_repair.row[k] = row[a][k];
          end
        end
        for (int unsigned k = 0; k < SPARE_IOS; k++) begin
          if (io_new[a][k]) begin
            o_repair.io_valid[k] = 1'b1;
            o_repair.io[k] = io[a][k];
          end
        end
        o_new_spares = |{row_new[a], io_new[a]};
      end
    end
  end

  assign o_overflow = &sub_overflow;

  // Expose the control flops
  assign o_fdm_state = '{
          initial_io_valid: initial_r.io_valid,
          initial_row_valid: initial_r.row_valid,
          sub: sub_state
      };

`ifndef SYNTHESIS
  // A clear leaves the initial repair checked clean
  a_initial_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> !o_initial_error)
  else $error("initial repair taken out of step with its parity");

  // Overflow holds until the clear
  a_overflow_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_overflow && !i_clear |=> o_overflow)
  else $error("overflow fell without a clear");

  // Without a sub-analyzer left the repair is the initial one
  a_overflow_repair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_overflow |-> o_repair == initial_r && !o_new_spares)
  else $error("repair changed after every sub-analyzer overflowed");

  // The repair keeps every initial spare
  a_repair_keeps_initial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_repair.row_valid & initial_r.row_valid) == initial_r.row_valid &&
      (o_repair.io_valid & initial_r.io_valid) == initial_r.io_valid)
  else $error("repair dropped a spare of the initial repair");

  // The repair changes only with a fail word or a clear
  a_repair_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_fail_valid && !i_clear |=> $stable(
      o_repair
  ) && $stable(
      o_overflow
  ))
  else $error("repair changed without a fail word");
`endif

endmodule
