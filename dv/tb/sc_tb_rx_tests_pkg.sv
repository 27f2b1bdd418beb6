// Receiver and response pin tests

package sc_tb_rx_tests_pkg;
  import sc_pkg::*;
  import sc_model_pkg::*;
  import sc_tb_pkg::*;
  import sc_tap_bfm_pkg::*;
  import sc_tb_tests_pkg::*;

  class rx_test extends top_test;
    localparam logic [31:0] CTRL_DIAG_EN = 32'h4;
    localparam logic [15:0] X_GROUPS = 16'h0204;
    localparam int DIAG_LATENCY_MAX = 32;
    localparam int DIAG_SETTLE_CYCLES = 8;
    localparam int CAPTURE_COUNT_WRAP = 65536;
    localparam int ITEM_LINEAR = 0;
    localparam int ITEM_CODEWORD = 1;
    localparam int ITEM_COMPARE = 2;

    // Watch of o_resp[0] from a load error to the RESUME
    bit resp_watch;
    bit resp_watch_armed;
    int unsigned resp_watch_drops;

    // o_resp after every core edge and the edge of every shift pulse
    bit diag_monitor_on;
    logic [1:0] diag_resp[$];
    longint diag_shift_edge[$];
    int diag_latency;
    bit diag_candidate[DIAG_LATENCY_MAX+1];

    function new(virtual sc_top_if vif, tap_bfm tap, bit long_chains, int lengths[NUM_CHAINS]);
      super.new(vif, tap, long_chains, lengths);
      diag_latency = -1;
    endfunction

    virtual task run_more(input string name);
      case (name)
        "false_resume": test_false_resume(1'b0);
        "false_resume_zero": test_false_resume(1'b1);
        "resume_soak": test_resume_soak(60);
        "capture_wrap": test_capture_wrap();
        "diag_mode": test_diag_mode();
        "overflow_in_control": test_overflow_in_control();
        default: $fatal(1, "unknown test %s", name);
      endcase
    endtask

    // P0, P1, C0 with an input FIFO overflow in its payload, 12 IDLE nibbles,
    // RESUME (2, 0), C0, P2 and C1. The overflow is forced by holding the link
    // from the channel FIFO to the receiver, which a stream that meets the rate
    // rule never does.
    task test_overflow_in_control();
      localparam int STALL_AFTER = 9;
      localparam int STALL_LIMIT = 4000;
      localparam int CONTROL_HEAD = 5;
      localparam int CRC_NIBBLES = 4;
      nibble_t c0[$];
      nibble_t taken_part[$];
      nibble_t dropped_part[$];
      longint shifts_before;
      int lost;
      int waited;
      take_path(1'b1, load_length, WARMUP_LENGTH);
      add_linear(MODEL_MASK_HOLD, seed_base + 0, 0);
      add_linear(MODEL_MASK_HOLD, seed_base + 1, 0);
      send();
      wait_done();
      check_status("after P0 and P1");

      // C0 compares, resets the MISR and sets a mask, so a commit shows in the mask register
      sc_model_ctl_clear();
      sc_model_ctl_expect(sc_model_good_signature());
      sc_model_ctl_misr_reset();
      sc_model_ctl_mask(16'h0f00);
      if (sc_model_build_control(0, 0) < 0) $fatal(1, "%s: CONTROL build failed", test_name);
      sb.take_stream(c0);

      // Send C0 with the link held after STALL_AFTER of its nibbles
      shifts_before = cut.shifts;
      stall.arm(STALL_AFTER);
      chan.push(c0);
      waited = 0;
      while (!stall.done) begin
        @(posedge vif.clk);
        waited++;
        if (waited > STALL_LIMIT) $fatal(1, "%s: the stall never released", test_name);
      end
      lost = STALL_AFTER + 16;
      $display("%s: %0d of %0d C0 nibbles taken, nibble %0d lost, %0d overflows", test_name,
               stall.taken, c0.size(), lost, stall.overflows);
      if (stall.overflows != 1 || stall.taken != STALL_AFTER + 1)
        $fatal(
            1,
            "%s: %0d overflows with %0d nibbles taken, expected one after %0d",
            test_name,
            stall.overflows,
            stall.taken,
            STALL_AFTER + 1
        );
      if (stall.taken <= CONTROL_HEAD || lost >= c0.size() - CRC_NIBBLES)
        $fatal(1, "%s: the overflow is not inside the payload of C0", test_name);

      // The model takes what the receiver took, the overflow, then the rest without the lost nibble
      foreach (c0[i]) begin
        if (i < stall.taken) taken_part.push_back(c0[i]);
        else if (i != lost) dropped_part.push_back(c0[i]);
      end
      sb.feed(taken_part);
      sc_model_overflow();
      sb.feed(dropped_part);
      wait_done();
      check_status("after the overflow");
      expect_model("load error count", ST_LOAD_ERROR_COUNT, 1);
      expect_model("control error count", ST_CONTROL_ERROR_COUNT, 0);
      expect_model("commit count", ST_CONTROL_COMMIT_COUNT, 0);
      expect_model("capture count", ST_CAPTURE_COUNT, 2);
      expect_model("resume wait", ST_RESUME_WAIT, 1);
      expect_model("compare done", ST_COMPARE_DONE, 0);
      check_mask_register();
      if (cut.shifts != shifts_before)
        $fatal(1, "%s: %0d shifts after the overflow", test_name, cut.shifts - shifts_before);

      // Resume and send C0 again, then P2 and C1
      add_resume_after(RESUME_IDLES, 2, 0);
      send();
      send_nibbles(c0);
      add_linear(MODEL_MASK_HOLD, seed_base + 2, 0);
      send();
      add_compare(1'b0);
      send();
      check_protocol_end(3, 2);
      expect_model("load error count", ST_LOAD_ERROR_COUNT, 1);
      expect_model("compacted responses", ST_COMPACTED_COUNT, 2);
      check_mask_register();
    endtask

    // Count the cycles with o_resp[0] low, from its first rise until the watch stops
    task start_resp_watch();
      resp_watch = 1'b1;
      resp_watch_armed = 1'b0;
      resp_watch_drops = 0;
      fork
        begin
          while (resp_watch && vif.resp[0] !== 1'b1) @(posedge vif.clk);
          resp_watch_armed = resp_watch;
          while (resp_watch) begin
            @(posedge vif.clk);
            if (resp_watch && vif.resp[0] !== 1'b1) resp_watch_drops++;
          end
        end
      join_none
    endtask

    task stop_resp_watch(input string step);
      resp_watch = 1'b0;
      @(posedge vif.clk);
      if (!resp_watch_armed) $fatal(1, "%s: %s: o_resp[0] never rose", test_name, step);
      if (resp_watch_drops != 0)
        $fatal(
            1,
            "%s: %s: o_resp[0] low in %0d cycles of resume wait",
            test_name,
            step,
            resp_watch_drops
        );
      $display("%s: %s: o_resp[0] stayed high through resume wait", test_name, step);
    endtask

    // Feed nibbles one at a time and note where a frame starts, fails or resumes
    task send_marked(input nibble_t nibbles[$], ref int headers[$], ref int errors[$],
                     ref int resumes[$]);
      nibble_t one[$];
      foreach (nibbles[i]) begin
        one.delete();
        one.push_back(nibbles[i]);
        sb.feed(one);
        if (sb.last_events & EV_HEADER) headers.push_back(i);
        if (sb.last_events & EV_FRAME_ERROR) errors.push_back(i);
        if (sb.last_events & EV_RESUME) resumes.push_back(i);
      end
      transmit(nibbles);
    endtask

    // Dictionary entry of a one-nibble data codeword, or -1
    function int nibble_entry(input int nibble);
      if (nibble < 8) return nibble;
      if (nibble >= 'hc) return 8 + (nibble & 3);
      return -1;
    endfunction

    function void push_entry_bits(ref bit load_bits[$], input int entry);
      int length;
      int data;
      length = sc_model_dict_length(entry);
      data   = sc_model_dict_data(entry);
      for (int k = length - 1; k >= 0; k--) load_bits.push_back(bit'((data >> k) & 1));
    endfunction

    // One chain load of one-nibble dictionary codewords that carries the given
    // nibbles after 16 PAD codewords, then its CRC codeword and the pause
    function void add_crafted_codeword(input int crafted[$], output int crafted_at);
      int fillers[8];
      int payload[$];
      bit load_bits[$];
      int load_size;
      int pause;
      logic [15:0] crc;
      fillers = '{1, 2, 3, 5, 6, 7, 'hd, 'he};
      load_size = int'(load_length) * NUM_CHAINS;
      pause = int'(capture_config[3:0]) + int'(capture_config[7:4]) + 8;

      // PAD codewords cover the pause before the load
      for (int i = 0; i < 16; i++) payload.push_back('hb);
      crafted_at = payload.size();
      foreach (crafted[i]) begin
        if (nibble_entry(crafted[i]) < 0)
          $fatal(1, "%s: crafted nibble %h is not a dictionary codeword", test_name, crafted[i]);
        payload.push_back(crafted[i]);
        push_entry_bits(load_bits, nibble_entry(crafted[i]));
      end

      // Fill the load with entries that never start a RESUME
      for (int i = 0; load_bits.size() < load_size; i++) begin
        payload.push_back(fillers[i%8]);
        push_entry_bits(load_bits, nibble_entry(fillers[i%8]));
      end
      if (load_bits.size() != load_size)
        $fatal(
            1,
            "%s: dictionary entries give %0d bits, the load has %0d",
            test_name,
            load_bits.size(),
            load_size
        );

      // CRC codeword of the load
      crc = 16'hffff;
      foreach (load_bits[i])
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ load_bits[i]) ? 16'h1021 : 16'h0);
      payload.push_back('ha);
      payload.push_back('h6);
      for (int i = 3; i >= 0; i--) payload.push_back(int'(crc[4*i+:4]));

      sc_model_build_codeword(0, payload.size(), 0);
      foreach (payload[i]) sc_model_build_raw(payload[i]);
      sc_model_build_idle(pause);
      if (sc_model_rate_check(int'(capture_config)) != 0)
        $fatal(1, "%s: the crafted CODEWORD frame breaks the rate rule", test_name);
    endfunction

    // A LINEAR pattern, and a compare after every second one, as reference_signature builds them
    task send_with_compares(input int seeds[$], input int index);
      add_linear(MODEL_MASK_HOLD, seeds[index], 0);
      send();
      if (index % 2 == 1) begin
        add_expect();
        send();
      end
    endtask

    // After a load error, a CODEWORD frame in flight whose payload holds IDLE
    // nibbles, a RESUME header and the current counts, followed by a 4-bit XOR
    // check nibble in place of the CRC (or by a zero CRC with all counts zero)
    task test_false_resume(input bit zero_counts);
      int seeds[$];
      logic [63:0] reference;
      nibble_t nibbles[$];
      status_t status;
      int error_pattern;
      int captures;
      int commits;
      int crc;
      int tail;
      int nibble_check;
      int crafted[$];
      int crafted_at;
      int header_at;
      int headers[$];
      int errors[$];
      int resumes[$];
      for (int i = 0; i < 6; i++) seeds.push_back(seed_base + i);
      reference = reference_signature(seeds, 2, load_length, WARMUP_LENGTH);
      $display("%s: error-free signature %h", test_name, reference);
      take_path(1'b1, load_length, WARMUP_LENGTH);
      error_pattern = zero_counts ? 0 : 2;
      for (int i = 0; i < error_pattern; i++) send_with_compares(seeds, i);

      // Crafted fields: the counts the receiver holds at the error
      captures = sc_model_status(ST_CAPTURE_COUNT);
      commits  = sc_model_status(ST_CONTROL_COMMIT_COUNT);
      crc      = sc_model_resume_crc(captures, commits);
      crafted  = '{0, 0, 'hc};
      for (int i = 3; i >= 0; i--) crafted.push_back((captures >> (4 * i)) & 'hf);
      for (int i = 1; i >= 0; i--) crafted.push_back((commits >> (4 * i)) & 'hf);
      nibble_check = 'h5;
      for (int i = 3; i < 9; i++) nibble_check ^= crafted[i];
      tail = zero_counts ? 0 : (nibble_check << 12) | 'h111;
      if (tail == crc) tail ^= 'h002;
      if (tail == crc) $fatal(1, "%s: crafted CRC field equals the CRC", test_name);
      for (int i = 3; i >= 0; i--) crafted.push_back((tail >> (4 * i)) & 'hf);
      $display("%s: crafted RESUME fields %04h %02h, CRC field %04h (check %0h), real CRC %04h",
               test_name, captures, commits, tail, nibble_check, crc);

      // Failing pattern, the crafted frame and a pattern in flight
      chan.resp0_rises = 0;
      start_resp_watch();
      add_linear(MODEL_MASK_HOLD, seeds[error_pattern], 16'h0400);
      send();
      add_crafted_codeword(crafted, crafted_at);
      sb.take_stream(nibbles);
      send_marked(nibbles, headers, errors, resumes);
      add_linear(MODEL_MASK_HOLD, seeds[error_pattern+1], 0);
      send();

      // The model starts a RESUME at the crafted header and refuses it ten nibbles later
      header_at = 7 + crafted_at + 2;
      $display("%s: crafted frame of %0d nibbles, RESUME header at nibble %0d", test_name,
               nibbles.size(), header_at);
      if (headers.size() == 0 || headers[0] != header_at)
        $fatal(1, "%s: the model did not start a RESUME at the crafted header", test_name);
      if (errors.size() == 0 || errors[0] != header_at + RESUME_NIBBLES - 1)
        $fatal(1, "%s: the model did not refuse the crafted RESUME at its last nibble", test_name);
      if (resumes.size() != 0) $fatal(1, "%s: the model accepted the crafted RESUME", test_name);

      wait_done();
      check_status("after the crafted frame");
      read_status(status);
      if (!status.resume_wait || vif.resp[0] !== 1'b1)
        $fatal(
            1,
            "%s: resume wait %b, o_resp[0] %b after the crafted frame",
            test_name,
            status.resume_wait,
            vif.resp[0]
        );
      expect_model("resume wait", ST_RESUME_WAIT, 1);
      stop_resp_watch("up to the real RESUME");

      // RESUME and resend from the failed pattern
      add_resume(captures, commits);
      send();
      for (int i = error_pattern; i < seeds.size(); i++) send_with_compares(seeds, i);
      wait_done();
      check_status("end");
      check_signature_equals("end", "the error-free run", reference);
      expect_model("fail flag", ST_FAIL, 0);
      if (chan.resp0_rises != 1)
        $fatal(1, "%s: o_resp[0] rose %0d times, expected once", test_name, chan.resp0_rises);
    endtask

    // One item of the soak: a LINEAR pattern, a chain load in a CODEWORD frame or a compare
    task send_item(input int kind, input int seed, input bit corrupt, input bit dropped);
      nibble_t nibbles[$];
      case (kind)
        ITEM_LINEAR: begin
          add_linear(MODEL_MASK_HOLD, seed, corrupt ? 32'h8000 >> (seed % 16) : 0);
          send();
        end
        ITEM_CODEWORD: begin
          sc_model_cw_dict_sync();
          sc_model_cw_clear();
          void'(sc_model_cw_add_atpg(seed, 20 + seed % 60, seed % 3));
          cw_build(1'b0, MODEL_MASK_HOLD, 1);
          if (corrupt) begin
            sb.take_stream(nibbles);
            flip_stream_bit(nibbles, sc_model_cw_mark(0, 0) + 8 + seed % 16);
            send_nibbles(nibbles);
          end else if (dropped) begin
            send();
          end else begin
            cw_send();
          end
        end
        default: begin
          add_expect();
          send();
        end
      endcase
    endtask

    // Error-free signature of the soak items, from the model alone
    function logic [63:0] soak_reference(input int kinds[$], input int seeds[$]);
      nibble_t nibbles[$];
      sc_model_reset();
      sc_model_config(int'(load_length), int'(WARMUP_LENGTH));
      sc_model_take_path();
      foreach (kinds[i]) begin
        case (kinds[i])
          ITEM_LINEAR: add_linear(MODEL_MASK_HOLD, seeds[i], 0);
          ITEM_CODEWORD: begin
            sc_model_cw_dict_sync();
            sc_model_cw_clear();
            void'(sc_model_cw_add_atpg(seeds[i], 20 + seeds[i] % 60, seeds[i] % 3));
            if (sc_model_build_cw_frames(0, MODEL_MASK_HOLD, 1, int'(capture_config)) < 0)
              $fatal(1, "%s: CODEWORD build failed", test_name);
          end
          default: add_expect();
        endcase
        sb.take_stream(nibbles);
        void'(feed_model_only(nibbles));
      end
      soak_reference = 64'(sc_model_signature());
      sc_model_reset();
      sc_model_cut_clear();
      for (int c = 0; c < NUM_CHAINS; c++) sc_model_set_chain_length(c, int'(lengths[c]));
    endfunction

    // Load errors followed by random LINEAR and CODEWORD frames that the receiver
    // drops, then RESUME and a resend, against the error-free signature
    task test_resume_soak(input int items);
      int kinds[$];
      int seeds[$];
      int unsigned state;
      int next;
      int error_count;
      int dropped_frames;
      logic [63:0] reference;
      state = seed_base;
      for (int i = 0; i < items; i++) begin
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        kinds.push_back(
            state % 100 < 65 ? ITEM_LINEAR : (state % 100 < 85 ? ITEM_CODEWORD : ITEM_COMPARE));
        seeds.push_back(int'(state >> 1));
      end
      kinds.push_back(ITEM_LINEAR);
      seeds.push_back(int'(seed_base + 1));
      kinds.push_back(ITEM_COMPARE);
      seeds.push_back(0);
      sc_model_cw_dict_reset();
      reference = soak_reference(kinds, seeds);
      $display("%s: %0d items, error-free signature %h", test_name, kinds.size(), reference);

      take_path(1'b1, load_length, WARMUP_LENGTH);
      sc_model_cw_dict_reset();
      next = 0;
      error_count = 0;
      dropped_frames = 0;
      while (next < kinds.size()) begin
        int in_flight;
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        if (kinds[next] == ITEM_COMPARE || state % 100 >= 35 || next == kinds.size() - 2) begin
          send_item(kinds[next], seeds[next], 1'b0, 1'b0);
          next++;
          continue;
        end

        // Load error, then frames in flight that the receiver drops
        error_count++;
        in_flight = 1 + int'(state >> 8) % 3;
        $display("%s: item %0d: %s with a CRC error, %0d frames in flight", test_name, next,
                 kinds[next] == ITEM_LINEAR ? string'("LINEAR") : string'("CODEWORD"), in_flight);
        send_item(kinds[next], seeds[next], 1'b1, 1'b0);
        for (int f = 0; f < in_flight; f++) begin
          int unsigned pick;
          pick = (state >> (12 + 4 * f)) % 4;
          if (pick == 0 && next + 1 + f < kinds.size()) begin
            send_item(kinds[next+1+f], seeds[next+1+f], 1'b0, 1'b1);
          end else if (pick == 1) begin
            add_linear(int'((state >> (4 * f)) % 3), int'(state >> 1) + f, 0);
            send();
          end else begin
            sc_model_cw_dict_sync();
            sc_model_cw_clear();
            for (int p = 0; p < 1 + f % 2; p++)
            void'(sc_model_cw_add_atpg(
                int'(state >> 1) + 7 * f + p,
                10 + int'((state >> 20) % 200),
                int'((state >> (8 + f)) % 3)
            ));
            cw_build(1'b0, int'((state >> (16 + f)) % 3), 2);
            send();
          end
          dropped_frames++;
        end
        wait_done();
        check_status($sformatf("item %0d after the load error", next));
        expect_model("resume wait", ST_RESUME_WAIT, 1);
        add_resume(sc_model_status(ST_CAPTURE_COUNT), sc_model_status(ST_CONTROL_COMMIT_COUNT));
        send();
      end
      wait_done();
      check_status("end");
      check_signature_equals("end", "the error-free run", reference);
      expect_model("fail flag", ST_FAIL, 0);
      expect_model("resume wait", ST_RESUME_WAIT, 0);
      $display(
          "%s: %0d load errors, %0d dropped frames (%0d nibbles), %0d frame errors from false RESUME headers",
          test_name, error_count, dropped_frames, sb.dropped_count, sc_model_status(
          ST_FRAME_ERROR_COUNT));
      if (error_count < items / 5 || dropped_frames < error_count)
        $fatal(1, "%s: too few load errors or dropped frames for a soak", test_name);
    endtask

    // Copy one LINEAR frame of the pool into the model and the channel queue
    function void send_pool_frame(ref nibble_t pool[$], input int frame, input int frame_length);
      nibble_t nibbles[$];
      for (int k = 0; k < frame_length; k++) nibbles.push_back(pool[frame*frame_length+k]);
      sb.feed(nibbles);
      chan.push(nibbles);
    endfunction

    // STATUS capture count against every capture the testbench counted, modulo 65,536
    task check_capture_field(input string step);
      status_t status;
      read_status(status);
      $display("%s: %s: STATUS capture count %0d after %0d captures", test_name, step,
               status.capture_count, sb.capture_count);
      if (status.capture_count != 16'(sb.capture_count % CAPTURE_COUNT_WRAP))
        $fatal(
            1,
            "%s: %s: STATUS capture count %0d after %0d captures",
            test_name,
            step,
            status.capture_count,
            sb.capture_count
        );
    endtask

    // More than 65,536 captures, with load errors and RESUME frames on both sides of the wrap
    task test_capture_wrap();
      localparam int Pool = 32;
      localparam int Warmup = 6;
      localparam int Total = CAPTURE_COUNT_WRAP + 6;
      localparam int QueueLimit = 1024;
      int error_at[2];
      int seeds[$];
      nibble_t pool[$];
      nibble_t nibbles[$];
      int frame_length;
      int error_index;
      int frame_errors;
      logic [63:0] reference;
      error_at = '{CAPTURE_COUNT_WRAP - 1, CAPTURE_COUNT_WRAP + 2};
      capture_config = 32'h0000_0032;
      load_report_interval = 4096;
      for (int j = 0; j < Total; j++) seeds.push_back(seed_base + j % Pool);
      reference = reference_signature(seeds, 0, load_length, Warmup);
      $display("%s: %0d patterns, error-free signature %h", test_name, Total, reference);

      // The frames of the pool, built once
      take_path(1'b1, load_length, Warmup);
      for (int i = 0; i < Pool; i++) begin
        add_linear(MODEL_MASK_HOLD, seed_base + i, 0);
        sb.take_stream(nibbles);
        frame_length = nibbles.size();
        foreach (nibbles[k]) pool.push_back(nibbles[k]);
      end

      error_index = 0;
      for (int j = 0; j < Total; j++) begin
        if (error_index < 2 && j == error_at[error_index]) begin
          wait_done();
          check_status($sformatf("before pattern %0d", j));
          if (sc_model_status(ST_CAPTURE_COUNT) != j % CAPTURE_COUNT_WRAP)
            $fatal(
                1,
                "%s: model capture count %0d before pattern %0d",
                test_name,
                sc_model_status(
                    ST_CAPTURE_COUNT
                ),
                j
            );

          // Failing copy of pattern j and pattern j + 1 in flight
          $display("%s: pattern %0d with a CRC error, capture count %0d", test_name, j,
                   sc_model_status(ST_CAPTURE_COUNT));
          add_linear(MODEL_MASK_HOLD, seeds[j], 16'h0040);
          send();
          send_pool_frame(pool, (j + 1) % Pool, frame_length);
          wait_done();
          check_status($sformatf("after the load error in pattern %0d", j));
          expect_model("resume wait", ST_RESUME_WAIT, 1);

          // After the wrap a RESUME with the saturated count is refused
          if (j >= CAPTURE_COUNT_WRAP) begin
            frame_errors = sc_model_status(ST_FRAME_ERROR_COUNT);
            add_resume(CAPTURE_COUNT_WRAP - 1, sc_model_status(ST_CONTROL_COMMIT_COUNT));
            send();
            wait_done();
            check_status("after a RESUME with the saturated count");
            expect_model("frame error count", ST_FRAME_ERROR_COUNT, frame_errors + 1);
            expect_model("resume wait", ST_RESUME_WAIT, 1);
          end
          $display("%s: RESUME at %0d", test_name, sc_model_status(ST_CAPTURE_COUNT));
          add_resume(sc_model_status(ST_CAPTURE_COUNT), sc_model_status(ST_CONTROL_COMMIT_COUNT));
          send();
          error_index++;
        end
        send_pool_frame(pool, j % Pool, frame_length);
        while (chan.nibbles.size() > QueueLimit) @(posedge vif.clk);
        if (j % 8192 == 8191)
          $display(
              "%s: %0d patterns queued, model capture count %0d",
              test_name,
              j + 1,
              sc_model_status(
                  ST_CAPTURE_COUNT
              )
          );
        if (j == CAPTURE_COUNT_WRAP) begin
          wait_done();
          check_status("after the wrap");
          check_capture_field("after the wrap");
        end
      end
      wait_done();
      check_status("end");
      check_capture_field("end");
      expect_model("capture count", ST_CAPTURE_COUNT, Total % CAPTURE_COUNT_WRAP);
      if (sb.capture_count != Total || cut.checked_loads != Total)
        $fatal(
            1,
            "%s: %0d captures in the model, %0d loads checked, expected %0d",
            test_name,
            sb.capture_count,
            cut.checked_loads,
            Total
        );
      check_signature_equals("end", "the error-free run", reference);

      // A mismatch now records the saturated count of compacted responses
      sc_model_ctl_clear();
      sc_model_ctl_expect(sc_model_good_signature() ^ 64'h1);
      if (sc_model_build_control(0, 0) < 0) $fatal(1, "%s: CONTROL build failed", test_name);
      send();
      wait_done();
      check_status("after a mismatch");
      expect_model("first failing index", ST_FIRST_FAIL_INDEX, CAPTURE_COUNT_WRAP - 1);
      load_report_interval = 1;
    endtask

    // Record o_resp a few ns after every core edge, and the edge of every shift pulse
    task start_diag_monitor();
      diag_resp.delete();
      diag_shift_edge.delete();
      diag_monitor_on = 1'b1;
      fork
        begin
          longint edge_index;
          longint shifts_seen;
          edge_index  = 0;
          shifts_seen = cut.shifts;
          while (diag_monitor_on) begin
            @(posedge vif.clk);
            #4ns;
            diag_resp.push_back(vif.resp);
            if (cut.shifts != shifts_seen) begin
              if (cut.shifts != shifts_seen + 1)
                $fatal(1, "%s: %0d shift pulses in one cycle", test_name, cut.shifts - shifts_seen);
              diag_shift_edge.push_back(edge_index);
              shifts_seen = cut.shifts;
            end
            edge_index++;
          end
        end
      join_none
    endtask

    // Mismatches of o_resp, latency edges after each shift, against the selected model outputs
    function int diag_mismatches(input int first, input int last, input int sel0, input int sel1,
                                 input int latency, input bit report);
      int errors;
      errors = 0;
      for (int n = first; n < last; n++) begin
        longint at;
        logic [1:0] expected;
        at = diag_shift_edge[n] + latency;
        expected = {1'(sb.shift_outputs[n] >> sel1), 1'(sb.shift_outputs[n] >> sel0)};
        if (at >= diag_resp.size() || diag_resp[at] !== expected) begin
          if (report && errors < 8)
            $display(
                "%s: shift %0d (outputs %02h): o_resp %b %0d cycles after it, expected %b",
                test_name,
                n,
                sb.shift_outputs[n],
                at < diag_resp.size() ? diag_resp[at] : 2'bxx,
                latency,
                expected
            );
          errors++;
        end
      end
      return errors;
    endfunction

    // Shifts seen at the pins and in the model must agree before outputs are paired
    task check_shift_sync(input string step);
      if (sb.shift_count != cut.shifts || diag_shift_edge.size() != cut.shifts ||
          sb.shift_outputs.size() != sb.shift_count)
        $fatal(
            1,
            "%s: %s: %0d shifts in the model, %0d at the CUT, %0d seen by the monitor",
            test_name,
            step,
            sb.shift_count,
            cut.shifts,
            diag_shift_edge.size()
        );
    endtask

    // One pattern with DIAG_EN set: measure the latency on the first informative
    // patterns, then check every shift at that latency
    task check_diag_pattern(input int first, input int last, input int sel0, input int sel1,
                            input string step);
      check_shift_sync(step);
      if (diag_latency < 0) begin
        bit seen_value[4];
        int distinct;
        seen_value = '{0, 0, 0, 0};
        for (int n = first; n < last; n++)
        seen_value[{1'(sb.shift_outputs[n]>>sel1), 1'(sb.shift_outputs[n]>>sel0)}] = 1'b1;
        distinct = 0;
        foreach (seen_value[v]) distinct += int'(seen_value[v]);
        for (int d = 0; d <= DIAG_LATENCY_MAX; d++)
        if (diag_candidate[d] && diag_mismatches(first, last, sel0, sel1, d, 1'b0) != 0)
          diag_candidate[d] = 1'b0;
        for (int d = 0; d <= DIAG_LATENCY_MAX && diag_latency < 0; d++)
        if (diag_candidate[d] && distinct >= 2) diag_latency = d;
        if (diag_latency < 0 && distinct >= 2) begin
          void'(diag_mismatches(first, last, sel0, sel1, 1, 1'b1));
          $fatal(1, "%s: %s: no latency up to %0d cycles gives the model outputs on o_resp",
                 test_name, step, DIAG_LATENCY_MAX);
        end
        if (diag_latency >= 0)
          $display(
              "%s: %s: o_resp carries the outputs of a shift %0d cycles after it",
              test_name,
              step,
              diag_latency
          );
        return;
      end
      if (diag_mismatches(first, last, sel0, sel1, diag_latency, 1'b1) != 0)
        $fatal(
            1,
            "%s: %s: o_resp differs from compactor outputs %0d and %0d at latency %0d",
            test_name,
            step,
            sel0,
            sel1,
            diag_latency
        );
    endtask

    // o_resp holds the given value on every edge from first_edge to last_edge
    task check_resp_steady(input longint first_edge, input longint last_edge,
                           input logic [1:0] expected, input string step);
      for (longint e = first_edge; e <= last_edge && e < diag_resp.size(); e++)
        if (diag_resp[e] !== expected)
          $fatal(
              1,
              "%s: %s: o_resp %b at edge %0d, expected %b",
              test_name,
              step,
              diag_resp[e],
              e,
              expected
          );
    endtask

    function logic [1:0] normal_resp();
      return {sc_model_status(ST_FAIL) == 1, sc_model_status(ST_RESUME_WAIT) == 1};
    endfunction

    task write_ctrl(input bit diag);
      tap.config_write(CFG_CTRL, CTRL_ATE_EN | CTRL_CHAN_EN | (diag ? CTRL_DIAG_EN : 32'h0));
      diag_on = diag;
    endtask

    // Clear DIAG_EN and check that o_resp shows resume wait and fail again
    task leave_diag(input string step);
      longint from;
      write_ctrl(1'b0);
      repeat (DIAG_SETTLE_CYCLES) @(posedge vif.clk);
      from = diag_resp.size();
      repeat (4) @(posedge vif.clk);
      check_resp_steady(from, diag_resp.size() - 1, normal_resp(), step);
    endtask

    // One pattern, its shifts checked in diagnostic mode or held at the normal indications
    task diag_pattern(input int seed, input int sel0, input int sel1, input string step);
      int first;
      first = sb.shift_count;
      add_linear(MODEL_MASK_HOLD, seed, 0);
      send();
      wait_done();
      check_shift_sync(step);
      if (diag_on) begin
        check_diag_pattern(first, sb.shift_count, sel0, sel1, step);
      end else begin
        check_resp_steady(diag_shift_edge[first],
                          diag_shift_edge[sb.shift_count-1] + DIAG_LATENCY_MAX, normal_resp(),
                          step);
      end
    endtask

    // Every pair of compactor outputs on o_resp, X cells in masked groups, then
    // the resume wait and fail indications with DIAG_EN clear
    task test_diag_mode();
      int x_chains[3];
      int pair_first_shift[64];
      int sel0;
      int sel1;
      int seed;
      x_chains = '{17, 20, 75};
      foreach (diag_candidate[d]) diag_candidate[d] = 1'b1;
      take_path(1'b1, load_length, WARMUP_LENGTH);
      foreach (x_chains[i]) begin
        for (int k = 0; k < int'(lengths[x_chains[i]]); k += 3) sc_model_cut_set_x(x_chains[i], k);
      end
      set_mask(X_GROUPS);
      sb.record_outputs = 1'b1;
      start_diag_monitor();

      // First unload carries no response, DIAG_EN clear
      seed = seed_base;
      diag_pattern(seed++, 0, 0, "first pattern");

      // Every (SEL0, SEL1) pair once, DIAG_EN cleared before every second pattern
      for (int p = 0; p < 64; p++) begin
        string step;
        sel0 = p % 8;
        sel1 = (p / 8 + 3 * (p % 8)) % 8;
        step = $sformatf("pattern %0d, SEL0 %0d SEL1 %0d", p, sel0, sel1);
        if (p % 2 == 1) leave_diag($sformatf("DIAG_EN cleared before pattern %0d", p));
        tap.config_write(CFG_DIAG, 32'((sel1 << 4) | sel0));
        if (!diag_on) write_ctrl(1'b1);
        pair_first_shift[p] = sb.shift_count;
        diag_pattern(seed++, sel0, sel1, step);

        // A pattern with DIAG_EN clear now and then
        if (p % 16 == 15) begin
          leave_diag($sformatf("DIAG_EN cleared after pattern %0d", p));
          diag_pattern(seed++, 0, 0, $sformatf("normal pattern after %0d", p));
        end
      end
      if (diag_latency < 0) $fatal(1, "%s: the latency was never measured", test_name);

      // Patterns used to measure the latency, checked again at it
      for (int p = 0; p < 64; p++) begin
        int last;
        sel0 = p % 8;
        sel1 = (p / 8 + 3 * (p % 8)) % 8;
        last = pair_first_shift[p] + int'(load_length);
        if (diag_mismatches(pair_first_shift[p], last, sel0, sel1, diag_latency, 1'b1) != 0)
          $fatal(1, "%s: pattern %0d differs at latency %0d", test_name, p, diag_latency);
      end
      $display("%s: all 64 output pairs match the model at latency %0d", test_name, diag_latency);

      // Diagnostic mode leaves the MISR alone
      leave_diag("after the output pairs");
      add_linear(MODEL_MASK_HOLD, seed++, 0);
      send();
      add_expect();
      send();
      wait_done();
      check_status("after diagnostic mode");
      expect_model("fail flag", ST_FAIL, 0);

      // A mismatch raises o_resp[1]
      sc_model_ctl_clear();
      sc_model_ctl_expect(sc_model_good_signature() ^ 64'h1);
      if (sc_model_build_control(0, 0) < 0) $fatal(1, "%s: CONTROL build failed", test_name);
      send();
      wait_done();
      check_status("after a mismatch");
      if (vif.resp !== 2'b10) $fatal(1, "%s: o_resp %b after a mismatch", test_name, vif.resp);

      // A load error raises o_resp[0] beside it
      add_linear(MODEL_MASK_HOLD, seed++, 16'h0100);
      send();
      wait_done();
      check_status("after a load error");
      if (vif.resp !== 2'b11) $fatal(1, "%s: o_resp %b after a load error", test_name, vif.resp);

      // RESUME drops o_resp[0], the fail flag stays
      add_resume(sc_model_status(ST_CAPTURE_COUNT), sc_model_status(ST_CONTROL_COMMIT_COUNT));
      send();
      diag_pattern(seed++, 0, 0, "after the RESUME");
      check_status("after the RESUME");
      if (vif.resp !== 2'b10) $fatal(1, "%s: o_resp %b after the RESUME", test_name, vif.resp);

      // With fail latched, DIAG_EN still gives o_resp to the compactor
      tap.config_write(CFG_DIAG, 32'h0000_0052);
      write_ctrl(1'b1);
      diag_pattern(seed++, 2, 5, "diagnostic pattern with fail set");
      leave_diag("DIAG_EN cleared with fail set");
      check_status("end");
      if (vif.resp !== 2'b10) $fatal(1, "%s: o_resp %b at the end", test_name, vif.resp);
      diag_monitor_on = 1'b0;
    endtask

  endclass

endpackage
