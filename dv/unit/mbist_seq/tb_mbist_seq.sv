// March sequencer unit testbench

module tb_mbist_seq;
  import sc_mbist_pkg::*;
  import sc_mbist_seq_pkg::*;
  import sc_mbist_model_pkg::*;

  localparam int NEVER = -1;
  localparam int IDLE_CHECK_CYCLES = 4;
  localparam int MAX_ERRORS = 10;
  localparam int USER_RUNS = 240;
  localparam int ABORT_RUNS = 160;
  localparam int CHAIN_RUNS = 12;
  localparam int RESET_RUNS = 12;
  localparam int ENCODING_RUNS = 120;
  localparam int FLIP_RETENTION = 60;
  localparam int STALL_CYCLES = 200;

  // Parity groups, numbered as their bits in seq_parity_t
  localparam int GROUP_REQUEST = 5;
  localparam int GROUP_STEP = 4;
  localparam int GROUP_ELEMENT = 3;
  localparam int GROUP_ADDRESS = 2;
  localparam int GROUP_RUN = 1;
  localparam int GROUP_EXPECTED = 0;

  // Stop a hung test. A passing test takes about 8 million cycles.
  localparam int unsigned CYCLE_LIMIT = 20000000;

  typedef logic [NUM_MEMS-1:0] mem_mask_t;

  typedef struct {
    mem_mask_t   mem_select;
    algorithm_e  algorithm;
    algorithm_t  user;
    background_e background;
    bit          row_fast;
    bit          addr_down;
    int          retention;
  } run_cfg_t;

  // One operation of the model stream and the cycle it must appear in
  typedef struct {
    int        cycle;
    int        mem;
    int        addr;
    int        row;
    int        col;
    bit        write;
    mem_data_t data;
    int        element;
    int        op;
    bit        pause_before;
    bit        mem_first;
    bit        mem_last;
  } stream_op_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  initial begin
    repeat (CYCLE_LIMIT) @(posedge clk);
    $fatal(1, "TEST FAILED: cycle watchdog, no end after %0d cycles", CYCLE_LIMIT);
  end

  // Sequencer ports
  logic           start = 1'b0;
  mem_mask_t      mem_select = '0;
  algorithm_e     algorithm = ALG_MARCH_C;
  algorithm_t     user = '0;
  background_e    background = BG_SOLID;
  logic           row_fast = 1'b0;
  logic           addr_down = 1'b0;
  retention_t     retention = retention_t'(1);
  logic           abort = 1'b0;
  logic           busy;
  logic           done;
  logic           mem_start;
  logic           mem_end;
  mem_index_t     mem;
  mem_req_t       req;
  mem_mask_t      select;
  logic           expect_valid;
  expect_t        expected;
  fdm_mbist_seq_t fdm_state;
  logic           check_error;

  tb_mbist_seq_flip u_flip ();

  sc_mbist_seq dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_mem_select  (mem_select),
      .i_algorithm   (algorithm),
      .i_user        (user),
      .i_background  (background),
      .i_row_fast    (row_fast),
      .i_addr_down   (addr_down),
      .i_retention   (retention),
      .i_abort       (abort),
      .o_busy        (busy),
      .o_done        (done),
      .o_mem_start   (mem_start),
      .o_mem_end     (mem_end),
      .o_mem         (mem),
      .o_req         (req),
      .o_select      (select),
      .o_expect_valid(expect_valid),
      .o_expect      (expected),
      .o_fdm_state   (fdm_state),
      .o_check_error (check_error)
  );

  // ---------------------------------------------------------------------
  // Bookkeeping

  int unsigned errors = 0;
  int unsigned runs = 0;
  longint unsigned ops_checked = 0;
  longint unsigned cycles_checked = 0;
  int unsigned aborts = 0;
  int unsigned aborts_in_pause = 0;
  int unsigned aborts_at_start = 0;
  int unsigned aborts_before_first = 0;
  int unsigned chained = 0;
  int unsigned resets = 0;
  int unsigned cover_elements[MAX_ELEMENTS+1];
  int unsigned cover_ops[MAX_OPS+1];
  int unsigned cover_pause_runs = 0;
  int unsigned cover_long_retention = 0;
  int unsigned cover_leading_pause = 0;
  int unsigned cover_empty_runs = 0;
  int unsigned cover_skipped_elements = 0;
  int unsigned cover_long_elements = 0;
  string context_name = "";

  task automatic fail(string what);
    $display("ERROR %s: %s", context_name, what);
    errors++;
    if (errors >= MAX_ERRORS) $fatal(1, "TEST FAILED: %0d errors", errors);
  endtask

  // The flop checks must stay quiet in every cycle out of reset, except
  // after a flip that the testbench planted
  bit injecting = 1'b0;
  longint unsigned quiet_cycles = 0;

  always @(negedge clk) begin
    if (rst_n && !injecting) begin
      quiet_cycles++;
      if (check_error !== 1'b0) fail($sformatf("check error without a flip, checks %b", dut.check));
    end
  end

  function automatic mem_mask_t onehot(int m);
    return mem_mask_t'(1) << m;
  endfunction

  // ---------------------------------------------------------------------
  // Expected stream from the model

  stream_op_t stream[$];
  int pause_count;

  // Load the model's stream of a run and place each operation in its cycle:
  // the first request two cycles after the start, then one per cycle, each
  // pause adding the retention length
  function automatic void load_stream(run_cfg_t cfg);
    int m, addr, row, col, write, element, op, pause_before, mem_first, mem_last;
    longint data;
    int cycle;
    int elements[MBIST_MAX_ELEMENTS];
    longint length;

    if (cfg.algorithm == ALG_USER) begin
      foreach (elements[e]) elements[e] = int'(cfg.user.elements[e]);
      sc_mbist_user_set(int'(cfg.user.count), elements);
    end
    stream.delete();
    pause_count = 0;
    sc_mbist_stream_begin(int'(cfg.mem_select), int'(cfg.algorithm), int'(cfg.background),
                          int'(cfg.row_fast), int'(cfg.addr_down));
    cycle = 1;
    while (sc_mbist_stream_step(
        m, addr, row, col, write, data, element, op, pause_before, mem_first, mem_last
    ) != 0) begin
      stream_op_t s;
      cycle += 1 + ((pause_before != 0) ? cfg.retention : 0);
      if (pause_before != 0) pause_count++;
      s.cycle = cycle;
      s.mem = m;
      s.addr = addr;
      s.row = row;
      s.col = col;
      s.write = write != 0;
      s.data = mem_data_t'(data);
      s.element = element;
      s.op = op;
      s.pause_before = pause_before != 0;
      s.mem_first = mem_first != 0;
      s.mem_last = mem_last != 0;
      stream.push_back(s);
    end
    length = sc_mbist_stream_ops(
        int'(cfg.mem_select),
        int'(cfg.algorithm),
        int'(cfg.background),
        int'(cfg.row_fast),
        int'(cfg.addr_down)
    );
    if (length != longint'(stream.size()))
      $fatal(
          1, "TEST FAILED: model stream gives %0d operations, its length %0d", stream.size(), length
      );
  endfunction

  // ---------------------------------------------------------------------
  // Cycle checks

  // Check the outputs of one cycle while no run is active
  task automatic check_quiet(string where);
    if (req.enable) fail($sformatf("%s: request, addr 0x%0h", where, req.addr));
    if (select != '0) fail($sformatf("%s: select %b", where, select));
    if (expect_valid) fail($sformatf("%s: expected data", where));
    if (busy) fail($sformatf("%s: busy", where));
    if (done) fail($sformatf("%s: done", where));
    if (mem_start || mem_end) fail($sformatf("%s: memory boundary pulse", where));
  endtask

  // Check one operation against the model
  task automatic check_op(stream_op_t s, int cycle);
    if (req.write !== s.write)
      fail($sformatf("cycle %0d: write %b, model %b", cycle, req.write, s.write));
    if (int'(req.addr) != s.addr)
      fail($sformatf("cycle %0d: addr 0x%0h, model 0x%0h", cycle, req.addr, s.addr));
    if (req.wdata !== s.data)
      fail($sformatf("cycle %0d: data 0x%0h, model 0x%0h", cycle, req.wdata, s.data));
    if (int'(mem) != s.mem) fail($sformatf("cycle %0d: memory %0d, model %0d", cycle, mem, s.mem));
    if (mem_start !== s.mem_first)
      fail($sformatf("cycle %0d: memory start %b, model %b", cycle, mem_start, s.mem_first));
    if (mem_end !== s.mem_last)
      fail($sformatf("cycle %0d: memory end %b, model %b", cycle, mem_end, s.mem_last));
    if (expect_valid !== !s.write)
      fail($sformatf("cycle %0d: expect valid %b with write %b", cycle, expect_valid, s.write));
    if (!s.write) begin
      if (int'(expected.mem) != s.mem || int'(expected.row) != s.row ||
          int'(expected.col) != s.col || expected.data !== s.data ||
          int'(expected.element) != s.element || int'(expected.op) != s.op)
        fail($sformatf(
             {
               "cycle %0d: expect mem %0d row %0d col %0d data 0x%0h element %0d op %0d,",
               " model %0d %0d %0d 0x%0h %0d %0d"
             },
             cycle,
             expected.mem,
             expected.row,
             expected.col,
             expected.data,
             expected.element,
             expected.op,
             s.mem,
             s.row,
             s.col,
             s.data,
             s.element,
             s.op
             ));
    end
    ops_checked++;
  endtask

  // Run one configuration from the current cycle (the start cycle, 0) and
  // check every cycle up to the done pulse. abort_cycle is the cycle in which
  // abort is raised, or NEVER. The task returns in the done cycle, so that
  // the caller may start the next run in it.
  task automatic run_check(string name, run_cfg_t cfg, int abort_cycle);
    int        end_cycle;
    int        last_cycle;
    int        k;
    int        c;
    bit        aborted;
    bit        select_on;
    int        select_mem;
    mem_mask_t select_expected;

    context_name = name;
    load_stream(cfg);
    last_cycle = (stream.size() == 0) ? 0 : stream[$].cycle;
    aborted = abort_cycle != NEVER && abort_cycle < last_cycle;
    end_cycle = aborted ? abort_cycle : last_cycle;

    // Cycle 0: configuration and start
    mem_select = cfg.mem_select;
    algorithm = cfg.algorithm;
    user = cfg.user;
    background = cfg.background;
    row_fast = cfg.row_fast;
    addr_down = cfg.addr_down;
    retention = retention_t'(cfg.retention);
    start = 1'b1;
    abort = abort_cycle == 0;

    // An abort in the start cycle refuses the run
    if (abort_cycle == 0) begin
      for (c = 1; c <= IDLE_CHECK_CYCLES; c++) begin
        @(negedge clk);
        start = 1'b0;
        abort = 1'b0;
        check_quiet($sformatf("cycle %0d after a start with abort", c));
      end
      aborts++;
      aborts_at_start++;
      runs++;
      return;
    end

    k = 0;
    select_on = 1'b0;
    select_mem = 0;
    for (c = 1; c <= end_cycle + 1; c++) begin
      @(negedge clk);
      start = 1'b0;
      abort = c == abort_cycle;
      cycles_checked++;

      // Busy through the last request, done in the cycle after it
      if (busy !== (c <= end_cycle)) fail($sformatf("cycle %0d: busy %b", c, busy));
      if (done !== (c == end_cycle + 1)) fail($sformatf("cycle %0d: done %b", c, done));

      // Request of this cycle
      if (k < stream.size() && stream[k].cycle == c && c <= end_cycle) begin
        if (!req.enable) fail($sformatf("cycle %0d: no request, model op %0d", c, k));
        if (stream[k].mem_first) begin
          select_on  = 1'b1;
          select_mem = stream[k].mem;
        end
        select_expected = select_on ? onehot(select_mem) : '0;
        if (select !== select_expected)
          fail($sformatf("cycle %0d: select %b, expected %b", c, select, select_expected));
        check_op(stream[k], c);
        if (stream[k].mem_last) select_on = 1'b0;
        k++;
      end else begin
        if (req.enable) fail($sformatf("cycle %0d: request, addr 0x%0h", c, req.addr));
        if (expect_valid) fail($sformatf("cycle %0d: expected data without a request", c));
        if (mem_start || mem_end) fail($sformatf("cycle %0d: memory boundary pulse", c));
        select_expected = select_on ? onehot(select_mem) : '0;
        if (select !== select_expected)
          fail($sformatf("cycle %0d: select %b, expected %b", c, select, select_expected));
      end
      if (c == abort_cycle) select_on = 1'b0;
    end

    if (aborted) begin
      aborts++;
      if (k == 0) aborts_before_first++;
      else if (stream[k].pause_before && abort_cycle >= stream[k].cycle - 1 - cfg.retention &&
               abort_cycle <= stream[k].cycle - 2)
        aborts_in_pause++;
    end
    if (pause_count != 0) cover_pause_runs++;
    if (pause_count != 0 && cfg.retention > 100) cover_long_retention++;
    if (stream.size() != 0 && stream[0].pause_before) cover_leading_pause++;
    runs++;
  endtask

  // Check some idle cycles after a run
  task automatic idle_check(int cycles);
    for (int c = 0; c < cycles; c++) begin
      @(negedge clk);
      abort = 1'b0;
      check_quiet($sformatf("idle cycle %0d", c));
    end
  endtask

  // ---------------------------------------------------------------------
  // Configurations

  function automatic run_cfg_t builtin_cfg(mem_mask_t mask, algorithm_e a, background_e bg, bit rf,
                                           bit down, int ret);
    run_cfg_t cfg;
    cfg.mem_select = mask;
    cfg.algorithm = a;
    cfg.user = '0;
    cfg.background = bg;
    cfg.row_fast = rf;
    cfg.addr_down = down;
    cfg.retention = ret;
    return cfg;
  endfunction

  function automatic int random_retention();
    int pick;
    pick = $urandom_range(9, 0);
    if (pick < 3) return 1;
    if (pick < 8) return $urandom_range(20, 2);
    return $urandom_range(1500, 101);
  endfunction

  // A random user algorithm of 1..8 elements of 1..6 operations
  function automatic algorithm_t random_user(int elements);
    algorithm_t a;
    a = '0;
    a.count = ELEMENT_COUNT_WIDTH'(elements);
    for (int e = 0; e < elements; e++) begin
      int ops;
      ops = $urandom_range(MAX_OPS, 1);
      a.elements[e].count = OP_COUNT_WIDTH'(ops);
      a.elements[e].down = 1'($urandom_range(1, 0));
      a.elements[e].pause = $urandom_range(3, 0) == 0;
      for (int i = 0; i < ops; i++) begin
        a.elements[e].ops[i].write = 1'($urandom_range(1, 0));
        a.elements[e].ops[i].value = 1'($urandom_range(1, 0));
      end
      cover_ops[ops]++;
    end
    cover_elements[elements]++;
    return a;
  endfunction

  function automatic mem_mask_t random_small_mask();
    // Mostly the 256-word memory, sometimes with the 2,048-word one
    int pick;
    pick = $urandom_range(9, 0);
    if (pick < 6) return 4'b1000;
    if (pick < 8) return 4'b1100;
    if (pick < 9) return 4'b0100;
    return mem_mask_t'($urandom_range(15, 1));
  endfunction

  function automatic run_cfg_t random_cfg(bit small_only);
    run_cfg_t cfg;
    cfg.mem_select = small_only ? 4'b1000 : random_small_mask();
    cfg.algorithm = algorithm_e'($urandom_range(4, 0));
    cfg.user = '0;
    if (cfg.algorithm == ALG_USER) cfg.user = random_user($urandom_range(MAX_ELEMENTS, 1));
    cfg.background = background_e'($urandom_range(3, 0));
    cfg.row_fast   = 1'($urandom_range(1, 0));
    cfg.addr_down  = 1'($urandom_range(1, 0));
    cfg.retention  = random_retention();
    return cfg;
  endfunction

  // ---------------------------------------------------------------------
  // Tests

  // The package table must equal the model's
  task automatic check_builtin_table();
    for (int a = 0; a < ALG_USER; a++) begin
      algorithm_t t;
      t = builtin(algorithm_e'(a));
      if (int'(t.count) != sc_mbist_algorithm_count(a))
        fail($sformatf(
             "algorithm %0d: %0d elements, model %0d", a, t.count, sc_mbist_algorithm_count(a)));
      if (int'(t.checkerboard) != sc_mbist_algorithm_checkerboard(a))
        fail($sformatf("algorithm %0d: checkerboard flag differs from the model", a));
      for (int e = 0; e < int'(t.count); e++) begin
        if (int'(t.elements[e]) != sc_mbist_algorithm_element(a, e))
          fail($sformatf(
               "algorithm %0d element %0d: 0x%0h, model 0x%0h",
               a,
               e,
               t.elements[e],
               sc_mbist_algorithm_element(
                   a, e
               )
               ));
      end
    end
  endtask

  // Every built-in algorithm on every memory alone and on all four
  task automatic test_builtin();
    algorithm_e a;
    $display("-- built-in algorithms");
    for (int alg = 0; alg < ALG_USER; alg++) begin
      a = algorithm_e'(alg);
      for (int m = 0; m <= NUM_MEMS; m++) begin
        run_cfg_t cfg;
        mem_mask_t mask;
        longint unsigned words;
        mask = (m == NUM_MEMS) ? '1 : onehot(m);
        cfg = builtin_cfg(
            mask,
            a,
            background_e'((alg + m) % 4),
            1'((m >> 1) & 1),
            1'(m & 1),
            (m % 2 == 0) ? 1 : 37
        );
        @(negedge clk);
        run_check($sformatf("%s on memory mask 0x%h", a.name(), mask), cfg, NEVER);
        words = 0;
        for (int k = 0; k < NUM_MEMS; k++) if (mask[k]) words += longint'(sc_mbist_words(k));
        $display("%-17s memory mask 0x%h: %7d operations (%0d per word), %0d pauses, %7d cycles",
                 a.name(), mask, stream.size(), sc_mbist_algorithm_ops_per_word(alg), pause_count,
                 stream[$].cycle + 1);
        if (longint'(stream.size()) != words * longint'(sc_mbist_algorithm_ops_per_word(alg)))
          fail($sformatf("%0d operations for %0d words", stream.size(), words));
        if (pause_count != sc_mbist_algorithm_pauses(alg) * $countones(mask))
          fail($sformatf("%0d pauses on %0d memories", pause_count, $countones(mask)));
        idle_check(IDLE_CHECK_CYCLES);
      end
    end
  endtask

  // Every background, both orders and both global directions
  task automatic test_orders();
    $display("-- backgrounds, orders and directions");
    for (int bg = 0; bg < 4; bg++) begin
      for (int rf = 0; rf < 2; rf++) begin
        for (int down = 0; down < 2; down++) begin
          run_cfg_t cfg;
          cfg = builtin_cfg(4'b1100, ALG_MARCH_C, background_e'(bg), 1'(rf), 1'(down), 1);
          @(negedge clk);
          run_check($sformatf("background %0d row-fast %0d down %0d", bg, rf, down), cfg, NEVER);
          idle_check(1);
          cfg = builtin_cfg(4'b0001, ALG_MATS_PLUS, background_e'(bg), 1'(rf), 1'(down), 1);
          @(negedge clk);
          run_check($sformatf("MATS+ background %0d row-fast %0d down %0d", bg, rf, down), cfg,
                    NEVER);
          idle_check(1);
        end
      end
    end
    $display("16 combinations on memories 1100 and 0001 passed, %0d operations so far",
             ops_checked);
  endtask

  // User algorithms of every size, with pauses
  task automatic test_user();
    $display("-- user algorithms");
    for (int r = 0; r < USER_RUNS; r++) begin
      run_cfg_t cfg;
      cfg = random_cfg(1'b0);
      cfg.algorithm = ALG_USER;
      cfg.user = random_user(1 + r % MAX_ELEMENTS);
      if (r % 7 == 0) cfg.user.elements[0].pause = 1'b1;
      @(negedge clk);
      run_check($sformatf("user run %0d", r), cfg, NEVER);
      if (r % 3 == 0) idle_check(1);
    end
    $display("%0d user runs passed, %0d with pauses, %0d with retention above 100", USER_RUNS,
             cover_pause_runs, cover_long_retention);
  endtask

  // Aborts at random points, and at the edges of pauses and memories
  task automatic test_abort();
    $display("-- aborts");
    for (int r = 0; r < ABORT_RUNS; r++) begin
      run_cfg_t cfg;
      int last;
      int abort_at;
      cfg = random_cfg(1'b1);
      if (r % 4 == 0) begin
        cfg.algorithm = ALG_CHECKERBOARD;
        cfg.retention = $urandom_range(30, 1);
      end
      if (r % 5 == 0) cfg.mem_select = 4'b1100;
      load_stream(cfg);
      last = stream[$].cycle;
      unique case (r % 8)
        0: abort_at = 0;
        1: abort_at = 1;
        2: abort_at = last - 1;
        3: abort_at = last;
        4: begin
          // Inside a pause where there is one
          abort_at = $urandom_range(last, 1);
          foreach (stream[k]) begin
            if (stream[k].pause_before && k != 0) begin
              abort_at = stream[k].cycle - 1 - $urandom_range(cfg.retention, 1);
              break;
            end
          end
        end
        5: begin
          // Next to a memory boundary
          abort_at = $urandom_range(last, 1);
          foreach (stream[k]) begin
            if (stream[k].mem_last && k + 1 < stream.size()) begin
              abort_at = stream[k].cycle + $urandom_range(1, 0);
              break;
            end
          end
        end
        default: abort_at = $urandom_range(last, 1);
      endcase
      @(negedge clk);
      run_check($sformatf("abort run %0d at cycle %0d of %0d", r, abort_at, last), cfg, abort_at);
      idle_check(IDLE_CHECK_CYCLES);
    end
    $display("%0d aborts: %0d in the start cycle, %0d before the first operation, %0d in a pause",
             aborts, aborts_at_start, aborts_before_first, aborts_in_pause);
  endtask

  // A user algorithm with any register contents: counts of 0 and beyond the
  // table, the reserved bit, the checkerboard flag and the unused fields
  function automatic algorithm_t random_encoding();
    algorithm_t a;
    int pick;
    a = '0;
    pick = $urandom_range(9, 0);
    if (pick == 0) a.count = '0;
    else if (pick < 3) a.count = ELEMENT_COUNT_WIDTH'($urandom_range(15, MAX_ELEMENTS + 1));
    else a.count = ELEMENT_COUNT_WIDTH'($urandom_range(MAX_ELEMENTS, 1));
    a.checkerboard = 1'($urandom_range(1, 0));
    for (int e = 0; e < MAX_ELEMENTS; e++) begin
      a.elements[e] = march_element_t'($urandom());
      pick = $urandom_range(7, 0);
      if (pick < 2) a.elements[e].count = '0;
      else if (pick == 2) a.elements[e].count = OP_COUNT_WIDTH'(MAX_OPS + 1);
      if (e < int'(a.count) && a.elements[e].count == '0) cover_skipped_elements++;
      if (e < int'(a.count) && int'(a.elements[e].count) > MAX_OPS) cover_long_elements++;
    end
    return a;
  endfunction

  task automatic test_encodings();
    $display("-- register contents outside the legal ranges");
    for (int r = 0; r < ENCODING_RUNS; r++) begin
      run_cfg_t cfg;
      cfg = random_cfg(1'b1);
      if (r % 10 == 9) begin
        cfg.algorithm = algorithm_e'($urandom_range(7, 5));
      end else begin
        cfg.algorithm = ALG_USER;
        cfg.user = random_encoding();
      end
      cfg.retention = $urandom_range(5, 0);
      @(negedge clk);
      run_check($sformatf("encoding run %0d", r), cfg, NEVER);
      if (stream.size() == 0) cover_empty_runs++;
      idle_check(1);
    end
    $display("%0d runs passed: %0d without operations, %0d empty and %0d long elements",
             ENCODING_RUNS, cover_empty_runs, cover_skipped_elements, cover_long_elements);
  endtask

  // A second run started in the done cycle of the first
  task automatic test_chain();
    $display("-- runs started in the done cycle of the previous run");
    @(negedge clk);
    for (int r = 0; r < CHAIN_RUNS; r++) begin
      run_cfg_t cfg;
      cfg = random_cfg(1'b1);
      if (r == CHAIN_RUNS / 2) cfg.mem_select = '0;
      run_check($sformatf("chained run %0d", r), cfg, (r % 4 == 3) ? 7 : NEVER);
      chained++;
    end
    idle_check(IDLE_CHECK_CYCLES);
    $display("%0d chained runs passed", chained);
  endtask

  // A reset in mid-run, and a start in the first cycle after it
  task automatic test_reset();
    $display("-- reset in mid-run");
    for (int r = 0; r < RESET_RUNS; r++) begin
      run_cfg_t cfg;
      int reset_at;
      cfg = random_cfg(1'b1);
      @(negedge clk);
      mem_select = cfg.mem_select;
      algorithm = cfg.algorithm;
      user = cfg.user;
      background = cfg.background;
      row_fast = cfg.row_fast;
      addr_down = cfg.addr_down;
      retention = retention_t'(cfg.retention);
      start = 1'b1;
      reset_at = $urandom_range(200, 1);
      repeat (reset_at) begin
        @(negedge clk);
        start = 1'b0;
      end
      rst_n = 1'b0;
      repeat ($urandom_range(
          3, 1
      )) begin
        @(negedge clk);
        context_name = $sformatf("reset run %0d", r);
        check_quiet("in reset");
      end
      rst_n = 1'b1;
      cfg   = random_cfg(1'b1);
      run_check($sformatf("run %0d in the first cycle after a reset", r), cfg, NEVER);
      idle_check(IDLE_CHECK_CYCLES);
      resets++;
    end
    $display("%0d resets in mid-run passed", resets);
  endtask

  // ---------------------------------------------------------------------
  // Planted flips of the sequencer flops

  int unsigned flips = 0;
  int unsigned flips_in_pause = 0;
  int unsigned flips_idle = 0;
  int unsigned range_cases = 0;

  // Apply a run's configuration and raise start for one cycle
  task automatic start_run(run_cfg_t cfg);
    @(negedge clk);
    mem_select = cfg.mem_select;
    algorithm = cfg.algorithm;
    user = cfg.user;
    background = cfg.background;
    row_fast = cfg.row_fast;
    addr_down = cfg.addr_down;
    retention = retention_t'(cfg.retention);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  // Switch the assertions off, since the flip breaks their invariants, and
  // stop the quiet check from here to the next reset
  task automatic begin_injection();
    $assertoff;
    injecting = 1'b1;
  endtask

  // Reset the sequencer after an injection, then check again
  task automatic end_injection();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    abort = 1'b0;
    $asserton;
    injecting = 1'b0;
    idle_check(2);
  endtask

  // The check error must follow in the next cycle
  task automatic expect_error(string what);
    @(negedge clk);
    if (check_error !== 1'b1) fail($sformatf("%s: no check error in the next cycle", what));
  endtask

  // Flip one bit and expect the parity of its group
  task automatic flip_and_check(int index, int bit_index, string where);
    string name;
    int width;
    seq_parity_t group;
    seq_check_t seen;
    begin_injection();
    u_flip.target(index, 1'b1, bit_index, name, width, group);
    #1;
    seen = dut.check;
    context_name = $sformatf("flip of %s[%0d] %s", name, bit_index, where);
    if (seen.parity != group) fail($sformatf("parity checks %b, expected %b", seen.parity, group));
    expect_error(name);
    flips++;
    end_injection();
  endtask

  // Every bit of every target in a run, in a retention pause and while idle
  task automatic test_flips();
    string name;
    int width;
    seq_parity_t group;
    $display("-- planted flips of the sequencer flops");
    for (int index = 0; index < u_flip.TARGETS; index++) begin
      u_flip.target(index, 1'b0, 0, name, width, group);
      for (int b = 0; b < width; b++) begin
        run_cfg_t cfg;

        // In a run, at a random cycle
        cfg = random_cfg(1'b1);
        start_run(cfg);
        repeat ($urandom_range(400, 0)) @(negedge clk);
        flip_and_check(index, b, "in a run");

        // In the first retention pause of the checkerboard
        cfg = builtin_cfg(4'b1000, ALG_CHECKERBOARD, BG_SOLID, 1'b0, 1'b0, FLIP_RETENTION);
        cfg.row_fast = 1'($urandom_range(1, 0));
        cfg.addr_down = 1'($urandom_range(1, 0));
        start_run(cfg);
        while (dut.state_r != SEQ_PAUSE) @(negedge clk);
        repeat ($urandom_range(FLIP_RETENTION - 10, 0)) @(negedge clk);
        if (dut.state_r != SEQ_PAUSE) fail("flip not in a pause");
        flip_and_check(index, b, "in a pause");
        flips_in_pause++;

        // While idle
        repeat ($urandom_range(4, 0)) @(negedge clk);
        flip_and_check(index, b, "while idle");
        flips_idle++;
      end
    end

    // The error flop itself
    begin_injection();
    context_name = "flip of check_error_r";
    dut.check_error_r = 1'b1;
    #1;
    if (check_error !== 1'b1) fail("flipped error flop not on the output");
    flips++;
    end_injection();
    $display("%0d flips of %0d targets raised the check error: %0d in a pause, %0d idle", flips,
             u_flip.TARGETS + 1, flips_in_pause, flips_idle);
  endtask

  // ---------------------------------------------------------------------
  // Range and consistency checks, each on a corruption that leaves every
  // parity group intact

  // Toggle the parity flop of a group when the change has odd weight
  task automatic keep_parity(int group, logic [255:0] change);
    if (^change) dut.parity_r = dut.parity_r ^ seq_parity_t'(1 << group);
  endtask

  // Expect exactly the named check in this cycle and the error in the next
  task automatic expect_check(string what, seq_check_t wanted);
    seq_check_t seen;
    #1;
    seen = dut.check;
    context_name = what;
    if (seen != wanted) fail($sformatf("checks %b, expected %b", seen, wanted));
    expect_error(what);
    range_cases++;
    end_injection();
  endtask

  task automatic wait_request();
    while (!dut.req_r.enable) @(negedge clk);
  endtask

  task automatic test_range_checks();
    run_cfg_t cfg;
    seq_check_t wanted;
    logic [255:0] change;
    $display("-- range and consistency checks with the parity intact");

    // Operation index beyond a two-operation element of MATS+
    cfg = builtin_cfg(4'b1000, ALG_MATS_PLUS, BG_SOLID, 1'b0, 1'b0, 1);
    start_run(cfg);
    while (!(dut.element_r == 1 && dut.op_r == 0 && dut.state_r == SEQ_RUN)) @(negedge clk);
    begin_injection();
    dut.op_r = 3'd2;
    keep_parity(GROUP_STEP, 256'd2);
    wanted = '0;
    wanted.op_range = 1'b1;
    expect_check("operation index 2 in an element of 2", wanted);

    // Operation index beyond the table in an element of 7 operations
    cfg = builtin_cfg(4'b1000, ALG_USER, BG_SOLID, 1'b0, 1'b0, 1);
    cfg.user = '0;
    cfg.user.count = 4'd1;
    cfg.user.elements[0].count = 3'd7;
    start_run(cfg);
    while (!(dut.op_r == 5 && dut.state_r == SEQ_RUN)) @(negedge clk);
    begin_injection();
    dut.op_r = 3'd6;
    keep_parity(GROUP_STEP, 256'(3'd5 ^ 3'd6));
    wanted = '0;
    wanted.op_range = 1'b1;
    expect_check("operation index 6", wanted);

    // Row beyond the last row of the 256-word memory
    cfg = builtin_cfg(4'b1000, ALG_MARCH_C, BG_SOLID, 1'b0, 1'b0, 1);
    start_run(cfg);
    repeat (20) @(negedge clk);
    begin_injection();
    change = 256'(dut.row_r ^ 9'd128);
    dut.row_r = 9'd128;
    keep_parity(GROUP_ADDRESS, change);
    wanted = '0;
    wanted.position = 1'b1;
    expect_check("row 128 of 128 rows", wanted);

    // Column beyond the last column
    start_run(cfg);
    repeat (20) @(negedge clk);
    begin_injection();
    change = 256'(dut.col_r ^ 3'd2);
    dut.col_r = 3'd2;
    keep_parity(GROUP_ADDRESS, change);
    wanted = '0;
    wanted.position = 1'b1;
    expect_check("column 2 of 2 columns", wanted);

    // Last row that differs from the geometry
    start_run(cfg);
    repeat (20) @(negedge clk);
    begin_injection();
    change = 256'(dut.row_last_r ^ 9'd255);
    dut.row_last_r = 9'd255;
    keep_parity(GROUP_ADDRESS, change);
    wanted = '0;
    wanted.geometry = 1'b1;
    expect_check("last row 255 on the 256-word memory", wanted);

    // Request address beyond the memory
    start_run(cfg);
    repeat (20) @(negedge clk);
    wait_request();
    begin_injection();
    dut.req_r.addr[8] = 1'b1;
    keep_parity(GROUP_REQUEST, 256'd1);
    wanted = '0;
    wanted.request_range = 1'b1;
    expect_check("address 256 or above on the 256-word memory", wanted);

    // Select of another memory, two bits changed
    start_run(cfg);
    wait_request();
    begin_injection();
    dut.select_r = 4'b0100;
    wanted = '0;
    wanted.select = 1'b1;
    expect_check("select of memory 2 in a request to memory 3", wanted);

    // No select with a request
    start_run(cfg);
    wait_request();
    begin_injection();
    dut.select_r = '0;
    keep_parity(GROUP_RUN, 256'd1);
    wanted = '0;
    wanted.select = 1'b1;
    expect_check("request without a select", wanted);

    // A memory still to run below the current one
    start_run(builtin_cfg(4'b1100, ALG_MATS_PLUS, BG_SOLID, 1'b0, 1'b0, 1));
    wait_request();
    begin_injection();
    dut.remaining_r = dut.remaining_r | 4'b0010;
    keep_parity(GROUP_RUN, 256'd1);
    wanted = '0;
    wanted.select = 1'b1;
    expect_check("memory 1 remaining while memory 2 runs", wanted);

    // A memory end without a request, in a pause
    start_run(builtin_cfg(4'b1000, ALG_CHECKERBOARD, BG_SOLID, 1'b0, 1'b0, FLIP_RETENTION));
    while (dut.state_r != SEQ_PAUSE) @(negedge clk);
    repeat (2) @(negedge clk);
    begin_injection();
    dut.mem_end_r = 1'b1;
    keep_parity(GROUP_STEP, 256'd1);
    wanted = '0;
    wanted.flags = 1'b1;
    expect_check("memory end in a pause", wanted);

    // A run end without a memory end
    start_run(cfg);
    repeat (20) @(negedge clk);
    begin_injection();
    dut.last_r = 1'b1;
    keep_parity(GROUP_STEP, 256'd1);
    wanted = '0;
    wanted.flags = 1'b1;
    expect_check("last flag without a memory end", wanted);

    // A next element that does not follow the current one
    start_run(cfg);
    repeat (20) @(negedge clk);
    begin_injection();
    change = 256'(dut.next_element_r);
    dut.next_element_r = '0;
    keep_parity(GROUP_ELEMENT, change);
    wanted = '0;
    wanted.elements = 1'b1;
    expect_check("next element 0 after element 0", wanted);

    // A current element without operations
    start_run(cfg);
    repeat (20) @(negedge clk);
    begin_injection();
    change = 256'(dut.elem_r.count);
    dut.elem_r.count = '0;
    keep_parity(GROUP_ELEMENT, change);
    wanted = '0;
    wanted.elements = 1'b1;
    expect_check("element of no operations in a run", wanted);

    $display("%0d corruptions with intact parity raised exactly their check", range_cases);
  endtask

  // A pause count held from its next value stalls the sequencer with every
  // flop consistent, so the checks stay quiet and only a watchdog can see it
  task automatic test_stall();
    $display("-- pause held through its next value");
    context_name = "held pause";
    start_run(builtin_cfg(4'b1000, ALG_CHECKERBOARD, BG_SOLID, 1'b0, 1'b0, FLIP_RETENTION));
    while (dut.state_r != SEQ_PAUSE) @(negedge clk);
    force dut.pause_left_nxt = '1;
    repeat (STALL_CYCLES) begin
      @(negedge clk);
      if (dut.state_r != SEQ_PAUSE) fail("sequencer left the held pause");
      if (req.enable) fail("request in the held pause");
    end
    release dut.pause_left_nxt;
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    idle_check(IDLE_CHECK_CYCLES);
    $display("%0d cycles in a held pause without a check error", STALL_CYCLES);
  endtask

  // ---------------------------------------------------------------------

  initial begin
    bit ok;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    context_name = "reset";
    check_quiet("in reset");
    rst_n = 1'b1;
    idle_check(2);

    check_builtin_table();
    test_builtin();
    test_orders();
    test_user();
    test_abort();
    test_encodings();
    test_flips();
    test_range_checks();
    test_stall();
    test_chain();
    test_reset();

    // Every size of user algorithm must have been run
    ok = 1'b1;
    for (int e = 1; e <= MAX_ELEMENTS; e++) begin
      if (cover_elements[e] == 0) begin
        $display("ERROR: no user algorithm of %0d elements", e);
        ok = 1'b0;
      end
    end
    for (int i = 1; i <= MAX_OPS; i++) begin
      if (cover_ops[i] == 0) begin
        $display("ERROR: no user element of %0d operations", i);
        ok = 1'b0;
      end
    end
    if (aborts_in_pause == 0 || aborts_at_start == 0 || aborts_before_first == 0 ||
        cover_long_retention == 0 || cover_leading_pause == 0 || cover_empty_runs == 0 ||
        cover_skipped_elements == 0 || cover_long_elements == 0) begin
      $display("ERROR: abort or pause cases not reached");
      ok = 1'b0;
    end

    $display("%0d runs, %0d operations and %0d cycles checked against the model", runs,
             ops_checked, cycles_checked);
    $display("%0d cycles out of reset without a flip and without a check error", quiet_cycles);
    if (errors != 0 || !ok) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
