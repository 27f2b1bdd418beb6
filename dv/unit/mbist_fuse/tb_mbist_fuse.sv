// Fuse loader unit test

module tb_mbist_fuse;

  import sc_mbist_pkg::*;
  import sc_mbist_fuse_pkg::*;
  import sc_mbist_model_pkg::*;

  localparam int unsigned SEED = 32'h0f05_e5ed;
  localparam int unsigned PROGRAMMED_CASES = 40;
  localparam int unsigned MARKER_CASES = 8;
  localparam int unsigned CRC_CASES = 16;
  localparam int unsigned RANDOM_USE_CYCLES = 4000;
  localparam int unsigned LOAD_TIMEOUT = 2000;

  typedef longint repair_set_t[MBIST_NUM_MEMS];
  typedef int record_t[MBIST_FUSE_WORDS];

  logic                        clk;
  logic                        por_n;
  logic                        rst_n;
  logic                        fuse_req;
  fuse_addr_t                  fuse_addr;
  logic                        fuse_valid;
  fuse_word_t                  fuse_rdata;
  fuse_status_e                status;
  logic                        crc_error;
  logic                        stage_write;
  mem_index_t                  stage_mem;
  repair_t                     stage_repair;
  logic         [NUM_MEMS-1:0] staged_valid;
  repair_t                     staged       [  NUM_MEMS];
  logic                        hold_path;
  logic                        apply_staged;
  logic                        soft_write;
  logic         [NUM_MEMS-1:0] soft_select;
  repair_t                     soft_repair  [  NUM_MEMS];
  logic                        staged_error;
  repair_t                     repair       [  NUM_MEMS];
  logic                        parity_error;
  fuse_word_t                  record       [FUSE_WORDS];
  fdm_fuse_t                   fdm_state;

  sc_mbist_fuse u_dut (
      .i_clk         (clk),
      .i_por_n       (por_n),
      .i_rst_n       (rst_n),
      .o_fuse_req    (fuse_req),
      .o_fuse_addr   (fuse_addr),
      .i_fuse_valid  (fuse_valid),
      .i_fuse_rdata  (fuse_rdata),
      .o_status      (status),
      .o_crc_error   (crc_error),
      .i_stage_write (stage_write),
      .i_stage_mem   (stage_mem),
      .i_stage_repair(stage_repair),
      .o_staged_valid(staged_valid),
      .o_staged      (staged),
      .o_staged_error(staged_error),
      .i_hold_path   (hold_path),
      .i_apply_staged(apply_staged),
      .i_soft_write  (soft_write),
      .i_soft_select (soft_select),
      .i_soft_repair (soft_repair),
      .o_repair      (repair),
      .o_parity_error(parity_error),
      .o_record      (record),
      .o_fdm_state   (fdm_state)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  int unsigned checks;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 30) $error("%s", what);
    end
  endtask

  // Fuse box: answers an open request after a random number of wait cycles,
  // with junk on the data lines in every other cycle
  record_t     box;
  int unsigned box_max_wait;
  int unsigned box_wait;
  int unsigned box_reads;
  logic        box_open;
  fuse_addr_t  box_addr;
  logic        box_addr_seen[FUSE_WORDS];

  always_ff @(posedge clk) begin
    fuse_valid <= 1'b0;
    fuse_rdata <= fuse_word_t'($urandom());
    if (!por_n) begin
      box_open <= 1'b0;
      box_wait <= $urandom_range(box_max_wait);
    end else if (fuse_req && !fuse_valid) begin
      if (box_open && fuse_addr != box_addr) begin
        errors++;
        $error("fuse address moved from %0d to %0d before its valid", box_addr, fuse_addr);
      end
      box_open <= 1'b1;
      box_addr <= fuse_addr;
      if (box_wait == 0) begin
        fuse_valid <= 1'b1;
        fuse_rdata <= fuse_word_t'(box[fuse_addr]);
        box_addr_seen[fuse_addr] <= 1'b1;
        box_reads <= box_reads + 1;
        box_open <= 1'b0;
        box_wait <= ($urandom_range(9) == 0) ? $urandom_range(40) : $urandom_range(box_max_wait);
      end else begin
        box_wait <= box_wait - 1;
      end
    end else if (box_open && !fuse_req) begin
      errors++;
      $error("fuse request dropped before its valid");
    end
  end

  // Expected state, updated when the testbench drives a write
  repair_set_t                expected_repair;
  repair_t                    expected_staged       [NUM_MEMS];
  logic        [NUM_MEMS-1:0] expected_staged_valid;
  bit                         monitor_on;
  bit                         injecting;
  bit                         loading;
  int unsigned                record_checks;
  int unsigned                parity_checks;
  repair_t                    repair_q              [NUM_MEMS];

  function automatic longint random_repair(int mem);
    return sc_mbist_repair_make(
        $urandom_range(
            1
        ),
        $urandom_range(
            sc_mbist_rows(mem) - 1
        ),
        $urandom_range(
            1
        ),
        $urandom_range(
            sc_mbist_rows(mem) - 1
        ),
        $urandom_range(
            1
        ),
        $urandom_range(
            sc_mbist_width(mem) - 1
        ),
        $urandom_range(
            1
        ),
        $urandom_range(
            sc_mbist_width(mem) - 1)
    );
  endfunction

  // Check the repair words, staged words and record at every falling edge
  always @(negedge clk) begin
    if (monitor_on) begin
      record_t model_record;
      repair_set_t current;
      bit stable;
      stable = 1'b1;
      for (int m = 0; m < MBIST_NUM_MEMS; m++) begin
        current[m] = longint'(repair[m]);
        stable &= repair[m] == repair_q[m];
        repair_q[m] = repair[m];
      end
      if (status == FUSE_READING) begin
        for (int m = 0; m < MBIST_NUM_MEMS; m++) begin
          check(repair[m] === '0, $sformatf("repair word %0d is %h while reading", m, repair[m]));
        end
      end else if (!injecting && !loading) begin
        for (int m = 0; m < MBIST_NUM_MEMS; m++) begin
          check(repair[m] === repair_t'(expected_repair[m]), $sformatf(
                "repair word %0d is %h, expected %h", m, repair[m], expected_repair[m]));
        end
      end
      if (!injecting) begin
        check(parity_error === 1'b0, "parity error without a flipped bit");
        check(staged_error === 1'b0, "staged parity error without a flipped bit");
        parity_checks++;
      end
      for (int m = 0; m < MBIST_NUM_MEMS; m++) begin
        check(staged_valid[m] === expected_staged_valid[m], $sformatf(
              "staged valid %0d is %b, expected %b", m, staged_valid[m], expected_staged_valid[m]));
        if (expected_staged_valid[m]) begin
          check(staged[m] === expected_staged[m], $sformatf(
                "staged word %0d is %h, expected %h", m, staged[m], expected_staged[m]));
        end
      end

      // The record CRC follows a change of the repair words one cycle later
      sc_mbist_fuse_build(current, model_record);
      for (int k = 0; k < MBIST_FUSE_WORDS; k++) begin
        if (stable || k != MBIST_FUSE_WORDS - 1) begin
          check(record[k] === fuse_word_t'(model_record[k]), $sformatf(
                "record word %0d is %h, model %h", k, record[k], model_record[k]));
        end
      end
      if (stable) record_checks++;
    end
  end

  // Drive just after the falling edge, where the monitor has already run
  task automatic tick(int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      #1;
    end
  endtask

  task automatic idle_inputs();
    stage_write  = 1'b0;
    stage_mem    = '0;
    stage_repair = repair_t'({$urandom(), $urandom()});
    hold_path    = 1'b0;
    apply_staged = 1'b0;
    soft_write   = 1'b0;
    soft_select  = NUM_MEMS'($urandom());
    for (int m = 0; m < NUM_MEMS; m++) soft_repair[m] = repair_t'({$urandom(), $urandom()});
  endtask

  // Power on with a record in the box and check the load against the model
  task automatic power_on(input record_t words, input string name, input bit core_reset_mid = 0,
                          input bit write_mid = 0);
    repair_set_t parsed;
    int model_status;
    int unsigned cycles;
    monitor_on = 1'b0;
    box = words;
    for (int k = 0; k < FUSE_WORDS; k++) box_addr_seen[k] = 1'b0;
    box_reads = 0;
    idle_inputs();
    por_n = 1'b0;
    rst_n = 1'b0;
    tick($urandom_range(2, 5));
    por_n = 1'b1;
    rst_n = 1'b1;

    // The request rises in the first cycle after the reset
    tick();
    check(fuse_req === 1'b1 && fuse_addr === '0, $sformatf("%s: no request after power-on", name));
    check(status === FUSE_READING, $sformatf("%s: status %s while reading", name, status.name()));

    model_status = sc_mbist_fuse_parse(words, parsed);
    for (int m = 0; m < MBIST_NUM_MEMS; m++) expected_repair[m] = 0;
    expected_staged_valid = '0;
    for (int m = 0; m < NUM_MEMS; m++) repair_q[m] = repair[m];
    monitor_on = 1'b1;
    loading = 1'b1;

    cycles = 0;
    while (status == FUSE_READING && cycles < LOAD_TIMEOUT) begin
      // Core reset alone, or writes that must wait for the load
      if (core_reset_mid && cycles == 9) rst_n = 1'b0;
      if (core_reset_mid && cycles == 14) rst_n = 1'b1;
      if (write_mid && cycles == 12) begin
        hold_path  = 1'b1;
        soft_write  = 1'b1;
        soft_select = '1;
        for (int m = 0; m < NUM_MEMS; m++) soft_repair[m] = repair_t'(random_repair(m));
      end
      if (write_mid && cycles == 13) begin
        apply_staged = 1'b1;
        soft_write   = 1'b0;
      end
      if (write_mid && cycles == 14) idle_inputs();
      // The repair words change in the edge that ends the read
      tick();
      cycles++;
    end
    rst_n = 1'b1;
    idle_inputs();
    check(status !== FUSE_READING, $sformatf("%s: no result after %0d cycles", name, cycles));
    for (int m = 0; m < MBIST_NUM_MEMS; m++) expected_repair[m] = parsed[m];
    loading = 1'b0;
    tick();

    check(int'(status) == model_status, $sformatf(
          "%s: status %s, model %0d", name, status.name(), model_status));
    check(crc_error === (model_status == int'(FUSE_CRC_ERROR)), $sformatf(
          "%s: CRC error %b", name, crc_error));
    check(fuse_req === 1'b0, $sformatf("%s: request after the result", name));
    if (words[0] != FUSE_MARKER_PROGRAMMED) begin
      check(box_reads == 1, $sformatf(
            "%s: %0d words read past a marker %h", name, box_reads, words[0]));
    end else begin
      check(box_reads == FUSE_WORDS, $sformatf("%s: %0d words read", name, box_reads));
    end
    $display("%s: status %s after %0d cycles, %0d words read", name, status.name(), cycles,
             box_reads);
  endtask

  // Flip one staged flop, a pending flag or a bit of a staged word, and
  // expect the staged parity error until an apply writes every pending flag
  task automatic inject_staged(input bit flag);
    logic [NUM_MEMS-1:0] valid_flipped;
    repair_t [NUM_MEMS-1:0] words_flipped;
    int mem;
    int bit_index;
    mem = $urandom_range(NUM_MEMS - 1);
    bit_index = $urandom_range(REPAIR_WIDTH - 1);
    valid_flipped = staged_valid;
    for (int m = 0; m < NUM_MEMS; m++) words_flipped[m] = staged[m];
    if (flag) valid_flipped[mem] = ~valid_flipped[mem];
    else words_flipped[mem][bit_index] = ~words_flipped[mem][bit_index];
    injecting = 1'b1;
    if (flag) force u_dut.staged_valid_r = valid_flipped;
    else force u_dut.staged_r = words_flipped;
    expected_staged_valid = valid_flipped;
    for (int m = 0; m < NUM_MEMS; m++) expected_staged[m] = words_flipped[m];
    tick();
    check(staged_error === 1'b1, $sformatf(
          "no staged parity error with %s of memory %0d flipped",
          flag ? "the pending flag" : $sformatf("bit %0d of the staged word", bit_index),
          mem
          ));
    if (flag) release u_dut.staged_valid_r;
    else release u_dut.staged_r;
    tick(2);
    check(staged_error === 1'b1, "staged parity error cleared without a write");
    apply(1'b1);
    tick();
    idle_inputs();
    tick();
    injecting = 1'b0;
    tick();
    $display("staged parity: %s of memory %0d flipped, error raised and cleared by an apply",
             flag ? "pending flag" : $sformatf("bit %0d of the word", bit_index), mem);
  endtask

  function automatic record_t programmed_record();
    repair_set_t words;
    record_t result;
    for (int m = 0; m < MBIST_NUM_MEMS; m++) words[m] = random_repair(m);
    sc_mbist_fuse_build(words, result);
    return result;
  endfunction

  // Writes while the path is held or not, checked by the monitor
  task automatic stage(input int mem, input longint value);
    stage_write = 1'b1;
    stage_mem = mem_index_t'(mem);
    stage_repair = repair_t'(value);
    if (rst_n) begin
      expected_staged[mem] = repair_t'(value);
      expected_staged_valid[mem] = 1'b1;
    end
  endtask

  task automatic apply(input bit hold);
    hold_path = hold;
    apply_staged = 1'b1;
    if (hold) begin
      for (int m = 0; m < NUM_MEMS; m++) begin
        if (expected_staged_valid[m]) expected_repair[m] = longint'(expected_staged[m]);
      end
      expected_staged_valid = '0;
    end
  endtask

  // Only the memories of the verify selection take their soft repair word
  task automatic soft_repair_write(input bit hold, input logic [NUM_MEMS-1:0] select = '1);
    hold_path   = hold;
    soft_write  = 1'b1;
    soft_select = select;
    for (int m = 0; m < NUM_MEMS; m++) begin
      soft_repair[m] = repair_t'(random_repair(m));
      if (hold && select[m]) expected_repair[m] = longint'(soft_repair[m]);
    end
  endtask

  task automatic core_reset(input int cycles);
    rst_n = 1'b0;
    expected_staged_valid = '0;
    tick(cycles);
    rst_n = 1'b1;
  endtask

  // Flip one repair flop and expect the parity error, also through a core
  // reset; a soft write with the path held then clears it
  task automatic inject_parity(input bit during_core_reset);
    repair_t [NUM_MEMS-1:0] flipped;
    int mem;
    int bit_index;
    string where;
    where = during_core_reset ? "in a core reset" : "in use";
    mem = $urandom_range(NUM_MEMS - 1);
    bit_index = $urandom_range(REPAIR_WIDTH - 1);
    for (int m = 0; m < NUM_MEMS; m++) flipped[m] = repair[m];
    flipped[mem][bit_index] = ~flipped[mem][bit_index];
    injecting = 1'b1;
    if (during_core_reset) rst_n = 1'b0;
    force u_dut.repair_r = flipped;
    tick();
    check(parity_error === 1'b1, $sformatf(
          "no parity error with bit %0d of repair word %0d flipped%s",
          bit_index,
          mem,
          during_core_reset ? " in a core reset" : ""
          ));
    check(repair[mem] !== repair_t'(expected_repair[mem]), "injected flip not visible");
    tick(3);
    check(parity_error === 1'b1, "parity error did not hold while the bit stays flipped");
    release u_dut.repair_r;
    if (during_core_reset) begin
      expected_staged_valid = '0;
      rst_n = 1'b1;
    end
    tick();
    check(parity_error === 1'b1, "parity error cleared without a write");
    soft_repair_write(1'b1);
    tick();
    idle_inputs();
    tick();
    injecting = 1'b0;
    tick();
    $display("parity: bit %0d of repair word %0d flipped %s, error raised and cleared by a write",
             bit_index, mem, where);
  endtask

  initial begin
    record_t words;
    int unsigned seed;
    seed = SEED;
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    record_checks = 0;
    parity_checks = 0;
    monitor_on = 1'b0;
    injecting = 1'b0;
    loading = 1'b0;
    por_n = 1'b0;
    rst_n = 1'b0;
    box_max_wait = 0;
    idle_inputs();
    tick(2);

    // Blank box: no repair, no error, no word read past the marker
    for (int k = 0; k < FUSE_WORDS; k++) words[k] = $urandom_range(16'hffff);
    words[0] = FUSE_MARKER_BLANK;
    power_on(words, "blank box");
    check(status === FUSE_BLANK, "blank box not reported blank");

    // Programmed records, first without and then with wait cycles
    for (int unsigned c = 0; c < PROGRAMMED_CASES; c++) begin
      box_max_wait = (c < 4) ? 0 : $urandom_range(1, 12);
      power_on(programmed_record(), $sformatf("programmed %0d, waits up to %0d", c, box_max_wait),
               c % 5 == 3, c % 7 == 2);
      check(status === FUSE_LOADED, "programmed record not loaded");
    end

    // Corrupt marker
    for (int unsigned c = 0; c < MARKER_CASES; c++) begin
      words = programmed_record();
      if (c < 4) words[0] = FUSE_MARKER_PROGRAMMED ^ (1 << $urandom_range(15));
      else words[0] = $urandom_range(1, 16'hffff);
      if (words[0] == FUSE_MARKER_PROGRAMMED) words[0] = 16'h0001;
      power_on(words, $sformatf("marker %h", words[0]));
      check(status === FUSE_CRC_ERROR && crc_error === 1'b1, "corrupt marker not flagged");
    end

    // CRC mismatch from one flipped bit in a data or CRC word
    for (int unsigned c = 0; c < CRC_CASES; c++) begin
      int word_index;
      int bit_index;
      words = programmed_record();
      word_index = (c == 0) ? MBIST_FUSE_WORDS - 1 : $urandom_range(1, MBIST_FUSE_WORDS - 1);
      bit_index = $urandom_range(15);
      words[word_index] ^= 1 << bit_index;
      power_on(words, $sformatf("bit %0d of word %0d flipped", bit_index, word_index));
      check(status === FUSE_CRC_ERROR && crc_error === 1'b1, "CRC mismatch not flagged");
    end

    // Use after a programmed load
    box_max_wait = 3;
    power_on(programmed_record(), "use phase");

    // Staged writes wait for an apply with the path held
    for (int m = 0; m < NUM_MEMS; m++) begin
      stage(m, random_repair(m));
      tick();
    end
    idle_inputs();
    tick(2);
    apply(1'b0);
    tick();
    idle_inputs();
    tick();
    check(staged_valid == '1, "apply without the path took the staged words");
    apply(1'b1);
    tick();
    idle_inputs();
    tick(2);
    $display("staged writes applied with the path held");

    // A soft write needs the path and writes only the selected memories
    soft_repair_write(1'b0);
    tick();
    idle_inputs();
    soft_repair_write(1'b1);
    tick();
    idle_inputs();
    tick(2);
    for (int m = 0; m < NUM_MEMS; m++) begin
      soft_repair_write(1'b1, NUM_MEMS'(1 << m));
      tick();
      idle_inputs();
      tick();
    end
    soft_repair_write(1'b1, 4'b0101);
    tick();
    idle_inputs();
    tick(2);
    $display("soft repair written to the selected memories");

    // Core reset alone keeps the repair words and drops the staged ones
    stage(1, random_repair(1));
    tick();
    stage(3, random_repair(3));
    tick();
    idle_inputs();
    core_reset(4);
    stage(2, random_repair(2));
    tick();
    idle_inputs();
    apply(1'b1);
    tick();
    idle_inputs();
    tick(2);
    $display("core reset: repair words kept, staged words dropped");

    // Parity errors in use and in a core reset
    for (int i = 0; i < 6; i++) inject_parity(i % 2 == 1);

    // Staged parity errors, with and without a pending word
    for (int i = 0; i < 8; i++) begin
      if (i % 2 == 0) stage($urandom_range(NUM_MEMS - 1), random_repair($urandom_range(NUM_MEMS - 1)));
      tick();
      idle_inputs();
      tick();
      inject_staged(i < 4);
    end

    // Random use
    for (int unsigned cycle = 0; cycle < RANDOM_USE_CYCLES; cycle++) begin
      int pick;
      idle_inputs();
      pick = $urandom_range(99);
      if (pick < 20)
        stage($urandom_range(NUM_MEMS - 1), random_repair($urandom_range(NUM_MEMS - 1)));
      if (pick >= 20 && pick < 28) apply($urandom_range(1));
      if (pick >= 28 && pick < 32) soft_repair_write($urandom_range(1), NUM_MEMS'($urandom()));
      if (pick >= 32 && pick < 36) hold_path = 1'b1;
      // Stage and apply in one cycle: the apply takes the older word
      if (pick >= 36 && pick < 41) begin
        apply(1'b1);
        stage($urandom_range(NUM_MEMS - 1), random_repair($urandom_range(NUM_MEMS - 1)));
      end
      // Apply and soft write in one cycle: the soft write wins
      if (pick >= 41 && pick < 44) begin
        apply(1'b1);
        soft_repair_write(1'b1, NUM_MEMS'($urandom()));
      end
      if (pick == 99) begin
        core_reset($urandom_range(1, 3));
        continue;
      end
      tick();
      if (cycle % 1000 == 0) $display("random use: cycle %0d, %0d errors", cycle, errors);
    end
    idle_inputs();
    tick(3);

    $display("%0d checks, %0d record checks, %0d parity checks, %0d errors", checks, record_checks,
             parity_checks, errors);
    if (record_checks < 1000 || parity_checks < 1000) begin
      $error("too few record or parity checks to judge");
      errors++;
    end
    if (errors != 0) $fatal(1, "fuse loader test failed with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
