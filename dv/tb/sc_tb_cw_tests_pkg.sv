// CODEWORD load boundary and TAP reset tests

package sc_tb_cw_tests_pkg;
  import sc_pkg::*;
  import sc_model_pkg::*;
  import sc_tb_pkg::*;
  import sc_tap_bfm_pkg::*;
  import sc_tb_tests_pkg::*;
  import sc_tb_rx_tests_pkg::*;

  class cw_test extends rx_test;
    // What follows the codeword that completes a chain load
    localparam int ENDING_CRC = 0;
    localparam int ENDING_NEXT_LOAD = 1;
    localparam int ENDING_EXTRA_ENTRY = 2;
    localparam int ENDING_EXTRA_RUN = 3;
    localparam int ENDING_PAD = 4;

    // Last segment of a ring load
    localparam int LAST_LITERAL = 0;
    localparam int LAST_ENTRY = 1;
    localparam int LAST_RUN = 2;

    localparam int LITERAL_LONGEST = 32;
    localparam int RUN_WORTH = 20;
    localparam int CHAIN_RUN_LONGEST = 128;
    localparam int RING_BUCKET = 32;
    localparam int CHAIN_PAUSE_EXTRA = 8;
    localparam int RING_PAUSE_EXTRA = 16;
    localparam int EXTRA_RUN_LENGTH = 40;
    localparam int RESUME_TRST_FIELDS = 5;

    // Payload bits of the frame being built, and the decoded bits of the load being encoded
    bit frame_bits[$];
    bit load_bits [$];

    function new(virtual sc_top_if vif, tap_bfm tap, bit long_chains, int lengths[NUM_CHAINS]);
      super.new(vif, tap, long_chains, lengths);
    endfunction

    virtual task run_more(input string name);
      case (name)
        "cw_crc_missing": test_cw_crc_missing();
        "cw_ring_run_end": test_cw_ring_end(8, 1'b1);
        "cw_ring_cross": test_cw_ring_end(4, 1'b0);
        "resume_trst": test_resume_trst();
        default: super.run_more(name);
      endcase
    endtask

    function int unsigned next_state(input int unsigned state);
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int settle_cycles();
      return int'(capture_config[3:0]) + int'(capture_config[7:4]);
    endfunction

    // Payload builders
    function void emit(input int value, input int width);
      for (int b = width - 1; b >= 0; b--) frame_bits.push_back(bit'((value >> b) & 1));
    endfunction

    function void emit_pads(input int count);
      for (int i = 0; i < count; i++) emit(int'(CW_PAD), 4);
    endfunction

    function void emit_literal(input int first, input int count);
      emit(int'(CW_LITERAL), 4);
      emit(count - 1, LIT_LEN_BITS);
      for (int k = 0; k < count; k++) frame_bits.push_back(load_bits[first+k]);
    endfunction

    function void emit_run(input int count, input bit value);
      emit(int'(CW_RUN), 4);
      emit(count - 1, RUN_LEN_BITS);
      emit(int'(value), 1);
    endfunction

    function void emit_entry(input int entry);
      emit(entry < 8 ? entry : 'hc | (entry - 8), 4);
    endfunction

    function void emit_crc(input logic [15:0] crc);
      emit(int'(CW_CONTROL), 4);
      emit(int'(CTL_CRC), 4);
      emit(int'(crc), 16);
    endfunction

    // Close the payload with zero bits to a whole nibble and build the frame
    function void put_frame(input int mode);
      int nibbles;
      while (frame_bits.size() % 4 != 0) frame_bits.push_back(1'b0);
      nibbles = frame_bits.size() / 4;
      sc_model_build_codeword(mode, nibbles, 0);
      for (int i = 0; i < nibbles; i++) begin
        int nibble;
        nibble = 0;
        for (int b = 0; b < 4; b++) nibble = (nibble << 1) | int'(frame_bits[4*i+b]);
        sc_model_build_raw(nibble);
      end
      frame_bits.delete();
    endfunction

    // CRC-16 of the first count decoded bits of the load
    function logic [15:0] load_crc(input int count);
      logic [15:0] crc;
      crc = CRC_INIT;
      for (int i = 0; i < count; i++)
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ load_bits[i]) ? CRC_POLY : 16'h0);
      return crc;
    endfunction

    // Bits equal to the one at first, up to last or longest
    function int run_length(input int first, input int last, input int longest);
      int j;
      j = first;
      while (j < last && j - first < longest && load_bits[j] == load_bits[first]) j++;
      return j - first;
    endfunction

    function bit run_starts(input int first, input int last);
      return run_length(first, last, RUN_WORTH) >= RUN_WORTH;
    endfunction

    // Data codewords for load bits first to last - 1: runs for long stretches, literals
    // between them, and with drain set PAD codewords that let the ring take each output
    function void encode_load(input int first, input int last, input int longest_run,
                              input bit drain);
      int i;
      i = first;
      while (i < last) begin
        int run;
        int j;
        run = run_length(i, last, longest_run);
        if (run >= RUN_WORTH) begin
          emit_run(run, load_bits[i]);
          if (drain) emit_pads((run + 3) / 4);
          i += run;
          continue;
        end
        j = i;
        while (j < last && j - i < LITERAL_LONGEST && !run_starts(j, last)) j++;
        emit_literal(i, j - i);
        if (drain) emit_pads((j - i + 3) / 4);
        i = j;
      end
    endfunction

    // Random chain load: stretches of one value between noisy stretches
    function void make_chain_load(input int index);
      int unsigned state;
      int size;
      state = next_state(seed_base ^ (32'h9e37_79b9 * (index + 1)));
      size  = int'(load_length) * NUM_CHAINS;
      load_bits.delete();
      while (load_bits.size() < size) begin
        int length;
        state  = next_state(state);
        length = 1 + int'((state >> 8) % 96);
        if (state[0]) begin
          for (int k = 0; k < length && load_bits.size() < size; k++) load_bits.push_back(state[1]);
        end else begin
          for (int k = 0; k < length && load_bits.size() < size; k++) begin
            state = next_state(state);
            load_bits.push_back(state[3]);
          end
        end
      end
    endfunction

    // Chain frame of loads first to first + count - 1. The last load ends as ending
    // gives, which for every value but ENDING_CRC breaks the CODEWORD frame rules.
    function void add_chain_frame(input int first, input int count, input int ending);
      int pause;
      int size;
      pause = settle_cycles() + CHAIN_PAUSE_EXTRA;
      for (int p = first; p < first + count; p++) begin
        emit_pads(pause);
        make_chain_load(p);
        size = load_bits.size();
        encode_load(0, size, CHAIN_RUN_LONGEST, 1'b0);
        if (p < first + count - 1 || ending == ENDING_CRC) begin
          emit_crc(load_crc(size));
          continue;
        end
        case (ending)
          // CRC codeword dropped: the next load's first data codeword follows at once
          ENDING_NEXT_LOAD: begin
            make_chain_load(p + 1);
            encode_load(0, size, CHAIN_RUN_LONGEST, 1'b0);
            emit_crc(load_crc(size));
          end

          // The tester's load is one codeword longer than the chains take
          ENDING_EXTRA_ENTRY: begin
            emit_entry(0);
            for (int k = sc_model_dict_length(0) - 1; k >= 0; k--)
            load_bits.push_back(bit'((sc_model_dict_data(0) >> k) & 1));
            emit_crc(load_crc(load_bits.size()));
          end
          ENDING_EXTRA_RUN: begin
            emit_run(EXTRA_RUN_LENGTH, ~load_bits[size-1]);
            for (int k = 0; k < EXTRA_RUN_LENGTH; k++) load_bits.push_back(~load_bits[size-1]);
            emit_crc(load_crc(load_bits.size()));
          end

          // PAD between the last data codeword and the CRC codeword
          default: begin
            emit_pads(1);
            emit_crc(load_crc(size));
          end
        endcase
      end
      put_frame(MODEL_MASK_HOLD << 2);
      sc_model_build_idle(pause);
    endfunction

    // Check the chain frames in the stream buffer against the rate rule
    function int stream_violations();
      int violations;
      violations = sc_model_rate_check(int'(capture_config));
      if (violations < 0) $fatal(1, "%s: the rate check cannot read the stream", test_name);
      return violations;
    endfunction

    // Error-free signature of the chain loads, a LINEAR pattern and a compare
    function logic [63:0] missing_crc_reference(input int loads);
      nibble_t nibbles[$];
      sc_model_reset();
      sc_model_config(int'(load_length), int'(WARMUP_LENGTH));
      sc_model_take_path();
      add_chain_frame(0, loads, ENDING_CRC);
      if (stream_violations() != 0)
        $fatal(1, "%s: the error-free chain frame breaks the rate rule", test_name);
      sb.take_stream(nibbles);
      if (feed_model_only(nibbles) & EV_LOAD_ERROR)
        $fatal(1, "%s: the model refused the error-free chain frame", test_name);
      add_linear(MODEL_MASK_HOLD, seed_base + 99, 0);
      sb.take_stream(nibbles);
      void'(feed_model_only(nibbles));
      add_expect();
      sb.take_stream(nibbles);
      void'(feed_model_only(nibbles));
      missing_crc_reference = 64'(sc_model_signature());
      sc_model_reset();
      sc_model_cut_clear();
      for (int c = 0; c < NUM_CHAINS; c++) sc_model_set_chain_length(c, int'(lengths[c]));
    endfunction

    // A chain load followed by anything but its CRC codeword: a data codeword of the next
    // load, one dictionary entry or run too many, or a PAD. Each is a load error after
    // all L slices, then RESUME and a resend.
    task test_cw_crc_missing();
      localparam int Loads = 6;
      string ending_names[4];
      logic [63:0] reference;
      int next;
      ending_names = '{
          "the next load's first data codeword",
          "an extra dictionary entry",
          "an extra run",
          "a PAD codeword"
      };
      reference = missing_crc_reference(Loads);
      $display("%s: error-free signature %h", test_name, reference);
      take_path(1'b1, load_length, WARMUP_LENGTH);
      chan.resp0_rises = 0;
      next = 0;
      for (int e = 0; e < 4; e++) begin
        string step;
        step = $sformatf("load %0d followed by %s", next + 1, ending_names[e]);

        // A good load, the failing one and a LINEAR frame in flight
        add_chain_frame(next, 2, ENDING_NEXT_LOAD + e);
        $display("%s: %s, rate rule violations %0d", test_name, step, stream_violations());
        send();
        add_linear(MODEL_MASK_HOLD, seed_base + 50 + e, 0);
        send();
        wait_done();
        check_status(step);
        expect_model("capture count", ST_CAPTURE_COUNT, next + 1);
        expect_model("load error count", ST_LOAD_ERROR_COUNT, e + 1);
        expect_model("resume wait", ST_RESUME_WAIT, 1);
        if (cut.shifts != sb.shift_count)
          $fatal(
              1,
              "%s: %s: %0d shifts at the CUT, the model shifted %0d",
              test_name,
              step,
              cut.shifts,
              sb.shift_count
          );

        // Resend from the failed load
        next++;
        add_resume(sc_model_status(ST_CAPTURE_COUNT), sc_model_status(ST_CONTROL_COMMIT_COUNT));
        send();
      end

      // The last two loads, the final unload and the compare
      add_chain_frame(next, Loads - next, ENDING_CRC);
      if (stream_violations() != 0)
        $fatal(1, "%s: the last chain frame breaks the rate rule", test_name);
      cw_send_loads(Loads - next);
      add_linear(MODEL_MASK_HOLD, seed_base + 99, 0);
      send();
      add_expect();
      send();
      wait_done();
      check_status("end");
      check_signature_equals("end", "the error-free run", reference);
      expect_model("capture count", ST_CAPTURE_COUNT, Loads + 1);
      expect_model("fail flag", ST_FAIL, 0);
      expect_model("compare done", ST_COMPARE_DONE, 1);
      if (cut.checked_loads != Loads + 1)
        $fatal(1, "%s: %0d loads checked, expected %0d", test_name, cut.checked_loads, Loads + 1);
      if (chan.resp0_rises != 4)
        $fatal(1, "%s: o_resp[0] rose %0d times, expected 4", test_name, chan.resp0_rises);
    endtask

    // Send a CODEWORD stream whose loads must all be captured by the model
    task cw_send_loads(input int loads);
      int captures;
      int errors;
      captures = sb.capture_count;
      errors   = sb.load_error_count;
      send();
      if (sb.capture_count != captures + loads || sb.load_error_count != errors)
        $fatal(
            1,
            "%s: the model captured %0d of %0d loads with %0d load errors",
            test_name,
            sb.capture_count - captures,
            loads,
            sb.load_error_count - errors
        );
    endtask

    // Ring load from a random injection whose last count decoded bits form the last
    // segment; a run or entry ending gets value there and the opposite bit before it
    function void make_ring_load(input int seed, input int kind, input int count, input bit value);
      int size;
      sc_model_inject_random(seed);
      load_bits.delete();
      for (int j = 0; j < sc_model_inject_length(); j++)
      for (int b = 0; b < 4; b++) load_bits.push_back(bit'((sc_model_inject_nibble(j) >> b) & 1));
      size = load_bits.size();
      if (kind != LAST_LITERAL) begin
        for (int i = size - count; i < size; i++) load_bits[i] = value;
        load_bits[size-count-1] = ~value;
      end

      // Injection nibbles back from the edited bits
      sc_model_inject_clear();
      for (int j = 0; j < size / 4; j++) begin
        int nibble;
        nibble = 0;
        for (int b = 0; b < 4; b++) nibble |= int'(load_bits[4*j+b]) << b;
        sc_model_inject_push(nibble);
      end
    endfunction

    // Ring frame of loads first to last - 1, whose last segments cross the slice
    // boundary at bit 128
    function void add_ring_frame(input int mask_mode, input int first, input int last,
                                 input int seeds[$], input int kinds[$], input int counts[$],
                                 input int values[$]);
      int pause;
      int size;
      int crc;
      int entry_length;
      int entry_data;
      pause = settle_cycles() + sc_model_status(ST_WARMUP) + RING_PAUSE_EXTRA;
      for (int p = first; p < last; p++) begin
        make_ring_load(seeds[p], kinds[p], counts[p], bit'(values[p]));
        size = load_bits.size();
        if (size <= NUM_CHAINS || size - counts[p] >= NUM_CHAINS)
          $fatal(
              1,
              "%s: a last segment of %0d bits in a %0d-bit ring load misses bit %0d",
              test_name,
              counts[p],
              size,
              NUM_CHAINS
          );
        crc = sc_model_inject_crc();
        if (crc < 0) $fatal(1, "%s: no CRC for the injection buffer", test_name);

        // The pause, then whatever the previous last segment left in the bucket
        emit_pads(pause + (p == first ? 0 : (counts[p-1] + 3) / 4));
        encode_load(0, size - counts[p], RING_BUCKET, 1'b1);
        case (kinds[p])
          LAST_LITERAL: emit_literal(size - counts[p], counts[p]);
          LAST_ENTRY: begin
            entry_length = sc_model_dict_length(values[p]);
            entry_data   = sc_model_dict_data(values[p]);
            if (entry_length != counts[p] || entry_data != (values[p] != 0 ? -1 : 0))
              $fatal(
                  1,
                  "%s: dictionary entry %0d is not %0d bits of %0d",
                  test_name,
                  values[p],
                  counts[p],
                  values[p]
              );
            emit_entry(values[p]);
          end
          default: emit_run(counts[p], bit'(values[p]));
        endcase
        emit_crc(16'(crc));
      end
      put_frame(1 | (mask_mode << 2));
      sc_model_build_idle(pause + (counts[last-1] + 3) / 4);
    endfunction

    // Ring loads at L = 32 whose last segment crosses bit 128: runs of 33 to 64 bits at
    // W = 8, which the rate rule's bucket of 32 bits cannot hold, or segments of 17 to
    // 32 bits within the rate rule at W = 4. Every load is checked bit for bit.
    task test_cw_ring_end(input int unsigned warmup, input bit long_runs);
      int seeds[$];
      int kinds[$];
      int counts[$];
      int values[$];
      int violations;
      int loads;
      if (long_runs) begin
        counts = '{33, 40, 48, 57, 64, 36};
        values = '{0, 1, 0, 1, 1, 0};
        kinds  = '{LAST_RUN, LAST_RUN, LAST_RUN, LAST_RUN, LAST_RUN, LAST_RUN};
      end else begin
        counts = '{32, 32, 17, 17, 32, 24};
        values = '{0, 1, 1, 0, 0, 1};
        kinds  = '{LAST_LITERAL, LAST_ENTRY, LAST_RUN, LAST_LITERAL, LAST_ENTRY, LAST_RUN};
      end
      foreach (counts[p]) seeds.push_back(int'(seed_base) + 7 * p);
      loads = counts.size();
      take_path(1'b1, load_length, warmup);

      // Two frames, mask mode hold and then new
      for (int f = 0; f < 2; f++) begin
        int first;
        int last;
        first = f * loads / 2;
        last  = (f + 1) * loads / 2;
        add_ring_frame(f == 0 ? MODEL_MASK_HOLD : MODEL_MASK_NEW, first, last, seeds, kinds, counts,
                       values);
        violations = stream_violations();
        for (int p = first; p < last; p++) begin
          string kind;
          kind = kinds[p] == LAST_RUN ? "run" : (kinds[p] == LAST_ENTRY ? "entry" : "literal");
          $display("%s: ring load %0d of %0d bits ends with a %0d-bit %s of %0d", test_name, p,
                   4 * (warmup + load_length), counts[p], kind, values[p]);
        end
        $display("%s: ring frame %0d, rate rule violations %0d", test_name, f, violations);
        if (!long_runs && violations != 0)
          $fatal(1, "%s: the ring frame breaks the rate rule", test_name);
        if (long_runs && violations == 0)
          $fatal(1, "%s: the runs should exceed the ring bucket of the rate rule", test_name);
        cw_send_loads(last - first);
      end
      add_linear(MODEL_MASK_HOLD, seed_base + 99, 0);
      send();
      add_expect();
      send();
      wait_done();
      check_mask_register();
      check_status("end");
      expect_model("capture count", ST_CAPTURE_COUNT, loads + 1);
      expect_model("load error count", ST_LOAD_ERROR_COUNT, 0);
      expect_model("fail flag", ST_FAIL, 0);
      if (cut.checked_loads != loads + 1)
        $fatal(1, "%s: %0d loads checked, expected %0d", test_name, cut.checked_loads, loads + 1);
      $display("%s: %0d ring loads checked bit for bit", test_name, loads);
    endtask

    // IDLE nibbles and a RESUME through CWDATA, with TRST after the header and some fields
    task resume_with_trst(input int fields, input string step);
      nibble_t nibbles[$];
      nibble_t taken[$];
      logic [3:0] capture;
      int abort_nibble;
      add_resume(sc_model_status(ST_CAPTURE_COUNT), sc_model_status(ST_CONTROL_COMMIT_COUNT));
      sb.take_stream(nibbles);
      abort_nibble = RESUME_IDLES + 1 + fields;
      for (int i = 0; i < abort_nibble; i++) taken.push_back(nibbles[i]);
      sb.feed(taken);
      expect_model("frame in progress", ST_IN_FRAME, 1);
      tap.cwdata_stream(nibbles, abort_nibble, capture);
      sc_model_tap_abort();
      $display("%s: %s: TRST after %0d of the %0d RESUME field and CRC nibbles", test_name, step,
               fields, RESUME_NIBBLES - 1);
      repeat (DONE_CYCLES) @(posedge vif.clk);
      check_status(step);
    endtask

    // TAP reset in a RESUME frame from CWDATA, outside and inside resume wait
    task test_resume_trst();
      int seeds[$];
      logic [63:0] reference;
      for (int i = 0; i < 6; i++) seeds.push_back(seed_base + i);
      reference = reference_signature(seeds, 2, load_length, WARMUP_LENGTH);
      $display("%s: error-free signature %h", test_name, reference);
      take_path(1'b0, load_length, WARMUP_LENGTH);
      chan.resp0_rises = 0;
      for (int i = 0; i < 2; i++) send_with_compares(seeds, i);
      wait_done();
      check_status("before the first RESUME");

      // A RESUME that would be a no-op: the reset makes it a frame error
      resume_with_trst(RESUME_TRST_FIELDS, "RESUME outside resume wait");
      expect_model("frame error count", ST_FRAME_ERROR_COUNT, 1);
      expect_model("load error count", ST_LOAD_ERROR_COUNT, 0);
      expect_model("resume wait", ST_RESUME_WAIT, 1);
      add_resume(sc_model_status(ST_CAPTURE_COUNT), sc_model_status(ST_CONTROL_COMMIT_COUNT));
      send();
      for (int i = 2; i < 4; i++) send_with_compares(seeds, i);
      wait_done();
      check_status("after the second RESUME");
      expect_model("resume wait", ST_RESUME_WAIT, 0);

      // Load error, then the tester's RESUME cut by the reset keeps resume wait
      add_linear(MODEL_MASK_HOLD, seeds[4], 16'h0200);
      send();
      wait_done();
      check_status("after the load error");
      expect_model("load error count", ST_LOAD_ERROR_COUNT, 1);
      resume_with_trst(RESUME_NIBBLES - 2, "RESUME in resume wait");
      expect_model("frame error count", ST_FRAME_ERROR_COUNT, 2);
      expect_model("resume wait", ST_RESUME_WAIT, 1);

      // RESUME and resend from the failed pattern
      add_resume(sc_model_status(ST_CAPTURE_COUNT), sc_model_status(ST_CONTROL_COMMIT_COUNT));
      send();
      for (int i = 4; i < seeds.size(); i++) send_with_compares(seeds, i);
      wait_done();
      check_status("end");
      check_signature_equals("end", "the error-free run", reference);
      expect_model("resume wait", ST_RESUME_WAIT, 0);
      expect_model("fail flag", ST_FAIL, 0);
      expect_model("capture count", ST_CAPTURE_COUNT, seeds.size());
      if (chan.resp0_rises != 2)
        $fatal(1, "%s: o_resp[0] rose %0d times, expected 2", test_name, chan.resp0_rises);
    endtask

  endclass

endpackage
