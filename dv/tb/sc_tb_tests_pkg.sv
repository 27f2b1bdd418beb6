// Top-level tests

package sc_tb_tests_pkg;
  import sc_pkg::*;
  import sc_model_pkg::*;
  import sc_tb_pkg::*;
  import sc_tap_bfm_pkg::*;
  import sc_tb_lbist_regs_pkg::lbist_regs_model;
  import sc_tb_lbist_regs_pkg::WORD_LAST;
  import sc_tb_lbist_regs_pkg::CTRL_START;
  import sc_tb_lbist_regs_pkg::CTRL_STOP;

  class top_test;
    localparam int unsigned WARMUP_LENGTH = 8;
    localparam logic [31:0] CTRL_ATE_EN = 32'h1;
    localparam logic [31:0] CTRL_CHAN_EN = 32'h2;
    localparam logic [31:0] CTRL_CLEAR = 32'h8;
    localparam logic [31:0] CAPTURE_DEFAULT = 32'h144;
    localparam int unsigned OWN_POLL_LIMIT = 40;
    localparam int unsigned DONE_CYCLES = 200;
    localparam int RESUME_IDLES = RESUME_PREAMBLE;

    virtual sc_top_if vif;
    tap_bfm tap;
    lbist_regs_model regs;
    bit long_chains;
    int unsigned load_length;
    int lengths[NUM_CHAINS];
    string test_name;
    bit channel_source;
    bit diag_on;
    bit split_tap_frames;
    logic [31:0] capture_config;
    int unsigned seed_base;

    function new(virtual sc_top_if vif, tap_bfm tap, bit long_chains, int lengths[NUM_CHAINS]);
      this.vif = vif;
      this.tap = tap;
      this.long_chains = long_chains;
      this.lengths = lengths;
      load_length = long_chains ? MAX_CHAIN_LEN : 32;
      capture_config = CAPTURE_DEFAULT;
      regs = new();
      vif.rst_n = 1'b0;
      vif.apb_idle();
    endfunction

    task read_status(output status_t status);
      logic [STATUS_DR_WIDTH-1:0] raw;
      tap.status_read(raw);
      status = status_t'(raw);
    endtask

    task wait_channel_empty();
      while (chan.nibbles.size() > 0) @(posedge vif.clk);
      repeat (4) @(posedge vif.clk);
    endtask

    // One APB4 transfer, checked against the register file model
    task apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                    input logic [3:0] strobe = 4'hf);
      bit refused;
      bit known;
      logic [31:0] expected;
      int unsigned waits;
      int unsigned expected_waits;
      string kind;
      string wanted;
      string outcome;
      #1ns;
      vif.apb_start(write, addr, wdata, strobe, 3'b000);

      // Take the wait states in the first access cycle and the outcome in the
      // cycle with PREADY high, where the read value is valid
      expected_waits = regs.apb_waits(write, addr, vif.rst_n);
      vif.apb_wait_ready(waits);
      regs.apb_access(write, addr, wdata, vif.pstrb, vif.rst_n, refused, expected, known);
      kind = write ? "write" : "read";
      if (write || refused) wanted = "-";
      else if (known) wanted = $sformatf("%h", expected);
      else wanted = "any";
      if (waits != expected_waits || vif.pslverr !== refused ||
          (!write && !refused && known && vif.prdata !== expected))
        $fatal(
            1,
            "%s: APB %s %h (data %h, strobe %h) gave %0d wait states PSLVERR %b PRDATA %h, expected %0d %b %s",
            test_name,
            kind,
            addr,
            wdata,
            vif.pstrb,
            waits,
            vif.pslverr,
            vif.prdata,
            expected_waits,
            refused,
            wanted
        );
      if (refused) outcome = "refused";
      else if (write) outcome = $sformatf("<= %h accepted", wdata);
      else outcome = $sformatf("-> %h", vif.prdata);
      $display("%s: APB %s %h (strobe %h) %s", test_name, kind, addr, vif.pstrb, outcome);
      vif.apb_end();
    endtask

    // Write, then read the same address back
    task apb_write_read(input logic [11:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strobe = 4'hf);
      apb_access(1'b1, addr, wdata, strobe);
      apb_access(1'b0, addr, '0);
    endtask

    // Random APB4 traffic from its own xorshift generator, leaving the test's stream untouched
    task apb_random(input int unsigned seed, input int unsigned count);
      int unsigned draw;
      logic [11:0] addr;
      logic [31:0] wdata;
      logic [3:0] strobe;
      bit write;
      draw = seed | 1;
      for (int i = 0; i < count; i++) begin
        draw ^= draw << 13;
        draw ^= draw >> 17;
        draw ^= draw << 5;

        // Pick mostly mapped words, some anywhere in the 64 words, some at random
        case (draw % 8)
          // Page 1 is the memory BIST register file, which has its own tests
          0, 1: begin
            addr = 12'(draw >> 8);
            if (addr[11:8] == 4'h1) addr[11:8] = 4'h2;
          end
          7: addr = {4'h0, 6'((draw >> 8) % 64), 2'b00};
          default: addr = {4'h0, 6'((draw >> 8) % (WORD_LAST + 1)), 2'b00};
        endcase
        write  = draw[3];
        strobe = draw[6:4] == 3'b000 ? 4'(draw >> 24) : 4'hf;

        // Draw small values for the range checks, else 32 random bits
        draw ^= draw << 13;
        draw ^= draw >> 17;
        draw ^= draw << 5;
        wdata = draw[1:0] == 2'b00 ? 32'(draw >> 28) : 32'(draw);
        // Keep clear of starting or stopping a run
        if (addr == 12'h000) wdata &= ~(CTRL_START | CTRL_STOP);
        if (write) apb_write_read(addr, wdata, strobe);
        else apb_access(1'b0, addr, '0);
      end
    endtask

    // One access through the LBIST instruction, checked against the register file model
    task lbist_tap_access(input bit write, input logic [REG_ADDR_WIDTH-1:0] word,
                          input logic [31:0] wdata);
      logic [31:0] value;
      logic [31:0] expected;
      bit error;
      bit refused;
      bit known;
      tap.reg_access(IR_LBIST, write, word, wdata, value, error);
      regs.word_access(write, int'(word), wdata, refused, expected, known);
      if (error !== refused || (!write && !refused && known && value !== expected))
        $fatal(
            1,
            "%s: LBIST %s of word %h gave error %b data %h, expected error %b data %h",
            test_name,
            write ? string'("write") : string'("read"),
            word,
            error,
            value,
            refused,
            expected
        );
      $display("%s: LBIST %s of word %h %s", test_name, write ? string'("write") : string'("read"),
               word, refused ? string'("refused") : $sformatf("done, data %h", value));
    endtask

    // Readable seeds, one per test
    function int unsigned test_seed(string name);
      int unsigned hash;
      hash = 32'h811c_9dc5;
      foreach (name[i]) hash = (hash ^ name[i]) * 32'h0100_0193;
      return hash;
    endfunction

    // Core reset for a number of cycles
    task core_reset(input int unsigned cycles);
      @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b0;
      repeat (cycles) @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b1;
    endtask

    // Reset both domains and the model at the start of a test. TRST comes
    // after the core reset, which ends the power-on reset of the first test.
    task start_test();
      regs.start(vif);
      core_reset(8);
      tap.trst_pulse(4);
      tap.idle(1);
      repeat (4) @(posedge vif.clk);
      sc_model_reset();
      regs.sync_misr();
      sc_model_cut_clear();
      for (int c = 0; c < NUM_CHAINS; c++) sc_model_set_chain_length(c, int'(lengths[c]));
      cut.clear();
      sb.clear_counts();
    endtask

    // Write the test parameters, take the path and wait until it is owned
    task take_path(input bit channels, input int unsigned load_length, input int unsigned warmup);
      status_t status;
      tap.config_write(CFG_CHAIN_LEN, 32'(load_length));
      tap.config_write(CFG_WARMUP, 32'(warmup));
      tap.config_write(CFG_CAPTURE, capture_config);
      capture_pulses_expected = capture_config[8] ? 2 : 1;
      tap.config_write(CFG_CTRL, CTRL_ATE_EN | (channels ? CTRL_CHAN_EN : 32'h0));
      channel_source = channels;
      for (int i = 0; i < OWN_POLL_LIMIT; i++) begin
        read_status(status);
        if (status.owned) break;
      end
      if (!status.owned) $fatal(1, "%s: path not owned after %0d polls", test_name, OWN_POLL_LIMIT);
      sc_model_config(int'(load_length), int'(warmup));
      sc_model_take_path();
      $display("%s: path owned, L = %0d, W = %0d, source %s", test_name, load_length, warmup,
               channels ? string'("channels") : string'("CWDATA"));
    endtask

    task set_mask(input logic [15:0] mask);
      tap.config_write(CFG_MASK, 32'(mask));
      sc_model_set_mask(int'(mask));
    endtask

    // Send the model's stream buffer to the model and the DUT in the same order
    task send();
      nibble_t nibbles[$];
      logic [3:0] capture;
      sb.take_stream(nibbles);
      sb.feed(nibbles);
      if (channel_source) begin
        chan.push(nibbles);
      end else if (split_tap_frames && nibbles.size() > 2) begin
        // Pause between two scans inside the frame, so the receiver waits for data
        nibble_t first[$];
        nibble_t second[$];
        int cut_at;
        cut_at = 1 + ($urandom % (nibbles.size() - 1));
        foreach (nibbles[i]) begin
          if (i < cut_at) first.push_back(nibbles[i]);
          else second.push_back(nibbles[i]);
        end
        tap.cwdata_stream(first, -1, capture);
        if (capture[2]) $fatal(1, "%s: CWDATA overrun before this scan", test_name);
        tap.idle(1 + $urandom % 40);
        tap.cwdata_stream(second, -1, capture);
        if (capture[2]) $fatal(1, "%s: CWDATA overrun in the paused frame", test_name);
        $display("%s: %0d nibbles sent through CWDATA in two scans split at %0d", test_name,
                 nibbles.size(), cut_at);
      end else begin
        tap.cwdata_stream(nibbles, -1, capture);
        if (capture[2]) $fatal(1, "%s: CWDATA overrun before this scan", test_name);
        $display("%s: %0d nibbles sent through CWDATA, capture bits %b", test_name, nibbles.size(),
                 capture);
      end
    endtask

    // Send a nibble list that the test has altered
    task send_nibbles(input nibble_t nibbles[$]);
      sb.feed(nibbles);
      transmit(nibbles);
    endtask

    // Nibbles to the DUT alone, after the model has taken them
    task transmit(input nibble_t nibbles[$]);
      logic [3:0] capture;
      if (channel_source) chan.push(nibbles);
      else tap.cwdata_stream(nibbles, -1, capture);
    endtask

    // Send the stream, checking first that the model decodes the compressor input
    task cw_send();
      nibble_t nibbles[$];
      int first_image;
      sb.take_stream(nibbles);
      first_image = cut.expected_loads.size();
      sb.feed(nibbles);
      cw_check_queue(first_image);
      transmit(nibbles);
    endtask

    // Stream builders
    function void add_linear(input int mask_mode, input int seed, input int crc_flip);
      sc_model_inject_random(seed);
      if (sc_model_build_linear(mask_mode, crc_flip) != 0)
        $fatal(1, "%s: LINEAR build failed", test_name);
    endfunction

    function void add_expect();
      sc_model_ctl_clear();
      sc_model_ctl_expect(sc_model_good_signature());
      if (sc_model_build_control(0, 0) < 0) $fatal(1, "%s: CONTROL build failed", test_name);
    endfunction

    function void add_resume(input int index, input int control_count);
      sc_model_build_idle(RESUME_IDLES);
      sc_model_build_resume(index, control_count, 0);
    endfunction

    // Wait until the sent stream has been taken and the last capture has run
    task wait_done();
      if (channel_source) wait_channel_empty();
      repeat (DONE_CYCLES) @(posedge vif.clk);
    endtask

    // Compare the STATUS capture with the model
    task check_status(input string step);
      status_t status;
      logic [STATUS_DR_WIDTH-1:0] raw;
      logic [1:0] expected_resp;
      int unsigned errors;
      read_status(status);
      raw = status;
      errors = 0;
      if (!status.core_ready || !status.owned) begin
        $display("%s: %s: core_ready %b owned %b", test_name, step, status.core_ready,
                 status.owned);
        errors++;
      end
      if ((raw[31:0] & 32'hffff_00fc) !== 32'(sc_model_status_word(0))) errors++;
      if (raw[15:8] !== 8'h00) errors++;
      if (raw[63:32] !== 32'(sc_model_status_word(1))) errors++;
      if (raw[95:64] !== 32'(sc_model_status_word(2))) errors++;
      if (raw[111:96] !== 16'(sc_model_status_word(3))) errors++;
      if (raw[191:128] !== 64'(sc_model_signature())) errors++;

      // Response pins show resume wait and the sticky fail flag, unless they carry compactor outputs
      expected_resp = {sc_model_status(ST_FAIL) == 1, sc_model_status(ST_RESUME_WAIT) == 1};
      if (!diag_on && vif.resp !== expected_resp) begin
        $display("%s: %s: o_resp %b, expected fail %0d resume wait %0d", test_name, step, vif.resp,
                 sc_model_status(ST_FAIL), sc_model_status(ST_RESUME_WAIT));
        errors++;
      end
      $display(
          "%s: %s: captures %0d/%0d load errors %0d/%0d frame errors %0d/%0d commits %0d/%0d control errors %0d/%0d resume wait %b/%0d",
          test_name, step, status.capture_count, sc_model_status(ST_CAPTURE_COUNT),
          status.load_error_count, sc_model_status(ST_LOAD_ERROR_COUNT), status.frame_error_count,
          sc_model_status(ST_FRAME_ERROR_COUNT), status.control_commit_count, sc_model_status(
          ST_CONTROL_COMMIT_COUNT), status.control_error_count, sc_model_status(
          ST_CONTROL_ERROR_COUNT), status.resume_wait, sc_model_status(ST_RESUME_WAIT));
      $display(
          "%s: %s: compare done %b/%0d fail %b/%0d first fail %0d/%0d mismatches %0d/%0d overrun %b refused %b",
          test_name, step, status.compare_done, sc_model_status(ST_COMPARE_DONE), status.fail,
          sc_model_status(ST_FAIL), status.first_fail_index, sc_model_status(ST_FIRST_FAIL_INDEX),
          status.mismatch_count, sc_model_status(ST_MISMATCH_COUNT), status.overrun,
          status.refused);
      $display("%s: %s: %0d shifts seen at the CUT, snapshot %0d", test_name, step, cut.shifts,
               status.snapshot_seq);
      $display("%s: %s: signature %h, model %h", test_name, step, status.signature,
               64'(sc_model_signature()));
      if (sc_model_status(ST_X_LEAK_COUNT) != 0) begin
        $display("%s: %s: the stream let %0d unknown bits into the model MISR", test_name, step,
                 sc_model_status(ST_X_LEAK_COUNT));
        errors++;
      end
      if (errors != 0) $fatal(1, "%s: %s: STATUS differs from the model", test_name, step);
    endtask

    task check_signature_equals(input string step, input string source,
                                input logic [63:0] reference);
      status_t status;
      read_status(status);
      if (status.signature !== reference)
        $fatal(
            1,
            "%s: %s: signature %h, %s gives %h",
            test_name,
            step,
            status.signature,
            source,
            reference
        );
      $display("%s: %s: signature %h equals %s", test_name, step, status.signature, source);
    endtask

    // Run a list of pattern seeds through the model alone and return the final signature
    function logic [63:0] reference_signature(input int seeds[$], input int expect_every,
                                              input int unsigned load_length,
                                              input int unsigned warmup);
      sc_model_reset();
      sc_model_config(int'(load_length), int'(warmup));
      sc_model_take_path();
      for (int i = 0; i < seeds.size(); i++) begin
        nibble_t nibbles[$];
        add_linear(MODEL_MASK_HOLD, seeds[i], 0);
        if (expect_every != 0 && (i % expect_every) == expect_every - 1) begin
          sb.take_stream(nibbles);
          void'(feed_model_only(nibbles));
          add_expect();
        end
        sb.take_stream(nibbles);
        void'(feed_model_only(nibbles));
      end
      reference_signature = 64'(sc_model_signature());
      sc_model_reset();
      sc_model_cut_clear();
      for (int c = 0; c < NUM_CHAINS; c++) sc_model_set_chain_length(c, int'(lengths[c]));
    endfunction

    function int feed_model_only(input nibble_t nibbles[$]);
      int events;
      events = 0;
      foreach (nibbles[i]) events |= sc_model_push_nibble(int'(nibbles[i]));
      return events;
    endfunction

    // Linear patterns end to end, chain data checked at every capture and the
    // MISR read through STATUS, without on-chip compares
    task test_linear(input bit channels, input int unsigned patterns);
      take_path(channels, load_length, WARMUP_LENGTH);
      for (int i = 0; i < patterns; i++) begin
        add_linear(i % 4 == 3 ? MODEL_MASK_FULL : MODEL_MASK_HOLD, seed_base + i, 0);
        send();
        if (i == patterns / 2) begin
          wait_done();
          check_status($sformatf("after pattern %0d", i));
        end
      end
      wait_done();
      check_status("end");
      if (cut.checked_loads != sc_model_status(ST_CAPTURE_COUNT))
        $fatal(
            1,
            "%s: %0d loads checked, model captured %0d",
            test_name,
            cut.checked_loads,
            sc_model_status(
                ST_CAPTURE_COUNT
            )
        );
      $display("%s: %0d loads checked bit for bit", test_name, cut.checked_loads);
    endtask

    // Pattern period with continuous channels
    task test_period(input logic [31:0] capture, input int unsigned warmup);
      int unsigned patterns;
      longint period_cycles;
      int unsigned period_shifts;
      int unsigned capture_shifts;
      int unsigned budget;
      patterns = 4;
      capture_config = capture;
      take_path(1'b1, load_length, warmup);
      for (int i = 0; i < patterns; i++) add_linear(MODEL_MASK_HOLD, seed_base + i, 0);
      send();
      wait_done();
      check_status("end");
      if (cut.window_cycles.size() != patterns)
        $fatal(
            1,
            "%s: %0d capture windows, expected %0d",
            test_name,
            cut.window_cycles.size(),
            patterns
        );

      // Capture window from CAPTURE (fall settle, pulses, rise settle), rounded up to shift cycles
      capture_shifts = (int'(capture[3:0]) + (capture[8] ? 2 : 1) + int'(capture[7:4]) + 1) / 2;
      budget = load_length + capture_shifts + 8;
      for (int i = 1; i < patterns; i++) begin
        period_cycles = cut.window_cycles[i] - cut.window_cycles[i-1];
        period_shifts = int'((period_cycles + 1) / 2);
        $display("%s: pattern %0d period %0d cycles, %0d shift cycles", test_name, i,
                 period_cycles, period_shifts);
        if (period_shifts > budget)
          $fatal(
              1,
              "%s: period %0d shift cycles over the budget L + C + 8 = %0d",
              test_name,
              period_shifts,
              budget
          );
      end
      $display(
          "PERIOD: LINEAR pattern period %0d shift cycles at L = %0d, C = %0d, W = %0d, budget L + C + 8 = %0d (make top-%s-%s)",
          period_shifts, load_length, capture_shifts, warmup, budget,
          long_chains ? string'("long") : string'("short"), test_name);
    endtask

    // X sources in masked groups, every mask mode
    task test_mask_modes();
      logic [15:0] x_groups;
      int x_chains[3];
      x_groups = 16'h0204;
      x_chains = '{17, 20, 75};
      take_path(1'b1, load_length, WARMUP_LENGTH);
      foreach (x_chains[i]) begin
        for (int k = 0; k < int'(lengths[x_chains[i]]); k += 3) sc_model_cut_set_x(x_chains[i], k);
      end
      set_mask(x_groups);

      // Hold with the CONFIG mask
      $display("%s: hold with the CONFIG mask %h", test_name, x_groups);
      add_linear(MODEL_MASK_HOLD, seed_base + 0, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 1, 0);
      send();

      // CONTROL MASK
      $display("%s: CONTROL MASK %h", test_name, x_groups | 16'h0030);
      sc_model_ctl_clear();
      sc_model_ctl_mask(int'(x_groups | 16'h0030));
      void'(sc_model_build_control(0, 0));
      add_linear(MODEL_MASK_HOLD, seed_base + 2, 0);
      send();

      // Full, then hold keeps it full
      $display("%s: full mask, then hold", test_name);
      add_linear(MODEL_MASK_FULL, seed_base + 3, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 4, 0);
      send();

      // New mask from the ring, solved by the encoder with the X groups set
      for (int i = 0; i < 3; i++) begin
        logic [15:0] wanted;
        wanted = x_groups | 16'(1 << (i + 8));
        sc_model_care_clear();
        sc_model_care_mask(int'(wanted));
        if (sc_model_encode(seed_base + 10 + i) == 0)
          $fatal(1, "%s: encoder found no ring input for mask %h", test_name, wanted);
        if (sc_model_build_linear(MODEL_MASK_NEW, 0) != 0) $fatal(1, "%s: build failed", test_name);
        send();
        $display("%s: new mask %h from the ring, model mask %h", test_name, wanted,
                 sc_model_status(ST_MASK));
        if (sc_model_status(ST_MASK) != int'(wanted))
          $fatal(
              1,
              "%s: model latched mask %h, encoder asked for %h",
              test_name,
              sc_model_status(
                  ST_MASK
              ),
              wanted
          );
      end

      // Final pattern unloads the last response
      add_linear(MODEL_MASK_HOLD, seed_base + 20, 0);
      send();
      wait_done();
      check_mask_register();
      check_status("end");
    endtask

    task check_mask_register();
      logic [31:0] mask;
      tap.config_read(CFG_MASK, mask);
      $display("%s: MASK register %h, model %h", test_name, mask[15:0], sc_model_status(ST_MASK));
      if (mask[15:0] !== 16'(sc_model_status(ST_MASK)))
        $fatal(
            1, "%s: MASK register %h, model %h", test_name, mask[15:0], sc_model_status(ST_MASK)
        );
    endtask

    // Signature compare with and without a defect
    task test_compare(input bit defect);
      int defect_chain;
      int defect_cell;
      int first_fail;
      int visible;
      int patterns;
      chain_image image;
      bit good;
      patterns = 6;
      take_path(1'b1, load_length, WARMUP_LENGTH);
      defect_chain = 42;
      defect_cell  = 7;
      if (defect) sc_model_cut_set_defect(defect_chain, defect_cell, 1);
      first_fail = -1;
      visible = -1;
      for (int i = 0; i < patterns; i++) begin
        add_linear(MODEL_MASK_HOLD, seed_base + i, 0);
        send();

        // A stuck-at-1 shows where the good capture of the cell is 0
        image = cut.expected_loads[$];
        good = image.bits[defect_chain][defect_cell] ^
            (image.bits[defect_chain+1][defect_cell+1] & image.bits[defect_chain+37][defect_cell]);
        if (defect && visible < 0 && good == 1'b0) visible = i;

        // The compare after pattern i sees the responses of patterns 0 to i - 1
        add_expect();
        send();
        if (defect && first_fail < 0 && sc_model_status(ST_FAIL) == 1) first_fail = i;
      end
      wait_done();
      check_status("end");
      if (!defect) begin
        if (sc_model_status(ST_FAIL) != 0 || sc_model_status(ST_COMPARE_DONE) != 1)
          $fatal(1, "%s: expected every compare to pass", test_name);
      end else begin
        // The first visible response enters the MISR with the next load
        if (visible < 0 || visible + 1 >= patterns)
          $fatal(1, "%s: the defect never reached a compare", test_name);
        $display("%s: defect first captured in pattern %0d, expected first failing index %0d",
                 test_name, visible, visible + 1);
        if (sc_model_status(ST_FIRST_FAIL_INDEX) != visible + 1 || first_fail != visible + 1)
          $fatal(
              1,
              "%s: model first failing index %0d, expected %0d",
              test_name,
              sc_model_status(
                  ST_FIRST_FAIL_INDEX
              ),
              visible + 1
          );

        // CTRL.CLEAR drops the fail flag, the index, the counters and the MISR
        tap.config_write(CFG_CTRL, CTRL_ATE_EN | CTRL_CHAN_EN | CTRL_CLEAR);
        sc_model_clear();
        check_status("after CTRL.CLEAR");
        check_config(CTRL_ATE_EN | CTRL_CHAN_EN, 32'h0);
      end
    endtask

    // Load error, dropped frames, wrong and right RESUME, resend (DR-3, DR-4)
    task test_crc_retry(input int corrupt_mode);
      int seeds[$];
      logic [63:0] reference;
      logic [63:0] at_error;
      status_t status;
      nibble_t nibbles[$];
      int error_pattern;
      int resp_rises;
      for (int i = 0; i < 6; i++) seeds.push_back(seed_base + i);
      reference = reference_signature(seeds, 0, load_length, WARMUP_LENGTH);
      $display("%s: error-free signature %h", test_name, reference);
      take_path(1'b1, load_length, WARMUP_LENGTH);
      chan.resp0_rises = 0;
      error_pattern = 2;

      // Patterns before the error
      for (int i = 0; i < error_pattern; i++) begin
        add_linear(MODEL_MASK_HOLD, seeds[i], 0);
        send();
      end

      // The failing pattern, then two patterns in flight
      if (corrupt_mode == 0) begin
        add_linear(MODEL_MASK_HOLD, seeds[error_pattern], 16'h0400);
        send();
      end else begin
        // Flip one bit of the second-last load nibble
        add_linear(MODEL_MASK_HOLD, seeds[error_pattern], 0);
        sb.take_stream(nibbles);
        nibbles[1+WARMUP_LENGTH+load_length-2] ^= 4'h4;
        send_nibbles(nibbles);
        nibbles.delete();
      end
      add_linear(MODEL_MASK_HOLD, seeds[error_pattern+1], 0);
      add_linear(MODEL_MASK_HOLD, seeds[error_pattern+2], 0);
      send();
      wait_done();
      check_status("after the load error");
      read_status(status);
      at_error = status.signature;
      if (!status.resume_wait || status.capture_count != 16'(error_pattern))
        $fatal(1, "%s: expected resume wait with %0d captures", test_name, error_pattern);
      if (sb.dropped_count == 0) $fatal(1, "%s: model dropped no frame in flight", test_name);

      // A RESUME with the wrong index is a frame error and keeps resume wait
      add_resume(error_pattern + 1, sc_model_status(ST_CONTROL_COMMIT_COUNT));
      send();
      wait_done();
      check_status("after a wrong RESUME");
      if (sc_model_status(ST_FRAME_ERROR_COUNT) != 1 || sc_model_status(ST_RESUME_WAIT) != 1)
        $fatal(1, "%s: wrong RESUME not rejected by the model", test_name);

      resp_rises = chan.resp0_rises;

      // RESUME and resend the failed pattern, whose unload is fully masked
      add_resume(error_pattern, sc_model_status(ST_CONTROL_COMMIT_COUNT));
      add_linear(MODEL_MASK_HOLD, seeds[error_pattern], 0);
      send();
      wait_done();
      check_status("after the resent pattern");
      check_signature_equals("after the resent pattern", "the capture at the error", at_error);

      // Rest of the run
      for (int i = error_pattern + 1; i < seeds.size(); i++) begin
        add_linear(MODEL_MASK_HOLD, seeds[i], 0);
        send();
      end
      wait_done();
      check_status("end");
      check_signature_equals("end", "the error-free run", reference);

      // The response pin rose once for the error and stayed high through the wrong RESUME
      $display("%s: o_resp[0] rose %0d times up to the right RESUME", test_name, resp_rises);
      if (resp_rises != 1)
        $fatal(
            1,
            "%s: o_resp[0] rose %0d times up to the right RESUME, expected once",
            test_name,
            resp_rises
        );
    endtask

    // CONTROL frame CRC error: nothing committed, resume wait, resend
    task test_control_crc();
      logic [31:0] mask;
      take_path(1'b1, load_length, WARMUP_LENGTH);
      add_linear(MODEL_MASK_HOLD, seed_base + 0, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 1, 0);
      send();

      // Bad CRC on a frame with a MASK, a deliberately wrong EXPECT and a MISR reset
      sc_model_ctl_clear();
      sc_model_ctl_mask(16'h00ff);
      sc_model_ctl_expect(64'h0123_4567_89ab_cdef);
      sc_model_ctl_misr_reset();
      void'(sc_model_build_control(16'h0001, 0));
      add_linear(MODEL_MASK_HOLD, seed_base + 2, 0);
      send();
      wait_done();
      check_status("after the CONTROL error");
      tap.config_read(CFG_MASK, mask);
      if (mask[15:0] !== 16'h0000)
        $fatal(1, "%s: MASK %h committed from a bad frame", test_name, mask);
      if (sc_model_status(ST_CONTROL_ERROR) != 1 || sc_model_status(ST_COMPARE_DONE) != 0)
        $fatal(1, "%s: model committed a bad CONTROL frame", test_name);

      // RESUME and resend the CONTROL frame with a correct EXPECT
      add_resume(2, sc_model_status(ST_CONTROL_COMMIT_COUNT));
      sc_model_ctl_clear();
      sc_model_ctl_mask(16'h00ff);
      sc_model_ctl_expect(sc_model_good_signature());
      void'(sc_model_build_control(0, 0));
      send();
      add_linear(MODEL_MASK_HOLD, seed_base + 2, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 3, 0);
      send();
      add_expect();
      send();
      wait_done();
      check_mask_register();
      check_status("end");
      if (sc_model_status(ST_FAIL) != 0 || sc_model_status(ST_CONTROL_COMMIT_COUNT) != 2)
        $fatal(1, "%s: model did not commit both resent frames", test_name);
    endtask

    // TAP reset during a TAP-sourced load (DR-1 at the top)
    task test_tap_abort();
      int seeds[$];
      logic [63:0] reference;
      nibble_t nibbles[$];
      nibble_t taken[$];
      logic [3:0] capture;
      int abort_nibble;
      for (int i = 0; i < 5; i++) seeds.push_back(seed_base + i);
      reference = reference_signature(seeds, 0, load_length, WARMUP_LENGTH);
      $display("%s: error-free signature %h", test_name, reference);
      take_path(1'b0, load_length, WARMUP_LENGTH);
      add_linear(MODEL_MASK_HOLD, seeds[0], 0);
      add_linear(MODEL_MASK_HOLD, seeds[1], 0);
      send();

      // Abort pattern 2 half-way through its load
      add_linear(MODEL_MASK_HOLD, seeds[2], 0);
      sb.take_stream(nibbles);
      abort_nibble = 1 + WARMUP_LENGTH + load_length / 2;
      for (int i = 0; i < abort_nibble; i++) taken.push_back(nibbles[i]);
      sb.feed(taken);
      tap.cwdata_stream(nibbles, abort_nibble, capture);
      sc_model_tap_abort();
      $display("%s: TRST after %0d nibbles of pattern 2", test_name, abort_nibble);
      repeat (DONE_CYCLES) @(posedge vif.clk);
      check_status("after the TAP reset");

      // The aborted load is completed with zero slices
      $display("%s: %0d shifts after the abort, expected %0d", test_name, cut.shifts,
               3 * load_length);
      if (cut.shifts != 3 * load_length)
        $fatal(
            1,
            "%s: %0d shifts after the abort, expected %0d",
            test_name,
            cut.shifts,
            3 * load_length
        );
      cut.compare_image(sb.snapshot());
      if (sc_model_status(ST_RESUME_WAIT) != 1)
        $fatal(1, "%s: model not in resume wait", test_name);

      // RESUME and resend
      add_resume(2, sc_model_status(ST_CONTROL_COMMIT_COUNT));
      for (int i = 2; i < seeds.size(); i++) add_linear(MODEL_MASK_HOLD, seeds[i], 0);
      send();
      wait_done();
      check_status("end");
      check_signature_equals("end", "the error-free run", reference);
    endtask

    // TRST alone in mid-traffic, then an access at the first TCK after it
    task test_trst_mid();
      logic [31:0] value;
      status_t status;
      take_path(1'b1, load_length, WARMUP_LENGTH);
      set_mask(16'h0810);
      for (int i = 0; i < 6; i++) add_linear(MODEL_MASK_HOLD, seed_base + i, 0);
      send();
      repeat (3 * load_length) @(posedge vif.clk);
      $display("%s: TRST with channel traffic running", test_name);
      tap.trst_pulse(2);
      tap.config_read(CFG_MASK, value);
      if (value !== 32'h0000_0810) $fatal(1, "%s: MASK read %h after TRST", test_name, value);
      check_config(CTRL_ATE_EN | CTRL_CHAN_EN, 32'h0000_0810);
      tap.config_write(CFG_DIAG, 32'h0000_0021);
      tap.config_read(CFG_DIAG, value);
      if (value !== 32'h0000_0021) $fatal(1, "%s: DIAG read %h after TRST", test_name, value);
      tap.config_write(CFG_DIAG, 32'h0);

      // TRST in the middle of a STATUS scan
      tap.select(IR_STATUS);
      tap.clock_tms(1'b1);
      tap.clock_tms(1'b0);
      tap.clock_tms(1'b0);
      repeat (50) tap.clock_tms(1'b0);
      tap.trst_pulse(1);
      check_config(CTRL_ATE_EN | CTRL_CHAN_EN, 32'h0000_0810);
      add_linear(MODEL_MASK_HOLD, seed_base + 7, 0);
      send();
      wait_done();
      check_status("end");
    endtask

    // Read back every configuration register, so a phantom write shows
    task check_config(input logic [31:0] ctrl, input logic [31:0] mask);
      logic [31:0] value;
      logic [31:0] expected[6];
      expected = '{ctrl, 32'(load_length), 32'(WARMUP_LENGTH), CAPTURE_DEFAULT, 32'h0, mask};
      for (int a = 0; a < 6; a++) begin
        tap.config_read(6'(a), value);
        if (value !== expected[a])
          $fatal(
              1, "%s: CONFIG register %0d reads %h, expected %h", test_name, a, value, expected[a]
          );
      end
      tap.config_read(CFG_VERSION, value);
      if (value !== VERSION_VALUE) $fatal(1, "%s: VERSION reads %h", test_name, value);
      $display("%s: configuration registers unchanged", test_name);
    endtask

    // Register access rules of the configuration registers
    task expect_access(input bit write, input logic [REG_ADDR_WIDTH-1:0] addr,
                       input logic [31:0] wdata, input bit refused, input logic [31:0] rdata);
      logic [31:0] value;
      bit error;
      tap.reg_access(IR_CONFIG, write, addr, wdata, value, error);
      if (error !== refused)
        $fatal(
            1,
            "%s: %s of %h with %h gave error %b, expected %b",
            test_name,
            write ? string'("write") : string'("read"),
            addr,
            wdata,
            error,
            refused
        );
      if (!write && !refused && value !== rdata)
        $fatal(1, "%s: read of %h gave %h, expected %h", test_name, addr, value, rdata);
    endtask

    task test_config_access();
      $display("%s: reset values and field widths", test_name);
      expect_access(1'b0, CFG_CTRL, '0, 1'b0, 32'h0);
      expect_access(1'b0, CFG_CHAIN_LEN, '0, 1'b0, 32'(CHAIN_LEN_RESET));
      expect_access(1'b0, CFG_WARMUP, '0, 1'b0, 32'(WARMUP_RESET));
      expect_access(1'b0, CFG_CAPTURE, '0, 1'b0, CAPTURE_DEFAULT);
      expect_access(1'b0, CFG_DIAG, '0, 1'b0, 32'h0);
      expect_access(1'b0, CFG_MASK, '0, 1'b0, 32'h0);
      expect_access(1'b0, CFG_VERSION, '0, 1'b0, VERSION_VALUE);
      expect_access(1'b1, CFG_DIAG, 32'hffff_ffff, 1'b0, '0);
      expect_access(1'b0, CFG_DIAG, '0, 1'b0, 32'h0000_0077);
      expect_access(1'b1, CFG_DIAG, 32'h0, 1'b0, '0);
      expect_access(1'b1, CFG_MASK, 32'hffff_ffff, 1'b0, '0);
      expect_access(1'b0, CFG_MASK, '0, 1'b0, 32'h0000_ffff);
      expect_access(1'b1, CFG_MASK, 32'h0, 1'b0, '0);

      $display("%s: unlisted addresses and values out of range", test_name);
      expect_access(1'b0, 6'h06, '0, 1'b1, '0);
      expect_access(1'b1, 6'h20, 32'h1, 1'b1, '0);
      expect_access(1'b1, CFG_CHAIN_LEN, 32'd0, 1'b1, '0);
      expect_access(1'b1, CFG_CHAIN_LEN, 32'd1201, 1'b1, '0);
      expect_access(1'b1, CFG_WARMUP, 32'd0, 1'b1, '0);
      expect_access(1'b1, CFG_CAPTURE, 32'h0000_0140, 1'b1, '0);
      expect_access(1'b1, CFG_CAPTURE, 32'h0000_0104, 1'b1, '0);
      expect_access(1'b0, CFG_CHAIN_LEN, '0, 1'b0, 32'(CHAIN_LEN_RESET));
      expect_access(1'b0, CFG_WARMUP, '0, 1'b0, 32'(WARMUP_RESET));
      expect_access(1'b0, CFG_CAPTURE, '0, 1'b0, CAPTURE_DEFAULT);

      $display("%s: LBIST register file through the TAP", test_name);
      lbist_tap_access(1'b0, 6'h0f, '0);
      lbist_tap_access(1'b0, 6'h00, '0);
      lbist_tap_access(1'b1, 6'h01, 32'h1);
      lbist_tap_access(1'b1, 6'h03, 32'h0000_1040);
      lbist_tap_access(1'b1, 6'h03, 32'hffff_2357);
      lbist_tap_access(1'b0, 6'h03, '0);
      lbist_tap_access(1'b1, 6'h30, 32'h1);
      apb_access(1'b0, 12'h00c, '0);

      $display("%s: test parameters locked while ATE_EN is set", test_name);
      take_path(1'b1, load_length, WARMUP_LENGTH);
      expect_access(1'b1, CFG_CHAIN_LEN, 32'd20, 1'b1, '0);
      expect_access(1'b1, CFG_WARMUP, 32'd9, 1'b1, '0);
      expect_access(1'b1, CFG_CAPTURE, 32'h0000_0022, 1'b1, '0);
      check_config(CTRL_ATE_EN | CTRL_CHAN_EN, 32'h0);

      // Patterns still run with the locked parameters
      for (int i = 0; i < 3; i++) add_linear(MODEL_MASK_HOLD, seed_base + i, 0);
      send();
      wait_done();
      check_status("end");
    endtask

    // Core reset alone in mid-traffic, then accesses in the first cycle after it
    task test_core_reset_mid();
      logic [31:0] value;
      logic [3:0] flags;
      logic [REG_DR_WIDTH-1:0] result;
      status_t status;
      nibble_t nibbles[$];
      take_path(1'b1, load_length, WARMUP_LENGTH);
      for (int i = 0; i < 6; i++) add_linear(MODEL_MASK_HOLD, seed_base + i, 0);
      send();
      repeat (3 * load_length) @(posedge vif.clk);

      // Write LBIST registers and a table entry under traffic
      $display("%s: LBIST registers written under traffic", test_name);
      apb_access(1'b1, 12'h000, 32'h0000_000c);
      apb_access(1'b1, 12'h00c, 32'h0000_2337);
      apb_access(1'b1, 12'h080, 32'h1234_5678);
      apb_access(1'b1, 12'h01c, 32'h0000_0000);
      apb_access(1'b1, 12'h020, 32'hcafe_f00d);
      apb_access(1'b1, 12'h024, 32'h0bad_cafe);
      apb_access(1'b0, 12'h01c, '0);

      // Reset the core in mid-load, long enough for CWDATA nibbles to be dropped
      check_cut_reset = 1'b1;
      $display("%s: core reset with channel traffic running", test_name);
      chan.flush();
      @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b0;
      repeat (8) @(posedge vif.clk);
      tap.cwdata_flags(flags);
      if (flags[0]) $fatal(1, "%s: CWDATA reports the core ready during reset", test_name);
      for (int i = 0; i < 4; i++) nibbles.push_back(NIB_LINEAR_HOLD);
      tap.cwdata_stream(nibbles, -1, flags);
      read_status(status);
      if (status !== '0) $fatal(1, "%s: STATUS not all zero during core reset", test_name);
      @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b1;

      // APB transfer whose access phase is the edge where the core leaves reset
      @(posedge vif.clk);
      apb_access(1'b0, 12'h000, 32'h0);
      apb_access(1'b1, 12'h004, 32'hffff_ffff);

      // Reset values again, the table entry kept
      apb_access(1'b0, 12'h00c, '0);
      apb_access(1'b0, 12'h080, '0);
      apb_access(1'b0, 12'h01c, '0);
      apb_access(1'b0, 12'h020, '0);
      apb_access(1'b0, 12'h024, '0);

      // TAP: poll until ready, then ordinary accesses
      sc_model_reset();
      regs.sync_misr();
      cut.clear();
      sb.clear_counts();
      for (int i = 0; i < OWN_POLL_LIMIT; i++) begin
        tap.access_scan(IR_CONFIG, {1'b1, 39'h0}, result);
        if (result[34]) break;
      end
      if (!result[34]) $fatal(1, "%s: core never reported ready after reset", test_name);
      tap.cwdata_flags(flags);
      $display("%s: CWDATA flags after reset %b", test_name, flags);
      if (!flags[0] || !flags[2])
        $fatal(1, "%s: expected core ready and overrun, got %b", test_name, flags);
      tap.config_read(CFG_CHAIN_LEN, value);
      if (value !== 32'(CHAIN_LEN_RESET))
        $fatal(1, "%s: CHAIN_LEN %0d after reset", test_name, value);
      tap.config_read(CFG_CTRL, value);
      if (value !== 32'h0) $fatal(1, "%s: CTRL %h after reset", test_name, value);
      read_status(status);
      if (status.owned || status.capture_count != 0 || status.signature != 0)
        $fatal(1, "%s: STATUS not cleared by the core reset", test_name);

      // Patterns through CWDATA after the reset, with a slow acknowledge
      quiesce_ack_delay = 40;
      take_path(1'b0, load_length, WARMUP_LENGTH);
      for (int i = 0; i < 3; i++) add_linear(MODEL_MASK_HOLD, seed_base + 10 + i, 0);
      send();
      wait_done();
      check_status("end");
    endtask

    // Acknowledge withdrawn while the tester owns the path
    task test_ack_drop();
      status_t status;
      longint  shifts_at_drop;
      take_path(1'b1, load_length, WARMUP_LENGTH);
      for (int i = 0; i < 4; i++) add_linear(MODEL_MASK_HOLD, seed_base + i, 0);
      send();
      repeat (3 * load_length) @(posedge vif.clk);
      $display("%s: acknowledge withdrawn after %0d shifts", test_name, cut.shifts);
      quiesce_force_low = 1'b1;
      repeat (2) @(posedge vif.clk);
      shifts_at_drop = cut.shifts;
      wait_done();
      read_status(status);
      $display("%s: owned %b refused %b, %0d shifts after the drop", test_name, status.owned,
               status.refused, cut.shifts - shifts_at_drop);
      if (status.owned || !status.refused)
        $fatal(1, "%s: expected the path released and the refused flag set", test_name);
      if (cut.shifts != shifts_at_drop)
        $fatal(
            1, "%s: %0d shifts after the acknowledge fell", test_name, cut.shifts - shifts_at_drop
        );
      quiesce_force_low = 1'b0;
    endtask

    // Core reset alone in the middle of a TAP-sourced frame, with the TAP
    // write pointer away from zero, then a stream through CWDATA again
    task test_core_reset_tap();
      logic [3:0] flags;
      logic [REG_DR_WIDTH-1:0] result;
      status_t status;
      nibble_t nibbles[$];
      take_path(1'b0, load_length, WARMUP_LENGTH);
      add_linear(MODEL_MASK_HOLD, seed_base + 0, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 1, 0);
      sc_model_build_raw(int'(NIB_IDLE));
      send();
      wait_done();
      check_status("before the reset");

      // Stream a third pattern and reset the core part-way through it
      add_linear(MODEL_MASK_HOLD, seed_base + 2, 0);
      sb.take_stream(nibbles);
      fork
        begin
          repeat (300) @(posedge vif.clk);
          #1ns;
          vif.rst_n = 1'b0;
          $display("%s: core reset during the CWDATA stream", test_name);
        end
      join_none
      tap.cwdata_stream(nibbles, -1, flags);
      if (vif.rst_n !== 1'b0) $fatal(1, "%s: the stream ended before the reset", test_name);
      tap.cwdata_flags(flags);
      if (flags[0] || !flags[2])
        $fatal(
            1, "%s: CWDATA flags %b during reset, expected not ready and overrun", test_name, flags
        );
      read_status(status);
      if (status !== '0) $fatal(1, "%s: STATUS not all zero during core reset", test_name);

      // An access during reset is dropped and flagged
      tap.access_scan(IR_CONFIG, {1'b0, 1'b1, CFG_MASK, 32'h0000_1234}, result);
      tap.access_scan(IR_CONFIG, {1'b1, 39'h0}, result);
      $display("%s: access capture during reset: done %b error %b ready %b dropped %b", test_name,
               result[32], result[33], result[34], result[35]);
      if (result[34] || !result[35])
        $fatal(1, "%s: expected not ready and dropped during reset", test_name);
      @(posedge vif.clk);
      #1ns;
      vif.rst_n = 1'b1;
      @(posedge vif.clk);
      apb_access(1'b1, 12'h010, 32'h5a5a_5a5a);
      apb_access(1'b0, 12'h010, '0);

      // Poll until ready, then stream again
      sc_model_reset();
      regs.sync_misr();
      cut.clear();
      sb.clear_counts();
      for (int i = 0; i < OWN_POLL_LIMIT; i++) begin
        tap.access_scan(IR_CONFIG, {1'b1, 39'h0}, result);
        if (result[34]) break;
      end
      if (!result[34]) $fatal(1, "%s: core never reported ready after reset", test_name);
      expect_access(1'b0, CFG_MASK, '0, 1'b0, 32'h0);
      take_path(1'b0, load_length, WARMUP_LENGTH);
      for (int i = 0; i < 3; i++) add_linear(MODEL_MASK_HOLD, seed_base + 10 + i, 0);
      send();
      wait_done();
      check_status("end");
    endtask

    // Encoded patterns: random care bits through the GF(2) encoder
    task test_encoded(input int percent_list[$], input int per_rate, input bit mask_new);
      int encoded;
      int tried;
      int care_total;
      int cells;
      care_total = 0;
      take_path(1'b1, load_length, WARMUP_LENGTH);
      cells = 0;
      for (int c = 0; c < NUM_CHAINS; c++) cells += int'(lengths[c]);
      foreach (percent_list[r]) begin
        encoded = 0;
        tried   = 0;
        while (encoded < per_rate && tried < 4 * per_rate) begin
          int unsigned state;
          logic [15:0] wanted;
          chain_image image;
          int care_chain[$];
          int care_cell[$];
          int care_value[$];
          nibble_t nibbles[$];
          care_chain.delete();
          care_cell.delete();
          care_value.delete();
          state = seed_base + 1000 * percent_list[r] + tried;
          tried++;
          sc_model_care_clear();
          for (int c = 0; c < NUM_CHAINS; c++) begin
            for (int k = 0; k < int'(lengths[c]); k++) begin
              state ^= state << 13;
              state ^= state >> 17;
              state ^= state << 5;
              if ((state % 100) < percent_list[r]) begin
                care_chain.push_back(c);
                care_cell.push_back(k);
                care_value.push_back(int'(state[20]));
                void'(sc_model_care_add(c, k, int'(state[20])));
              end
            end
          end
          wanted = 16'(state >> 8);
          if (mask_new) sc_model_care_mask(int'(wanted));
          if (sc_model_encode(int'(state)) == 0) begin
            $display("%s: %0d%% pattern %0d with %0d care bits not encodable", test_name,
                     percent_list[r], tried, care_chain.size());
            continue;
          end
          if (sc_model_build_linear(mask_new ? MODEL_MASK_NEW : MODEL_MASK_HOLD, 0) != 0)
            $fatal(1, "%s: build failed", test_name);
          sb.take_stream(nibbles);
          sb.feed(nibbles);

          // The model load must meet every care bit
          image = cut.expected_loads[$];
          foreach (care_chain[i]) begin
            if (image.bits[care_chain[i]][care_cell[i]] !== care_value[i][0])
              $fatal(
                  1,
                  "%s: encoded load misses care bit chain %0d cell %0d",
                  test_name,
                  care_chain[i],
                  care_cell[i]
              );
          end
          if (mask_new && sc_model_status(ST_MASK) != int'(wanted))
            $fatal(
                1, "%s: latched mask %h, wanted %h", test_name, sc_model_status(ST_MASK), wanted
            );
          chan.push(nibbles);
          encoded++;
          care_total += care_chain.size();
          $display("%s: %0d%% pattern %0d encoded with %0d care bits", test_name, percent_list[r],
                   tried, care_chain.size());
        end
        $display("%s: %0d%% care bits, %0d of %0d sample patterns encoded", test_name,
                 percent_list[r], encoded, tried);
        if (encoded < per_rate)
          $fatal(1, "%s: too few encodable patterns in the sample", test_name);
      end
      add_linear(MODEL_MASK_HOLD, seed_base + 99, 0);
      send();
      wait_done();
      if (mask_new) check_mask_register();
      check_status("end");
    endtask

    // Random mixed stream with errors, source changes, slow TAP and resets
    task test_random_mix(input int unsigned steps);
      int unsigned state;
      state = seed_base;
      void'($urandom(seed_base));
      split_tap_frames = 1'b1;
      take_path(1'b1, load_length, WARMUP_LENGTH);
      for (int step = 0; step < steps; step++) begin
        int unsigned choice;
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        choice = state % 100;
        if (sc_model_status(ST_RESUME_WAIT) == 1 && choice < 40) begin
          // A frame in flight after the error, which the receiver drops
          $display("%s: step %0d: LINEAR in resume wait", test_name, step);
          add_linear(MODEL_MASK_HOLD, state, 0);
          send();
        end else if (sc_model_status(ST_RESUME_WAIT) == 1) begin
          $display("%s: step %0d: RESUME at %0d", test_name, step, sc_model_status(ST_CAPTURE_COUNT
                   ));
          add_resume(sc_model_status(ST_CAPTURE_COUNT), sc_model_status(ST_CONTROL_COMMIT_COUNT));
          send();
        end else if (choice < 50) begin
          add_linear(int'(state >> 8) % 2 == 0 ? MODEL_MASK_HOLD : MODEL_MASK_FULL, state, 0);
          send();
        end else if (choice < 60) begin
          $display("%s: step %0d: LINEAR with a CRC error", test_name, step);
          add_linear(MODEL_MASK_HOLD, state, 16'h8000 >> (state % 16));
          send();
        end else if (choice < 70) begin
          add_expect();
          send();
        end else if (choice < 75) begin
          $display("%s: step %0d: CONTROL with a CRC error", test_name, step);
          sc_model_ctl_clear();
          sc_model_ctl_mask(int'(state));
          void'(sc_model_build_control(16'h0100, 0));
          send();
        end else if (choice < 80) begin
          $display("%s: step %0d: unknown header", test_name, step);
          sc_model_build_raw(4'hf);
          send();
        end else if (choice < 90) begin
          // Change the source between frames
          wait_done();
          $display("%s: step %0d: source %s", test_name, step,
                   channel_source ? string'("CWDATA") : string'("channels"));
          channel_source = !channel_source;
          tap.config_write(CFG_CTRL, CTRL_ATE_EN | (channel_source ? CTRL_CHAN_EN : 32'h0));
        end else if (choice < 95) begin
          wait_done();
          check_status($sformatf("step %0d", step));
          apb_random(state, 8);
          apb_access(1'b0, 12'h030, '0);
          apb_access(1'b0, 12'h034, '0);
        end else begin
          // Core reset under traffic, then take the path again
          $display("%s: step %0d: core reset under traffic", test_name, step);
          add_linear(MODEL_MASK_HOLD, state, 0);
          send();
          repeat (state % 100) @(posedge vif.clk);
          chan.flush();
          core_reset(5);
          repeat (4) @(posedge vif.clk);
          sc_model_reset();
          regs.sync_misr();
          cut.clear();
          sb.clear_counts();
          take_path(channel_source, load_length, WARMUP_LENGTH);
        end
      end
      if (sc_model_status(ST_RESUME_WAIT) == 1) begin
        add_resume(sc_model_status(ST_CAPTURE_COUNT), sc_model_status(ST_CONTROL_COMMIT_COUNT));
        send();
      end
      add_linear(MODEL_MASK_HOLD, seed_base + 1, 0);
      send();
      add_expect();
      send();
      wait_done();
      check_status("end");
    endtask


    // Queue ATPG-like chain loads for the compressor, patterns first to first + count - 1
    function void cw_queue_atpg(input int first, input int count, input int care_per_mille,
                                input int fill);
      sc_model_cw_clear();
      for (int p = first; p < first + count; p++)
      if (sc_model_cw_add_atpg(int'(seed_base) + p, care_per_mille, fill) < 0)
        $fatal(1, "%s: compressor refused pattern %0d", test_name, p);
    endfunction

    // Compress the queue into CODEWORD frames and report the figures
    function void cw_build(input bit ring, input int mask_mode, input int per_frame);
      int nibbles;
      int violations;
      longint bits;
      nibbles = sc_model_build_cw_frames(int'(ring), mask_mode, per_frame, int'(capture_config));
      if (nibbles < 0) $fatal(1, "%s: CODEWORD build failed", test_name);
      violations = sc_model_rate_check(int'(capture_config));
      if (violations != 0)
        $fatal(1, "%s: the compressed stream breaks the rate rule (%0d)", test_name, violations);
      bits = sc_model_cw_stat(CW_STAT_DECODED_BITS);
      $display(
          "%s: %0d loads, %0d decoded bits in %0d nibbles (%0d frames), ratio %0.2f, %0d entries %0d runs %0d literals %0d PAD %0d IDLE, %0d dictionary writes (%0d in mid-load), %0d runs across loads",
          test_name, sc_model_cw_pattern_count(), bits, nibbles, sc_model_cw_stat(CW_STAT_FRAMES),
          real'(bits) / (4.0 * real'(nibbles)), sc_model_cw_stat(CW_STAT_ENTRIES),
          sc_model_cw_stat(CW_STAT_RUNS), sc_model_cw_stat(CW_STAT_LITERALS), sc_model_cw_stat(
          CW_STAT_PADS), sc_model_cw_stat(CW_STAT_IDLES), sc_model_cw_stat(CW_STAT_DICT_WRITES),
          sc_model_cw_stat(CW_STAT_MIDLOAD_WRITES), sc_model_cw_stat(CW_STAT_SPANNING_RUNS));
    endfunction

    // Every queued chain load must be what the model loaded at its capture
    task cw_check_queue(input int first_image);
      chain_image image;
      int count;
      int errors;
      count  = sc_model_cw_pattern_count();
      errors = 0;
      if (cut.expected_loads.size() < first_image + count)
        $fatal(
            1,
            "%s: %0d loads expected in the model, %0d pending",
            test_name,
            count,
            cut.expected_loads.size() - first_image
        );
      for (int p = 0; p < count; p++) begin
        image = cut.expected_loads[first_image+p];
        for (int c = 0; c < NUM_CHAINS; c++) begin
          for (int k = 0; k < lengths[c]; k++) begin
            int slice;
            slice = int'(load_length) - 1 - k;
            if (image.bits[c][k] !== sc_model_cw_bit(p, slice * NUM_CHAINS + c) [0]) errors++;
          end
        end
      end
      if (errors != 0)
        $fatal(
            1, "%s: model decoded %0d bits that differ from the compressor input", test_name, errors
        );
    endtask

    // Compressed chain loads end to end, every load checked bit for bit at its capture
    task test_cw_chains(input bit channels, input int patterns, input int care_per_mille,
                        input int per_frame);
      take_path(channels, load_length, WARMUP_LENGTH);
      sc_model_cw_dict_reset();

      // X sources in groups 2 and 9, hidden by the MASK codeword of each set's first load
      for (int k = 0; k < lengths[17]; k += 3) sc_model_cut_set_x(17, k);
      for (int k = 0; k < lengths[75]; k += 3) sc_model_cut_set_x(75, k);
      for (int fill = 0; fill < 3; fill++) begin
        sc_model_cw_dict_sync();
        sc_model_cw_clear();
        for (int p = 0; p < patterns; p++) begin
          void'(sc_model_cw_add_atpg(int'(seed_base) + 100 * fill + p, care_per_mille, fill));
          if (p == 0) void'(sc_model_cw_set_mask(32'h0204 | (32'h0400 << fill)));
        end
        cw_build(1'b0, MODEL_MASK_HOLD, per_frame);
        cw_send();
        $display("%s: fill %0d sent, model loads equal the compressor input", test_name, fill);
      end
      add_expect();
      add_linear(MODEL_MASK_HOLD, seed_base + 99, 0);
      send();
      add_expect();
      send();
      wait_done();
      check_mask_register();
      check_status("end");
      if (sc_model_status(ST_FAIL) != 0 || sc_model_status(ST_COMPARE_DONE) != 1)
        $fatal(1, "%s: expected every compare to pass", test_name);
      if (cut.checked_loads != sc_model_status(ST_CAPTURE_COUNT))
        $fatal(
            1,
            "%s: %0d loads checked, model captured %0d",
            test_name,
            cut.checked_loads,
            sc_model_status(
                ST_CAPTURE_COUNT
            )
        );
      $display("%s: %0d loads checked bit for bit", test_name, cut.checked_loads);
    endtask

    // Encoded LINEAR patterns sent as ring injections through the decoder
    task test_cw_ring(input bit channels);
      int encoded;
      take_path(channels, load_length, WARMUP_LENGTH);
      sc_model_cw_dict_reset();
      sc_model_cw_clear();
      encoded = 0;
      for (int i = 0; encoded < 4 && i < 20; i++) begin
        int unsigned state;
        state = seed_base + i;
        sc_model_care_clear();
        for (int c = 0; c < NUM_CHAINS; c++) begin
          for (int k = 0; k < lengths[c]; k++) begin
            state ^= state << 13;
            state ^= state >> 17;
            state ^= state << 5;
            if ((state % 100) < 2) void'(sc_model_care_add(c, k, int'(state[20])));
          end
        end
        if (i % 2 == 1) sc_model_care_mask(int'(state >> 8));
        if (sc_model_encode(int'(state)) != 1) continue;
        if (sc_model_cw_add_injection() != 0) $fatal(1, "%s: injection refused", test_name);
        encoded++;
      end
      for (int i = 0; i < 2; i++) begin
        sc_model_inject_random(seed_base + 50 + i);
        void'(sc_model_cw_add_injection());
      end
      cw_build(1'b1, MODEL_MASK_NEW, 3);
      send();
      add_linear(MODEL_MASK_HOLD, seed_base + 99, 0);
      send();
      add_expect();
      send();
      wait_done();
      check_mask_register();
      check_status("end");
      if (sc_model_status(ST_CAPTURE_COUNT) != encoded + 3)
        $fatal(
            1,
            "%s: model captured %0d, expected %0d",
            test_name,
            sc_model_status(
                ST_CAPTURE_COUNT
            ),
            encoded + 3
        );
      $display("%s: %0d ring loads checked bit for bit", test_name, cut.checked_loads);
    endtask

    // Dictionary rewritten inside a load, and runs held across load boundaries
    task test_cw_corners();
      take_path(1'b1, load_length, WARMUP_LENGTH);
      sc_model_cw_dict_reset();

      // Dense words that change halfway through every load
      sc_model_cw_clear();
      for (int p = 0; p < 4; p++) begin
        void'(sc_model_cw_add_atpg(seed_base + p, 0, 0));
        for (int i = 0; i < int'(load_length) * NUM_CHAINS; i++) begin
          int word;
          word = (i < int'(load_length) * NUM_CHAINS / 2) ? 'h6 + p : 'h9 + 2 * p;
          void'(sc_model_cw_set_bit(i, (word >> (i % 4)) & 1));
        end
      end
      cw_build(1'b0, MODEL_MASK_HOLD, 2);
      if (sc_model_cw_stat(CW_STAT_MIDLOAD_WRITES) == 0)
        $fatal(1, "%s: no dictionary write inside a load", test_name);
      cw_send();

      // Zero stretches across every boundary
      queue_boundary_runs();
      if (sc_model_cw_stat(CW_STAT_SPANNING_RUNS) == 0)
        $fatal(1, "%s: no run across a load boundary", test_name);
      cw_send();
      add_linear(MODEL_MASK_HOLD, seed_base + 99, 0);
      send();
      add_expect();
      send();
      wait_done();
      check_status("end");
      if (sc_model_status(ST_FAIL) != 0 || sc_model_status(ST_COMPARE_DONE) != 1)
        $fatal(1, "%s: expected the compare to pass", test_name);
    endtask

    // Loads whose last and next first 300 bits are equal, so runs cross the boundary
    function void queue_boundary_runs();
      int bits;
      bits = int'(load_length) * NUM_CHAINS;
      sc_model_cw_dict_sync();
      sc_model_cw_clear();
      for (int p = 0; p < 4; p++) begin
        void'(sc_model_cw_add_atpg(seed_base + 10 + p, 30, p % 2));
        for (int i = 0; i < 300; i++) begin
          void'(sc_model_cw_set_bit(i, p % 2));
          void'(sc_model_cw_set_bit(bits - 1 - i, (p + 1) % 2));
        end
      end
      cw_build(1'b0, MODEL_MASK_HOLD, 4);
    endfunction

    // Error-free signature of a compressed set, from the model alone
    function logic [63:0] cw_reference_signature(input int count, input int care_per_mille,
                                                 input int fill, input int per_frame);
      nibble_t nibbles[$];
      sc_model_reset();
      sc_model_config(int'(load_length), int'(WARMUP_LENGTH));
      sc_model_take_path();
      sc_model_cw_dict_reset();
      cw_queue_atpg(0, count, care_per_mille, fill);
      if (sc_model_build_cw_frames(0, MODEL_MASK_HOLD, per_frame, int'(capture_config)) < 0)
        $fatal(1, "%s: CODEWORD build failed", test_name);
      add_linear(MODEL_MASK_HOLD, seed_base + 99, 0);
      sb.take_stream(nibbles);
      void'(feed_model_only(nibbles));
      cw_reference_signature = 64'(sc_model_signature());
      sc_model_reset();
      sc_model_cw_dict_reset();
      for (int c = 0; c < NUM_CHAINS; c++) sc_model_set_chain_length(c, int'(lengths[c]));
    endfunction

    // Flip one stream bit, counted as the compressor marks it (bit 3 of a nibble first)
    function void flip_stream_bit(ref nibble_t nibbles[$], input int bit_index);
      nibbles[bit_index/4][3-(bit_index%4)] ^= 1'b1;
    endfunction

    // RESUME at the model's counts, then the patterns from the first one not captured
    task cw_resume_and_resend(input int count, input int care_per_mille, input int fill,
                              input int per_frame, input int base_captures);
      int next;
      next = sc_model_status(ST_CAPTURE_COUNT) - base_captures;
      $display("%s: RESUME at %0d, resending patterns %0d to %0d with a rewritten dictionary",
               test_name, sc_model_status(ST_CAPTURE_COUNT), next, count - 1);
      add_resume(sc_model_status(ST_CAPTURE_COUNT), sc_model_status(ST_CONTROL_COMMIT_COUNT));
      send();
      sc_model_cw_dict_unknown();
      cw_queue_atpg(next, count - next, care_per_mille, fill);
      cw_build(1'b0, MODEL_MASK_HOLD, per_frame);
      cw_send();
    endtask

    // Load error in the last codewords of a load, frames in flight, RESUME and resend
    task test_cw_retry(input int corrupt_kind, input bit channels);
      localparam int Patterns = 6;
      localparam int Care = 30;
      localparam int Fill = 0;
      localparam int PerFrame = 2;
      localparam int ErrorPattern = 3;
      logic [63:0] reference;
      nibble_t nibbles[$];
      int mark;
      reference = cw_reference_signature(Patterns, Care, Fill, PerFrame);
      $display("%s: error-free signature %h", test_name, reference);
      take_path(channels, load_length, WARMUP_LENGTH);
      sc_model_cw_dict_reset();
      cw_queue_atpg(0, Patterns, Care, Fill);
      cw_build(1'b0, MODEL_MASK_HOLD, PerFrame);
      sb.take_stream(nibbles);
      if (corrupt_kind == 0) begin
        mark = sc_model_cw_mark(ErrorPattern, 0) + 8 + 5;
        $display("%s: CRC codeword of pattern %0d corrupted at stream bit %0d", test_name,
                 ErrorPattern, mark);
      end else begin
        mark = sc_model_cw_mark(ErrorPattern, 1);
        if (mark < 0)
          $fatal(1, "%s: pattern %0d has no data codeword of its own", test_name, ErrorPattern);
        $display("%s: prefix of the last data codeword of pattern %0d flipped at stream bit %0d",
                 test_name, ErrorPattern, mark);
      end
      flip_stream_bit(nibbles, mark);
      send_nibbles(nibbles);
      wait_done();
      check_status("after the error");
      if (sc_model_status(
              ST_LOAD_ERROR_COUNT
          ) != 1 || sc_model_status(
              ST_CAPTURE_COUNT
          ) != ErrorPattern)
        $fatal(
            1,
            "%s: model shows %0d load errors and %0d captures, expected 1 and %0d",
            test_name,
            sc_model_status(
                ST_LOAD_ERROR_COUNT
            ),
            sc_model_status(
                ST_CAPTURE_COUNT
            ),
            ErrorPattern
        );
      if (sb.dropped_count == 0) $fatal(1, "%s: no frame in flight was dropped", test_name);
      cw_resume_and_resend(Patterns, Care, Fill, PerFrame, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 99, 0);
      send();
      wait_done();
      check_status("end");
      check_signature_equals("end", "the error-free run", reference);
      if (sc_model_status(ST_CAPTURE_COUNT) != Patterns + 1)
        $fatal(
            1,
            "%s: model captured %0d, expected %0d",
            test_name,
            sc_model_status(
                ST_CAPTURE_COUNT
            ),
            Patterns + 1
        );
    endtask

    // TRST in Shift-DR in the middle of a CODEWORD load sent through CWDATA
    task test_cw_trst();
      localparam int Patterns = 4;
      localparam int Care = 30;
      localparam int Fill = 1;
      localparam int PerFrame = 2;
      logic [63:0] reference;
      nibble_t nibbles[$];
      nibble_t taken[$];
      logic [3:0] capture;
      int abort_nibble;
      reference = cw_reference_signature(Patterns, Care, Fill, PerFrame);
      $display("%s: error-free signature %h", test_name, reference);
      take_path(1'b0, load_length, WARMUP_LENGTH);
      sc_model_cw_dict_reset();
      cw_queue_atpg(0, Patterns, Care, Fill);
      cw_build(1'b0, MODEL_MASK_HOLD, PerFrame);
      abort_nibble = (sc_model_cw_mark(0, 0) + sc_model_cw_mark(1, 0)) / 8;
      sb.take_stream(nibbles);
      for (int i = 0; i < abort_nibble; i++) taken.push_back(nibbles[i]);
      sb.feed(taken);
      tap.cwdata_stream(nibbles, abort_nibble, capture);
      sc_model_tap_abort();
      $display("%s: TRST after %0d of %0d nibbles, in the second load of the first frame",
               test_name, abort_nibble, nibbles.size());
      repeat (DONE_CYCLES) @(posedge vif.clk);
      check_status("after the TAP reset");
      if (sc_model_status(ST_RESUME_WAIT) != 1 || sc_model_status(ST_LOAD_ERROR_COUNT) != 1)
        $fatal(1, "%s: model not in resume wait after one load error", test_name);
      cw_resume_and_resend(Patterns, Care, Fill, PerFrame, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 99, 0);
      send();
      wait_done();
      check_status("end");
      check_signature_equals("end", "the error-free run", reference);
    endtask

    // CONTROL frame with a compare against the model's good signature, optionally a MISR reset
    function void add_compare(input bit misr_reset);
      sc_model_ctl_clear();
      sc_model_ctl_expect(sc_model_good_signature());
      if (misr_reset) sc_model_ctl_misr_reset();
      if (sc_model_build_control(0, 0) < 0) $fatal(1, "%s: CONTROL build failed", test_name);
    endfunction

    // IDLE nibbles and a RESUME frame with the given counts
    function void add_resume_after(input int idles, input int index, input int control_count);
      sc_model_build_idle(idles);
      sc_model_build_resume(index, control_count, 0);
    endfunction

    task expect_model(input string what, input int field, input int value);
      if (sc_model_status(field) != value)
        $fatal(
            1,
            "%s: %s is %0d in the model, expected %0d",
            test_name,
            what,
            sc_model_status(
                field
            ),
            value
        );
    endtask

    // Both compares pass, counts as the protocol model gives
    task check_protocol_end(input int captures, input int commits);
      wait_done();
      check_status("end");
      expect_model("capture count", ST_CAPTURE_COUNT, captures);
      expect_model("commit count", ST_CONTROL_COMMIT_COUNT, commits);
      expect_model("fail flag", ST_FAIL, 0);
      expect_model("compare done", ST_COMPARE_DONE, 1);
      expect_model("resume wait", ST_RESUME_WAIT, 0);
    endtask

    // TRST in P1's load, RESUME (1, 0), P1, C0 (compare, MISR reset), P2, C1
    task test_abort_zero_fill();
      nibble_t nibbles[$];
      nibble_t taken[$];
      logic [3:0] capture;
      int abort_nibble;
      take_path(1'b0, load_length, WARMUP_LENGTH);
      add_linear(MODEL_MASK_HOLD, seed_base + 0, 0);
      send();
      add_linear(MODEL_MASK_HOLD, seed_base + 1, 0);
      sb.take_stream(nibbles);
      abort_nibble = 1 + WARMUP_LENGTH + load_length / 2;
      for (int i = 0; i < abort_nibble; i++) taken.push_back(nibbles[i]);
      sb.feed(taken);
      tap.cwdata_stream(nibbles, abort_nibble, capture);
      sc_model_tap_abort();
      $display("%s: TRST after %0d nibbles of P1", test_name, abort_nibble);
      repeat (DONE_CYCLES) @(posedge vif.clk);
      check_status("after the TAP reset");
      expect_model("load error count", ST_LOAD_ERROR_COUNT, 1);
      add_resume_after(RESUME_IDLES, 1, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 1, 0);
      send();
      add_compare(1'b1);
      send();
      add_linear(MODEL_MASK_HOLD, seed_base + 2, 0);
      send();
      add_compare(1'b0);
      send();
      check_protocol_end(3, 2);
      expect_model("load error count", ST_LOAD_ERROR_COUNT, 1);
    endtask

    // A bad header, RESUME (2, 0) and C0, a stale copy of both, then RESUME (2, 1)
    task test_stale_resume();
      nibble_t c0[$];
      take_path(1'b1, load_length, WARMUP_LENGTH);
      add_linear(MODEL_MASK_HOLD, seed_base + 0, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 1, 0);
      sc_model_build_raw(4'h1);
      add_resume_after(RESUME_IDLES, 2, 0);
      send();
      add_compare(1'b1);
      sb.take_stream(c0);
      send_nibbles(c0);
      expect_model("commit count after the first C0", ST_CONTROL_COMMIT_COUNT, 1);
      add_resume_after(RESUME_IDLES, 2, 0);
      send();
      send_nibbles(c0);
      wait_done();
      check_status("after the stale RESUME");
      expect_model("frame error count", ST_FRAME_ERROR_COUNT, 2);
      expect_model("commit count after the stale C0", ST_CONTROL_COMMIT_COUNT, 1);
      add_resume_after(RESUME_IDLES, 2, 1);
      add_linear(MODEL_MASK_HOLD, seed_base + 2, 0);
      send();
      add_compare(1'b0);
      send();
      check_protocol_end(3, 2);
    endtask

    // C0 with eight effects, a bad header at once, RESUME (2, 0) refused, RESUME (2, 1)
    task test_resume_after_commit();
      take_path(1'b1, load_length, WARMUP_LENGTH);
      add_linear(MODEL_MASK_HOLD, seed_base + 0, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 1, 0);
      send();
      sc_model_ctl_clear();
      sc_model_ctl_mask(16'h0003);
      sc_model_ctl_expect(sc_model_good_signature());
      sc_model_ctl_misr_reset();
      for (int e = 0; e < 4; e++) sc_model_ctl_dict_write(2 + e, 8, 8'h5a ^ e);
      if (sc_model_build_control(0, 0) < 0) $fatal(1, "%s: CONTROL build failed", test_name);
      sc_model_build_raw(4'h1);
      add_resume_after(RESUME_IDLES, 2, 0);
      add_resume_after(RESUME_IDLES, 2, 1);
      send();
      wait_done();
      check_status("after both RESUME frames");
      expect_model("frame error count", ST_FRAME_ERROR_COUNT, 2);
      add_linear(MODEL_MASK_HOLD, seed_base + 2, 0);
      send();
      add_compare(1'b0);
      send();
      check_protocol_end(3, 2);
      check_mask_register();
    endtask

    // Pattern whose last three load nibbles are IDLE, IDLE, RESUME header
    function void add_false_resume_pattern(input int seed);
      int total;
      sc_model_inject_random(seed);
      total = sc_model_inject_length();
      begin
        int kept[$];
        for (int i = 0; i < total; i++) kept.push_back(sc_model_inject_nibble(i));
        kept[total-3] = 0;
        kept[total-2] = 0;
        kept[total-1] = 'hc;
        sc_model_inject_clear();
        foreach (kept[i]) sc_model_inject_push(kept[i]);
      end
      if (sc_model_build_linear(MODEL_MASK_HOLD, 0) != 0) $fatal(1, "%s: build failed", test_name);
    endfunction

    // A RESUME hidden in a dropped load, with twelve and with two IDLE nibbles
    task test_resume_hunt();
      int frame_errors;
      take_path(1'b1, load_length, WARMUP_LENGTH);

      // Twelve IDLE nibbles: the RESUME is recognized
      add_linear(MODEL_MASK_HOLD, seed_base + 0, 16'h0010);
      add_false_resume_pattern(seed_base + 1);
      add_resume_after(RESUME_IDLES, 0, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 0, 0);
      add_false_resume_pattern(seed_base + 1);
      send();
      wait_done();
      check_status("after twelve IDLE nibbles");
      expect_model("capture count", ST_CAPTURE_COUNT, 2);
      expect_model("resume wait", ST_RESUME_WAIT, 0);
      frame_errors = sc_model_status(ST_FRAME_ERROR_COUNT);

      // Two IDLE nibbles: the RESUME is taken as the fields of the false one
      add_linear(MODEL_MASK_HOLD, seed_base + 2, 16'h0010);
      add_false_resume_pattern(seed_base + 3);
      add_resume_after(2, 2, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 2, 0);
      add_false_resume_pattern(seed_base + 3);

      // The resent P3 starts a second false RESUME, which the idle channel completes
      sc_model_build_idle(RESUME_IDLES);
      send();
      wait_done();
      check_status("after two IDLE nibbles");
      expect_model("resume wait", ST_RESUME_WAIT, 1);
      expect_model("capture count", ST_CAPTURE_COUNT, 2);
      expect_model("frame error count", ST_FRAME_ERROR_COUNT, frame_errors + 2);

      // Recover with twelve
      add_resume_after(RESUME_IDLES, 2, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 2, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 3, 0);
      send();
      add_compare(1'b0);
      send();
      check_protocol_end(4, 1);
    endtask

    // Core reset alone in the middle of a CODEWORD frame, then a fresh stream
    task test_cw_core_reset();
      take_path(1'b1, load_length, WARMUP_LENGTH);
      sc_model_cw_dict_reset();
      cw_queue_atpg(0, 4, 30, 0);
      cw_build(1'b0, MODEL_MASK_HOLD, 4);
      cw_send();
      repeat (3 * load_length) @(posedge vif.clk);
      $display("%s: core reset with a CODEWORD frame on the channels", test_name);
      chan.flush();
      core_reset(5);
      repeat (4) @(posedge vif.clk);
      sc_model_reset();
      cut.clear();
      sb.clear_counts();

      // The dictionary is back at its reset contents
      take_path(1'b1, load_length, WARMUP_LENGTH);
      sc_model_cw_dict_reset();
      cw_queue_atpg(10, 3, 30, 1);
      cw_build(1'b0, MODEL_MASK_HOLD, 3);
      cw_send();
      add_linear(MODEL_MASK_HOLD, seed_base + 99, 0);
      send();
      add_expect();
      send();
      wait_done();
      check_status("end");
      expect_model("capture count", ST_CAPTURE_COUNT, 4);
      expect_model("fail flag", ST_FAIL, 0);
    endtask

    // Bits of a hand-built payload, most significant first
    function void put_bits(ref bit payload[$], input int value, input int width);
      for (int b = width - 1; b >= 0; b--) payload.push_back(bit'((value >> b) & 1));
    endfunction

    // Chain loads of two 2,048-bit runs, each followed by 12 PAD nibbles, at channel rate
    task test_cw_long_run();
      bit payload[$];
      bit load_bits[$];
      logic [15:0] crc;
      int nibbles;
      int bits_per_load;
      take_path(1'b1, load_length, WARMUP_LENGTH);
      bits_per_load = int'(load_length) * NUM_CHAINS;
      for (int p = 0; p < 2; p++) begin
        int left;
        int value;
        load_bits.delete();
        left  = bits_per_load;
        value = 1 - p;

        // Wait out the pause that covers the capture before the load
        for (int i = 0; i < 16; i++) put_bits(payload, 'hb, 4);
        while (left > 0) begin
          int n;
          n = left < 2048 ? left : 2048;
          put_bits(payload, 'h9, 4);
          put_bits(payload, n - 1, 11);
          put_bits(payload, value, 1);
          for (int i = 0; i < n; i++) load_bits.push_back(bit'(value));
          if (left > n) for (int i = 0; i < 12; i++) put_bits(payload, 'hb, 4);
          left -= n;
          value = 1 - value;
        end
        crc = 16'hffff;
        foreach (load_bits[i])
        crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ load_bits[i]) ? 16'h1021 : 16'h0);
        put_bits(payload, 'ha6, 8);
        put_bits(payload, int'(crc), 16);
        for (int i = 0; i < 12; i++) put_bits(payload, 'hb, 4);
      end
      nibbles = (payload.size() + 3) / 4;
      sc_model_build_codeword(0, nibbles, 0);
      for (int i = 0; i < nibbles; i++) begin
        int nibble;
        nibble = 0;
        for (int b = 0; b < 4; b++)
        nibble = (nibble << 1) | ((4 * i + b < payload.size()) ? int'(payload[4*i+b]) : 0);
        sc_model_build_raw(nibble);
      end
      sc_model_build_idle(32);
      if (sc_model_rate_check(int'(capture_config)) != 0)
        $fatal(1, "%s: the hand-built frame breaks the rate rule", test_name);
      $display("%s: %0d payload nibbles for %0d bits of runs", test_name, nibbles,
               2 * bits_per_load);
      send();
      add_linear(MODEL_MASK_HOLD, seed_base + 99, 0);
      send();
      wait_done();
      check_status("end");
      expect_model("capture count", ST_CAPTURE_COUNT, 3);
      expect_model("load error count", ST_LOAD_ERROR_COUNT, 0);
    endtask

    // Random stream of CODEWORD, LINEAR, CONTROL and RESUME frames with CRC errors
    task test_cw_random_mix(input int unsigned steps);
      int unsigned state;
      state = seed_base;
      void'($urandom(seed_base));
      take_path(1'b1, load_length, WARMUP_LENGTH);
      sc_model_cw_dict_reset();
      for (int step = 0; step < steps; step++) begin
        int unsigned choice;
        nibble_t nibbles[$];
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        choice = state % 100;
        sc_model_cw_dict_sync();
        if (sc_model_status(ST_RESUME_WAIT) == 1 && choice >= 30) begin
          $display("%s: step %0d: RESUME at %0d", test_name, step, sc_model_status(ST_CAPTURE_COUNT
                   ));
          add_resume(sc_model_status(ST_CAPTURE_COUNT), sc_model_status(ST_CONTROL_COMMIT_COUNT));
          send();
        end else if (choice < 45) begin
          int loads;
          loads = 1 + int'(state >> 8) % 3;
          sc_model_cw_clear();
          for (int p = 0; p < loads; p++) begin
            void'(sc_model_cw_add_atpg(
                int'(state) + p, 5 + int'(state >> 12) % 80, int'(state >> 20) % 3
            ));
            if (((state >> (24 + p)) & 1) != 0) void'(sc_model_cw_set_mask(int'(state >> 4)));
          end
          $display("%s: step %0d: CODEWORD frame of %0d chain loads", test_name, step, loads);
          cw_build(1'b0, int'(state >> 16) % 3, 3);
          if (sc_model_status(ST_RESUME_WAIT) == 1) send();
          else cw_send();
        end else if (choice < 55) begin
          sc_model_cw_clear();
          for (int p = 0; p < 2; p++) begin
            sc_model_inject_random(int'(state) + p);
            void'(sc_model_cw_add_injection());
          end
          $display("%s: step %0d: CODEWORD frame of 2 ring loads", test_name, step);
          cw_build(1'b1, int'(state >> 16) % 3, 2);
          send();
        end else if (choice < 65) begin
          int loads;
          int victim;
          loads  = 2 + int'(state >> 8) % 2;
          victim = int'(state >> 12) % loads;
          sc_model_cw_clear();
          for (int p = 0; p < loads; p++)
          void'(sc_model_cw_add_atpg(int'(state) + p, 30, int'(state >> 20) % 3));
          $display("%s: step %0d: CODEWORD frame with a bad CRC in load %0d of %0d", test_name,
                   step, victim, loads);
          cw_build(1'b0, MODEL_MASK_HOLD, loads);
          sb.take_stream(nibbles);
          flip_stream_bit(nibbles, sc_model_cw_mark(victim, 0) + 8 + int'(state >> 16) % 16);
          send_nibbles(nibbles);
        end else if (choice < 75) begin
          add_linear(MODEL_MASK_HOLD, state, 0);
          send();
        end else if (choice < 85) begin
          add_expect();
          send();
        end else if (choice < 92) begin
          wait_done();
          channel_source = !channel_source;
          $display("%s: step %0d: source %s", test_name, step,
                   channel_source ? string'("channels") : string'("CWDATA"));
          tap.config_write(CFG_CTRL, CTRL_ATE_EN | (channel_source ? CTRL_CHAN_EN : 32'h0));
        end else begin
          wait_done();
          check_status($sformatf("step %0d", step));
        end
      end
      if (sc_model_status(ST_RESUME_WAIT) == 1) begin
        add_resume(sc_model_status(ST_CAPTURE_COUNT), sc_model_status(ST_CONTROL_COMMIT_COUNT));
        send();
      end
      add_linear(MODEL_MASK_HOLD, seed_base + 1, 0);
      send();
      add_expect();
      send();
      wait_done();
      check_status("end");
      $display("%s: %0d loads checked bit for bit, %0d load errors, %0d frame errors", test_name,
               cut.checked_loads, sc_model_status(ST_LOAD_ERROR_COUNT), sc_model_status(
               ST_FRAME_ERROR_COUNT));
    endtask

    // Test selection
    task run(input string name);
      int rates[$];
      test_name = name;
      seed_base = test_seed(test_name);
      $display("%s: start, %s chains, L = %0d, seed %h", test_name,
               long_chains ? string'("long") : string'("short"), load_length, seed_base);
      start_test();
      case (test_name)
        "linear_chan": test_linear(1'b1, long_chains ? 3 : 12);
        "linear_tap": test_linear(1'b0, long_chains ? 2 : 5);
        "period": test_period(CAPTURE_DEFAULT, WARMUP_LENGTH);
        "period_single": test_period(32'h0000_0032, 6);
        "mask_modes": test_mask_modes();
        "compare_pass": test_compare(1'b0);
        "compare_fail": test_compare(1'b1);
        "crc_retry": test_crc_retry(0);
        "load_corrupt_retry": test_crc_retry(1);
        "control_crc": test_control_crc();
        "tap_abort": test_tap_abort();
        "trst_mid": test_trst_mid();
        "core_reset_mid": test_core_reset_mid();
        "encoded": begin
          rates = '{2, 3};
          test_encoded(rates, long_chains ? 2 : 4, 1'b0);
        end
        "mask_new_encoded": begin
          rates = '{3};
          test_encoded(rates, 4, 1'b1);
        end
        "random_mix": test_random_mix(150);
        "ack_drop": test_ack_drop();
        "core_reset_tap": test_core_reset_tap();
        "config_access": test_config_access();
        "cw_chains": test_cw_chains(1'b1, long_chains ? 2 : 3, 30, 2);
        "cw_tap": test_cw_chains(1'b0, 2, 30, 2);
        "cw_ring": test_cw_ring(1'b1);
        "cw_corners": test_cw_corners();
        "cw_crc_last": test_cw_retry(0, 1'b1);
        "cw_crc_length": test_cw_retry(1, 1'b1);
        "cw_crc_last_tap": test_cw_retry(0, 1'b0);
        "cw_trst": test_cw_trst();
        "cw_core_reset": test_cw_core_reset();
        "cw_long_run": test_cw_long_run();
        "cw_random_mix": test_cw_random_mix(60);
        "abort_zero_fill": test_abort_zero_fill();
        "stale_resume": test_stale_resume();
        "resume_after_commit": test_resume_after_commit();
        "resume_hunt": test_resume_hunt();
        default: run_more(test_name);
      endcase
      if (regs.accesses != 0)
        $display(
            "%s: %0d LBIST register accesses checked, %0d refused",
            test_name,
            regs.accesses,
            regs.refusals
        );
    endtask

    // Tests of a derived class
    virtual task run_more(input string name);
      $fatal(1, "unknown test %s", name);
    endtask

  endclass

endpackage
