// Testbench memories against the model's own March run

module tb_mbist_mem_check;
  import sc_mbist_pkg::*;
  import sc_mbist_model_pkg::*;

  localparam int RETENTION = 5000;
  localparam int HOLD = 4500;
  localparam int FAULT_SETS = 6;
  localparam int CLASSES = 11;

  logic                     clk = 1'b0;
  logic      [NUM_MEMS-1:0] en = '0;
  logic                     we = 1'b0;
  mem_addr_t                addr = '0;
  mem_data_t                wdata = '0;
  mem_data_t                rdata         [NUM_MEMS];
  repair_t                  repair        [NUM_MEMS];
  int                       wrapper_handle[NUM_MEMS];
  int                       model_handle  [NUM_MEMS];
  longint                   fails         [NUM_MEMS];
  int                       runs = 0;

  always #5 clk = ~clk;

  // One testbench memory per memory
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem
    tb_mbist_mem #(
        .MEM(m)
    ) u_mem (
        .i_clk(clk),
        .i_en(en[m]),
        .i_we(we),
        .i_addr(addr),
        .i_wdata(wdata),
        .o_rdata(rdata[m]),
        .i_repair(repair[m])
    );

    always_comb wrapper_handle[m] = u_mem.handle;
  end

  // Drive the stream through the memories and count failing reads per memory
  task automatic drive_run(input int algorithm, input int background, input int row_fast,
                           input int addr_down);
    int mem, op_addr, row, col, write, element, op, pause, first, last;
    longint data;
    for (int m = 0; m < NUM_MEMS; m++) fails[m] = 0;
    sc_mbist_stream_begin(4'hf, algorithm, background, row_fast, addr_down);
    while (sc_mbist_stream_step(
        mem, op_addr, row, col, write, data, element, op, pause, first, last
    )) begin
      if (pause != 0) begin
        en <= '0;
        repeat (RETENTION) @(posedge clk);
        #1;
      end
      en    <= NUM_MEMS'(1) << mem;
      we    <= write[0];
      addr  <= mem_addr_t'(op_addr);
      wdata <= mem_data_t'(data);
      @(posedge clk);
      #1;
      if (write == 0 && ((rdata[mem] ^ mem_data_t'(data)) & mem_data_t'(sc_mbist_data_mask(
              mem
          ))) != 0)
        fails[mem]++;
    end

    // Idle one cycle, so the next run's first request is not scheduled with this release
    en <= '0;
    @(posedge clk);
    #1;
  endtask

  // Inject the same fault into a testbench memory and its reference
  function automatic void inject_both(input int m, input int kind);
    int rows = sc_mbist_rows(m);
    int wpr = 1 << sc_mbist_col_bits(m);
    int width = sc_mbist_width(m);
    int row = $urandom_range(rows - 1);
    int col = $urandom_range(wpr - 1);
    int bit_index = $urandom_range(width - 1);
    int value = $urandom_range(1);
    int aggressor_row = $urandom_range(rows - 1);
    int aggressor_col = $urandom_range(wpr - 1);
    int aggressor_bit = 0;
    int aggressor_value = $urandom_range(1);
    int result;
    if (kind >= FAULT_INVERSION && kind <= FAULT_STATE) begin
      while (sc_mbist_neighbour(m, row, col, bit_index, $urandom_range(3), aggressor_row,
                                aggressor_col, aggressor_bit) == 0 || aggressor_row >= rows ||
             aggressor_bit >= width) begin
          end
    end
    if (aggressor_row == row && aggressor_col == col) aggressor_col = (col + 1) % wpr;
    result = sc_mbist_mem_inject_fault(
        wrapper_handle[m],
        kind,
        row,
        col,
        bit_index,
        value,
        aggressor_row,
        aggressor_col,
        aggressor_bit,
        aggressor_value,
        HOLD
    );
    result |= sc_mbist_mem_inject_fault(
        model_handle[m],
        kind,
        row,
        col,
        bit_index,
        value,
        aggressor_row,
        aggressor_col,
        aggressor_bit,
        aggressor_value,
        HOLD
    );
    if (result != 0) $fatal(1, "fault of kind %0d refused", kind);
  endfunction

  // Stuck cells in the spares that a repair brings into use
  function automatic void repair_both(input int m);
    int rows = sc_mbist_rows(m);
    int width = sc_mbist_width(m);
    longint word = sc_mbist_repair_make(1, 7, 0, 0, 0, 0, 1, 3);
    int result;
    repair[m] = repair_t'(word);
    sc_mbist_mem_set_repair(model_handle[m], word);
    result =
        sc_mbist_mem_inject_fault(wrapper_handle[m], FAULT_STUCK_AT, rows, 1, 2, 1, 0, 0, 0, 0, 0);
    result |= sc_mbist_mem_inject_fault(
        model_handle[m], FAULT_STUCK_AT, rows, 1, 2, 1, 0, 0, 0, 0, 0
    );
    result |= sc_mbist_mem_inject_fault(
        wrapper_handle[m], FAULT_STUCK_AT, 20, 0, width + 1, 0, 0, 0, 0, 0, 0
    );
    result |= sc_mbist_mem_inject_fault(
        model_handle[m], FAULT_STUCK_AT, 20, 0, width + 1, 0, 0, 0, 0, 0, 0
    );
    if (result != 0) $fatal(1, "spare fault refused");
  endfunction

  // Compare every algorithm on both sides for one fault set
  task automatic compare_runs(input int set);
    longint model_fails;
    for (int algorithm = 0; algorithm < 4; algorithm++) begin
      int background = (algorithm + set) % 4;
      int row_fast = set % 2;
      int addr_down = (set / 2) % 2;
      drive_run(algorithm, background, row_fast, addr_down);
      model_fails = sc_mbist_run(model_handle, 4'hf, algorithm, background, row_fast, addr_down,
                                 longint'(RETENTION));
      if (model_fails < 0) $fatal(1, "model run refused");
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (fails[m] != longint'(sc_mbist_run_fail_count(m)))
          $fatal(
              1,
              "set %0d algorithm %0d memory %0d: %0d failing reads, model %0d",
              set,
              algorithm,
              m,
              fails[m],
              sc_mbist_run_fail_count(
                  m
              )
          );
      end
      $display(
          "set %0d, algorithm %0d, background %0d, row_fast %0d, addr_down %0d: fails %0d %0d %0d %0d match",
          set, algorithm, background, row_fast, addr_down, fails[0], fails[1], fails[2], fails[3]);
      runs++;
    end
  endtask

  initial begin
    int detecting_sets = 0;
    longint total;
    for (int m = 0; m < NUM_MEMS; m++) begin
      repair[m] = '0;
      model_handle[m] = sc_mbist_mem_create(m);
    end
    @(posedge clk);
    #1;

    // Fault-free with random contents, then one fault per memory and set
    for (int m = 0; m < NUM_MEMS; m++) fill_both(m);
    compare_runs(0);
    for (int set = 1; set <= FAULT_SETS; set++) begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        sc_mbist_mem_clear_faults(wrapper_handle[m]);
        sc_mbist_mem_clear_faults(model_handle[m]);
        inject_both(m, (set * NUM_MEMS + m) % CLASSES);
        if (set == FAULT_SETS) repair_both(m);
      end
      compare_runs(set);
      total = 0;
      for (int m = 0; m < NUM_MEMS; m++) total += fails[m];
      if (total != 0) detecting_sets++;
    end
    if (detecting_sets == 0) $fatal(1, "no fault set was detected");
    $display("%0d runs match the model, the checkerboard run detects %0d of %0d fault sets", runs,
             detecting_sets, FAULT_SETS);
    $display("TEST PASSED");
    $finish;
  end

  // Random contents on both sides
  function automatic void fill_both(input int m);
    longint seed = longint'(m) * 64'd7919 + 64'd1;
    sc_mbist_mem_randomize(wrapper_handle[m], seed);
    sc_mbist_mem_randomize(model_handle[m], seed);
  endfunction

endmodule
