// Redundancy analyzer testbench

module tb_mbist_bira;
  import sc_mbist_pkg::*;
  import sc_mbist_bira_pkg::*;
  import sc_mbist_model_pkg::*;

  localparam int unsigned DEFAULT_MAPS = 10000;
  localparam int MAP_KIND_COUNT = MAP_MIXED + 1;
  localparam longint SEED_BASE = 64'h0000_5c1a_cca0_b1ca;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            clear = 1'b0;
  repair_t         initial_repair = '0;
  logic            fail_valid = 1'b0;
  row_t            fail_row = '0;
  mem_data_t       fail_mask = '0;
  logic            overflow;
  repair_t         repair;
  logic            new_spares;
  logic            initial_error;
  bira_fdm_state_t fdm_state;

  sc_mbist_bira u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_clear     (clear),
      .i_initial   (initial_repair),
      .i_fail_valid(fail_valid),
      .i_fail_row  (fail_row),
      .i_fail_mask (fail_mask),
      .o_overflow  (overflow),
      .o_repair    (repair),
      .o_new_spares(new_spares),
      .o_initial_error(initial_error),
      .o_fdm_state (fdm_state)
  );

  always #6.25 clk = ~clk;

  // Model memory whose analysis the DUT follows
  int          model_mem = 0;
  int unsigned errors = 0;
  longint      words_checked = 0;

  logic [63:0] rng_state = 64'h2545_f491_4f6c_dd1d;

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  // Compare the outputs with the model after every accepted word
  task automatic check_model(string where);
    repair_t expected;
    expected = repair_t'(sc_mbist_bira_repair(model_mem));
    words_checked++;
    if (initial_error !== 1'b0) begin
      errors++;
      if (errors <= 10) $display("ERROR %s: initial repair parity error without a flip", where);
    end
    if (overflow !== 1'(sc_mbist_bira_overflow(model_mem)) || repair !== expected ||
        new_spares !== 1'(sc_mbist_bira_new_spares(model_mem))) begin
      errors++;
      if (errors <= 10)
        $display("ERROR %s: overflow %0b repair %h new %0b, model %0b %h %0b", where, overflow,
                 repair, new_spares, sc_mbist_bira_overflow(model_mem), expected,
                 sc_mbist_bira_new_spares(model_mem));
    end
    for (int a = 0; a < ANALYZERS; a++) begin
      if (fdm_state.sub[a].overflow !== 1'(sc_mbist_bira_analyzer_overflow(model_mem, a))) begin
        errors++;
        if (errors <= 10)
          $display("ERROR %s: sub-analyzer %0d overflow %0b, model %0b", where, a,
                   fdm_state.sub[a].overflow, sc_mbist_bira_analyzer_overflow(model_mem, a));
      end
    end
  endtask

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      errors++;
      $display("ERROR %s", what);
    end
  endtask

  // Start an analysis from an initial repair, in the DUT and the model
  task automatic start(int mem, repair_t initial_word);
    @(negedge clk);
    clear = 1'b1;
    initial_repair = initial_word;
    fail_valid = 1'b0;
    @(negedge clk);
    clear = 1'b0;
    initial_repair = '0;
    model_mem = mem;
    sc_mbist_bira_clear(mem, longint'(initial_word));
    check_model("clear");
  endtask

  // Present one fail word for one cycle and check the result after the edge
  task automatic send(row_t row, mem_data_t mask, string where);
    fail_valid = 1'b1;
    fail_row = row;
    fail_mask = mask;
    sc_mbist_bira_fail(model_mem, int'(row), longint'(mask));
    @(negedge clk);
    fail_valid = 1'b0;
    fail_row = row_t'(rand64());
    fail_mask = mem_data_t'(rand64());
    check_model(where);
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
    expect_true(repair == expected && new_spares && !overflow,
                $sformatf("fuse row: repair %h, expected %h", repair, expected));
    expect_true(fdm_state.sub[0].overflow && !fdm_state.sub[1].overflow,
                "fuse row: RRII must overflow on the fuse row, RIRI must not");
  endtask

  // Fuse IO 12: a fail in IO 12 lies in the spare IO and needs a spare row
  task automatic case_fuse_io_not_covering();
    repair_t expected;
    $display("case: fail in a fuse-repaired IO takes a row");
    start(1, make_repair(0, 0, 0, 0, 0, 0, 1, 12));
    send(9'd200, 64'h1000, "fuse IO");
    expected = make_repair(1, 200, 0, 0, 0, 0, 1, 12);
    expect_true(repair == expected && new_spares && !overflow,
                $sformatf("fuse IO: repair %h, expected %h", repair, expected));
    expect_true(fdm_state.sub[5].overflow, "fuse IO: IIRR must overflow on the fuse IO");
  endtask

  // Several failing bits take several spares in one step
  task automatic case_several_spares();
    repair_t expected;
    $display("case: one word takes two IOs, or two IOs and a row, in one step");
    start(0, make_repair(1, 3, 1, 4, 0, 0, 0, 0));
    send(9'd10, 64'h0000_0000_0010_0080, "two IOs");
    expected = make_repair(1, 3, 1, 4, 1, 7, 1, 20);
    expect_true(repair == expected && new_spares,
                $sformatf("two IOs: repair %h, expected %h", repair, expected));

    start(3, '0);
    send(9'd10, 64'h8000_0000_0010_0088, "two IOs and a row");
    expected = make_repair(1, 10, 0, 0, 0, 0, 0, 0);
    expect_true(repair == expected, $sformatf("IIRR word: repair %h, expected %h", repair,
                                              expected));
    expect_true(fdm_state.sub[5].io_new == 2'b11 && fdm_state.sub[5].row_new == 2'b01 &&
                    !fdm_state.sub[5].overflow, "IIRR must take IO 3, IO 7 and row 10 at once");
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
    fail_row = 9'd5;
    fail_mask = 64'h20;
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

  // Reset in mid-traffic, then a word in the first cycle after it
  task automatic case_reset_mid_traffic();
    $display("case: reset in mid-traffic, then a word in the first cycle after it");
    start(1, make_repair(1, 9, 0, 0, 1, 2, 0, 0));
    for (int i = 0; i < 3; i++) send(row_t'(100 + i), mem_data_t'(1) << (i + 8), "before reset");
    fail_valid = 1'b1;
    fail_row = 9'd300;
    fail_mask = 64'hf0;
    rst_n = 1'b0;
    @(negedge clk);
    fail_row = 9'd301;
    @(negedge clk);
    expect_true(!overflow && repair == '0 && !new_spares && fdm_state == '0,
                "reset left analysis state");
    rst_n = 1'b1;
    model_mem = 1;
    sc_mbist_bira_clear(1, 0);
    fail_row = 9'd44;
    fail_mask = 64'h3;
    sc_mbist_bira_fail(1, 44, 64'h3);
    @(negedge clk);
    fail_valid = 1'b0;
    check_model("first word after reset");
    expect_true(new_spares, "first word after reset was not taken");
  endtask

  // Random fail maps of one geometry: the model runs MATS+ on a memory model
  // with the map and its initial repair, and the DUT analyses its fail words
  typedef logic [ROW_WIDTH+MEM_DATA_WIDTH-1:0] word_key_t;

  task automatic random_maps(int mem, int unsigned maps, output int unsigned agree,
                             output int unsigned repairable_maps);
    longint count;
    repair_t initial_word;
    int exhaustive;
    int fuse;
    int spares;
    int unsigned map_words;
    bit seen[word_key_t];
    agree = 0;
    repairable_maps = 0;
    for (int unsigned i = 0; i < maps; i++) begin
      fuse = (i / MAP_KIND_COUNT) % 3 == 1;
      spares = (i / MAP_KIND_COUNT) % 3 == 2;
      count = sc_mbist_failmap_generate(mem, int'(i % MAP_KIND_COUNT), fuse, spares,
                                        SEED_BASE + longint'(mem) * 1000003 + longint'(i),
                                        ALG_MATS_PLUS);
      if (count < 0) $fatal(1, "fail map %0d of memory %0d could not be built", i, mem);
      initial_word = repair_t'(sc_mbist_failmap_initial());
      start(mem, initial_word);

      // Feed each distinct word once: a repeat is covered or ignored
      seen.delete();
      map_words = 0;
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
        map_words++;
        if (rand64() % 8 == 0) @(negedge clk);
        send(row_t'(row), mem_data_t'(mask), $sformatf("memory %0d map %0d", mem, i));
      end

      exhaustive = sc_mbist_exhaustive_last(mem, longint'(initial_word));
      if (exhaustive < 0) $fatal(1, "exhaustive search failed on map %0d", i);
      repairable_maps += exhaustive;
      if (overflow == !exhaustive) begin
        agree++;
      end else begin
        errors++;
        if (errors <= 10)
          $display("ERROR memory %0d map %0d: overflow %0b, exhaustive repairable %0d", mem, i,
                   overflow, exhaustive);
      end
      if ((i + 1) % 2500 == 0)
        $display("memory %0d: %0d maps, %0d agree, %0d repairable, %0d words checked", mem,
                 i + 1, agree, repairable_maps, words_checked);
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
    for (int b = 0; b < REPAIR_WIDTH; b++) begin
      @(negedge clk);
      force u_dut.initial_r = held ^ (repair_t'(1) << b);
      #1;
      expect_true(initial_error === 1'b1, $sformatf("no parity error with initial bit %0d flipped", b));
      @(negedge clk);
      release u_dut.initial_r;
      force u_dut.initial_r = held;
      #1;
      expect_true(initial_error === 1'b0, $sformatf("parity error after bit %0d was restored", b));
      release u_dut.initial_r;
    end
    repeat (2) @(negedge clk);
    $asserton;
    start(0, make_repair(0, 0, 1, 300, 0, 0, 1, 17));
    expect_true(initial_error === 1'b0, "parity error after a clear");
    $display("initial repair: every bit flip raised the parity error");
  endtask

  initial begin
    int unsigned maps;
    int unsigned agree;
    int unsigned repairable_maps;
    int unsigned total_maps;
    int unsigned total_agree;
    if (!$value$plusargs("maps=%d", maps)) maps = DEFAULT_MAPS;
    total_maps = 0;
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

    for (int mem = 0; mem < int'(NUM_MEMS); mem++) begin
      $display("memory %0d: %0d random fail maps", mem, maps);
      random_maps(mem, maps, agree, repairable_maps);
      $display("memory %0d: %0d of %0d decisions equal the exhaustive search, %0d repairable",
               mem, agree, maps, repairable_maps);
      total_maps += maps;
      total_agree += agree;
    end

    $display("%0d maps, %0d decisions agree, %0d words checked against the model BIRA",
             total_maps, total_agree, words_checked);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
