// Fault-injection campaign testbench

module tb_campaign
  import sc_pkg::*;
  import sc_lbist_pkg::*;
  import sc_model_pkg::*;
  import sc_lbist_model_pkg::*;
  import tb_flip_pkg::*;
  import tb_campaign_pkg::*;
;

  localparam realtime CLK_HALF = 6.25ns;
  localparam int unsigned LONGEST_CHAIN = 12;
  localparam int unsigned POLL_CYCLES = 16;
  localparam int unsigned GOLDEN_LIMIT = 200000;
  localparam int unsigned PROGRESS_FLIPS = 250;
  localparam logic [31:0] CTRL_START = 32'h01;
  localparam logic [31:0] CTRL_IRQ_EN = 32'h04;
  localparam logic [31:0] CTRL_DIAG_EN = 32'h08;
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_ALARM = 4;
  localparam int unsigned READY_LIMIT = 16;

  // Unequal short chains, the longest three at 12 cells
  typedef len_t lengths_t[NUM_CHAINS];

  function automatic lengths_t chain_lengths();
    lengths_t lengths;
    for (int c = 0; c < NUM_CHAINS; c++) lengths[c] = len_t'(5 + (c * 7) % 8);
    lengths[0]   = len_t'(LONGEST_CHAIN);
    lengths[1]   = len_t'(LONGEST_CHAIN);
    lengths[127] = len_t'(LONGEST_CHAIN);
    return lengths;
  endfunction

  localparam lengths_t CHAIN_LENGTHS = chain_lengths();

  logic clk;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  sc_top_if tb_if (.clk(clk));

  `include "sc_top_lbist.svh"

  // No boundary-scan register, no instruments and no channel traffic
  assign tb_if.bsr_tdo = 1'b0;
  assign tb_if.ijtag_so = '0;
  assign tb_if.chan    = 4'h0;

  tb_campaign_cut u_cut (
      .i_clk        (clk),
      .i_cut_clk    (tb_if.cut_clk),
      .i_scan_en    (tb_if.scan_en),
      .i_cut_rst_n  (tb_if.cut_rst_n),
      .i_quiesce_req(tb_if.quiesce_req),
      .i_quiesce_ack(tb_if.quiesce_ack),
      .i_chain_si   (tb_if.chain_si),
      .o_chain_so   (tb_if.chain_so)
  );

  tb_campaign_flip u_flip ();

  // Cycle count, and the first o_irq edge of a traced run
  longint cycle;
  longint irq_cycle;

  initial begin
    cycle     = 0;
    irq_cycle = -1;
  end

  always @(posedge clk) begin
    cycle++;
    if (u_cut.counting && tb_if.irq && irq_cycle < 0) irq_cycle = cycle;
  end

  // Functional side: acknowledge the quiesce request after a delay
  tb_quiesce_ack u_func (
      .i_clk        (clk),
      .i_quiesce_req(tb_if.quiesce_req),
      .o_quiesce_ack(tb_if.quiesce_ack)
  );

  // ------------------------------------------------------------------
  // APB4 requester
  // ------------------------------------------------------------------

  task automatic align();
    @(posedge clk);
    #1ns;
  endtask

  // One transfer from just after an edge to just after the edge that ends it.
  // Transfers run only with the core out of reset, where a read takes one
  // wait state and a write none.
  task automatic apb_transfer(input bit write, input logic [REG_ADDR_WIDTH-1:0] word,
                              input logic [31:0] wdata, output logic [31:0] rdata,
                              output bit error);
    int unsigned waits;
    int unsigned expected_waits;
    tb_if.psel    = 1'b1;
    tb_if.penable = 1'b0;
    tb_if.pwrite  = write;
    tb_if.paddr   = {4'h0, word, 2'b00};
    tb_if.pwdata  = write ? wdata : 32'h0;
    tb_if.pstrb   = write ? 4'hf : 4'h0;
    tb_if.pprot   = 3'h0;
    align();
    tb_if.penable = 1'b1;

    // Sample 1 ns after the falling edge, where a flip of the same edge is
    // already visible, as it is to a requester at the next rising edge
    @(negedge clk);
    #1ns;
    expected_waits = write ? 0 : 1;
    waits = 0;
    while (tb_if.pready !== 1'b1) begin
      if (waits == READY_LIMIT)
        $fatal(1, "campaign: PREADY low for %0d cycles at word %h", waits, word);
      waits++;
      @(negedge clk);
      #1ns;
    end
    // Record a wrong wait count after a flip as a changed outcome
    if (waits != expected_waits) begin
      if (!flipped)
        $fatal(
            1, "campaign: %0d wait states at word %h, expected %0d", waits, word, expected_waits
        );
      wrong_waits = 1'b1;
    end
    rdata = tb_if.prdata;
    error = tb_if.pslverr;
    align();
    tb_if.psel    = 1'b0;
    tb_if.penable = 1'b0;
    tb_if.pwrite  = 1'b0;
  endtask

  task automatic apb_write(input logic [REG_ADDR_WIDTH-1:0] word, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    apb_transfer(1'b1, word, data, rdata, error);
    if (error) $fatal(1, "campaign: APB write %h <= %h refused", word, data);
  endtask

  task automatic apb_read(input logic [REG_ADDR_WIDTH-1:0] word, output logic [31:0] data,
                          output bit error);
    apb_transfer(1'b0, word, 32'h0, data, error);
  endtask

  function automatic logic [REG_ADDR_WIDTH-1:0] session_word(int slot, logic [2:0] offset);
    return LB_SESSION_BASE + REG_ADDR_WIDTH'(SESSION_STRIDE * slot) + REG_ADDR_WIDTH'(offset);
  endfunction

  // ------------------------------------------------------------------
  // Runs
  // ------------------------------------------------------------------

  campaign_args args;
  bit           injected;
  bit           flipped;
  bit           wrong_waits;
  longint       run_start;

  // Core reset, out of the CUT reset, assertions back on
  task automatic core_reset();
    align();
    tb_if.rst_n = 1'b0;
    repeat (4) align();
    tb_if.rst_n = 1'b1;
    repeat (24) align();
    u_dut.u_fault_check.fault_injected = 1'b0;
    $asserton;
  endtask

  task automatic program_run(run_config config_run);
    logic [31:0] ctrl;
    apb_write(LB_TIMING,
              32'(config_run.fall_settle) | (32'(config_run.rise_settle) << 4) |
              (32'(config_run.reset_cycles) << 8));
    apb_write(LB_QUIESCE_TIMEOUT, 32'(config_run.quiesce_timeout));
    apb_write(LB_WATCHDOG, 32'(config_run.watchdog));
    foreach (config_run.sessions[i]) begin
      session_config s;
      s = config_run.sessions[i];
      apb_write(session_word(s.slot, LB_SEED_LO), s.seed[31:0]);
      apb_write(session_word(s.slot, LB_SEED_HI), s.seed[63:32]);
      apb_write(session_word(s.slot, LB_PATTERNS), 32'(s.patterns - 1));
      apb_write(session_word(s.slot, LB_MODE), s.mode_word());
      apb_write(session_word(s.slot, LB_MASK), 32'(s.mask));
      apb_write(session_word(s.slot, LB_EXPECT_LO), s.expected[31:0]);
      apb_write(session_word(s.slot, LB_EXPECT_HI), s.expected[63:32]);
    end
    apb_write(LB_TABLE_TAG, config_run.diag_en ? (32'h100 | 32'(config_run.tag_session)) : 32'h0);
    ctrl = CTRL_IRQ_EN | (config_run.diag_en ? CTRL_DIAG_EN : 32'h0);
    apb_write(LB_CTRL, ctrl);
  endtask

  // The table has no reset, so fill it once to make every process see the same entries
  task automatic program_table();
    random_stream random;
    random = new({args.seed_name, "/table"}, 0);
    apb_write(LB_TABLE_INDEX, 32'h0);
    for (int i = 0; i < TABLE_DEPTH; i++) begin
      apb_write(LB_TABLE_DATA_LO, 32'(random.next()));
      apb_write(LB_TABLE_DATA_HI, 32'(random.next()));
    end
  endtask

  // One run of a configuration, with or without a flip, to the end or the cycle limit
  task automatic run(run_config config_run, bit inject, int target_index, int bit_index, int offset,
                     int limit, observation seen);
    logic [31:0] status;
    logic [31:0] word;
    logic [31:0] high;
    bit error;

    // Reset, program and start
    config_run.apply();
    cut.restart(args.seed_name, longint'(config_run.group));
    u_func.ack_delay = config_run.ack_delay;
    core_reset();
    program_run(config_run);
    trace = seen.trace;
    trace.clear();
    irq_cycle = -1;
    u_cut.counting = 1'b1;
    apb_write(LB_CTRL, CTRL_IRQ_EN | (config_run.diag_en ? CTRL_DIAG_EN : 32'h0) | CTRL_START);
    run_start   = cycle;

    // Flip at the falling edge of the chosen cycle
    injected    = !inject;
    flipped     = 1'b0;
    wrong_waits = 1'b0;
    if (inject) begin
      fork
        begin
          while (cycle < run_start + longint'(offset)) @(posedge clk);
          @(negedge clk);
          u_flip.inject(target_index, bit_index);
          flipped  = 1'b1;
          injected = 1'b1;
        end
      join_none
    end

    // Poll STATUS until the run ends
    forever begin
      apb_read(LB_STATUS, status, error);
      seen.apb_error |= error;
      if (!status[STATUS_BUSY] && injected) break;
      if (cycle - run_start > longint'(limit)) begin
        seen.hang = 1'b1;
        break;
      end
      repeat (POLL_CYCLES) align();
    end
    wait (injected);
    seen.cycles = int'(cycle - run_start);

    // Read the report
    repeat (4) align();
    foreach (seen.result[s]) begin
      apb_read(session_word(s, LB_RESULT), word, error);
      seen.result[s] = word;
      seen.apb_error |= error;
    end
    apb_read(LB_STATUS, word, error);
    seen.status = word;
    seen.apb_error |= error;
    apb_read(LB_SIGNATURE_LO, word, error);
    seen.apb_error |= error;
    apb_read(LB_SIGNATURE_HI, high, error);
    seen.apb_error |= error;
    seen.signature = {high, word};
    seen.fault = tb_if.fault;
    seen.pins = {tb_if.quiesce_req, tb_if.scan_en, tb_if.cut_rst_n};
    seen.apb_waits = wrong_waits;
    u_cut.counting = 1'b0;
  endtask

  // ------------------------------------------------------------------
  // Comparison and classification
  // ------------------------------------------------------------------

  function automatic string differences(observation expected, observation seen);
    string list;
    list = "";
    if (seen.hang) list = {list, ",hang"};
    foreach (seen.result[s])
    if (seen.result[s] !== expected.result[s]) begin
      list = {list, ",result"};
      break;
    end
    if (seen.status !== expected.status) list = {list, ",status"};
    if (seen.signature !== expected.signature) list = {list, ",signature"};
    if (seen.fault !== expected.fault) list = {list, ",fault"};
    if (seen.pins !== expected.pins) list = {list, ",pins"};
    if (seen.trace.shift_pulses != expected.trace.shift_pulses) list = {list, ",shifts"};
    if (seen.trace.capture_pulses != expected.trace.capture_pulses) list = {list, ",captures"};
    if (seen.trace.reset_cycles != expected.trace.reset_cycles) list = {list, ",cut-reset"};
    if (seen.trace.unacked_scan_cycles != expected.trace.unacked_scan_cycles)
      list = {list, ",unacked-scan"};
    if (seen.apb_error) list = {list, ",pslverr"};
    if (seen.apb_waits) list = {list, ",pready"};
    return list.len() == 0 ? "" : list.substr(1, list.len() - 1);
  endfunction

  // Every enabled session reads PASS and the fault line is low
  function automatic bit reported_pass(run_config config_run, observation seen);
    if (seen.hang || seen.fault !== 1'b0) return 1'b0;
    foreach (config_run.sessions[i])
    if (seen.result[config_run.sessions[i].slot][3:0] !== RES_PASS) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit reported_fail(run_config config_run, observation seen);
    if (seen.fault === 1'b1 || seen.status[STATUS_ALARM]) return 1'b1;
    foreach (config_run.sessions[i])
    if (seen.result[config_run.sessions[i].slot][3:0] inside {RES_FAIL, RES_ABORTED}) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string report_text(run_config config_run, observation seen);
    string text;
    text = "";
    foreach (config_run.sessions[i]) begin
      int slot;
      slot = config_run.sessions[i].slot;
      text = {text, i == 0 ? "" : "+", result_name(seen.result[slot][3:0])};
    end
    if (seen.status[STATUS_ALARM]) text = {text, ", alarm"};
    text = {text, seen.fault === 1'b1 ? ", o_fault high" : ", o_fault low"};
    return text;
  endfunction

  function automatic void show(string label, run_config config_run, observation seen);
    $display("  %s: results %h %h %h %h, STATUS %h, SIGNATURE %h, o_fault %b, pins %b", label,
             seen.result[0], seen.result[1], seen.result[2], seen.result[3], seen.status,
             seen.signature, seen.fault, seen.pins);
    $display(
        "  %s: %0d shift and %0d capture pulses, %0d CUT reset cycles, %0d unacknowledged scan cycles, %0d cycles%s",
        label, seen.trace.shift_pulses, seen.trace.capture_pulses, seen.trace.reset_cycles,
        seen.trace.unacked_scan_cycles, seen.cycles, seen.hang ? ", no end" : "");
  endfunction

  // ------------------------------------------------------------------
  // Checks of the flip itself
  // ------------------------------------------------------------------

  // A flipped descriptor bit stays flipped and trips its parity, and a flipped
  // state register leaves its listed values
  task automatic check_flip_mechanism();
    logic [31:0] word;
    bit error;
    int index;

    core_reset();
    u_flip.find("u_lbist.u_regs.u_config.seed_r[3]", index);
    @(negedge clk);
    u_flip.inject(index, 5);
    repeat (6) align();
    apb_read(session_word(3, LB_SEED_LO), word, error);
    if (error || word !== 32'h21)
      $fatal(
          1, "campaign: SEED_LO of session 3 reads %h after the flip of bit 5, expected 21", word
      );
    apb_read(LB_STATUS, word, error);
    if (!word[STATUS_ALARM] || tb_if.fault !== 1'b1)
      $fatal(
          1,
          "campaign: no alarm after a flipped seed bit (STATUS %h, o_fault %b)",
          word,
          tb_if.fault
      );

    core_reset();
    apb_read(LB_STATUS, word, error);
    if (word[STATUS_ALARM] || tb_if.fault !== 1'b0)
      $fatal(1, "campaign: alarm still set after the core reset (STATUS %h)", word);
    u_flip.find("u_lbist.u_seq.state_r", index);
    @(negedge clk);
    u_flip.inject(index, 0);
    repeat (4) align();
    apb_read(LB_STATUS, word, error);
    if (!word[STATUS_ALARM])
      $fatal(1, "campaign: no alarm after a flipped sequencer state (STATUS %h)", word);
    $display("campaign: flip check passed, a flipped seed bit and sequencer state raise the alarm");
  endtask

  // ------------------------------------------------------------------
  // Campaign
  // ------------------------------------------------------------------

  initial begin
    int lengths[NUM_CHAINS];
    int out;
    outcome_tally tally;
    run_config config_run;
    observation golden;
    int golden_cycles;
    int done;

    // Give i_rst_n and i_trst_n a falling edge before the first clock edge, whatever their
    // initial values
    idle_pins(tb_if);
    #1ns;
    drop_resets(tb_if);
    args = new("flips", 200);

    // Model and CUT with the chain lengths of the build
    sc_model_reset();
    for (int c = 0; c < NUM_CHAINS; c++) begin
      lengths[c] = int'(CHAIN_LENGTHS[c]);
      sc_model_set_chain_length(c, lengths[c]);
    end
    cut   = new(lengths);
    trace = new();

    $display("%s", args.describe(u_flip.count()));
    check_flip_mechanism();
    core_reset();
    program_table();

    out = open_results(args, u_flip.count(), '{"report"});
    tally =
        new('{"no_effect", "detected", "alarm", "no_verdict", "hang", "miss", "defective_miss"});
    done = 0;

    for (int group = args.first_group(); group <= args.last_group(); group++) begin

      // Golden run, checked against the model
      config_run = new(args.seed_name, group, lengths);
      golden = new();
      run(config_run, 1'b0, 0, 0, 0, GOLDEN_LIMIT, golden);
      if (args.verbose) begin
        $display("campaign: %s", config_run.describe());
        show("golden", config_run, golden);
      end
      if (differences(config_run.predicted, golden) != "" || irq_cycle < 0) begin
        $display("campaign: %s", config_run.describe());
        show("model", config_run, config_run.predicted);
        show("golden", config_run, golden);
        $fatal(1, "campaign: the golden run of group %0d differs from the model in %s", group,
               differences(config_run.predicted, golden));
      end
      golden_cycles = int'(irq_cycle - run_start);

      // Flips of this configuration
      for (int flip = group * args.per_group; flip < (group + 1) * args.per_group; flip++) begin
        flip_draw drawn;
        observation seen;
        string changed;
        string outcome;
        if (!args.owns(flip)) continue;

        u_flip.draw(args.seed_name, flip, golden_cycles, drawn);
        seen = new();
        run(config_run, 1'b1, drawn.index, drawn.bit_index, drawn.offset,
            2 * golden_cycles + 3 * int'(config_run.watchdog) + 2000, seen);

        // Classify and record
        changed = differences(golden, seen);
        if (seen.hang) outcome = "hang";
        else if (changed == "") outcome = "no_effect";
        else if (reported_pass(config_run, seen)) begin
          outcome = "miss";
          if (config_run.golden_fails()) tally.add("defective_miss");
        end else if (reported_fail(config_run, seen)) begin
          outcome = "detected";
          if (seen.alarm()) tally.add("alarm");
        end else outcome = "no_verdict";
        tally.add(outcome);
        write_result(out, drawn, group, config_run.golden_fails() ? "FAIL" : "PASS", golden_cycles,
                     outcome, changed, '{report_text(config_run, seen)});
        if (args.verbose || outcome == "miss") begin
          $display("campaign: %s", drawn.describe(golden_cycles, outcome, changed));
          if (args.verbose) show("flipped", config_run, seen);
        end

        // Show whether the pins return to functional mode later
        if (args.replay >= 0) begin
          u_cut.counting = 1'b1;
          repeat (2000) align();
          u_cut.counting = 1'b0;
          $display(
              "  2,000 cycles later: o_quiesce_req %b, o_scan_en %b, o_cut_rst_n %b, %0d CUT reset cycles in all",
              tb_if.quiesce_req, tb_if.scan_en, tb_if.cut_rst_n, seen.trace.reset_cycles);
        end
        done++;
        if (done % PROGRESS_FLIPS == 0)
          $display(
              "campaign: %0d of %0d flips, %0d detected, %0d no effect, %0d misses, %0d hangs",
              done,
              args.flips,
              tally.counts["detected"],
              tally.counts["no_effect"],
              tally.counts["miss"],
              tally.counts["hang"]
          );
      end
    end
    $fclose(out);

    $display(
        "campaign: %0d flips: %0d no effect, %0d detected (%0d by the alarm), %0d without a verdict, %0d hangs, %0d misses (%0d on a defective CUT)",
        done, tally.counts["no_effect"], tally.counts["detected"], tally.counts["alarm"],
        tally.counts["no_verdict"], tally.counts["hang"], tally.counts["miss"],
        tally.counts["defective_miss"]);
    $display("CAMPAIGN DONE");
    $finish;
  end

endmodule
