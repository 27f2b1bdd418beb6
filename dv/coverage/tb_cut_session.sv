// LBIST session through sc_top on the scan-stitched CUT

`timescale 1ns / 1ps

module tb_cut_session
  import sc_pkg::*;
;

  localparam realtime CLK_HALF = 6.25ns;
  localparam int unsigned LONG_CHAINS = 92;
  localparam int unsigned LONG_LENGTH = 10;
  localparam int unsigned SHORT_LENGTH = 9;
  localparam int unsigned SESSION_LENGTH = LONG_LENGTH;
  localparam int unsigned RESET_LOW_CYCLES = 4;
  localparam int unsigned ACK_DELAY = 5;
  localparam int unsigned REPORT_LIMIT = 8;
  localparam int unsigned FLIP_BIT = 40;
  localparam logic [31:0] TIMING_RESET = 32'h0000_1044;
  localparam int unsigned RUN_RESET_CYCLES = TIMING_RESET[15:8];

  // Register file words and fields
  localparam logic [5:0] WORD_CTRL = 6'h00;
  localparam logic [5:0] WORD_STATUS = 6'h01;
  localparam logic [5:0] WORD_IRQ = 6'h02;
  localparam logic [5:0] WORD_TIMING = 6'h03;
  localparam logic [5:0] WORD_SIGNATURE_LO = 6'h0c;
  localparam logic [5:0] WORD_SIGNATURE_HI = 6'h0d;
  localparam logic [5:0] WORD_PROGRESS = 6'h0e;
  localparam logic [5:0] WORD_VERSION = 6'h0f;
  localparam logic [5:0] WORD_SEED_LO = 6'h10;
  localparam logic [5:0] WORD_SEED_HI = 6'h11;
  localparam logic [5:0] WORD_PATTERNS = 6'h12;
  localparam logic [5:0] WORD_MODE = 6'h13;
  localparam logic [5:0] WORD_MASK = 6'h14;
  localparam logic [5:0] WORD_EXPECT_LO = 6'h15;
  localparam logic [5:0] WORD_EXPECT_HI = 6'h16;
  localparam logic [5:0] WORD_RESULT = 6'h17;

  localparam logic [31:0] CTRL_START = 32'h0000_0001;
  localparam logic [31:0] CTRL_IRQ_EN = 32'h0000_0004;
  localparam logic [31:0] STATUS_BUSY = 32'h0000_0001;
  localparam logic [31:0] STATUS_DONE = 32'h0000_0002;
  localparam logic [31:0] STATUS_FAIL = 32'h0000_0004;
  localparam logic [31:0] STATUS_ABORTED = 32'h0000_0008;
  localparam logic [31:0] STATUS_ALARM = 32'h0000_0010;
  localparam logic [31:0] MODE_ENABLE = 32'h8000_0000;
  localparam logic [31:0] IRQ_DONE = 32'h0000_0001;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam logic [3:0] RESULT_PASS = 4'b0101;
  localparam logic [3:0] RESULT_FAIL = 4'b1001;
  localparam logic [2:0] CAUSE_NONE = 3'd0;
  localparam logic [2:0] CAUSE_MISMATCH = 3'd1;
  localparam logic [1:0] DIAG_NONE = 2'd0;

  typedef len_t lengths_t[NUM_CHAINS];

  function automatic lengths_t cut_lengths();
    lengths_t lengths;
    for (int c = 0; c < NUM_CHAINS; c++)
    lengths[c] = len_t'(c < LONG_CHAINS ? LONG_LENGTH : SHORT_LENGTH);
    return lengths;
  endfunction

  localparam lengths_t CHAIN_LENGTHS = cut_lengths();

  logic               clk;

  // Session files and expected values
  int unsigned        patterns;
  logic        [63:0] seed;
  logic        [63:0] expected;
  slice_t             load_slices      [$];
  slice_t             unload_slices    [$];

  // Pin monitor of the run in progress
  bit                 run_active;
  int unsigned        shifts;
  int unsigned        captures;
  int unsigned        capture_boundary;
  int unsigned        reset_cycles;
  int unsigned        load_errors;
  int unsigned        unload_errors;
  int unsigned        errors;
  logic               held_scan_en;
  logic               held_cut_rst_n;
  slice_t             held_si;
  slice_t             held_so;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  sc_top_if tb_if (.clk(clk));

  `include "sc_top_lbist.svh"

  // Hold the TAP, channel and functional inputs idle
  assign tb_if.tck         = 1'b0;
  assign tb_if.tms         = 1'b1;
  assign tb_if.tdi         = 1'b0;
  assign tb_if.bsr_tdo     = 1'b0;
  assign tb_if.ijtag_so    = '0;
  assign tb_if.chan        = 4'h0;
  assign tb_if.wake_req    = 1'b0;
  assign tb_if.lbist_start = 1'b0;

  // The wrapper holds the CUT reset inactive, as the expected signature assumes
  sc_cut_scan_wrap #(
      .NUM_CHAINS(NUM_CHAINS)
  ) u_cut (
      .i_clk     (tb_if.cut_clk),
      .i_scan_en (tb_if.scan_en),
      .i_chain_si(tb_if.chain_si),
      .o_chain_so(tb_if.chain_so)
  );

  // Acknowledge the quiesce request after a few cycles, drop it with the request
  int unsigned request_cycles;

  always @(posedge clk) begin
    if (!tb_if.quiesce_req) begin
      request_cycles = 0;
      tb_if.quiesce_ack <= #1ns 1'b0;
    end else begin
      if (request_cycles >= ACK_DELAY) tb_if.quiesce_ack <= #1ns 1'b1;
      request_cycles++;
    end
  end

  function automatic void error(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR: %0t: %s", $time, message);
  endfunction

  // Check every CUT pulse of a run against the session files. A pulse is a
  // whole high phase of i_clk, so the pins are sampled 3 ns after each rising
  // edge and the CUT pulse of a cycle sees the values held in the cycle before.
  always @(posedge clk) begin
    int unsigned load;
    int unsigned position;
    #3ns;
    if (run_active && tb_if.cut_clk) begin
      if (held_scan_en) begin
        load     = shifts / SESSION_LENGTH;
        position = shifts % SESSION_LENGTH;
        if (shifts >= load_slices.size()) begin
          error($sformatf(
                "shift pulse %0d past the session's %0d shifts", shifts, load_slices.size()));
        end else begin
          if (held_si !== load_slices[shifts]) begin
            load_errors++;
            error($sformatf(
                  "shift %0d: o_chain_si %032h, loads file %032h",
                  shifts,
                  held_si,
                  load_slices[shifts]
                  ));
          end
          for (int c = 0; c < NUM_CHAINS; c++) begin
            if (load > 0 && position < int'(CHAIN_LENGTHS[c]) &&
                held_so[c] !== unload_slices[shifts][c]) begin
              unload_errors++;
              error($sformatf(
                    "shift %0d: chain %0d unloads %b, good machine %b",
                    shifts,
                    c,
                    held_so[c],
                    unload_slices[shifts][c]
                    ));
            end
          end
        end
        if (held_cut_rst_n !== 1'b1) error($sformatf("o_cut_rst_n low at shift %0d", shifts));
        shifts++;
      end else if (shifts > 0 && shifts < load_slices.size()) begin
        if (shifts % SESSION_LENGTH != 0)
          error($sformatf("capture pulse after shift %0d, inside a load", shifts));
        else if (capture_boundary == shifts)
          error($sformatf("second capture pulse after shift %0d", shifts));
        if (held_cut_rst_n !== 1'b1) error($sformatf("o_cut_rst_n low at capture %0d", captures));
        capture_boundary = shifts;
        captures++;
      end
    end

    // Controlled CUT reset after the flush
    if (run_active && tb_if.cut_rst_n !== 1'b1) begin
      if (shifts < load_slices.size())
        error($sformatf("o_cut_rst_n low after %0d of %0d shifts", shifts, load_slices.size()));
      reset_cycles++;
    end
    held_scan_en   = tb_if.scan_en;
    held_cut_rst_n = tb_if.cut_rst_n;
    held_si        = tb_if.chain_si;
    held_so        = tb_if.chain_so;
  end

  // APB transfer starting just after a rising edge. With the core out of
  // reset a read takes one wait state and a write none.
  task automatic apb_transfer(input bit write, input logic [5:0] word, input logic [31:0] wdata,
                              output logic [31:0] rdata);
    logic        refused;
    int unsigned waits;
    int unsigned expected_waits;
    expected_waits = write ? 0 : 1;
    tb_if.apb_transfer(write, {4'h0, word, 2'b00}, wdata, 4'hf, rdata, refused, waits);
    if (waits != expected_waits)
      error($sformatf("%0d wait states at word %h, expected %0d", waits, word, expected_waits));
    if (refused) error($sformatf("PSLVERR at word %h", word));
  endtask

  task automatic apb_write(input logic [5:0] word, input logic [31:0] data);
    logic [31:0] unused;
    apb_transfer(1'b1, word, data, unused);
  endtask

  task automatic apb_read(input logic [5:0] word, output logic [31:0] data);
    apb_transfer(1'b0, word, 32'h0, data);
  endtask

  task automatic check_word(input logic [5:0] word, input logic [31:0] expected_word,
                            input string name);
    logic [31:0] data;
    apb_read(word, data);
    if (data !== expected_word)
      error($sformatf("%s reads %h, expected %h", name, data, expected_word));
  endtask

  // Read a file of one hex slice per line
  task automatic read_slices(input string file_name, ref slice_t slices[$]);
    int     file;
    slice_t slice;
    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open %s", file_name);
    while ($fscanf(file, "%h\n", slice) == 1) slices.push_back(slice);
    $fclose(file);
  endtask

  // Compare the bench's chain lengths with the stitching file
  task automatic check_stitching(input string file_name);
    int    file;
    string line;
    int    chain;
    int    position;
    int    cells   [NUM_CHAINS];
    file = $fopen(file_name, "r");
    if (file == 0) $fatal(1, "cannot open %s", file_name);
    foreach (cells[c]) cells[c] = 0;
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d", chain, position) != 2 || chain < 0 || chain >= NUM_CHAINS)
        $fatal(1, "bad line in %s: %s", file_name, line);
      cells[chain]++;
    end
    $fclose(file);
    foreach (cells[c])
      if (cells[c] != int'(CHAIN_LENGTHS[c]))
        $fatal(
            1,
            "chain %0d has %0d cells in %s, CHAIN_LENGTHS gives %0d",
            c,
            cells[c],
            file_name,
            CHAIN_LENGTHS[c]
        );
  endtask

  // Run session 0 with the given EXPECT, return after IRQ.DONE
  task automatic run_session(input logic [63:0] expect_value, input logic [3:0] expected_result,
                             input logic [2:0] expected_cause, input string name);
    logic   [31:0] data;
    longint        cycles;
    longint        limit;

    apb_write(WORD_EXPECT_LO, expect_value[31:0]);
    apb_write(WORD_EXPECT_HI, expect_value[63:32]);
    check_word(WORD_EXPECT_LO, expect_value[31:0], "EXPECT_LO");
    check_word(WORD_EXPECT_HI, expect_value[63:32], "EXPECT_HI");

    // Start the run with the interrupt enabled
    shifts           = 0;
    captures         = 0;
    capture_boundary = 0;
    reset_cycles     = 0;
    load_errors      = 0;
    unload_errors    = 0;
    run_active       = 1'b1;
    $display("%s: start, EXPECT %016h", name, expect_value);
    apb_write(WORD_CTRL, CTRL_IRQ_EN | CTRL_START);

    // Wait for the interrupt, within twice the longest session
    limit  = 2 * longint'(patterns + 1) * (2 * SESSION_LENGTH + 2 * 15 + 8) + 10_000;
    cycles = 0;
    while (tb_if.irq !== 1'b1) begin
      @(posedge clk);
      cycles++;
      if (cycles % 8192 == 0) $display("%s: cycle %0d, %0d shifts", name, cycles, shifts);
      if (cycles > limit) $fatal(1, "%s: no interrupt within %0d cycles", name, limit);
    end
    #1ns;
    run_active = 1'b0;
    $display("%s: IRQ after %0d cycles, %0d shift and %0d capture pulses, CUT reset %0d cycles",
             name, cycles, shifts, captures, reset_cycles);

    // Pulses of the session and the controlled CUT reset
    if (shifts != load_slices.size())
      error($sformatf("%s: %0d shift pulses, expected %0d", name, shifts, load_slices.size()));
    if (captures != patterns)
      error($sformatf("%s: %0d capture pulses, expected %0d", name, captures, patterns));
    if (reset_cycles != RUN_RESET_CYCLES)
      error($sformatf(
            "%s: o_cut_rst_n low for %0d cycles, expected RESET_CYCLES = %0d",
            name,
            reset_cycles,
            RUN_RESET_CYCLES
            ));
    if (load_errors != 0 || unload_errors != 0)
      error($sformatf("%s: %0d load and %0d unload mismatches", name, load_errors, unload_errors));

    // Status, result and signature
    apb_read(WORD_STATUS, data);
    $display("%s: STATUS %h", name, data);
    if ((data & (STATUS_BUSY | STATUS_DONE | STATUS_ABORTED | STATUS_ALARM)) != STATUS_DONE)
      error($sformatf("%s: STATUS %h, expected DONE alone of BUSY, DONE, ABORTED, ALARM", name, data
            ));
    if (((data & STATUS_FAIL) != 0) != (expected_result == RESULT_FAIL))
      error($sformatf("%s: STATUS.FAIL is %0d", name, (data & STATUS_FAIL) != 0));
    apb_read(WORD_RESULT, data);
    $display("%s: RESULT %h", name, data);
    if (data[3:0] !== expected_result || data[6:4] !== expected_cause || data[9:8] !== DIAG_NONE)
      error($sformatf(
            "%s: RESULT %h, expected result %b, cause %0d, diag NONE",
            name,
            data,
            expected_result,
            expected_cause
            ));
    apb_read(WORD_SIGNATURE_LO, data);
    if (data !== expected[31:0])
      error($sformatf("%s: SIGNATURE_LO %h, model %h", name, data, expected[31:0]));
    apb_read(WORD_SIGNATURE_HI, data);
    if (data !== expected[63:32])
      error($sformatf("%s: SIGNATURE_HI %h, model %h", name, data, expected[63:32]));
    apb_read(WORD_PROGRESS, data);
    if (data[15:0] !== 16'(patterns) || data[23:16] !== 8'((patterns + 255) / 256 - 1))
      error($sformatf(
            "%s: PROGRESS %h, expected %0d patterns and %0d checkpoints",
            name,
            data,
            patterns,
            (patterns + 255) / 256 - 1
            ));
    if (tb_if.fault !== (expected_result == RESULT_FAIL))
      error($sformatf("%s: o_fault is %b", name, tb_if.fault));

    // Clear the interrupt
    apb_write(WORD_IRQ, IRQ_DONE);
    @(posedge clk);
    #1ns;
    if (tb_if.irq !== 1'b0) error($sformatf("%s: o_irq still high after the IRQ write", name));
  endtask

  initial begin
    string        load_file;
    string        unload_file;
    string        chain_file;
    string        expect_text;
    logic  [63:0] flipped;

    // Give i_rst_n and i_trst_n a falling edge before the first clock edge
    tb_if.rst_n  = 1'b1;
    tb_if.trst_n = 1'b1;
    tb_if.apb_idle();
    tb_if.apb_name = "tb_cut_session";
    run_active     = 1'b0;
    errors         = 0;
    #1ns;
    tb_if.rst_n  = 1'b0;
    tb_if.trst_n = 1'b0;

    // Read the session files
    if (!$value$plusargs(
            "patterns=%d", patterns
        ) || !$value$plusargs(
            "seed=%h", seed
        ) || !$value$plusargs(
            "expect=%s", expect_text
        ) || !$value$plusargs(
            "loads=%s", load_file
        ) || !$value$plusargs(
            "unloads=%s", unload_file
        ) || !$value$plusargs(
            "chains=%s", chain_file
        ))
      $fatal(1, "+patterns, +seed, +expect, +loads, +unloads and +chains are needed");
    if ($sscanf(expect_text, "%h", expected) != 1 || patterns < 1 || patterns > 65536)
      $fatal(1, "bad +expect=%s or +patterns=%0d", expect_text, patterns);
    check_stitching(chain_file);
    read_slices(load_file, load_slices);
    read_slices(unload_file, unload_slices);
    if (load_slices.size() != (patterns + 1) * SESSION_LENGTH ||
        unload_slices.size() != load_slices.size())
      $fatal(
          1,
          "%0d load and %0d unload slices, expected %0d each",
          load_slices.size(),
          unload_slices.size(),
          (patterns + 1) * SESSION_LENGTH
      );
    $display("tb_cut_session: seed %016h, %0d patterns, L = %0d, expected signature %016h", seed,
             patterns, SESSION_LENGTH, expected);

    // Release the resets
    repeat (RESET_LOW_CYCLES) @(posedge clk);
    #1ns;
    tb_if.rst_n  = 1'b1;
    tb_if.trst_n = 1'b1;
    while (tb_if.cut_rst_n !== 1'b1) @(posedge clk);
    @(posedge clk);
    #1ns;

    // Program session 0
    check_word(WORD_VERSION, VERSION_VALUE, "VERSION");
    check_word(WORD_TIMING, TIMING_RESET, "TIMING");
    apb_write(WORD_SEED_LO, seed[31:0]);
    apb_write(WORD_SEED_HI, seed[63:32]);
    apb_write(WORD_PATTERNS, 32'(patterns - 1));
    apb_write(WORD_MODE, MODE_ENABLE | 32'(SESSION_LENGTH));
    apb_write(WORD_MASK, 32'h0);
    check_word(WORD_SEED_LO, seed[31:0], "SEED_LO");
    check_word(WORD_SEED_HI, seed[63:32], "SEED_HI");
    check_word(WORD_PATTERNS, 32'(patterns - 1), "PATTERNS");
    check_word(WORD_MODE, MODE_ENABLE | 32'(SESSION_LENGTH), "MODE");
    check_word(WORD_MASK, 32'h0, "MASK");

    // Run with the model's signature, then with one bit of EXPECT flipped
    run_session(expected, RESULT_PASS, CAUSE_NONE, "pass run");
    flipped = expected ^ (64'd1 << FLIP_BIT);
    run_session(flipped, RESULT_FAIL, CAUSE_MISMATCH, "fail run");

    if (errors != 0) $fatal(1, "tb_cut_session: %0d errors, TEST FAILED", errors);
    $display("tb_cut_session: signature %016h in both runs, PASS then FAIL", expected);
    $display("TEST PASSED");
    $finish;
  end

endmodule
