// Redundancy analyzer testbench

module tb_mbist_bira;
  import sc_mbist_pkg::*;
  import sc_mbist_bira_pkg::*;
  import sc_mbist_model_pkg::*;

  localparam int unsigned DEFAULT_MAPS = 10000;
  localparam int MAP_KIND_COUNT = MAP_MIXED + 1;
  localparam longint SEED_BASE = 64'h0000_5c1a_cca0_b1ca;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           clear = 1'b0;
  logic                           enable = 1'b1;
  logic            [NUM_MEMS-1:0] select = '0;
  logic                           run_end = 1'b0;
  repair_t                        repairs           [NUM_MEMS];
  logic                           fail_valid = 1'b0;
  mem_index_t                     fail_mem = '0;
  row_t                           fail_row = '0;
  mem_data_t                      fail_mask = '0;
  logic                           end_valid = 1'b0;
  mem_index_t                     end_mem = '0;
  repair_t                        result_repair     [NUM_MEMS];
  logic            [NUM_MEMS-1:0] overflow_vec;
  logic            [NUM_MEMS-1:0] new_spares_vec;
  logic                           initial_error;
  logic                           result_error;
  logic                           analysis_error;
  bira_fdm_state_t                fdm_state;

  // Analysis of the memory under analysis, or of the memory that has just
  // ended in the cycle after its marker: the merge that the result register
  // of that memory takes
  logic                           overflow;
  repair_t                        repair;
  logic                           new_spares;

  sc_mbist_bira u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_clear         (clear),
      .i_enable        (enable),
      .i_select        (select),
      .i_run_end       (run_end),
      .i_repair        (repairs),
      .i_fail_valid    (fail_valid),
      .i_fail_mem      (fail_mem),
      .i_fail_row      (fail_row),
      .i_fail_mask     (fail_mask),
      .i_end_valid     (end_valid),
      .i_end_mem       (end_mem),
      .o_result_repair (result_repair),
      .o_overflow      (overflow_vec),
      .o_new_spares    (new_spares_vec),
      .o_initial_error (initial_error),
      .o_result_error  (result_error),
      .o_analysis_error(analysis_error),
      .o_fdm_state     (fdm_state)
  );

  assign repair = u_dut.merged_repair;
  assign new_spares = u_dut.merged_new;

  always #6.25 clk = ~clk;

  // Model memory whose analysis the DUT follows
  int                 model_mem = 0;
  int unsigned        errors = 0;
  longint             words_checked = 0;

  logic        [63:0] rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  // Overflow of the analysis that the merge shows. In the cycle after a
  // marker the sub-analyzers still hold the memory that has just ended,
  // while the fault detection sees them empty for the next memory.
  function automatic logic [ANALYZERS-1:0] sub_overflow();
    logic [ANALYZERS-1:0] flags;
    for (int a = 0; a < ANALYZERS; a++) begin
      flags[a] = u_dut.restart_r ? u_dut.sub_overflow[a] : fdm_state.sub[a].overflow;
    end
    return flags;
  endfunction

  assign overflow = u_dut.restart_r ? (&u_dut.sub_overflow) : overflow_vec[model_mem];

  // Compare the outputs with the model after every accepted word
  task automatic check_model(string where);
    repair_t expected;
    logic [ANALYZERS-1:0] flags;
    expected = repair_t'(sc_mbist_bira_repair(model_mem));
    flags = sub_overflow();
    words_checked++;
    if (overflow !== 1'(sc_mbist_bira_overflow(
            model_mem
        )) || repair !== expected || new_spares !== 1'(sc_mbist_bira_new_spares(
            model_mem
        ))) begin
      errors++;
      if (errors <= 10)
        $display(
            "ERROR %s: overflow %0b repair %h new %0b, model %0b %h %0b",
            where,
            overflow,
            repair,
            new_spares,
            sc_mbist_bira_overflow(
                model_mem
            ),
            expected,
            sc_mbist_bira_new_spares(
                model_mem
            )
        );
    end
    // The outputs of the memory show the analysis it is in, before its result
    // register is written
    if (result_repair[model_mem] !== expected ||
        overflow_vec[model_mem] !== 1'(sc_mbist_bira_overflow(
            model_mem
        )) || new_spares_vec[model_mem] !== 1'(sc_mbist_bira_new_spares(
            model_mem
        ))) begin
      errors++;
      if (errors <= 10)
        $display(
            "ERROR %s: outputs of memory %0d repair %h overflow %0b new %0b, model %h",
            where,
            model_mem,
            result_repair[model_mem],
            overflow_vec[model_mem],
            new_spares_vec[model_mem],
            expected
        );
    end
    for (int a = 0; a < ANALYZERS; a++) begin
      if (flags[a] !== 1'(sc_mbist_bira_analyzer_overflow(model_mem, a))) begin
        errors++;
        if (errors <= 10)
          $display(
              "ERROR %s: sub-analyzer %0d overflow %0b, model %0b",
              where,
              a,
              flags[a],
              sc_mbist_bira_analyzer_overflow(
                  model_mem, a
              )
          );
      end
    end
  endtask

  // Compare the result register of a memory with the model once it is written
  task automatic check_result(int mem, string where);
    repair_t expected;
    expected = repair_t'(sc_mbist_bira_repair(mem));
    if (result_repair[mem] !== expected || overflow_vec[mem] !== 1'(sc_mbist_bira_overflow(
            mem
        )) || new_spares_vec[mem] !== 1'(sc_mbist_bira_new_spares(
            mem
        )) || result_error !== 1'b0) begin
      errors++;
      if (errors <= 10)
        $display(
            "ERROR %s: result of memory %0d repair %h overflow %0b new %0b parity error %0b, model %h %0b %0b",
            where,
            mem,
            result_repair[mem],
            overflow_vec[mem],
            new_spares_vec[mem],
            result_error,
            expected,
            sc_mbist_bira_overflow(
                mem
            ),
            sc_mbist_bira_new_spares(
                mem
            )
        );
    end
  endtask

  // Watch the checks in every cycle; the flip and mismatch cases expect them
  bit checks_expected = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !checks_expected && (initial_error || result_error || analysis_error)) begin
      errors++;
      if (errors <= 10)
        $display(
            "ERROR %0t: check error without a fault (initial %0b result %0b analysis %0b)",
            $time,
            initial_error,
            result_error,
            analysis_error
        );
    end
  end

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("ERROR %s", what);
    end
  endtask

  // Start a run of one memory from an initial repair, in the DUT and the
  // model. The other memories get random repair words.
  task automatic start(int mem, repair_t initial_word);
    @(negedge clk);
    clear = 1'b1;
    select = '0;
    select[mem] = 1'b1;
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      repairs[m] = (m == mem) ? initial_word : repair_t'({rand64(), rand64()});
    end
    fail_valid = 1'b0;
    @(negedge clk);
    clear = 1'b0;
    model_mem = mem;
    sc_mbist_bira_clear(mem, longint'(initial_word));
    @(negedge clk);
    check_model("clear");
  endtask

  // Present one fail word for one cycle and check the result after the edge
  task automatic send(row_t row, mem_data_t mask, string where);
    fail_valid = 1'b1;
    fail_mem   = mem_index_t'(model_mem);
    fail_row   = row;
    fail_mask  = mask;
    sc_mbist_bira_fail(model_mem, int'(row), longint'(mask));
    @(negedge clk);
    fail_valid = 1'b0;
    fail_mem   = mem_index_t'(rand64());
    fail_row   = row_t'(rand64());
    fail_mask  = mem_data_t'(rand64());
    check_model(where);
  endtask

  // End the memory under analysis with its marker, alone, and check its
  // result register
  task automatic finish(string where);
    end_valid = 1'b1;
    end_mem   = mem_index_t'(model_mem);
    @(negedge clk);
    end_valid = 1'b0;
    end_mem   = mem_index_t'(rand64());
    check_model(where);
    expect_true(u_dut.write_r, $sformatf("%s: no result write after the marker", where));
    @(negedge clk);
    check_result(model_mem, where);
  endtask

  function automatic repair_t make_repair(bit row_valid0, int row0, bit row_valid1, int row1,
                                          bit io_valid0, int io0, bit io_valid1, int io1);
    repair_t r;
    r = '0;
    r.row_valid[0] = row_valid0;
    r.row[0] = row_t'(row0);
    r.row_valid[1] = row_valid1;
    r.row[1] = row_t'(row1);
    r.io_valid[0] = io_valid0;
    r.io[0] = io_t'(io0);
    r.io_valid[1] = io_valid1;
    r.io[1] = io_t'(io1);
    return r;
  endfunction

  // Fuse row 37 in slot 0: a fail read at row 37 lies in the spare row and
  // needs a spare IO
  task automatic case_fuse_row_not_covering();
    repair_t expected;
    $display("case: fail at a fuse-repaired row takes an IO");
    start(0, make_repair(1, 37, 0, 0, 0, 0, 0, 0));
    send(9'd37, 64'h20, "fuse row");
    expected = make_repair(1, 37, 0, 0, 1, 5, 0, 0);
    expect_true(repair == expected && new_spares && !overflow, $sformatf(
                "fuse row: repair %h, expected %h", repair, expected));
    expect_true(fdm_state.sub[0].overflow && !fdm_state.sub[1].overflow,
                "fuse row: RRII must overflow on the fuse row, RIRI must not");
    finish("fuse row");
    expect_true(result_repair[0] == expected && new_spares_vec[0],
                "fuse row: result register differs from the merged repair");
  endtask

  // Fuse IO 12: a fail in IO 12 lies in the spare IO and needs a spare row
  task automatic case_fuse_io_not_covering();
    repair_t expected;
    $display("case: fail in a fuse-repaired IO takes a row");
    start(1, make_repair(0, 0, 0, 0, 0, 0, 1, 12));
    send(9'd200, 64'h1000, "fuse IO");
    expected = make_repair(1, 200, 0, 0, 0, 0, 1, 12);
    expect_true(repair == expected && new_spares && !overflow, $sformatf(
                "fuse IO: repair %h, expected %h", repair, expected));
    expect_true(fdm_state.sub[5].overflow, "fuse IO: IIRR must overflow on the fuse IO");
  endtask

  // Several failing bits take several spares in one step
  task automatic case_several_spares();
    repair_t expected;
    $display("case: one word takes two IOs, or two IOs and a row, in one step");
    start(0, make_repair(1, 3, 1, 4, 0, 0, 0, 0));
    send(9'd10, 64'h0000_0000_0010_0080, "two IOs");
    expected = make_repair(1, 3, 1, 4, 1, 7, 1, 20);
    expect_true(repair == expected && new_spares, $sformatf(
                "two IOs: repair %h, expected %h", repair, expected));

    start(3, '0);
    send(9'd10, 64'h8000_0000_0010_0088, "two IOs and a row");
    expected = make_repair(1, 10, 0, 0, 0, 0, 0, 0);
    expect_true(repair == expected, $sformatf("IIRR word: repair %h, expected %h", repair, expected
                ));
    expect_true(
        fdm_state.sub[5].io_new == 2'b11 && fdm_state.sub[5].row_new == 2'b01 &&
                    !fdm_state.sub[5].overflow,
        "IIRR must take IO 3, IO 7 and row 10 at once");
    expect_true(fdm_state.sub[3].io_new == 2'b01 && fdm_state.sub[3].row_new == 2'b01,
                "IRRI must take IO 3 and row 10 at once");
    expect_true(fdm_state.sub[2].io_new == 2'b00 && fdm_state.sub[2].row_new == 2'b01,
                "RIIR must take row 10 alone");
  endtask

  // Five failing cells on a diagonal need five spares: the fifth word
  // overflows the last sub-analyzer, and the flag shows in the next cycle
  task automatic case_overflow_cycle();
    $display("case: overflow at the exact cycle, held until the clear");
    start(2, '0);
    for (int i = 0; i < 4; i++) begin
      send(row_t'(i + 1), mem_data_t'(1) << (i + 1), "diagonal");
      expect_true(!overflow, $sformatf("overflow after %0d diagonal cells", i + 1));
    end
    fail_valid = 1'b1;
    fail_row   = 9'd5;
    fail_mask  = 64'h20;
    sc_mbist_bira_fail(model_mem, 5, 64'h20);
    @(posedge clk);
    #1;
    expect_true(overflow, "overflow not up in the cycle after the fifth cell");
    expect_true(repair == '0 && !new_spares, "repair not the initial one after the overflow");
    @(negedge clk);
    fail_valid = 1'b0;
    check_model("fifth cell");
    for (int i = 0; i < 20; i++) begin
      send(row_t'(rand64() % 512), mem_data_t'(rand64()) & 64'hff_ffff, "after overflow");
      expect_true(overflow, "overflow fell before the clear");
    end
    repeat (5) @(negedge clk);
    expect_true(overflow, "overflow fell while idle");
    start(2, '0);
    expect_true(!overflow && repair == '0, "clear left the overflow or a repair");
  endtask

  // Reset in mid-traffic, then a word in the first cycle after it. No memory
  // is under analysis after a reset, so that word is flagged and not
  // analyzed. A clear in the first cycle after the reset and a word in the
  // next cycle are taken.
  task automatic case_reset_mid_traffic();
    $display("case: reset in mid-traffic, then a word in the first cycle after it");
    start(1, make_repair(1, 9, 0, 0, 1, 2, 0, 0));
    for (int i = 0; i < 3; i++) send(row_t'(100 + i), mem_data_t'(1) << (i + 8), "before reset");
    fail_valid = 1'b1;
    fail_mem = 2'd1;
    fail_row = 9'd300;
    fail_mask = 64'hf0;
    rst_n = 1'b0;
    @(negedge clk);
    fail_row = 9'd301;
    @(negedge clk);
    expect_true(
        !overflow && repair == '0 && !new_spares && fdm_state == '0 && overflow_vec == '0 &&
                    new_spares_vec == '0 && !u_dut.write_r,
        "reset left analysis state");
    checks_expected = 1'b1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    expect_true(analysis_error, "word in the first cycle after reset not flagged");
    @(negedge clk);
    fail_valid = 1'b0;
    expect_true(fdm_state == '0 && repair == '0, "word without a memory under analysis was taken");
    clear = 1'b1;
    select = 4'b0010;
    repairs[1] = '0;
    @(negedge clk);
    checks_expected = 1'b0;
    clear = 1'b0;
    model_mem = 1;
    sc_mbist_bira_clear(1, 0);
    fail_valid = 1'b1;
    fail_mem   = 2'd1;
    fail_row   = 9'd44;
    fail_mask  = 64'h3;
    sc_mbist_bira_fail(1, 44, 64'h3);
    @(negedge clk);
    fail_valid = 1'b0;
    check_model("first word after the clear");
    expect_true(new_spares, "first word after the clear was not taken");
    finish("after reset");
  endtask

  // Random fail maps of every geometry: for each memory the model runs
  // MATS+ on a memory model with the map and its initial repair. The DUT
  // analyses the four memories in one run, as the compare pipeline gives
  // them: each memory's marker rides with its last fail word or follows it,
  // and the next memory's first word may come in the very next cycle.
  typedef logic [ROW_WIDTH+MEM_DATA_WIDTH-1:0] word_key_t;

  row_t      map_rows      [NUM_MEMS] [$];
  mem_data_t map_masks     [NUM_MEMS] [$];
  repair_t   map_initial   [NUM_MEMS];
  int        map_exhaustive[NUM_MEMS];

  // Build the map of one memory and keep each distinct word once: a repeat
  // is covered or ignored
  task automatic build_map(int mem, int unsigned i);
    longint count;
    int fuse;
    int spares;
    bit seen[word_key_t];
    fuse = (i / MAP_KIND_COUNT) % 3 == 1;
    spares = (i / MAP_KIND_COUNT) % 3 == 2;
    count = sc_mbist_failmap_generate(
        mem,
        int'(i % MAP_KIND_COUNT),
        fuse,
        spares,
        SEED_BASE + longint'(mem) * 1000003 + longint'(i),
        ALG_MATS_PLUS
    );
    if (count < 0) $fatal(1, "fail map %0d of memory %0d could not be built", i, mem);
    map_initial[mem] = repair_t'(sc_mbist_failmap_initial());
    map_rows[mem].delete();
    map_masks[mem].delete();
    for (longint w = 0; w < count; w++) begin
      int m;
      int row;
      int col;
      longint mask;
      int element;
      int op;
      void'(sc_mbist_run_fail(w, m, row, col, mask, element, op));
      if (m != mem) continue;
      if (seen.exists({row_t'(row), mem_data_t'(mask)})) continue;
      seen[{row_t'(row), mem_data_t'(mask)}] = 1'b1;
      map_rows[mem].push_back(row_t'(row));
      map_masks[mem].push_back(mem_data_t'(mask));
    end
    map_exhaustive[mem] = sc_mbist_exhaustive_last(mem, longint'(map_initial[mem]));
    if (map_exhaustive[mem] < 0) $fatal(1, "exhaustive search failed on map %0d", i);
  endtask

  // Drive one cycle with a fail word and a marker of the memory under
  // analysis, either of them optional, and check the analysis after the edge
  task automatic step(bit word, row_t row, mem_data_t mask, bit marker, string where);
    fail_valid = word;
    fail_mem = mem_index_t'(model_mem);
    fail_row = row;
    fail_mask = mask;
    end_valid = marker;
    end_mem = mem_index_t'(model_mem);
    if (word) sc_mbist_bira_fail(model_mem, int'(row), longint'(mask));
    @(negedge clk);
    fail_valid = 1'b0;
    end_valid = 1'b0;
    fail_mem = mem_index_t'(rand64());
    end_mem = mem_index_t'(rand64());
    fail_row = row_t'(rand64());
    fail_mask = mem_data_t'(rand64());
    check_model(where);
  endtask

  task automatic random_maps(int unsigned maps, output int unsigned agree[NUM_MEMS],
                             output int unsigned repairable_maps[NUM_MEMS]);
    string where;
    int words;
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      agree[m] = 0;
      repairable_maps[m] = 0;
    end
    for (int unsigned i = 0; i < maps; i++) begin
      for (int m = 0; m < int'(NUM_MEMS); m++) build_map(m, i);

      // Start the run with every memory selected
      @(negedge clk);
      clear  = 1'b1;
      select = '1;
      for (int m = 0; m < int'(NUM_MEMS); m++) repairs[m] = map_initial[m];
      @(negedge clk);
      clear = 1'b0;

      for (int m = 0; m < int'(NUM_MEMS); m++) begin
        model_mem = m;
        sc_mbist_bira_clear(m, longint'(map_initial[m]));
        where = $sformatf("memory %0d map %0d", m, i);
        words = map_rows[m].size();
        for (int w = 0; w < words; w++) begin
          bit last;
          bit with_marker;
          last = w == words - 1;
          with_marker = last && rand64() % 2 == 0;
          if (rand64() % 8 == 0) step(1'b0, '0, '0, 1'b0, where);
          step(1'b1, map_rows[m][w], map_masks[m][w], with_marker, where);
          if (last && !with_marker) begin
            if (rand64() % 4 == 0) step(1'b0, '0, '0, 1'b0, where);
            step(1'b0, '0, '0, 1'b1, where);
          end
        end
        if (words == 0) step(1'b0, '0, '0, 1'b1, where);
      end

      // Let the last result register be written, then end the run
      @(negedge clk);
      run_end = 1'b1;
      @(negedge clk);
      run_end = 1'b0;
      for (int m = 0; m < int'(NUM_MEMS); m++) begin
        check_result(m, $sformatf("memory %0d map %0d", m, i));
        repairable_maps[m] += map_exhaustive[m];
        if (overflow_vec[m] == !map_exhaustive[m]) begin
          agree[m]++;
        end else begin
          errors++;
          if (errors <= 10)
            $display(
                "ERROR memory %0d map %0d: overflow %0b, exhaustive repairable %0d",
                m,
                i,
                overflow_vec[m],
                map_exhaustive[m]
            );
        end
      end
      if ((i + 1) % 2500 == 0)
        $display(
            "%0d runs of four maps, %0d %0d %0d %0d agree, %0d words checked",
            i + 1,
            agree[0],
            agree[1],
            agree[2],
            agree[3],
            words_checked
        );
    end
  endtask

  // Flip each bit of a held initial repair and expect the parity error until
  // the next clear
  task automatic case_initial_flip();
    repair_t held;
    start(0, make_repair(1, 37, 0, 0, 1, 5, 0, 0));
    held = u_dut.initial_r;
    // The flips change the repair output without a fail word on purpose
    $assertoff;
    checks_expected = 1'b1;
    for (int b = 0; b < REPAIR_WIDTH; b++) begin
      @(negedge clk);
      force u_dut.initial_r = held ^ (repair_t'(1) << b);
      #1;
      expect_true(initial_error === 1'b1, $sformatf(
                  "no parity error with initial bit %0d flipped", b));
      @(negedge clk);
      release u_dut.initial_r;
      force u_dut.initial_r = held;
      #1;
      expect_true(initial_error === 1'b0, $sformatf("parity error after bit %0d was restored", b));
      release u_dut.initial_r;
    end
    repeat (2) @(negedge clk);
    checks_expected = 1'b0;
    $asserton;
    start(0, make_repair(0, 0, 1, 300, 0, 0, 1, 17));
    expect_true(initial_error === 1'b0, "parity error after a clear");
    $display("initial repair: every bit flip raised the parity error");
  endtask

  // Force and release the result register of one memory; a force takes a
  // constant index only
  task automatic force_result(int m, bira_result_t value);
    case (m)
      0: force u_dut.result_r[0] = value;
      1: force u_dut.result_r[1] = value;
      2: force u_dut.result_r[2] = value;
      default: force u_dut.result_r[3] = value;
    endcase
  endtask

  task automatic release_result(int m);
    case (m)
      0: release u_dut.result_r[0];
      1: release u_dut.result_r[1];
      2: release u_dut.result_r[2];
      default: release u_dut.result_r[3];
    endcase
  endtask

  // Flip each bit of the result registers and of the analysis control, and
  // expect the result check or the analysis check while the flip holds
  task automatic case_result_flip();
    bira_result_t held;
    logic [NUM_MEMS-1:0] held_parity;
    logic held_active;
    mem_index_t held_mem;
    start(2, make_repair(1, 7, 0, 0, 0, 0, 1, 9));
    send(9'd40, 64'h8, "before the flips");
    finish("before the flips");
    $assertoff;
    checks_expected = 1'b1;
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      held = u_dut.result_r[m];
      for (int b = 0; b < $bits(bira_result_t); b++) begin
        @(negedge clk);
        force_result(m, held ^ (bira_result_t'(1) << b));
        #1;
        expect_true(result_error === 1'b1, $sformatf(
                    "no result check with memory %0d bit %0d flipped", m, b));
        @(negedge clk);
        release_result(m);
        force_result(m, held);
        #1;
        expect_true(result_error === 1'b0, $sformatf(
                    "result check after memory %0d bit %0d was restored", m, b));
        release_result(m);
      end
    end
    held_parity = u_dut.result_parity_r;
    for (int m = 0; m < int'(NUM_MEMS); m++) begin
      @(negedge clk);
      force u_dut.result_parity_r = held_parity ^ (NUM_MEMS'(1) << m);
      #1;
      expect_true(result_error === 1'b1, $sformatf("no result check with parity %0d flipped", m));
      @(negedge clk);
      release u_dut.result_parity_r;
      force u_dut.result_parity_r = held_parity;
      #1;
      release u_dut.result_parity_r;
    end

    // Flip the analysis control one flop at a time, then put the held value
    // back, because the flops that hold keep a released value. The analysis
    // check is registered, so it shows after the next edge.
    @(negedge clk);
    held_active = u_dut.active_r;
    force u_dut.active_r = !held_active;
    @(posedge clk);
    #1;
    expect_true(analysis_error === 1'b1, "no analysis check with the active flag flipped");
    @(negedge clk);
    release u_dut.active_r;
    force u_dut.active_r = held_active;
    #1;
    release u_dut.active_r;
    for (int b = 0; b < int'(MEM_INDEX_WIDTH); b++) begin
      @(negedge clk);
      held_mem = u_dut.mem_r;
      force u_dut.mem_r = held_mem ^ (mem_index_t'(1) << b);
      @(posedge clk);
      #1;
      expect_true(analysis_error === 1'b1, $sformatf(
                  "no analysis check with memory bit %0d flipped", b));
      @(negedge clk);
      release u_dut.mem_r;
      force u_dut.mem_r = held_mem;
      #1;
      release u_dut.mem_r;
    end
    @(negedge clk);
    force u_dut.restart_r = !u_dut.restart_r;
    @(posedge clk);
    #1;
    expect_true(analysis_error === 1'b1, "no analysis check with the restart flag flipped");
    release u_dut.restart_r;
    @(negedge clk);
    force u_dut.write_r = !u_dut.write_r;
    @(posedge clk);
    #1;
    expect_true(analysis_error === 1'b1, "no analysis check with the result write flipped");
    release u_dut.write_r;
    @(negedge clk);
    force u_dut.control_parity_r = !u_dut.control_parity_r;
    @(posedge clk);
    #1;
    expect_true(analysis_error === 1'b1, "no analysis check with the control parity flipped");
    release u_dut.control_parity_r;
    repeat (2) @(negedge clk);
    checks_expected = 1'b0;
    $asserton;
    $display("result registers and analysis control: every flip raised its check");
  endtask

  // A fail word or a marker of another memory than the one under analysis,
  // and the end of run 1 with a memory under analysis, raise the analysis
  // check. The foreign word is analyzed by no memory. Without the enable
  // nothing is analyzed or checked.
  task automatic case_foreign();
    repair_t held_repair;
    $display("case: fail words and markers of another memory");
    @(negedge clk);
    clear = 1'b1;
    select = 4'b1010;
    repairs[1] = make_repair(0, 0, 0, 0, 1, 3, 0, 0);
    repairs[3] = '0;
    @(negedge clk);
    clear = 1'b0;
    model_mem = 1;
    sc_mbist_bira_clear(1, longint'(repairs[1]));
    @(negedge clk);
    check_model("foreign start");
    held_repair = repair;
    checks_expected = 1'b1;
    fail_valid = 1'b1;
    fail_mem = 2'd3;
    fail_row = 9'd5;
    fail_mask = 64'h1;
    @(posedge clk);
    #1;
    expect_true(analysis_error === 1'b1, "fail word of memory 3 under memory 1 not flagged");
    @(negedge clk);
    fail_valid = 1'b0;
    expect_true(
        repair == held_repair && fdm_state.sub[0].io_new == '0 && fdm_state.sub[0].row_new == '0,
        "fail word of another memory was analyzed");
    end_valid = 1'b1;
    end_mem   = 2'd2;
    @(posedge clk);
    #1;
    expect_true(analysis_error === 1'b1, "marker of memory 2 under memory 1 not flagged");
    @(negedge clk);
    end_valid = 1'b0;
    run_end   = 1'b1;
    @(posedge clk);
    #1;
    expect_true(analysis_error === 1'b1, "run end with memory 3 under analysis not flagged");
    @(negedge clk);
    run_end = 1'b0;
    enable = 1'b0;
    fail_valid = 1'b1;
    fail_mem = 2'd0;
    end_valid = 1'b1;
    end_mem = 2'd0;
    @(posedge clk);
    #1;
    expect_true(analysis_error === 1'b0, "check raised without the enable");
    @(negedge clk);
    fail_valid = 1'b0;
    end_valid = 1'b0;
    enable = 1'b1;
    expect_true(fdm_state.sub[0].io_new == '0 && fdm_state.sub[0].row_new == '0,
                "fail word taken without the enable");
    checks_expected = 1'b0;

    // The marker of memory 2 moved the analysis to memory 3, the next one
    expect_true(u_dut.mem_r == 2'd3 && u_dut.active_r, "analysis did not move to memory 3");
    @(negedge clk);
    expect_true(result_repair[1] == repairs[1] && !overflow_vec[1] && !new_spares_vec[1],
                "result of memory 1 without fails differs from its repair word");
    expect_true(result_repair[0] == repairs[0] && result_repair[2] == repairs[2],
                "result of a memory outside the run differs from its repair word");
    model_mem = 3;
    sc_mbist_bira_clear(3, 0);
    send(9'd17, 64'h0000_0000_0001_0000, "memory 3 after memory 1");
    finish("memory 3 after memory 1");
  endtask

  // Memories outside the selection are skipped, and a marker followed at
  // once by the next memory's fail word lands each word in its own memory
  task automatic case_back_to_back();
    $display("case: last fail of memory 0 and first fail of memory 2 back to back");
    @(negedge clk);
    clear = 1'b1;
    select = 4'b0101;
    repairs[0] = '0;
    repairs[2] = make_repair(1, 100, 0, 0, 0, 0, 0, 0);
    @(negedge clk);
    clear = 1'b0;
    model_mem = 0;
    sc_mbist_bira_clear(0, 0);
    step(1'b1, 9'd3, 64'h10, 1'b0, "memory 0 first");
    step(1'b1, 9'd4, 64'h3, 1'b1, "memory 0 last with marker");
    model_mem = 2;
    sc_mbist_bira_clear(2, longint'(repairs[2]));
    step(1'b1, 9'd100, 64'h1, 1'b0, "memory 2 first at once");
    expect_true(u_dut.mem_r == 2'd2, "analysis skipped to a memory outside the selection");
    step(1'b1, 9'd200, 64'h800, 1'b1, "memory 2 last with marker");
    @(negedge clk);
    expect_true(!u_dut.active_r, "a memory is under analysis after the last marker");
    check_result(0, "memory 0 back to back");
    check_result(2, "memory 2 back to back");
    // RRII takes rows 3 and 4 of memory 0. The fuse row 100 of memory 2
    // overflows RRII there, and RIRI takes IO 0 and row 200.
    expect_true(
        result_repair[0].row_valid == 2'b11 && result_repair[0].io_valid == 2'b00 &&
                    result_repair[2].io_valid == 2'b01 && result_repair[2].io[0] == '0 &&
                    result_repair[2].row_valid == 2'b11 && result_repair[2].row[1] == 9'd200,
        "back-to-back results differ from the expected spares");
  endtask

  initial begin
    int unsigned maps;
    int unsigned agree[NUM_MEMS];
    int unsigned repairable_maps[NUM_MEMS];
    int unsigned total_maps;
    int unsigned total_agree;
    if (!$value$plusargs("maps=%d", maps)) maps = DEFAULT_MAPS;
    total_maps  = 0;
    total_agree = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    expect_true(!overflow && repair == '0 && !new_spares, "outputs after reset");

    case_fuse_row_not_covering();
    case_fuse_io_not_covering();
    case_several_spares();
    case_overflow_cycle();
    case_reset_mid_traffic();
    case_initial_flip();
    case_result_flip();
    case_foreign();
    case_back_to_back();

    $display("%0d runs of one random fail map per memory", maps);
    random_maps(maps, agree, repairable_maps);
    for (int mem = 0; mem < int'(NUM_MEMS); mem++) begin
      $display("memory %0d: %0d of %0d decisions equal the exhaustive search, %0d repairable", mem,
               agree[mem], maps, repairable_maps[mem]);
      total_maps += maps;
      total_agree += agree[mem];
    end

    $display("%0d maps, %0d decisions agree, %0d words checked against the model BIRA", total_maps,
             total_agree, words_checked);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
