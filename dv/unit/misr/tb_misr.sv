// MISR and compare testbench

module tb_misr;
  import sc_pkg::*;

  typedef logic [MISR_WIDTH-1:0] signature_t;
  typedef logic [CMP_WIDTH-1:0] column_t;

  localparam logic [63:0] STIMULUS_SEED = 64'h0000_0000_0515_0064;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned SATURATION_CYCLES = 66000;
  localparam int unsigned CHECKPOINT_CYCLES = 80000;
  localparam int unsigned WINDOW = 256;

  // x^64 + x^4 + x^3 + x + 1 from the specification
  localparam signature_t SPEC_FEEDBACK = 64'h1b;
  localparam count_t COUNT_MAX = 16'hffff;

  logic       clk;
  logic       rst_n;
  logic       clear;
  logic       valid;
  column_t    data;
  logic       has_response;
  logic       last;
  logic       compare;
  logic       clear_signature = 1'b0;
  signature_t expected;
  signature_t signature;
  logic       compare_done;
  logic       fail;
  count_t     first_fail_index;
  count_t     mismatch_count;
  count_t     response_count;
  logic       checkpoint_en = 1'b0;
  logic       unload_done;
  logic       checkpoint_valid;
  signature_t checkpoint;

  sc_misr u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_clear           (clear),
      .i_clear_signature (clear_signature),
      .i_valid           (valid),
      .i_data            (data),
      .i_has_response    (has_response),
      .i_last            (last),
      .i_compare         (compare),
      .i_expected        (expected),
      .o_signature       (signature),
      .o_compare_done    (compare_done),
      .o_fail            (fail),
      .o_first_fail_index(first_fail_index),
      .o_mismatch_count  (mismatch_count),
      .o_response_count  (response_count),
      .i_checkpoint_en   (checkpoint_en),
      .o_unload_done     (unload_done),
      .o_checkpoint_valid(checkpoint_valid),
      .o_checkpoint      (checkpoint)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [63:0] rng_state = STIMULUS_SEED;

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand64() % 100) < percent;
  endfunction

  // One MISR step as the specification words it
  function automatic signature_t reference_step(signature_t m, column_t d);
    signature_t n;
    n = m << 1;
    if (m[63]) begin
      n[0] ^= 1'b1;
      n[1] ^= 1'b1;
      n[3] ^= 1'b1;
      n[4] ^= 1'b1;
    end
    for (int k = 0; k < 8; k++) n[8*k] ^= d[k];
    return n;
  endfunction

  // x^n mod the MISR polynomial, by polynomial arithmetic
  function automatic signature_t x_power(int unsigned n);
    logic [64:0] p;
    p = 65'h1;
    for (int i = 0; i < n; i++) begin
      p = p << 1;
      if (p[64]) p ^= {1'b1, SPEC_FEEDBACK};
    end
    return p[63:0];
  endfunction

  function automatic count_t saturating_increment(count_t value);
    return value == COUNT_MAX ? value : value + 1'b1;
  endfunction

  // Model state
  signature_t  model_signature;
  logic        model_compare_done;
  logic        model_fail;
  count_t      model_first_fail_index;
  count_t      model_mismatch_count;
  count_t      model_response_count;
  int unsigned model_window;
  signature_t  model_checkpoint;
  logic        model_unload_done;
  logic        model_checkpoint_valid;
  int unsigned checkpoints_seen = 0;
  int unsigned checks = 0;
  int unsigned mismatches_seen = 0;
  int unsigned matches_seen = 0;

  task automatic model_reset();
    model_signature = '0;
    model_compare_done = 1'b0;
    model_fail = 1'b0;
    model_first_fail_index = '0;
    model_mismatch_count = '0;
    model_response_count = '0;
    model_window = 0;
    model_checkpoint = '0;
    model_unload_done = 1'b0;
    model_checkpoint_valid = 1'b0;
  endtask

  task automatic check_outputs(string where);
    if (signature !== model_signature)
      $fatal(1, "%s: signature %h, expected %h", where, signature, model_signature);
    if (compare_done !== model_compare_done || fail !== model_fail)
      $fatal(
          1,
          "%s: done %b fail %b, expected %b %b",
          where,
          compare_done,
          fail,
          model_compare_done,
          model_fail
      );
    if (first_fail_index !== model_first_fail_index)
      $fatal(
          1,
          "%s: first failing index %0d, expected %0d",
          where,
          first_fail_index,
          model_first_fail_index
      );
    if (mismatch_count !== model_mismatch_count)
      $fatal(
          1, "%s: mismatch count %0d, expected %0d", where, mismatch_count, model_mismatch_count
      );
    if (response_count !== model_response_count)
      $fatal(
          1, "%s: response count %0d, expected %0d", where, response_count, model_response_count
      );
    if (unload_done !== model_unload_done || checkpoint_valid !== model_checkpoint_valid)
      $fatal(
          1,
          "%s: unload done %b checkpoint valid %b, expected %b %b",
          where,
          unload_done,
          checkpoint_valid,
          model_unload_done,
          model_checkpoint_valid
      );
    if (checkpoint !== model_checkpoint)
      $fatal(1, "%s: checkpoint %h, expected %h", where, checkpoint, model_checkpoint);
    if (checkpoint_valid) checkpoints_seen++;
    checks++;
  endtask

  // Drive one cycle and advance the model. The compare sees the signature
  // and the response count held in that cycle.
  task automatic cycle(logic do_clear, logic in_valid, column_t bits, logic response, logic is_last,
                       logic do_compare, signature_t value, string where);
    clear = do_clear;
    valid = in_valid;
    data = bits;
    has_response = response;
    last = is_last;
    compare = do_compare;
    expected = value;

    // Every unload marked last with a response ends, whatever clears it
    model_unload_done = in_valid && response && is_last;
    model_checkpoint_valid = 1'b0;

    if (do_clear) begin
      model_signature = '0;
      model_compare_done = 1'b0;
      model_fail = 1'b0;
      model_first_fail_index = '0;
      model_mismatch_count = '0;
      model_response_count = '0;
      model_window = 0;
    end else begin
      if (do_compare) begin
        model_compare_done = 1'b1;
        if (value != model_signature) begin
          if (!model_fail) model_first_fail_index = model_response_count;
          model_fail = 1'b1;
          model_mismatch_count = saturating_increment(model_mismatch_count);
          mismatches_seen++;
        end else begin
          matches_seen++;
        end
      end
      if (in_valid && response) begin
        model_signature = reference_step(model_signature, bits);
        if (is_last) model_response_count = saturating_increment(model_response_count);
      end
      if (clear_signature) begin
        model_signature = '0;
        model_window = 0;
      end else if (in_valid && response && is_last) begin
        // A checkpoint is the signature right after the window's last response
        if (model_window == WINDOW - 1 && checkpoint_en) begin
          model_checkpoint = model_signature;
          model_checkpoint_valid = 1'b1;
        end
        model_window = (model_window + 1) % WINDOW;
      end
    end

    @(posedge clk);
    #1;
    clear = 1'b0;
    valid = 1'b0;
    compare = 1'b0;
    clear_signature = 1'b0;
    check_outputs(where);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    check_outputs("after reset");
  endtask

  // Expected value that matches half of the time
  function automatic signature_t pick_expected();
    return chance(50) ? model_signature : model_signature ^ (64'h1 << (rand64() % 64));
  endfunction

  initial begin
    clear = 1'b0;
    valid = 1'b0;
    data = '0;
    has_response = 1'b0;
    last = 1'b0;
    compare = 1'b0;
    expected = '0;

    $display("misr: polynomial against the specification");
    if (MISR_POLY != {1'b1, SPEC_FEEDBACK}) $fatal(1, "package MISR polynomial %h", MISR_POLY);

    $display("misr: reset from random state");
    reset_dut();

    $display("misr: x^n known answers for a single input bit");
    cycle(1'b0, 1'b1, 8'h01, 1'b1, 1'b0, 1'b0, '0, "impulse");
    for (int n = 1; n <= 200; n++) begin
      cycle(1'b0, 1'b1, '0, 1'b1, 1'b0, 1'b0, '0, "impulse response");
      if (signature !== x_power(n))
        $fatal(1, "x^%0d gives %h, expected %h", n, signature, x_power(n));
    end
    cycle(1'b1, 1'b0, '0, 1'b0, 1'b0, 1'b0, '0, "clear");
    cycle(1'b0, 1'b1, 8'h80, 1'b1, 1'b0, 1'b0, '0, "input 7");
    if (signature !== x_power(56)) $fatal(1, "input 7 does not enter at bit 56");

    $display("misr: step, response count and compare in one cycle");
    cycle(1'b1, 1'b0, '0, 1'b0, 1'b0, 1'b0, '0, "clear");
    cycle(1'b0, 1'b1, 8'h5a, 1'b1, 1'b1, 1'b0, '0, "first response");
    cycle(1'b0, 1'b1, 8'h33, 1'b1, 1'b1, 1'b1, model_signature, "compare before the step");
    cycle(1'b0, 1'b1, 8'h0f, 1'b1, 1'b1, 1'b1, reference_step(model_signature, 8'h0f),
          "compare against the stepped value");
    if (!fail || first_fail_index != 16'd2) $fatal(1, "compare did not use the held signature");

    $display("misr: clear beats step, count and compare");
    cycle(1'b1, 1'b1, 8'hff, 1'b1, 1'b1, 1'b1, 64'hdead, "clear with everything");
    cycle(1'b0, 1'b1, 8'hff, 1'b1, 1'b1, 1'b0, '0, "step after clear");
    cycle(1'b1, 1'b0, '0, 1'b0, 1'b0, 1'b1, model_signature ^ 64'h1, "clear with a mismatch");

    $display("misr: signature clear beats a step and keeps the counts");
    cycle(1'b0, 1'b1, 8'h5a, 1'b1, 1'b1, 1'b0, '0, "step before signature clear");
    clear_signature = 1'b1;
    cycle(1'b0, 1'b1, 8'hff, 1'b1, 1'b1, 1'b1, model_signature ^ 64'h4, "signature clear");
    if (signature !== '0 || response_count == '0 || !fail)
      $fatal(1, "signature clear did not keep the counts and fail flag");
    cycle(1'b1, 1'b0, '0, 1'b0, 1'b0, 1'b0, '0, "clear after signature clear");

    $display("misr: no step without a captured response");
    cycle(1'b0, 1'b1, 8'hff, 1'b0, 1'b1, 1'b0, '0, "unload without response");
    cycle(1'b0, 1'b0, 8'hff, 1'b1, 1'b1, 1'b0, '0, "no valid");
    if (signature !== '0 || response_count !== '0) $fatal(1, "MISR moved without a response");

    $display("misr: %0d random cycles", RANDOM_CYCLES);
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      logic do_compare;
      do_compare = chance(3);
      cycle(chance(1) && chance(30), chance(60), column_t'(rand64()), chance(80), chance(10),
            do_compare, do_compare ? pick_expected() : signature_t'(rand64()), $sformatf(
            "random cycle %0d", n));
      if (n == RANDOM_CYCLES / 2) begin
        $display("misr: reset in mid-traffic, step and compare in the first cycle after it");
        valid = 1'b1;
        has_response = 1'b1;
        compare = 1'b1;
        reset_dut();
        cycle(1'b0, 1'b1, 8'h01, 1'b1, 1'b1, 1'b1, 64'h1, "first cycle after reset");
      end
    end
    $display("misr: %0d matching and %0d mismatching compares", matches_seen, mismatches_seen);
    if (matches_seen < 100 || mismatches_seen < 100) $fatal(1, "too few compares of one kind");

    $display("misr: counters saturate after %0d responses and mismatches", SATURATION_CYCLES);
    cycle(1'b1, 1'b0, '0, 1'b0, 1'b0, 1'b0, '0, "clear");
    for (int n = 0; n < SATURATION_CYCLES; n++) begin
      cycle(1'b0, 1'b1, column_t'(rand64()), 1'b1, 1'b1, n >= 5, ~model_signature, "saturation");
    end
    if (response_count != COUNT_MAX || mismatch_count != COUNT_MAX || first_fail_index != 16'd5)
      $fatal(
          1,
          "counters at %0d %0d, first index %0d",
          response_count,
          mismatch_count,
          first_fail_index
      );

    $display("misr: checkpoints of 600 one-shift patterns after a signature clear");
    begin
      signature_t  trajectory  [$];
      signature_t  running;
      int unsigned first_valid;
      int unsigned valid_count;
      checkpoint_en = 1'b1;
      cycle(1'b1, 1'b0, '0, 1'b0, 1'b0, 1'b0, '0, "clear");
      cycle(1'b0, 1'b1, 8'h11, 1'b1, 1'b1, 1'b0, '0, "response before the window");
      clear_signature = 1'b1;
      cycle(1'b0, 1'b0, '0, 1'b0, 1'b0, 1'b0, '0, "signature clear opens the window");
      running = '0;
      first_valid = 0;
      valid_count = 0;
      for (int p = 0; p < 600; p++) begin
        column_t bits;
        bits = column_t'(rand64());
        running = reference_step(running, bits);
        trajectory.push_back(running);
        cycle(1'b0, 1'b1, bits, 1'b1, 1'b1, 1'b0, '0, $sformatf("pattern %0d", p));
        if (checkpoint_valid) begin
          valid_count++;
          if (p != 255 && p != 511)
            $fatal(1, "checkpoint after pattern %0d, expected after 255 and 511", p);
          if (checkpoint !== trajectory[p])
            $fatal(
                1, "checkpoint after pattern %0d is %h, expected %h", p, checkpoint, trajectory[p]
            );
        end
      end
      if (valid_count != 2) $fatal(1, "%0d checkpoints in 600 patterns, expected 2", valid_count);
      if (signature !== running) $fatal(1, "signature after 600 patterns differs");

      $display("misr: no checkpoint while disabled, window restarts at the signature clear");
      checkpoint_en = 1'b0;
      for (int p = 0; p < 300; p++)
      cycle(1'b0, 1'b1, column_t'(rand64()), 1'b1, chance(50), 1'b0, '0, "disabled");
      checkpoint_en   = 1'b1;
      clear_signature = 1'b1;
      cycle(1'b0, 1'b1, 8'h3c, 1'b1, 1'b1, 1'b0, '0, "clear with a response");
    end

    $display("misr: %0d random cycles with checkpoints", CHECKPOINT_CYCLES);
    for (int n = 0; n < CHECKPOINT_CYCLES; n++) begin
      if (chance(1) && chance(20)) checkpoint_en = !checkpoint_en;
      if (chance(1) && chance(5)) clear_signature = 1'b1;
      cycle(chance(1) && chance(2), chance(70), column_t'(rand64()), chance(90), chance(60), chance(
            1), pick_expected(), $sformatf("checkpoint cycle %0d", n));
    end
    $display("misr: %0d checkpoints seen", checkpoints_seen);
    if (checkpoints_seen < 40) $fatal(1, "too few checkpoints");

    $display("misr: %0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
