// Redundancy analysis shared by the memories

module sc_mbist_bira
  import sc_mbist_pkg::*;
  import sc_mbist_bira_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Run control
    input logic                   i_clear,
    input logic                   i_enable,
    input logic    [NUM_MEMS-1:0] i_select,
    input logic                   i_run_end,
    input repair_t                i_repair [NUM_MEMS],

    // Fail words and memory-end markers at the compare stage
    input logic       i_fail_valid,
    input mem_index_t i_fail_mem,
    input row_t       i_fail_row,
    input mem_data_t  i_fail_mask,
    input logic       i_end_valid,
    input mem_index_t i_end_mem,

    // Result registers
    output repair_t                o_result_repair[NUM_MEMS],
    output logic    [NUM_MEMS-1:0] o_overflow,
    output logic    [NUM_MEMS-1:0] o_new_spares,

    // Checks and fault detection partitions
    output logic            o_initial_error,
    output logic            o_result_error,
    output logic            o_analysis_error,
    output bira_fdm_state_t o_fdm_state
);

  typedef logic [NUM_MEMS-1:0] mem_mask_t;

  // Lowest memory of a set
  function automatic mem_index_t lowest(mem_mask_t mems);
    mem_index_t index;
    index = '0;
    for (int m = int'(NUM_MEMS) - 1; m >= 0; m--) begin
      if (mems[m]) begin
        index = mem_index_t'(m);
      end
    end
    return index;
  endfunction

  // Analysis control
  logic                                                           active_r;
  logic                                                           active_nxt;
  mem_index_t                                                     mem_r;
  mem_index_t                                                     mem_nxt;
  logic                                                           restart_r;
  logic                                                           restart_nxt;
  logic                                                           write_r;
  logic                                                           write_nxt;
  mem_index_t                                                     write_mem_r;
  mem_index_t                                                     write_mem_nxt;
  logic                                                           control_parity_r;
  logic                                                           control_parity_nxt;

  // Initial repair of the memory under analysis
  repair_t                                                        initial_r;
  repair_t                                                        initial_nxt;
  logic                                                           initial_parity_r;
  logic                                                           initial_parity_nxt;
  mem_data_t                                                      initial_io_mask;

  // Result registers
  bira_result_t                                                   result_r           [NUM_MEMS];
  bira_result_t                                                   result_nxt         [NUM_MEMS];
  logic            [ NUM_MEMS-1:0]                                result_parity_r;
  logic            [ NUM_MEMS-1:0]                                result_parity_nxt;
  logic            [ NUM_MEMS-1:0]                                result_mismatch;

  logic                                                           switch_mem;
  mem_mask_t                                                      later_mems;
  mem_index_t                                                     first_mem;
  mem_index_t                                                     next_mem;
  logic                                                           analyze;
  logic                                                           fail_foreign;
  logic                                                           end_foreign;
  logic                                                           control_mismatch;
  logic                                                           analysis_error_r;
  logic                                                           analysis_error_nxt;
  logic                                                           held_valid;
  mem_index_t                                                     held_mem;

  logic            [ANALYZERS-1:0]                                sub_overflow;
  logic            [ANALYZERS-1:0]                                selected;
  logic            [ANALYZERS-1:0][SPARE_ROWS-1:0]                row_new;
  logic            [ANALYZERS-1:0][SPARE_ROWS-1:0][ROW_WIDTH-1:0] row;
  logic            [ANALYZERS-1:0][ SPARE_IOS-1:0]                io_new;
  logic            [ANALYZERS-1:0][ SPARE_IOS-1:0][ IO_WIDTH-1:0] io;
  bira_sub_state_t [ANALYZERS-1:0]                                sub_state;
  repair_t                                                        merge_base;
  repair_t                                                        merged_repair;
  logic                                                           merged_new;

  // Find the first memory of the run and the one after the memory under analysis
  always_comb begin
    later_mems = '0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      later_mems[m] = i_select[m] && (mem_index_t'(m) > mem_r);
    end
  end

  assign first_mem  = lowest(i_select);
  assign next_mem   = lowest(later_mems);

  // Move to the next memory when the marker of this one leaves the compare
  // stage. Its last fail word is analyzed in the same cycle.
  assign switch_mem = i_enable & i_end_valid & active_r;

  always_comb begin
    active_nxt = active_r;
    mem_nxt = mem_r;
    restart_nxt = 1'b0;
    write_nxt = 1'b0;
    write_mem_nxt = write_mem_r;
    initial_nxt = initial_r;
    if (i_clear) begin
      active_nxt  = i_select != '0;
      mem_nxt     = first_mem;
      restart_nxt = 1'b1;
      initial_nxt = i_repair[first_mem];
    end else if (switch_mem) begin
      active_nxt    = later_mems != '0;
      restart_nxt   = 1'b1;
      write_nxt     = 1'b1;
      write_mem_nxt = mem_r;
      if (later_mems != '0) begin
        mem_nxt     = next_mem;
        initial_nxt = i_repair[next_mem];
      end
    end
  end

  // Keep one parity bit over the analysis control, taken from the next values
  assign control_parity_nxt = ^{active_nxt, mem_nxt, restart_nxt, write_nxt, write_mem_nxt};
  assign control_mismatch = control_parity_r ^ (^{active_r, mem_r, restart_r, write_r, write_mem_r});

  // Take the initial repair's parity with the word
  assign initial_parity_nxt = (i_clear || switch_mem) ? ^initial_nxt : initial_parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r         <= 1'b0;
      mem_r            <= '0;
      restart_r        <= 1'b0;
      write_r          <= 1'b0;
      write_mem_r      <= '0;
      control_parity_r <= 1'b0;
      initial_r        <= '0;
      initial_parity_r <= 1'b0;
    end else begin
      active_r         <= active_nxt;
      mem_r            <= mem_nxt;
      restart_r        <= restart_nxt;
      write_r          <= write_nxt;
      write_mem_r      <= write_mem_nxt;
      control_parity_r <= control_parity_nxt;
      initial_r        <= initial_nxt;
      initial_parity_r <= initial_parity_nxt;
    end
  end

  // Check the initial repair in every cycle. It decides which spares a fail
  // needs, so a flip would change the analysis unseen.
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

  // Analyze only the fail words of the memory under analysis
  assign analyze = i_enable & i_fail_valid & active_r & (i_fail_mem == mem_r);

  // One sub-analyzer per spare order
  for (genvar a = 0; a < ANALYZERS; a++) begin : g_sub
    sc_mbist_bira_sub #(
        .ORDER     (SPARE_ORDER[a]),
        .DATA_WIDTH(MEM_DATA_WIDTH),
        .ROW_BITS  (ROW_WIDTH)
    ) u_sub (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_restart          (restart_r),
        .i_initial_row_valid(initial_r.row_valid),
        .i_initial_row      (initial_r.row),
        .i_initial_io_valid (initial_r.io_valid),
        .i_initial_io_mask  (initial_io_mask),
        .i_fail_valid       (analyze),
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

  // Merge its new spares into the repair that the analysis started from. In
  // the cycle after a marker the flops still hold the finished memory, whose
  // start value is in its result register.
  assign merge_base = restart_r ? result_r[write_mem_r].repair : initial_r;

  always_comb begin
    merged_repair = merge_base;
    merged_new = 1'b0;
    for (int unsigned a = 0; a < ANALYZERS; a++) begin
      if (selected[a]) begin
        for (int unsigned k = 0; k < SPARE_ROWS; k++) begin
          if (row_new[a][k]) begin
            merged_repair.row_valid[k] = 1'b1;
            merged_repair.row[k] = row[a][k];
          end
        end
        for (int unsigned k = 0; k < SPARE_IOS; k++) begin
          if (io_new[a][k]) begin
            merged_repair.io_valid[k] = 1'b1;
            merged_repair.io[k] = io[a][k];
          end
        end
        merged_new = |{row_new[a], io_new[a]};
      end
    end
  end

  // Load every result register at the start, then write the finished memory
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      result_nxt[m] = result_r[m];
      result_parity_nxt[m] = result_parity_r[m];
      if (i_clear) begin
        result_nxt[m] = '{repair: i_repair[m], overflow: 1'b0, new_spares: 1'b0};
        result_parity_nxt[m] = ^i_repair[m];
      end else if (write_r && write_mem_r == mem_index_t'(m)) begin
        result_nxt[m] = '{
            repair: merged_repair,
            overflow: &sub_overflow,
            new_spares: merged_new
        };
        result_parity_nxt[m] = ^result_nxt[m];
      end
      result_mismatch[m] = result_parity_r[m] ^ (^result_r[m]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_parity_r <= '0;
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        result_r[m] <= '0;
      end
    end else begin
      result_parity_r <= result_parity_nxt;
      result_r        <= result_nxt;
    end
  end

  // Check the fail words and markers against the memory under analysis, and
  // register the error so that the fault detection takes it from a flop
  assign fail_foreign = i_enable & i_fail_valid & (~active_r | (i_fail_mem != mem_r));
  assign end_foreign = i_enable & i_end_valid & (~active_r | (i_end_mem != mem_r));
  assign analysis_error_nxt = fail_foreign | end_foreign | (i_run_end & active_nxt) |
      control_mismatch;
  assign o_result_error = |result_mismatch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      analysis_error_r <= 1'b0;
    end else begin
      analysis_error_r <= analysis_error_nxt;
    end
  end

  assign o_analysis_error = analysis_error_r;

  // Show the analysis that the sub-analyzers hold in place of its result
  // register: the memory under analysis, or the memory that has just ended,
  // whose result is written at the end of the cycle. So the run control sees
  // an overflow at once, and can take the repair decision and the soft repair
  // in the cycle after the last marker, as for a run without a marker.
  assign held_valid = restart_r ? write_r : active_r;
  assign held_mem = restart_r ? write_mem_r : mem_r;

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_result
    logic held;
    assign held = held_valid & (held_mem == mem_index_t'(m));
    assign o_result_repair[m] = held ? merged_repair : result_r[m].repair;
    assign o_overflow[m] = held ? (&sub_overflow) : result_r[m].overflow;
    assign o_new_spares[m] = held ? merged_new : result_r[m].new_spares;
  end

  // Expose the control flops as the analysis sees them
  assign o_fdm_state = '{
          initial_io_valid: initial_r.io_valid,
          initial_row_valid: initial_r.row_valid,
          sub: sub_state
      };

`ifndef SYNTHESIS
  // A load leaves the initial repair checked clean
  a_initial_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear || switch_mem |=> !o_initial_error)
  else $error("initial repair taken out of step with its parity");

  // Overflow holds until the next run
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_overflow_check
    a_overflow_sticky :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_overflow[m] && !i_clear |=> o_overflow[m])
    else $error("overflow of memory %0d fell before the next run", m);
  end

  // Without a sub-analyzer left the repair is the initial one
  a_overflow_repair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&sub_overflow) |-> merged_repair == merge_base && !merged_new)
  else $error("repair changed after every sub-analyzer overflowed");

  // The repair keeps every spare of the repair it started from
  a_repair_keeps_initial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (merged_repair.row_valid & merge_base.row_valid) == merge_base.row_valid &&
      (merged_repair.io_valid & merge_base.io_valid) == merge_base.io_valid)
  else $error("repair dropped a spare of the initial repair");

  // The analysis changes only with a fail word, a marker or a clear
  a_repair_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !analyze && !i_clear && !switch_mem && !restart_r |=> $stable(
      merged_repair
  ) && $stable(
      sub_overflow
  ))
  else $error("repair changed without a fail word");

  // A result register is written once per memory and never for a memory
  // outside the run
  a_result_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r |-> i_select[write_mem_r])
  else $error("result written for a memory outside the run");

  a_result_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_r || i_clear |=> !o_result_error)
  else $error("result register taken out of step with its parity");

  // A wrong fail word or marker shows on the check in the next cycle
  a_analysis_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fail_foreign || end_foreign |=> o_analysis_error)
  else $error("fail word or marker of another memory not flagged");

  // The analysis control is checked clean after every load
  a_control_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !control_mismatch)
  else $error("analysis control out of step with its parity");

  // Only the memory under analysis reaches the sub-analyzers
  a_analyze_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) analyze |-> !fail_foreign)
  else $error("fail word of another memory analyzed");

  // The memory under analysis is a memory of the run
  a_mem_selected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && active_r && !i_clear |-> i_select[mem_r])
  else $error("memory under analysis is not selected");
`endif

endmodule
