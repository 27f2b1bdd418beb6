// Memory BIST comparator testbench

module tb_mbist_cmp;
  import sc_mbist_pkg::*;
  import sc_mbist_model_pkg::*;

  localparam int unsigned LATENCY = READ_LATENCY;
  localparam longint LATENCY_CYCLES = longint'(LATENCY);
  localparam fail_count_t COUNT_MAX = '1;
  localparam int ALL_MEMS = (1 << NUM_MEMS) - 1;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       clear = 1'b0;
  logic                       expect_valid = 1'b0;
  expect_t                    expect_word = '0;
  logic                       end_valid = 1'b0;
  mem_index_t                 end_mem = '0;
  mem_data_t   [NUM_MEMS-1:0] rdata = '0;
  logic                       fail_valid;
  fail_word_t                 fail;
  logic                       end_out_valid;
  mem_index_t                 end_out_mem;
  fail_count_t [NUM_MEMS-1:0] fail_count;
  logic                       first_fail_valid;
  fail_word_t                 first_fail;
  logic                       idle;

  sc_mbist_cmp #(
      .LATENCY(LATENCY)
  ) u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_clear           (clear),
      .i_expect_valid    (expect_valid),
      .i_expect          (expect_word),
      .i_end_valid       (end_valid),
      .i_end_mem         (end_mem),
      .i_rdata           (rdata),
      .o_fail_valid      (fail_valid),
      .o_fail            (fail),
      .o_end_valid       (end_out_valid),
      .o_end_mem         (end_out_mem),
      .o_fail_count      (fail_count),
      .o_first_fail_valid(first_fail_valid),
      .o_first_fail      (first_fail),
      .o_idle            (idle)
  );

  always #6.25 clk = ~clk;

  logic [63:0] rng_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  // Expected outputs, by the cycle in which they show
  fail_word_t                 due_fail                 [longint];
  mem_data_t                  due_data                 [longint];
  mem_index_t                 due_mem                  [longint];
  mem_index_t                 due_end                  [longint];
  fail_count_t [NUM_MEMS-1:0] model_count = '0;
  logic                       model_first_valid = 1'b0;
  fail_word_t                 model_first = '0;
  longint                     cycle = 0;
  longint                     last_read = -100;
  longint                     last_end = -100;
  longint                     markers = 0;
  bit                         cleared = 1'b0;
  bit                         in_reset = 1'b1;
  int unsigned                errors = 0;
  longint                     fail_words = 0;
  longint                     reads = 0;
  longint                     idle_cycles = 0;
  fail_word_t                 dut_fails                [$];

  task automatic error(string text);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // One cycle: check what the last edge left, then drive this cycle. A
  // memory-end marker leaves the compare stage with the fail word of its
  // operation.
  task automatic step(bit read, expect_t word, mem_data_t flip, bit clear_now = 1'b0,
                      bit reset_now = 1'b0, bit end_now = 1'b0, mem_index_t end_index = '0);
    mem_data_t mask;
    @(negedge clk);
    cycle++;

    // Account for the edge that just passed
    if (in_reset) begin
      due_fail.delete();
      due_end.delete();
      last_end = -100;
      model_count = '0;
      model_first_valid = 1'b0;
      model_first = '0;
      last_read = -100;
    end else if (cleared) begin
      model_count = '0;
      model_first_valid = 1'b0;
      model_first = '0;
    end else if (due_fail.exists(cycle)) begin
      mem_index_t m;
      m = due_fail[cycle].mem;
      if (model_count[m] != COUNT_MAX) model_count[m]++;
      if (!model_first_valid) begin
        model_first_valid = 1'b1;
        model_first = due_fail[cycle];
      end
    end

    // Check the outputs
    if (fail_valid !== due_fail.exists(cycle)) begin
      error($sformatf("fail valid %0b, expected %0b", fail_valid, due_fail.exists(cycle)));
    end else if (fail_valid) begin
      fail_words++;
      dut_fails.push_back(fail);
      if (fail !== due_fail[cycle])
        error($sformatf("fail word %h, expected %h", fail, due_fail[cycle]));
    end
    if (fail_count !== model_count)
      error($sformatf("fail counts %h, expected %h", fail_count, model_count));
    if (first_fail_valid !== model_first_valid || (model_first_valid && first_fail !== model_first))
      error($sformatf(
            "first fail %0b %h, expected %0b %h",
            first_fail_valid,
            first_fail,
            model_first_valid,
            model_first
            ));
    if (end_out_valid !== due_end.exists(cycle)) begin
      error($sformatf("marker %0b, expected %0b", end_out_valid, due_end.exists(cycle)));
    end else if (end_out_valid) begin
      markers++;
      if (end_out_mem !== due_end[cycle])
        error($sformatf("marker of memory %0d, expected %0d", end_out_mem, due_end[cycle]));
    end
    if (idle !== (last_read < cycle - LATENCY_CYCLES && !due_fail.exists(
            cycle
        ) && last_end < cycle - LATENCY_CYCLES))
      error($sformatf(
            "idle %0b with the last read in cycle %0d and the last marker in %0d",
            idle,
            last_read,
            last_end
            ));
    idle_cycles += longint'(idle);
    due_fail.delete(cycle);
    due_end.delete(cycle);

    // Drive this cycle
    in_reset = reset_now;
    cleared = clear_now && !reset_now;
    rst_n = !reset_now;
    clear = clear_now;
    expect_valid = read;
    expect_word = read ? word : expect_t'({rand64(), rand64()});
    end_valid = end_now;
    end_mem = end_now ? end_index : mem_index_t'(rand64());
    if (end_now && !reset_now) begin
      last_end = cycle;
      due_end[cycle+LATENCY_CYCLES+1] = end_index;
    end
    if (read && !reset_now) begin
      reads++;
      last_read = cycle;
      due_mem[cycle+LATENCY_CYCLES] = word.mem;
      due_data[cycle+LATENCY_CYCLES] = word.data ^ flip;
      mask = flip & mem_data_t'(sc_mbist_data_mask(int'(word.mem)));
      if (mask != '0)
        due_fail[cycle+LATENCY_CYCLES+1] = '{
            mem: word.mem,
            row: word.row,
            col: word.col,
            mask: mask,
            element: word.element,
            op: word.op
        };
    end
    for (int m = 0; m < int'(NUM_MEMS); m++) rdata[m] = rand64();
    if (due_data.exists(cycle)) begin
      rdata[due_mem[cycle]] = due_data[cycle];
      due_data.delete(cycle);
      due_mem.delete(cycle);
    end
  endtask

  // Next operation of the model's stream as an expected read
  function automatic bit next_op(output expect_t word, output bit write, output bit last);
    int mem;
    int addr;
    int row;
    int col;
    int is_write;
    longint data;
    int element;
    int op;
    int pause_before;
    int mem_first;
    int mem_last;
    if (sc_mbist_stream_step(
            mem, addr, row, col, is_write, data, element, op, pause_before, mem_first, mem_last
        ) == 0)
      return 1'b0;
    word = '{
        mem: mem_index_t'(mem),
        row: row_t'(row),
        col: col_t'(col),
        data: mem_data_t'(data),
        element: element_index_t'(element),
        op: op_index_t'(op)
    };
    write = is_write != 0;
    last = mem_last != 0;
    return 1'b1;
  endfunction

  task automatic drain();
    while (last_read >= cycle - LATENCY_CYCLES - 1 || due_fail.size() != 0 || due_end.size() != 0)
      step(1'b0, '0, '0);
    step(1'b0, '0, '0);
    if (!idle) error("not idle after the drain");
  endtask

  // Random read data: a March C- stream over every memory, a flip in one
  // read out of six, some only above the memory width, and a clear now and then
  task automatic random_reads();
    expect_t word;
    bit write;
    bit last;
    mem_data_t flip;
    longint ops = 0;
    $display("random: March C- stream of every memory, random flips");
    sc_mbist_stream_begin(ALL_MEMS, ALG_MARCH_C, BG_CHECKERBOARD, 0, 0);
    while (next_op(
        word, write, last
    )) begin
      flip = '0;
      if (rand64() % 6 == 0) flip = mem_data_t'(rand64()) & (mem_data_t'(1) << (rand64() % 64));
      if (rand64() % 11 == 0) flip = mem_data_t'(rand64());
      step(!write || rand64() % 4 == 0, word, flip, rand64() % 7919 == 0, 1'b0, last, word.mem);
      ops++;
      if (ops % 25000 == 0) $display("random: %0d operations, %0d fail words", ops, fail_words);
    end
    drain();
  endtask

  // Every read fails: a fail word in every cycle, and the count of memory 0
  // runs into saturation
  task automatic every_read_fails();
    expect_t word;
    bit write;
    bit last;
    longint start_words;
    $display("every read fails: back-to-back reads, each with a fail");
    step(1'b0, '0, '0, 1'b1);
    start_words = fail_words;
    for (int pass = 0; pass < 2; pass++) begin
      sc_mbist_stream_begin(1, ALG_MARCH_C, BG_SOLID, pass, pass);
      while (next_op(
          word, write, last
      )) begin
        step(1'b1, word, mem_data_t'(rand64()) | 64'h1, 1'b0, 1'b0, last, word.mem);
      end
    end
    sc_mbist_stream_begin(ALL_MEMS & ~1, ALG_MATS_PLUS, BG_ROW_STRIPE, 0, 1);
    while (next_op(
        word, write, last
    ))
      step(1'b1, word, mem_data_t'(rand64()) | 64'h1, 1'b0, 1'b0, last, word.mem);
    drain();
    $display("every read fails: %0d fail words in %0d reads, counts %0d %0d %0d %0d",
             fail_words - start_words, reads, fail_count[0], fail_count[1], fail_count[2],
             fail_count[3]);
    if (fail_count[0] != COUNT_MAX) error("count of memory 0 did not saturate");
  endtask

  // Reset with reads in flight, then a failing read in the first cycle after it
  task automatic reset_mid_traffic();
    expect_t word;
    bit write;
    bit last;
    longint markers_before;
    $display("reset: in mid-traffic, then a read in the first cycle after it");
    markers_before = markers;
    sc_mbist_stream_begin(8, ALG_MATS_PLUS, BG_SOLID, 0, 0);
    for (int i = 0; i < 40; i++) begin
      void'(next_op(word, write, last));
      step(1'b1, word, mem_data_t'(rand64()));
    end
    void'(next_op(word, write, last));
    step(1'b1, word, 64'h4, 1'b0, 1'b1, 1'b1, 2'd3);
    void'(next_op(word, write, last));
    step(1'b1, word, 64'h8, 1'b0, 1'b1);
    void'(next_op(word, write, last));
    step(1'b1, word, 64'h10, 1'b0, 1'b0, 1'b1, 2'd3);
    drain();
    if (fail_count[3] != 1 || !first_fail_valid || first_fail.mask != 64'h10)
      error("read after the reset not logged as the only fail");
    if (markers_before + 1 != markers)
      error("marker in the reset not dropped, or the one after it lost");
  endtask

  // A March run on memory models with faults: the fail words of the model's
  // own run against those of the DUT reading a second model with the same faults
  task automatic march_run();
    int run_handles[MBIST_NUM_MEMS];
    int tb_handles[MBIST_NUM_MEMS];
    longint model_words;
    longint first_index;
    longint base[MBIST_NUM_MEMS];
    longint run_cycle;
    expect_t word;
    int mem;
    int addr;
    int row;
    int col;
    int is_write;
    longint data;
    int element;
    int op;
    int pause_before;
    int mem_first;
    int mem_last;
    $display("march: March C- on memories 2 and 3 with injected faults");
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      run_handles[m] = -1;
      tb_handles[m]  = -1;
    end
    for (int m = 2; m < 4; m++) begin
      run_handles[m] = sc_mbist_mem_create(m);
      tb_handles[m]  = sc_mbist_mem_create(m);
      for (int copy = 0; copy < 2; copy++) begin
        int h;
        h = copy == 0 ? run_handles[m] : tb_handles[m];
        void'(sc_mbist_mem_inject_fault(h, FAULT_STUCK_AT, 17, 1, 5, 1, 0, 0, 0, 0, 0));
        void'(sc_mbist_mem_inject_fault(h, FAULT_STUCK_AT, 40, -1, 2, 0, 0, 0, 0, 0, 0));
        void'(sc_mbist_mem_inject_fault(h, FAULT_TRANSITION, 99, 0, 11, 1, 0, 0, 0, 0, 0));
        void'(sc_mbist_mem_inject_fault(h, FAULT_INVERSION, 60, 1, 7, 0, 61, 1, 7, 1, 0));
        void'(sc_mbist_mem_inject_fault(h, FAULT_READ_DESTRUCTIVE, 3, 0, 0, 1, 0, 0, 0, 0, 0));
      end
    end
    model_words = sc_mbist_run(run_handles, 12, ALG_MARCH_C, BG_SOLID, 0, 0, 1);
    if (model_words <= 0) $fatal(1, "model run gave %0d fail words", model_words);

    step(1'b0, '0, '0, 1'b1);
    first_index = dut_fails.size();
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      base[m] = tb_handles[m] < 0 ? 0 : sc_mbist_mem_time(tb_handles[m]);
    end
    run_cycle = 0;
    sc_mbist_stream_begin(12, ALG_MARCH_C, BG_SOLID, 0, 0);
    while (sc_mbist_stream_step(
        mem, addr, row, col, is_write, data, element, op, pause_before, mem_first, mem_last
    ) != 0) begin
      longint read_data;
      if (pause_before != 0) run_cycle++;
      sc_mbist_mem_idle(tb_handles[mem], base[mem] + run_cycle - sc_mbist_mem_time(tb_handles[mem]
                        ));
      run_cycle++;
      word = '{
          mem: mem_index_t'(mem),
          row: row_t'(row),
          col: col_t'(col),
          data: mem_data_t'(data),
          element: element_index_t'(element),
          op: op_index_t'(op)
      };
      if (is_write != 0) begin
        sc_mbist_mem_write(tb_handles[mem], addr, data);
        step(1'b0, word, '0, 1'b0, 1'b0, mem_last != 0, mem_index_t'(mem));
      end else begin
        read_data = sc_mbist_mem_read(tb_handles[mem], addr);
        step(1'b1, word, mem_data_t'(read_data ^ data), 1'b0, 1'b0, mem_last != 0,
             mem_index_t'(mem));
      end
    end
    drain();

    if (longint'(dut_fails.size()) - first_index != model_words)
      error($sformatf(
            "%0d fail words, model run %0d", longint'(dut_fails.size()) - first_index, model_words
            ));
    for (longint i = 0; i < model_words && first_index + i < dut_fails.size(); i++) begin
      longint mask;
      void'(sc_mbist_run_fail(i, mem, row, col, mask, element, op));
      if (dut_fails[first_index+i] !==
          '{
              mem: mem_index_t'(mem),
              row: row_t'(row),
              col: col_t'(col),
              mask: mem_data_t'(mask),
              element: element_index_t'(element),
              op: op_index_t'(op)
          }
          )
        error($sformatf("fail word %0d differs from the model run", i));
    end
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      if (int'(fail_count[m]) != sc_mbist_run_fail_count(m))
        error($sformatf(
              "memory %0d: count %0d, model run %0d", m, fail_count[m], sc_mbist_run_fail_count(m)
              ));
    end
    $display("march: %0d fail words, counts %0d %0d, model %0d %0d", model_words, fail_count[2],
             fail_count[3], sc_mbist_run_fail_count(2), sc_mbist_run_fail_count(3));
  endtask

  initial begin
    repeat (2) step(1'b0, '0, '0, 1'b0, 1'b1);
    step(1'b0, '0, '0);
    if (!idle || fail_valid || first_fail_valid || fail_count != '0) error("outputs after reset");

    random_reads();
    every_read_fails();
    reset_mid_traffic();
    march_run();

    $display("%0d reads, %0d fail words, %0d memory-end markers, %0d idle cycles", reads,
             fail_words, markers, idle_cycles);
    if (markers == 0) error("no memory-end marker seen");
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
