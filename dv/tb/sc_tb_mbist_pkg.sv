// Memory side state shared by the tests and the memory side

package sc_tb_mbist_pkg;
  import sc_mbist_pkg::*;
  import sc_mbist_model_pkg::*;

  // Memory models behind the collars, by memory index
  int mem_handle[NUM_MEMS] = '{default: -1};

  // Fuse box contents, cycles before each answer, words answered
  int fuse_words[MBIST_FUSE_WORDS] = '{default: 0};
  int unsigned fuse_wait = 3;
  int unsigned fuse_reads = 0;

  // Set by a test while the memory BIST should hold the path, and while the
  // fault line may be high
  bit mbist_window = 1'b0;
  bit fault_allowed = 1'b0;

  // Operations seen at the test request pins, in the test and since the last plan
  longint total_ops = 0;
  longint op_count = 0;
  longint mem_ops[NUM_MEMS] = '{default: 0};
  longint first_op_cycle = -1;
  longint last_op_cycle = -1;
  int stream_errors = 0;

  // Expected request stream: one memory selection per March pass, run 1
  // first, then the verify run, all with the same configuration
  int stream_plan[$];
  int stream_algorithm = 1;
  int stream_background = 0;
  int stream_row_fast = 0;
  int stream_addr_down = 0;
  longint stream_left = 0;

  function automatic void stream_clear();
    stream_plan.delete();
    stream_left    = 0;
    op_count       = 0;
    first_op_cycle = -1;
    last_op_cycle  = -1;
    foreach (mem_ops[m]) mem_ops[m] = 0;
  endfunction

  function automatic void stream_config(int algorithm, int background, int row_fast, int addr_down);
    stream_algorithm  = algorithm;
    stream_background = background;
    stream_row_fast   = row_fast;
    stream_addr_down  = addr_down;
  endfunction

  function automatic void stream_expect(int select);
    stream_plan.push_back(select);
  endfunction

  // Every planned operation has been seen
  function automatic bit stream_complete();
    return stream_left == 0 && stream_plan.size() == 0;
  endfunction

  function automatic void stream_error(string what);
    if (stream_errors < 8) $display("ERROR mem side: %s", what);
    stream_errors++;
  endfunction

  // Compare one operation at the pins with the next one of the model's stream
  function automatic void stream_take(int mem, int addr, bit write, longint wdata, longint cycle);
    int model_mem, model_addr, row, col, model_write, element, op, pause, first, last;
    longint data;
    longint mask;
    total_ops++;
    op_count++;
    mem_ops[mem]++;
    if (first_op_cycle < 0) first_op_cycle = cycle;
    last_op_cycle = cycle;
    if (stream_left == 0) begin
      if (stream_plan.size() == 0) begin
        stream_error($sformatf(
                     "operation %0d at cycle %0d beyond the model's stream", op_count, cycle));
        return;
      end
      sc_mbist_stream_begin(stream_plan[0], stream_algorithm, stream_background, stream_row_fast,
                            stream_addr_down);
      stream_left = sc_mbist_stream_ops(stream_plan[0], stream_algorithm, stream_background,
                                        stream_row_fast, stream_addr_down);
      void'(stream_plan.pop_front());
    end
    if (sc_mbist_stream_step(
            model_mem, model_addr, row, col, model_write, data, element, op, pause, first, last
        ) == 0) begin
      stream_error($sformatf("model stream ended early at cycle %0d", cycle));
      stream_left = 0;
      return;
    end
    stream_left--;
    mask = sc_mbist_data_mask(model_mem);
    if (mem != model_mem || addr != model_addr || int'(write) != model_write ||
        (write && (wdata & mask) != (data & mask)))
      stream_error($sformatf(
                   "cycle %0d: operation memory %0d address %03h %s data %016h, model memory %0d address %03h %s data %016h",
                   cycle,
                   mem,
                   addr,
                   write ? "write" : "read",
                   wdata & mask,
                   model_mem,
                   model_addr,
                   model_write != 0 ? "write" : "read",
                   data & mask
                   ));
  endfunction

endpackage
