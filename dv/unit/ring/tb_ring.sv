// Ring generator and phase shifter testbench

module tb_ring;
  import sc_pkg::*;

  typedef logic [RING_WIDTH-1:0] ring_t;
  typedef ring_t matrix_t[RING_WIDTH];

  // Arithmetic as the specification gives it
  localparam int unsigned SPEC_TAP_COUNT = 8;
  localparam int unsigned SPEC_TAP_SRC[SPEC_TAP_COUNT] = '{43, 27, 53, 57, 25, 35, 43, 13};
  localparam int unsigned SPEC_TAP_DST[SPEC_TAP_COUNT] = '{10, 17, 25, 29, 36, 48, 60, 62};
  localparam int unsigned SPEC_INJECTORS_PER_CHANNEL = 4;
  localparam int unsigned SPEC_INJECTOR[4] = '{3, 19, 35, 51};
  localparam int unsigned SPEC_INJECTOR_STEP = 4;
  localparam int unsigned SPEC_PS_TAPS = 7;
  localparam logic [64:0] SPEC_CHAR_POLY = 65'h1_0021_2130_6591_1701;
  localparam int unsigned ORDER_PRIMES[7] = '{3, 5, 17, 257, 641, 65537, 6700417};

  localparam logic [63:0] STIMULUS_SEED = 64'h0000_0000_5eed_0a11;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned SEQUENCE_STEPS = 400;
  localparam int unsigned FREE_RUN_STEPS = 20000;

  logic    clk;
  logic    rst_n;
  logic    clear;
  logic    seed_load;
  ring_t   seed;
  logic    step;
  nibble_t inject;
  ring_t   state;
  slice_t  slice;
  mask_t   mask_bits;

  sc_ring u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_clear    (clear),
      .i_seed_load(seed_load),
      .i_seed     (seed),
      .i_step     (step),
      .i_inject   (inject),
      .o_state    (state),
      .o_slice    (slice),
      .o_mask_bits(mask_bits)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [63:0] rng_state = STIMULUS_SEED;

  // Loop bounds kept in variables, so Verilator does not unroll the loops
  int unsigned ring_bits;
  int unsigned ps_outputs;

  // Draw from a fixed xorshift sequence
  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand64() % 100) < percent;
  endfunction

  // Reference step: rotate, feedback from the old state, inject
  function automatic ring_t ref_step(ring_t r, nibble_t inj);
    ring_t n;
    n = {r[RING_WIDTH-2:0], r[RING_WIDTH-1]};
    for (int t = 0; t < SPEC_TAP_COUNT; t++) n[SPEC_TAP_DST[t]] ^= r[SPEC_TAP_SRC[t]];
    for (int k = 0; k < 4; k++)
    for (int i = 0; i < SPEC_INJECTORS_PER_CHANNEL; i++)
    n[(SPEC_INJECTOR[k]+i*SPEC_INJECTOR_STEP)%RING_WIDTH] ^= inj[k];
    return n;
  endfunction

  // Reference phase shifter: walk the set bits of each row
  function automatic logic [PS_WIDTH-1:0] ref_phase(ring_t r);
    logic [PS_WIDTH-1:0] p;
    for (int o = 0; o < ps_outputs; o++) begin
      p[o] = 1'b0;
      for (int b = 0; b < ring_bits; b++) begin
        if (sc_tables_pkg::PS_ROW[o][b]) p[o] ^= r[b];
      end
    end
    return p;
  endfunction

  function automatic ring_t apply(const ref matrix_t m, input ring_t x);
    ring_t y = '0;
    for (int i = 0; i < ring_bits; i++) if (x[i]) y ^= m[i];
    return y;
  endfunction

  function automatic void multiply(const ref matrix_t a, const ref matrix_t b, ref matrix_t c);
    matrix_t t;
    for (int i = 0; i < ring_bits; i++) t[i] = apply(a, b[i]);
    c = t;
  endfunction

  function automatic void power(const ref matrix_t a, input logic [63:0] exponent,
                                ref matrix_t result);
    matrix_t base;
    matrix_t acc;
    base = a;
    for (int i = 0; i < ring_bits; i++) acc[i] = ring_t'(1) << i;
    for (int bit_index = 0; bit_index < ring_bits; bit_index++) begin
      if (exponent[bit_index]) multiply(base, acc, acc);
      multiply(base, base, base);
    end
    result = acc;
  endfunction

  function automatic bit is_identity(const ref matrix_t m);
    for (int i = 0; i < ring_bits; i++) if (m[i] != (ring_t'(1) << i)) return 1'b0;
    return 1'b1;
  endfunction

  ring_t model;
  int unsigned checks = 0;

  // Compare every output with the model
  task automatic check_outputs(string where);
    logic [PS_WIDTH-1:0] p;
    p = ref_phase(model);
    if (state !== model) $fatal(1, "%s: state %h, expected %h", where, state, model);
    if (slice !== p[NUM_CHAINS-1:0]) $fatal(1, "%s: slice %h, expected %h", where, slice, p[127:0]);
    if (mask_bits !== p[PS_WIDTH-1:NUM_CHAINS])
      $fatal(1, "%s: mask bits %h, expected %h", where, mask_bits, p[143:128]);
    checks++;
  endtask

  // Apply one cycle of controls to the DUT and the model
  task automatic cycle(logic c, logic s, ring_t v, logic st, nibble_t inj);
    clear = c;
    seed_load = s;
    seed = v;
    step = st;
    inject = inj;
    if (c) model = '0;
    else if (s) model = v;
    else if (st) model = ref_step(model, inj);
    @(posedge clk);
    #1;
    clear = 1'b0;
    seed_load = 1'b0;
    step = 1'b0;
    inject = '0;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model = '0;
  endtask

  matrix_t step_matrix;
  matrix_t result;
  ring_t history[SEQUENCE_STEPS];

  initial begin
    clear = 1'b0;
    seed_load = 1'b0;
    seed = '0;
    step = 1'b0;
    inject = '0;
    rst_n = 1'b0;
    ring_bits = RING_WIDTH;
    ps_outputs = PS_WIDTH;

    $display("ring: table against the specification");
    if (sc_tables_pkg::RING_FEEDBACK_COUNT != SPEC_TAP_COUNT)
      $fatal(1, "feedback tap count differs from the specification");
    for (int t = 0; t < SPEC_TAP_COUNT; t++) begin
      if (sc_tables_pkg::RING_FEEDBACK_SRC[t] != SPEC_TAP_SRC[t] ||
          sc_tables_pkg::RING_FEEDBACK_DST[t] != SPEC_TAP_DST[t])
        $fatal(1, "feedback tap %0d differs from the specification", t);
    end
    for (int k = 0; k < 4; k++) begin
      if (sc_tables_pkg::RING_INJECTOR_MASK[k] != ref_step('0, nibble_t'(1 << k)))
        $fatal(1, "injector %0d differs from the specification", k);
    end
    if (sc_tables_pkg::RING_CHAR_POLY != SPEC_CHAR_POLY)
      $fatal(1, "characteristic polynomial differs from the specification");
    for (int o = 0; o < ps_outputs; o++) begin
      if ($countones(sc_tables_pkg::PS_ROW[o]) != SPEC_PS_TAPS)
        $fatal(1, "row %0d has not %0d taps", o, SPEC_PS_TAPS);
      for (int q = 0; q < o; q++) begin
        if ($countones(sc_tables_pkg::PS_ROW[o] & sc_tables_pkg::PS_ROW[q]) > 2)
          $fatal(1, "rows %0d and %0d share more than two ring bits", q, o);
      end
    end

    $display("ring: reset from random state");
    reset_dut();
    check_outputs("after reset");

    $display("ring: %0d random cycles of clear, seed load and step", RANDOM_CYCLES);
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      logic c, s, st;
      c  = chance(4);
      s  = chance(6);
      st = chance(80);
      cycle(c, s, rand64(), st, nibble_t'(rand64()));
      check_outputs($sformatf("random cycle %0d", n));
      if (n == RANDOM_CYCLES / 2) begin
        $display("ring: reset in mid-sequence");
        clear = 1'b0;
        seed_load = 1'b1;
        seed = rand64();
        step = 1'b1;
        reset_dut();
        seed_load = 1'b0;
        step = 1'b0;
        check_outputs("reset in mid-sequence");
      end
    end

    $display("ring: every priority combination");
    for (int combo = 0; combo < 8; combo++) begin
      cycle(1'b0, 1'b1, rand64() | 64'h1, 1'b0, '0);
      cycle(combo[2], combo[1], rand64(), combo[0], 4'hf);
      check_outputs($sformatf("priority combination %0d", combo));
    end

    $display("ring: injectors one at a time");
    for (int k = 0; k < 4; k++) begin
      cycle(1'b1, 1'b0, '0, 1'b0, '0);
      cycle(1'b0, 1'b0, '0, 1'b1, nibble_t'(1 << k));
      check_outputs($sformatf("injector %0d", k));
      for (int i = 0; i < RING_WIDTH; i++) begin
        if (state[i] != ((i % SPEC_INJECTOR_STEP == 3) && (i / 16 == k)))
          $fatal(1, "injector %0d sets %h, bit %0d wrong", k, state, i);
      end
    end

    $display("ring: step matrix measured on the DUT");
    for (int i = 0; i < ring_bits; i++) begin
      cycle(1'b0, 1'b1, ring_t'(1) << i, 1'b0, '0);
      cycle(1'b0, 1'b0, '0, 1'b1, '0);
      check_outputs($sformatf("matrix column %0d", i));
      step_matrix[i] = state;
    end

    $display("ring: characteristic polynomial annihilates a DUT sequence");
    cycle(1'b0, 1'b1, rand64() | 64'h8000_0000_0000_0000, 1'b0, '0);
    for (int t = 0; t < SEQUENCE_STEPS; t++) begin
      history[t] = state;
      cycle(1'b0, 1'b0, '0, 1'b1, '0);
      check_outputs("sequence");
    end
    for (int t = 0; t + 64 < SEQUENCE_STEPS; t++) begin
      ring_t sum = '0;
      for (int i = 0; i <= 64; i++) if (SPEC_CHAR_POLY[i]) sum ^= history[t+i];
      if (sum != '0) $fatal(1, "characteristic polynomial fails at step %0d", t);
    end

    $display("ring: period 2^64-1 from the DUT step matrix");
    power(step_matrix, 64'hffff_ffff_ffff_ffff, result);
    if (!is_identity(result)) $fatal(1, "the ring does not return after 2^64-1 steps");
    foreach (ORDER_PRIMES[p]) begin
      power(step_matrix, 64'hffff_ffff_ffff_ffff / 64'(ORDER_PRIMES[p]), result);
      if (is_identity(result)) $fatal(1, "period divides (2^64-1)/%0d", ORDER_PRIMES[p]);
    end

    $display("ring: %0d free-running steps stay nonzero and match the matrix power",
             FREE_RUN_STEPS);
    begin
      ring_t start;
      start = rand64() | 64'h1;
      cycle(1'b0, 1'b1, start, 1'b0, '0);
      for (int t = 0; t < FREE_RUN_STEPS; t++) begin
        cycle(1'b0, 1'b0, '0, 1'b1, '0);
        if (state == '0) $fatal(1, "ring reached zero after %0d steps", t + 1);
      end
      check_outputs("free run");
      power(step_matrix, 64'(FREE_RUN_STEPS), result);
      if (apply(result, start) != state) $fatal(1, "free run disagrees with the matrix power");
    end

    $display("ring: %0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
