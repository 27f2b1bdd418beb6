// LBIST checkpoint table port

module sc_lbist_table
  import sc_pkg::*;
  import sc_lbist_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register writes of this cycle
    input logic                     i_index_write,
    input logic                     i_low_write,
    input logic                     i_high_write,
    input logic [LB_DATA_WIDTH-1:0] i_wdata,
    input logic                     i_enable,
    input logic                     i_read_soon,
    input logic                     i_busy,

    // Entry that TABLE_INDEX names
    output window_t                  o_index,
    output logic                     o_current_ready,
    output logic    [MISR_WIDTH-1:0] o_current,

    // Checkpoint table RAM
    output logic                     o_ram_en,
    output logic                     o_ram_we,
    output window_t                  o_ram_addr,
    output logic    [MISR_WIDTH-1:0] o_ram_wdata,
    input  logic    [MISR_WIDTH-1:0] i_ram_rdata,

    // Fault detection
    output sc_fdm_pkg::fdm_lb_prefetch_t o_fdm_state
);

  // Table work left at a start finishes in the first cycles of the run. It is
  // at most one posted write, the entry TABLE_INDEX names and the entry after
  // it, one RAM cycle each, and a run writes no entry.
  localparam int unsigned TABLE_FINISH_CYCLES = 3;
  localparam int unsigned RUN_CYCLES_WIDTH = $clog2(TABLE_FINISH_CYCLES + 1);

  typedef logic [LB_DATA_WIDTH-1:0] data_t;
  typedef logic [MISR_WIDTH-1:0] entry_t;

  // Port operations
  typedef enum logic [2:0] {
    OP_NONE      = 3'd0,
    OP_WRITE     = 3'd1,
    OP_DRAIN     = 3'd2,
    OP_READ_CUR  = 3'd3,
    OP_READ_NEXT = 3'd4,
    OP_READ_POST = 3'd5
  } table_op_e;

  // Next state of the engine
  typedef struct packed {
    window_t   index;
    entry_t    current;
    logic      current_valid;
    entry_t    next;
    logic      next_valid;
    logic      read_current;
    logic      read_next;
    logic      post_valid;
    window_t   post_addr;
    entry_t    post_data;
    table_op_e op;
    window_t   op_addr;
    entry_t    op_data;
  } table_state_t;

  localparam int unsigned STEP_CASES = 2;
  localparam int unsigned STEP_IDLE = 0;
  localparam int unsigned STEP_WRITE = 1;

  // The entry TABLE_INDEX names (current), the one after it (next), and one
  // write that waits for the port
  window_t                             index_r;
  window_t                             index_nxt;
  data_t                               staged_r;
  data_t                               staged_nxt;
  entry_t                              current_r;
  entry_t                              current_nxt;
  logic                                current_valid_r;
  logic                                current_valid_nxt;
  entry_t                              next_r;
  entry_t                              next_nxt;
  logic                                next_valid_r;
  logic                                next_valid_nxt;
  logic                                read_current_r;
  logic                                read_current_nxt;
  logic                                read_next_r;
  logic                                read_next_nxt;
  logic                                post_valid_r;
  logic                                post_valid_nxt;
  window_t                             post_addr_r;
  window_t                             post_addr_nxt;
  entry_t                              post_data_r;
  entry_t                              post_data_nxt;
  table_op_e                           table_op;
  window_t                             table_op_addr;
  entry_t                              table_op_data;
  window_t                             index_plus;
  logic                                current_ready;
  entry_t                              current_value;
  logic                                next_ready;
  entry_t                              next_value;
  entry_t                              entry_written;
  logic                                port_free;
  logic         [RUN_CYCLES_WIDTH-1:0] run_cycles_r;
  table_state_t                        step              [STEP_CASES];
  table_state_t                        chosen;

  assign index_plus    = index_r + 1'b1;
  assign current_ready = current_valid_r | read_current_r;
  assign current_value = read_current_r ? i_ram_rdata : current_r;
  assign next_ready    = next_valid_r | read_next_r;
  assign next_value    = read_next_r ? i_ram_rdata : next_r;
  assign entry_written = {i_wdata, staged_r};

  // Count the first cycles of a run, in which the port stays ours
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_busy) begin
      run_cycles_r <= '0;
    end else if (run_cycles_r != RUN_CYCLES_WIDTH'(TABLE_FINISH_CYCLES)) begin
      run_cycles_r <= run_cycles_r + 1'b1;
    end
  end

  assign port_free = ~i_busy | (run_cycles_r != RUN_CYCLES_WIDTH'(TABLE_FINISH_CYCLES));

  // Every change of TABLE_INDEX reads the new entry at once, so a read of
  // TABLE_DATA never waits, and the entry after it is read ahead in a free
  // cycle, so a TABLE_DATA_HI write needs only its own write. A write whose
  // read-ahead is missing waits in the post register when a TABLE_DATA read
  // can follow in the next cycle, because that read must take the port
  // first. The engine resets through its next-state logic, because the read
  // of entry 0 and the last posted write run while the reset is held.
  //
  // Work out the step both with and without the register write of this
  // cycle, and let i_enable choose. i_enable carries PENABLE, which arrives
  // late, so it passes one multiplexer on its way to the RAM port.
  for (genvar k = 0; k < STEP_CASES; k++) begin : g_step
    logic         high_write;
    logic         index_write;
    table_state_t state;

    assign high_write  = (k == STEP_WRITE) & i_high_write;
    assign index_write = (k == STEP_WRITE) & i_index_write;
    assign step[k]     = state;

    always_comb begin
      state.index         = index_r;
      state.current       = current_value;
      state.current_valid = current_ready;
      state.next          = next_value;
      state.next_valid    = next_ready;
      state.read_current  = 1'b0;
      state.read_next     = 1'b0;
      state.post_valid    = post_valid_r;
      state.post_addr     = post_addr_r;
      state.post_data     = post_data_r;
      state.op            = OP_NONE;
      state.op_addr       = index_r;
      state.op_data       = entry_written;

      if (!i_rst_n) begin
        state.index         = '0;
        state.current_valid = 1'b0;
        state.next_valid    = 1'b0;
        state.post_valid    = 1'b0;
        if (port_free) begin
          if (post_valid_r) begin
            state.op      = OP_DRAIN;
            state.op_addr = post_addr_r;
            state.op_data = post_data_r;
          end else begin
            state.op           = OP_READ_CUR;
            state.op_addr      = '0;
            state.read_current = 1'b1;
          end
        end
      end else if (high_write) begin
        // Store the entry and step to the next one
        state.index      = index_plus;
        state.next_valid = 1'b0;
        if (next_ready) begin
          state.current       = next_value;
          state.current_valid = 1'b1;
          state.op            = OP_WRITE;
        end else if (post_valid_r && post_addr_r == index_plus) begin
          state.current       = post_data_r;
          state.current_valid = 1'b1;
          state.op            = OP_WRITE;
        end else if (i_read_soon && !post_valid_r) begin
          state.current_valid = 1'b0;
          state.read_current  = 1'b1;
          state.op            = OP_READ_POST;
          state.op_addr       = index_plus;
          state.post_valid    = 1'b1;
          state.post_addr     = index_r;
          state.post_data     = entry_written;
        end else begin
          state.current_valid = 1'b0;
          state.op            = OP_WRITE;
        end
        if (state.op == OP_WRITE && post_valid_r && post_addr_r == index_r) begin
          state.post_valid = 1'b0;
        end
      end else if (index_write) begin
        // Read the entry that TABLE_INDEX now names
        state.index      = i_wdata[TABLE_ADDR_WIDTH-1:0];
        state.next_valid = 1'b0;
        if (post_valid_r && post_addr_r == state.index) begin
          state.current       = post_data_r;
          state.current_valid = 1'b1;
          state.op            = OP_DRAIN;
          state.op_addr       = post_addr_r;
          state.op_data       = post_data_r;
          state.post_valid    = 1'b0;
        end else begin
          state.current_valid = 1'b0;
          state.read_current  = 1'b1;
          state.op            = OP_READ_CUR;
          state.op_addr       = state.index;
        end
      end else if (port_free) begin
        // Use a free cycle: refill the current entry, drain the posted write,
        // then read ahead
        if (!current_ready && post_valid_r && post_addr_r == index_r) begin
          state.current       = post_data_r;
          state.current_valid = 1'b1;
          state.op            = OP_DRAIN;
        end else if (!current_ready) begin
          state.read_current = 1'b1;
          state.op           = OP_READ_CUR;
        end else if (!next_ready && post_valid_r && post_addr_r == index_plus) begin
          state.next       = post_data_r;
          state.next_valid = 1'b1;
          state.op         = OP_DRAIN;
        end else if (post_valid_r) begin
          state.op = OP_DRAIN;
        end else if (!next_ready) begin
          state.read_next = 1'b1;
          state.op        = OP_READ_NEXT;
          state.op_addr   = index_plus;
        end
        if (state.op == OP_DRAIN) begin
          state.op_addr = post_addr_r;
          state.op_data = post_data_r;
          state.post_valid = 1'b0;
        end
      end

      if (state.op == OP_READ_CUR || state.op == OP_READ_POST) begin
        state.current_valid = 1'b0;
      end
    end
  end

  assign chosen            = i_enable ? step[STEP_WRITE] : step[STEP_IDLE];
  assign index_nxt         = chosen.index;
  assign current_nxt       = chosen.current;
  assign current_valid_nxt = chosen.current_valid;
  assign next_nxt          = chosen.next;
  assign next_valid_nxt    = chosen.next_valid;
  assign read_current_nxt  = chosen.read_current;
  assign read_next_nxt     = chosen.read_next;
  assign post_valid_nxt    = chosen.post_valid;
  assign post_addr_nxt     = chosen.post_addr;
  assign post_data_nxt     = chosen.post_data;
  assign table_op          = chosen.op;
  assign table_op_addr     = chosen.op_addr;
  assign table_op_data     = chosen.op_data;

  // Stage the low word of an entry
  always_comb begin
    staged_nxt = staged_r;
    if (!i_rst_n) begin
      staged_nxt = '0;
    end else if (i_low_write && i_enable) begin
      staged_nxt = i_wdata;
    end
  end

  // Reset the index and the valid flags in the flops as well, which is what
  // the next-state logic gives during the reset. Synthesis may otherwise fold
  // that reset into a function of the flop's own output, which the gate-level
  // simulation from X cannot resolve.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r         <= '0;
      current_valid_r <= 1'b0;
      next_valid_r    <= 1'b0;
      post_valid_r    <= 1'b0;
    end else begin
      index_r         <= index_nxt;
      current_valid_r <= current_valid_nxt;
      next_valid_r    <= next_valid_nxt;
      post_valid_r    <= post_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    staged_r       <= staged_nxt;
    current_r      <= current_nxt;
    next_r         <= next_nxt;
    read_current_r <= read_current_nxt;
    read_next_r    <= read_next_nxt;
    post_addr_r    <= post_addr_nxt;
    post_data_r    <= post_data_nxt;
  end

  assign o_ram_en = table_op != OP_NONE;
  assign o_ram_we = table_op == OP_WRITE || table_op == OP_DRAIN;
  assign o_ram_addr = table_op_addr;
  assign o_ram_wdata = table_op_data;

  assign o_index = index_r;
  assign o_current_ready = current_ready;
  assign o_current = current_value;

  // Expose the control flops
  assign o_fdm_state = '{
          current_valid: current_valid_r,
          next_valid: next_valid_r,
          read_current: read_current_r,
          read_next: read_next_r,
          post_valid: post_valid_r
      };

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Check the port: used in a run only within its first TABLE_FINISH_CYCLES
  // cycles, and all table work done when they end, so the sequencer can
  // have the port for the rest of the run
  a_ram_idle_or_run_start :
  assert property (o_ram_en |-> !i_busy || run_cycles_r < RUN_CYCLES_WIDTH'(TABLE_FINISH_CYCLES));

  a_table_settled_in_run :
  assert property (disable iff (!i_rst_n) i_busy && !port_free |->
      current_ready && next_ready && !post_valid_r);

  // At most one posted write
  a_post_single :
  assert property (table_op == OP_READ_POST |-> !post_valid_r);

  // The staged low word changes only by its own write
  a_staged_held :
  assert property (disable iff (!i_rst_n) !i_low_write |=> $stable(staged_r));

  // One register write per cycle
  a_one_write :
  assert property ($onehot0({i_index_write, i_low_write, i_high_write}));
`endif

endmodule
