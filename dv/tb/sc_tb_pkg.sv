// Top-level testbench classes

package sc_tb_pkg;
  import sc_pkg::*;
  import sc_model_pkg::*;

  typedef logic [MAX_CHAIN_LEN-1:0] chain_bits_t;

  // Expected contents of every chain, cell 0 at the scan-in end
  class chain_image;
    chain_bits_t bits    [NUM_CHAINS];
    int          pattern;
  endclass

  // Circuit under test: chains, X sources and defects
  class cut_chains;
    int          len            [NUM_CHAINS];
    chain_bits_t store          [NUM_CHAINS];
    chain_bits_t unknown        [NUM_CHAINS];
    int          head           [NUM_CHAINS];
    int          capture_events;
    int          checked_loads;
    longint      shifts;
    bit          loaded;
    chain_image  expected_loads [         $];
    longint      window_cycles  [         $];
    int unsigned random_state;

    function new();
      random_state = 32'h0c07_5eed;
      foreach (len[c]) len[c] = MAX_CHAIN_LEN;
      clear();
    endfunction

    function void clear();
      foreach (store[c]) begin
        for (int k = 0; k < MAX_CHAIN_LEN; k++) store[c][k] = next_random();
        unknown[c] = '1;
        head[c]    = 0;
      end
      capture_events = 0;
      checked_loads  = 0;
      shifts         = 0;
      loaded         = 1'b0;
      expected_loads.delete();
      window_cycles.delete();
    endfunction

    function bit next_random();
      random_state ^= random_state << 13;
      random_state ^= random_state >> 17;
      random_state ^= random_state << 5;
      return random_state[0];
    endfunction

    // Buffer position of cell k, counted from the scan-in end
    function int position(int c, int k);
      int p;
      p = head[c] - 1 - k;
      if (p < 0) p += len[c];
      return p;
    endfunction

    function bit cell_value(int c, int k);
      return store[c][position(c, k)];
    endfunction

    function bit cell_unknown(int c, int k);
      return unknown[c][position(c, k)];
    endfunction

    // Scan-out values, the last cell of each chain
    function slice_t scan_out();
      slice_t so;
      foreach (len[c]) so[c] = store[c][head[c]];
      return so;
    endfunction

    // One shift pulse
    function void shift(slice_t si);
      foreach (len[c]) begin
        store[c][head[c]]   = si[c];
        unknown[c][head[c]] = 1'b0;
        head[c]             = (head[c] == len[c] - 1) ? 0 : head[c] + 1;
      end
      shifts++;
      loaded = 1'b1;
    endfunction

    // Compare the chains with the load the model expects, return its pattern index
    function int check_load();
      chain_image expected;
      if (expected_loads.size() == 0)
        $fatal(1, "cut: capture pulse %0d without a captured pattern in the model", capture_events);
      expected = expected_loads.pop_front();
      compare_image(expected);
      checked_loads++;
      return expected.pattern;
    endfunction

    // Compare every cell with an image of the model chains
    function void compare_image(chain_image expected);
      int mismatches;
      mismatches = 0;
      foreach (len[c]) begin
        for (int k = 0; k < len[c]; k++) begin
          if (cell_value(c, k) !== expected.bits[c][k]) begin
            if (mismatches < 8)
              $display(
                  "cut: pattern %0d chain %0d cell %0d is %b, model loaded %b",
                  expected.pattern,
                  c,
                  k,
                  cell_value(
                      c, k
                  ),
                  expected.bits[c][k]
              );
            mismatches++;
          end
        end
      end
      if (mismatches != 0)
        $fatal(
            1,
            "cut: pattern %0d load differs from the model in %0d cells",
            expected.pattern,
            mismatches
        );

    endfunction

    // One capture pulse through the model's capture function
    function void capture(int pattern);
      chain_bits_t next[NUM_CHAINS];
      chain_bits_t next_unknown[NUM_CHAINS];
      int right_chain;
      int other_chain;
      int right;
      int other;
      int value;
      foreach (len[c]) begin
        right_chain = (c + CUT_RIGHT_OFFSET) % NUM_CHAINS;
        other_chain = (c + CUT_OTHER_OFFSET) % NUM_CHAINS;
        next[c] = '0;
        next_unknown[c] = '0;
        for (int k = 0; k < len[c]; k++) begin
          right = (k + 1 < len[right_chain]) ? int'(cell_value(right_chain, k + 1)) : 0;
          other = (k < len[other_chain]) ? int'(cell_value(other_chain, k)) : 0;
          value = sc_model_cut_capture(c, k, int'(cell_value(c, k)), right, other);
          if (value == CUT_UNKNOWN) begin
            next[c][k] = next_random();
            next_unknown[c][k] = 1'b1;
          end else begin
            next[c][k] = value[0];
          end
        end
      end
      foreach (len[c]) begin
        for (int k = 0; k < len[c]; k++) begin
          store[c][position(c, k)]   = next[c][k];
          unknown[c][position(c, k)] = next_unknown[c][k];
        end
      end
      capture_events++;
    endfunction

  endclass

  // Stream, model feed and expected loads
  class scoreboard;
    cut_chains  cut;
    int         load_done_count;
    int         capture_count;
    int         load_error_count;
    int         frame_error_count;
    int         control_commit_count;
    int         control_error_count;
    int         resume_count;
    int         mismatch_count;
    int         x_leak_count;
    int         dropped_count;
    int         shift_count;
    int         last_events;
    bit         record_outputs;
    int         shift_outputs        [$];
    chain_image pending;

    function new(cut_chains cut);
      this.cut = cut;
      clear_counts();
    endfunction

    function void clear_counts();
      load_done_count      = 0;
      capture_count        = 0;
      load_error_count     = 0;
      frame_error_count    = 0;
      control_commit_count = 0;
      control_error_count  = 0;
      resume_count         = 0;
      mismatch_count       = 0;
      x_leak_count         = 0;
      dropped_count        = 0;
      shift_count          = 0;
      last_events          = 0;
      record_outputs       = 1'b0;
      pending              = null;
      shift_outputs.delete();
    endfunction

    // Copy the model's loaded chain contents
    function chain_image snapshot();
      chain_image image;
      image = new();
      image.pattern = sc_model_status(ST_CAPTURE_COUNT);
      foreach (image.bits[c]) begin
        image.bits[c] = '0;
        for (int k = 0; k < cut.len[c]; k++) image.bits[c][k] = sc_model_loaded(c, k) [0];
      end
      return image;
    endfunction

    // Feed nibbles to the model in stream order
    function void feed(nibble_t nibbles[$]);
      int events;
      last_events = 0;
      foreach (nibbles[i]) begin
        events = sc_model_push_nibble(int'(nibbles[i]));
        last_events |= events;
        if (events & EV_SHIFT) begin
          shift_count++;
          if (record_outputs) shift_outputs.push_back(sc_model_last_outputs());
        end
        if (events & EV_LOAD_DONE) begin
          load_done_count++;
          pending = snapshot();
        end
        if (events & EV_CAPTURE) begin
          capture_count++;
          if (pending == null) $fatal(1, "sb: model captured without a completed load");
          cut.expected_loads.push_back(pending);
          pending = null;
        end
        if (events & EV_LOAD_ERROR) begin
          load_error_count++;
          pending = null;
        end
        if (events & EV_FRAME_ERROR) frame_error_count++;
        if (events & EV_CONTROL_COMMIT) control_commit_count++;
        if (events & EV_CONTROL_ERROR) control_error_count++;
        if (events & EV_RESUME) resume_count++;
        if (events & EV_MISMATCH) mismatch_count++;
        if (events & EV_X_LEAK) x_leak_count++;
        if (events & EV_DROPPED) dropped_count++;
      end
    endfunction

    // Take the model's stream buffer
    function void take_stream(ref nibble_t nibbles[$]);
      int count;
      nibbles.delete();
      count = sc_model_stream_length();
      for (int i = 0; i < count; i++) nibbles.push_back(nibble_t'(sc_model_stream_nibble(i)));
      sc_model_stream_clear();
    endfunction

  endclass

  // Nibbles waiting for the channel driver
  class chan_queue;
    nibble_t nibbles[$];
    longint sent_count;
    int resp0_rises;

    function void push(nibble_t list[$]);
      foreach (list[i]) nibbles.push_back(list[i]);
    endfunction

    function void flush();
      nibbles.delete();
    endfunction
  endclass

  // Stall of the receiver's nibble link, which overflows the channel FIFO
  class link_stall;
    // Set by the test: stall after this many taken nibbles, counted from the
    // first one other than IDLE after arming
    bit armed;
    int after;

    // Reported by the stall: nibbles taken before the overflow, cycles held,
    // overflows seen up to 64 cycles after the release
    int taken;
    int held_cycles;
    int overflows;
    bit done;

    function void arm(int count);
      armed       = 1'b1;
      after       = count;
      taken       = 0;
      held_cycles = 0;
      overflows   = 0;
      done        = 1'b0;
    endfunction
  endclass

  cut_chains cut;
  scoreboard sb;
  chan_queue chan;
  link_stall stall;

  // Set by the tests that check the CUT reset after a core reset
  bit check_cut_reset;

  // Cycles from o_quiesce_req to i_quiesce_ack
  int unsigned quiesce_ack_delay = 5;

  // Withdraws the acknowledge while set
  bit quiesce_force_low;

  // CUT pulses in every capture window, from CAPTURE.DOUBLE
  int unsigned capture_pulses_expected = 2;

  // The CUT model reports every checked load whose pattern index is a multiple of this
  int unsigned load_report_interval = 1;

  // Functional-side inputs driven by a test, and whether the functional-side
  // model checks o_fault and o_irq itself
  bit wake_request = 1'b0;
  bit lbist_start_pin = 1'b0;
  bit func_check_lines = 1'b1;

endpackage
