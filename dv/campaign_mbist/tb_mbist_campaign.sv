// Memory BIST fault-injection campaign testbench

module tb_mbist_campaign
  import sc_pkg::*;
  import sc_mbist_pkg::*;
  import sc_mbist_regs_pkg::*;
  import sc_mbist_model_pkg::*;
  import tb_flip_pkg::*;
  import tb_mbist_campaign_pkg::*;
;

  localparam realtime CLK_HALF = 6.25ns;
  localparam int unsigned POLL_CYCLES = 16;
  localparam int unsigned READY_LIMIT = 16;
  localparam int unsigned GOLDEN_LIMIT = 400000;
  localparam int unsigned PROGRESS_FLIPS = 100;
  localparam int unsigned START_PULSE = 4;
  localparam logic [3:0] APB_PAGE_MBIST = 4'h1;

  logic clk;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  sc_top_if tb_if (.clk(clk));

  // Memory BIST pins
  logic                      por_n;
  logic                      mbist_start;
  mem_req_t                  mem_test_req;
  logic       [NUM_MEMS-1:0] mem_test_select;
  mem_data_t  [NUM_MEMS-1:0] mem_test_rdata;
  repair_t    [NUM_MEMS-1:0] mem_repair;
  logic                      fuse_req;
  fuse_addr_t                fuse_addr;
  logic                      fuse_valid;
  fuse_word_t                fuse_rdata;

  sc_top u_dut (
      .i_clk            (clk),
      .i_por_n          (por_n),
      .i_mbist_start    (mbist_start),
      .o_mem_test_req   (mem_test_req),
      .o_mem_test_select(mem_test_select),
      .i_mem_test_rdata (mem_test_rdata),
      .o_mem_repair     (mem_repair),
      .o_fuse_req       (fuse_req),
      .o_fuse_addr      (fuse_addr),
      .i_fuse_valid     (fuse_valid),
      .i_fuse_rdata     (fuse_rdata),
      `include "sc_top_ports.svh"
  );

  // No boundary-scan register, no instruments, no channel traffic and a quiet CUT
  assign tb_if.bsr_tdo  = 1'b0;
  assign tb_if.ijtag_so = '0;
  assign tb_if.chan     = 4'h0;
  assign tb_if.chain_so = '0;

  tb_mbist_campaign_mem u_mem (
      .i_clk        (clk),
      .i_cut_clk    (tb_if.cut_clk),
      .i_rst_n      (tb_if.rst_n),
      .i_por_n      (por_n),
      .i_quiesce_ack(tb_if.quiesce_ack),
      .i_test_req   (mem_test_req),
      .i_test_select(mem_test_select),
      .o_test_rdata (mem_test_rdata),
      .i_repair     (mem_repair),
      .i_fuse_req   (fuse_req),
      .i_fuse_addr  (fuse_addr),
      .o_fuse_valid (fuse_valid),
      .o_fuse_rdata (fuse_rdata)
  );

  tb_mbist_campaign_flip u_flip ();

  // Cycle count, and the first o_irq edge of a traced run
  longint cycle;
  longint irq_cycle;

  initial begin
    cycle     = 0;
    irq_cycle = -1;
  end

  always @(posedge clk) begin
    cycle++;
    if (u_mem.counting && tb_if.irq && irq_cycle < 0) irq_cycle = cycle;
  end

  // Functional side: acknowledge the quiesce request after a delay
  tb_quiesce_ack u_func (
      .i_clk        (clk),
      .i_quiesce_req(tb_if.quiesce_req),
      .o_quiesce_ack(tb_if.quiesce_ack)
  );

  // ------------------------------------------------------------------
  // APB4 requester on the memory BIST page
  // ------------------------------------------------------------------

  bit flipped;
  bit wrong_waits;

  task automatic align();
    @(posedge clk);
    #1ns;
  endtask

  // One transfer from just after an edge to just after the edge that ends
  // it. A read takes one wait state and a write none.
  task automatic apb_transfer(input bit write, input mb_word_t word, input logic [31:0] wdata,
                              output logic [31:0] rdata, output bit error);
    int unsigned waits;
    int unsigned expected_waits;
    tb_if.psel    = 1'b1;
    tb_if.penable = 1'b0;
    tb_if.pwrite  = write;
    tb_if.paddr   = {APB_PAGE_MBIST, word, 2'b00};
    tb_if.pwdata  = write ? wdata : 32'h0;
    tb_if.pstrb   = write ? 4'hf : 4'h0;
    tb_if.pprot   = 3'h0;
    align();
    tb_if.penable = 1'b1;

    // Sample 1 ns after the falling edge, as the LBIST campaign does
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

  task automatic apb_write(input mb_word_t word, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    apb_transfer(1'b1, word, data, rdata, error);
    if (error) $fatal(1, "campaign: APB write %h <= %h refused", word, data);
  endtask

  task automatic apb_read(input mb_word_t word, output logic [31:0] data, output bit error);
    apb_transfer(1'b0, word, 32'h0, data, error);
  endtask

  // ------------------------------------------------------------------
  // Runs
  // ------------------------------------------------------------------

  campaign_args args;
  bit           injected;
  longint       run_start;
  int           memories  [NUM_MEMS];

  // Power-on and core reset, assertions back on
  task automatic power_on();
    align();
    por_n       = 1'b0;
    tb_if.rst_n = 1'b0;
    mbist_start = 1'b0;
    repeat (4) align();
    por_n       = 1'b1;
    tb_if.rst_n = 1'b1;
    repeat (4) align();
    u_dut.u_fault_check.fault_injected = 1'b0;
    $asserton;
  endtask

  // Write the configuration; the fuse record loads meanwhile
  task automatic program_run(run_config config_run);
    logic [31:0] word;
    word = '0;
    word[MB_CONFIG_SELECT+:NUM_MEMS] = NUM_MEMS'(config_run.mem_select);
    word[MB_CONFIG_ALGORITHM+:3] = 3'(config_run.algorithm);
    word[MB_CONFIG_BACKGROUND+:2] = 2'(config_run.background);
    word[MB_CONFIG_ROW_FAST] = config_run.row_fast;
    word[MB_CONFIG_ADDR_DOWN] = config_run.addr_down;
    word[MB_CONFIG_REPAIR_EN] = config_run.repair_en;
    apb_write(MB_CONFIG, word);
    apb_write(MB_RETENTION, 32'(config_run.retention));
    apb_write(MB_WATCHDOG, 32'(config_run.watchdog));
    apb_write(MB_QUIESCE_TIMEOUT, 32'(config_run.quiesce_timeout));
    if (config_run.algorithm == ALG_USER) begin
      apb_write(MB_USER_COUNT, 32'(config_run.user_count));
      for (int e = 0; e < config_run.user_count; e++)
      apb_write(MB_USER_ELEMENT + mb_word_t'(e), 32'(config_run.user_elements[e]));
    end
    foreach (config_run.staged[m]) begin
      if (config_run.staged[m]) begin
        apb_write(MB_REPAIR + mb_word_t'(2 * m), config_run.staged_repair[m][31:0]);
        apb_write(MB_REPAIR + mb_word_t'(2 * m + 1), 32'(config_run.staged_repair[m][33:32]));
      end
    end
    word = '0;
    word[MB_CTRL_IRQ_EN] = 1'b1;
    apb_write(MB_CTRL, word);
  endtask

  // One run of a configuration, with or without a flip, to the end or the cycle limit
  task automatic run(run_config config_run, bit inject, int target_index, int bit_index, int offset,
                     int limit, observation seen);
    logic [31:0] status;
    logic [31:0] word;
    logic [31:0] high;
    bit error;

    // Power on with the defects and the fuse record, program and start
    config_run.load(memories);
    foreach (config_run.fuse_words[k]) u_mem.fuse_words[k] = config_run.fuse_words[k];
    u_mem.fuse_wait  = config_run.fuse_wait;
    u_func.ack_delay = config_run.ack_delay;
    power_on();
    program_run(config_run);
    u_mem.ops = 0;
    u_mem.stray_selects = 0;
    irq_cycle = -1;
    u_mem.counting = 1'b1;
    if (config_run.by_pin) begin
      mbist_start = 1'b1;
      run_start   = cycle;
    end else begin
      word = '0;
      word[MB_CTRL_IRQ_EN] = 1'b1;
      word[MB_CTRL_START] = 1'b1;
      apb_write(MB_CTRL, word);
      run_start = cycle;
    end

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
    repeat (START_PULSE) align();
    mbist_start = 1'b0;
    forever begin
      repeat (POLL_CYCLES) align();
      apb_read(MB_STATUS, status, error);
      seen.apb_error |= error;
      if (!status[MB_STATUS_BUSY] && injected) break;
      if (cycle - run_start > longint'(limit)) begin
        seen.hang = 1'b1;
        break;
      end
    end
    wait (injected);
    seen.cycles = int'(cycle - run_start);

    // Read the report
    repeat (4) align();
    foreach (seen.result[m]) begin
      apb_read(MB_RESULT + mb_word_t'(m), word, error);
      seen.result[m] = word;
      seen.apb_error |= error;
      apb_read(MB_FAIL_COUNT + mb_word_t'(m), word, error);
      seen.fail_count[m] = word;
      seen.apb_error |= error;
      apb_read(MB_REPAIR + mb_word_t'(2 * m), word, error);
      seen.apb_error |= error;
      apb_read(MB_REPAIR + mb_word_t'(2 * m + 1), high, error);
      seen.apb_error |= error;
      seen.repair_reg[m] = {high, word};
      seen.repair_pin[m] = 64'(mem_repair[m]);
    end
    apb_read(MB_STATUS, word, error);
    seen.status = word;
    seen.apb_error |= error;
    seen.fault = tb_if.fault;
    seen.irq = tb_if.irq;
    seen.ops = u_mem.ops;
    seen.stray_selects = u_mem.stray_selects;
    u_mem.counting = 1'b0;
    if (wrong_waits) seen.apb_error = 1'b1;
  endtask

  // ------------------------------------------------------------------
  // Comparison and classification
  // ------------------------------------------------------------------

  localparam logic [31:0] STATUS_ALARM = 32'h1 << MB_STATUS_ALARM;
  localparam logic [31:0] STATUS_MEM = 32'h3 << MB_STATUS_MEM;

  // Values that form the reported outcome: the results, the repair words
  // with their pending flags, the fault line and the alarm
  function automatic string outcome_differences(observation expected, observation seen);
    string list;
    list = "";
    if (seen.hang) list = {list, ",hang"};
    foreach (seen.result[m])
    if (seen.result[m] !== expected.result[m]) begin
      list = {list, ",result"};
      break;
    end
    foreach (seen.repair_reg[m])
    if (seen.repair_reg[m] !== expected.repair_reg[m]) begin
      list = {list, ",repair"};
      break;
    end
    foreach (seen.repair_pin[m])
    if (seen.repair_pin[m] !== expected.repair_pin[m]) begin
      list = {list, ",repair-pins"};
      break;
    end
    if (seen.fault !== expected.fault) list = {list, ",fault"};
    if ((seen.status & STATUS_ALARM) !== (expected.status & STATUS_ALARM)) list = {list, ",alarm"};
    return list;
  endfunction

  // Every other value observed; STATUS.MEM is left out against the model
  function automatic string other_differences(observation expected, observation seen, bit with_mem);
    string list;
    logic [31:0] other;
    list  = "";
    other = ~(STATUS_ALARM | (with_mem ? 32'h0 : STATUS_MEM));
    foreach (seen.fail_count[m])
    if (seen.fail_count[m] !== expected.fail_count[m]) begin
      list = {list, ",counts"};
      break;
    end
    if ((seen.status & other) !== (expected.status & other)) list = {list, ",status"};
    if (seen.irq !== expected.irq) list = {list, ",irq"};
    if (seen.ops != expected.ops) list = {list, ",operations"};
    if (seen.stray_selects != expected.stray_selects) list = {list, ",stray-selects"};
    if (seen.apb_error) list = {list, ",pslverr"};
    return list;
  endfunction

  function automatic string join_list(string list);
    return list.len() == 0 ? "" : list.substr(1, list.len() - 1);
  endfunction

  // A memory reads FAIL, ABORTED or ABORTED WITH FAILS, or the fault line is high
  function automatic bit reported_fail(observation seen);
    if (seen.fault === 1'b1) return 1'b1;
    foreach (seen.result[m])
    if (seen.result[m][2:0] inside {MEM_FAIL, MEM_ABORTED, MEM_ABORTED_FAILS}) return 1'b1;
    return 1'b0;
  endfunction

  // Every selected memory reads PASS or REPAIRED, and nothing above
  function automatic bit reported_pass(run_config config_run, observation seen);
    if (seen.hang || seen.alarm() || reported_fail(seen)) return 1'b0;
    foreach (seen.result[m])
    if (config_run.mem_select[m] && !(seen.result[m][2:0] inside {MEM_PASS, MEM_REPAIRED}))
      return 1'b0;
    return 1'b1;
  endfunction

  // Memories whose result or repair word differs from the golden run, each
  // as <memory>:<golden result>[><result>], then "flags" where the repaired
  // or overflow flag differs, "repair" where the repair word in use or in the
  // register differs, and "pending" where only the pending flag does
  function automatic string memory_differences(observation expected, observation seen);
    string list;
    list = "";
    foreach (seen.result[m]) begin
      string item;
      bit code;
      bit flags;
      bit repair;
      bit pending;
      code = seen.result[m][2:0] !== expected.result[m][2:0];
      flags = seen.result[m][31:3] !== expected.result[m][31:3];
      repair = seen.repair_pin[m] !== expected.repair_pin[m] ||
          seen.repair_reg[m][REPAIR_WIDTH-1:0] !== expected.repair_reg[m][REPAIR_WIDTH-1:0];
      pending = seen.repair_reg[m] !== expected.repair_reg[m];
      if (!code && !flags && !repair && !pending) continue;
      item = $sformatf("%0d:%s", m, result_name(expected.result[m][2:0]));
      if (code) item = {item, ">", result_name(seen.result[m][2:0])};
      if (flags) item = {item, " flags"};
      if (repair) item = {item, " repair"};
      else if (pending) item = {item, " pending"};
      list = {list, ",", item};
    end
    return list;
  endfunction

  function automatic string report_text(run_config config_run, observation seen);
    string text;
    text = "";
    foreach (seen.result[m])
    if (config_run.mem_select[m])
      text = {text, text.len() == 0 ? "" : "+", result_name(seen.result[m][2:0])};
    if (seen.alarm()) text = {text, ", alarm"};
    text = {text, seen.fault === 1'b1 ? ", o_fault high" : ", o_fault low"};
    return text;
  endfunction

  function automatic void show(string label, observation seen);
    $display(
        "  %s: STATUS %h, o_fault %b, o_irq %b, %0d operations, %0d stray selects, %0d cycles%s",
        label, seen.status, seen.fault, seen.irq, seen.ops, seen.stray_selects, seen.cycles,
        seen.hang ? ", no end" : "");
    foreach (seen.result[m])
    $display(
        "  %s: memory %0d RESULT %h FAIL_COUNT %h REPAIR %09h pins %09h",
        label,
        m,
        seen.result[m],
        seen.fail_count[m],
        seen.repair_reg[m],
        seen.repair_pin[m]
    );
  endfunction

  // ------------------------------------------------------------------
  // Checks of the flip itself
  // ------------------------------------------------------------------

  task automatic flip_now(input string name, input int bit_index);
    int index;
    u_flip.find(name, index);
    @(negedge clk);
    u_flip.inject(index, bit_index);
  endtask

  // A flipped repair word keeps its value, trips its parity and raises the
  // alarm, and a flipped run state raises the alarm
  task automatic check_flip_mechanism();
    logic [31:0] word;
    bit error;

    foreach (u_mem.fuse_words[k]) u_mem.fuse_words[k] = 0;
    power_on();
    repeat (40) align();
    apb_read(MB_STATUS, word, error);
    if (word[MB_STATUS_ALARM] || word[MB_STATUS_PARITY] || tb_if.fault !== 1'b0)
      $fatal(1, "campaign: STATUS %h, o_fault %b after the power-on", word, tb_if.fault);
    flip_now("u_core.u_fuse.repair_r[1]", 5);
    repeat (6) align();
    apb_read(MB_REPAIR + 2, word, error);
    if (error || word !== 32'h20 || mem_repair[1] !== repair_t'(34'h20))
      $fatal(
          1,
          "campaign: repair word 1 reads %h, pins %h after the flip of bit 5",
          word,
          mem_repair[1]
      );
    apb_read(MB_STATUS, word, error);
    if (!word[MB_STATUS_PARITY] || !word[MB_STATUS_ALARM] || tb_if.fault !== 1'b1)
      $fatal(
          1,
          "campaign: no parity error and alarm after a flipped repair bit (STATUS %h, o_fault %b)",
          word,
          tb_if.fault
      );

    power_on();
    repeat (40) align();
    apb_read(MB_STATUS, word, error);
    if (word[MB_STATUS_ALARM] || tb_if.fault !== 1'b0 || mem_repair[1] !== '0)
      $fatal(1, "campaign: alarm or repair still set after the power-on (STATUS %h)", word);
    flip_now("u_core.u_ctl.state_r", 0);
    repeat (6) align();
    apb_read(MB_STATUS, word, error);
    if (!word[MB_STATUS_ALARM] || tb_if.fault !== 1'b1)
      $fatal(1, "campaign: no alarm after a flipped run state (STATUS %h)", word);
    $display("campaign: flip check passed, a flipped repair bit and run state raise the alarm");
  endtask

  // ------------------------------------------------------------------
  // Campaign
  // ------------------------------------------------------------------

  initial begin
    int out;
    outcome_tally tally;
    run_config config_run;
    observation golden;
    int golden_cycles;
    int done;

    // Give the three resets a falling edge before the first clock edge,
    // whatever their initial values
    por_n       = 1'b1;
    mbist_start = 1'b0;
    idle_pins(tb_if);
    #1ns;
    por_n = 1'b0;
    drop_resets(tb_if);
    args = new("mbist-flips", 100);

    create_reference();
    #1ns;
    u_mem.handles(memories);

    $display("%s", args.describe(u_flip.count()));
    check_flip_mechanism();

    out   = open_results(args, u_flip.count(), '{"memories", "report"});
    tally = new('{"no_effect", "alarm", "fail", "no_verdict", "hang", "miss"});
    done  = 0;

    for (int group = args.first_group(); group <= args.last_group(); group++) begin
      string model_changes;

      // Golden run, checked against the model
      config_run = new(args.seed_name, group);
      golden = new();
      run(config_run, 1'b0, 0, 0, 0, GOLDEN_LIMIT, golden);
      if (args.verbose) begin
        $display("campaign: %s", config_run.describe());
        show("golden", golden);
      end
      model_changes = join_list(
          {
            outcome_differences(config_run.predicted, golden),
            other_differences(config_run.predicted, golden, 1'b0)
          }
      );
      if (model_changes != "" || irq_cycle < 0 || golden.stray_selects != 0) begin
        $display("campaign: %s", config_run.describe());
        show("model", config_run.predicted);
        show("golden", golden);
        $fatal(1, "campaign: the golden run of group %0d differs from the model in %s", group,
               irq_cycle < 0 ? "the interrupt" : model_changes);
      end
      golden_cycles = int'(irq_cycle - run_start);

      // Flips of this configuration
      for (int flip = group * args.per_group; flip < (group + 1) * args.per_group; flip++) begin
        flip_draw drawn;
        int limit;
        observation seen;
        string changed;
        string other;
        string all_changes;
        string memory_changes;
        string outcome;
        if (!args.owns(flip)) continue;

        u_flip.draw(args.seed_name, flip, golden_cycles, drawn);
        limit = 2 * golden_cycles + config_run.longest_run + 2000;
        seen  = new();
        run(config_run, 1'b1, drawn.index, drawn.bit_index, drawn.offset, limit, seen);

        // Classify and record
        changed = outcome_differences(golden, seen);
        other   = other_differences(golden, seen, 1'b1);
        if (seen.hang) outcome = "hang";
        else if (changed == "") outcome = "no_effect";
        else if (seen.alarm()) outcome = "alarm";
        else if (reported_fail(seen)) outcome = "fail";
        else if (reported_pass(config_run, seen)) outcome = "miss";
        else outcome = "no_verdict";
        tally.add(outcome);
        all_changes    = join_list({changed, other});
        memory_changes = join_list(memory_differences(golden, seen));
        write_result(out, drawn, group, config_run.golden_name(), golden_cycles, outcome,
                     all_changes, '{memory_changes, report_text(config_run, seen)});
        if (args.verbose || outcome == "miss") begin
          $display("campaign: %s", drawn.describe(golden_cycles, outcome, all_changes));
          if (args.verbose) show("flipped", seen);
        end
        done++;
        if (done % PROGRESS_FLIPS == 0)
          $display(
              "campaign: %0d of %0d flips, %0d alarm, %0d fail, %0d no effect, %0d misses, %0d hangs",
              done,
              args.flips,
              tally.counts["alarm"],
              tally.counts["fail"],
              tally.counts["no_effect"],
              tally.counts["miss"],
              tally.counts["hang"]
          );
      end
    end
    $fclose(out);

    $display(
        "campaign: %0d flips: %0d no effect, %0d alarm, %0d reported FAIL or ABORTED, %0d without a verdict, %0d hangs, %0d misses",
        done, tally.counts["no_effect"], tally.counts["alarm"], tally.counts["fail"],
        tally.counts["no_verdict"], tally.counts["hang"], tally.counts["miss"]);
    $display("CAMPAIGN DONE");
    $finish;
  end

endmodule
