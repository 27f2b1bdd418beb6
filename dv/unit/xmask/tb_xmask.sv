// Unload mask testbench

module tb_xmask;
  import sc_pkg::*;

  typedef len_t lengths_t[NUM_CHAINS];

  localparam logic [63:0] STIMULUS_SEED = 64'h0000_0000_0a5c_0001;
  localparam logic [63:0] LENGTH_SEED = 64'h0000_0000_1e96_7a11;
  localparam int unsigned UNLOADS = 400;
  localparam int unsigned SHORT_UNLOAD_MAX = 48;
  localparam int unsigned DUTS = 2;

  // Draw chain lengths: the ends of the range, then a mix of full-length,
  // short and arbitrary chains
  function automatic lengths_t draw_lengths(logic [63:0] seed);
    lengths_t lengths;
    logic [63:0] x;
    x = seed;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      x ^= x << 13;
      x ^= x >> 7;
      x ^= x << 17;
      if (x[3:0] < 4) lengths[c] = len_t'(MAX_CHAIN_LEN);
      else if (x[3:0] < 6) lengths[c] = len_t'(1 + x[40:20] % (MAX_CHAIN_LEN - 1));
      else lengths[c] = len_t'(1 + x[40:20] % 40);
    end
    lengths[0] = len_t'(1);
    lengths[1] = len_t'(2);
    lengths[NUM_CHAINS-1] = len_t'(MAX_CHAIN_LEN - 1);
    lengths[NUM_CHAINS-2] = len_t'(SHORT_UNLOAD_MAX);
    return lengths;
  endfunction

  localparam lengths_t SHORT_LENGTHS = draw_lengths(LENGTH_SEED);
  localparam lengths_t FULL_LENGTHS = '{default: len_t'(MAX_CHAIN_LEN)};

  logic   clk;
  logic   rst_n;
  logic   mask_write;
  mask_t  mask_value;
  logic   sample;
  slice_t so;
  len_t   index;
  logic   has_response;
  logic   last;

  mask_t  mask_out        [DUTS];
  logic   valid_out       [DUTS];
  slice_t data_out        [DUTS];
  logic   has_response_out[DUTS];
  logic   last_out        [DUTS];

  sc_xmask u_full (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_mask_write  (mask_write),
      .i_mask_value  (mask_value),
      .o_mask        (mask_out[0]),
      .i_sample      (sample),
      .i_so          (so),
      .i_index       (index),
      .i_has_response(has_response),
      .i_last        (last),
      .o_valid       (valid_out[0]),
      .o_data        (data_out[0]),
      .o_has_response(has_response_out[0]),
      .o_last        (last_out[0])
  );

  sc_xmask #(
      .CHAIN_LENGTHS(SHORT_LENGTHS)
  ) u_short (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_mask_write  (mask_write),
      .i_mask_value  (mask_value),
      .o_mask        (mask_out[1]),
      .i_sample      (sample),
      .i_so          (so),
      .i_index       (index),
      .i_has_response(has_response),
      .i_last        (last),
      .o_valid       (valid_out[1]),
      .o_data        (data_out[1]),
      .o_has_response(has_response_out[1]),
      .o_last        (last_out[1])
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic [63:0] rng_state = STIMULUS_SEED;

  // Loop bound kept in a variable, so Verilator does not unroll the loops
  int unsigned chains;

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (rand64() % 100) < percent;
  endfunction

  // Model state
  len_t        lengths                [DUTS] [NUM_CHAINS];
  mask_t       model_mask;
  mask_t       model_unload_mask;
  logic        model_valid;
  slice_t      model_data             [DUTS];
  logic        model_has_response;
  logic        model_last;
  int unsigned cut_bits = 0;
  int unsigned masked_bits = 0;
  int unsigned no_response_shifts = 0;
  int unsigned checks = 0;

  // Expected masked unload bits, from the specification
  function automatic slice_t expected_bits(int dut, slice_t raw, len_t j, mask_t unload_mask,
                                           logic response);
    slice_t bits;
    for (int c = 0; c < chains; c++) begin
      bits[c] = raw[c];
      if (j >= lengths[dut][c]) begin
        bits[c] = 1'b0;
        if (dut == 1 && raw[c] && response && !unload_mask[c/8]) cut_bits++;
      end
      if (unload_mask[c/8]) begin
        if (dut == 0 && raw[c] && response) masked_bits++;
        bits[c] = 1'b0;
      end
      if (!response) bits[c] = 1'b0;
    end
    return bits;
  endfunction

  task automatic check_outputs(string where);
    for (int d = 0; d < DUTS; d++) begin
      if (mask_out[d] !== model_mask)
        $fatal(1, "%s: dut %0d mask %h, expected %h", where, d, mask_out[d], model_mask);
      if (valid_out[d] !== model_valid)
        $fatal(1, "%s: dut %0d valid %b, expected %b", where, d, valid_out[d], model_valid);
      if (model_valid) begin
        if (data_out[d] !== model_data[d])
          $fatal(1, "%s: dut %0d data %h, expected %h", where, d, data_out[d], model_data[d]);
        if (has_response_out[d] !== model_has_response || last_out[d] !== model_last)
          $fatal(
              1,
              "%s: dut %0d tags %b%b, expected %b%b",
              where,
              d,
              has_response_out[d],
              last_out[d],
              model_has_response,
              model_last
          );
      end
    end
    checks++;
  endtask

  // Drive one cycle and advance the model
  task automatic cycle(logic do_sample, len_t j, logic response, logic is_last, logic do_write,
                       mask_t value, string where);
    sample = do_sample;
    so = {rand64(), rand64()};
    index = j;
    has_response = response;
    last = is_last;
    mask_write = do_write;
    mask_value = value;

    model_valid = do_sample;
    if (do_sample) begin
      if (j == 0) model_unload_mask = model_mask;
      for (int d = 0; d < DUTS; d++) begin
        model_data[d] = expected_bits(d, so, j, model_unload_mask, response);
      end
      model_has_response = response;
      model_last = is_last;
      if (!response) no_response_shifts++;
    end
    if (do_write) model_mask = value;

    @(posedge clk);
    #1;
    sample = 1'b0;
    mask_write = 1'b0;
    check_outputs(where);
  endtask

  task automatic idle(int unsigned cycles, string where);
    for (int n = 0; n < cycles; n++) begin
      cycle(1'b0, len_t'(rand64()), chance(50), chance(50), chance(10), mask_t'(rand64()), where);
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_mask = '0;
    model_valid = 1'b0;
    check_outputs("after reset");
  endtask

  initial begin
    chains = NUM_CHAINS;
    sample = 1'b0;
    so = '0;
    index = '0;
    has_response = 1'b0;
    last = 1'b0;
    mask_write = 1'b0;
    mask_value = '0;
    for (int c = 0; c < NUM_CHAINS; c++) begin
      lengths[0][c] = FULL_LENGTHS[c];
      lengths[1][c] = SHORT_LENGTHS[c];
    end

    $display("xmask: reset from random state");
    reset_dut();

    $display("xmask: %0d unloads with random gaps, masks and lengths", UNLOADS);
    for (int u = 0; u < UNLOADS; u++) begin
      int unsigned unload_length;
      logic response;
      unload_length = chance(2) ? MAX_CHAIN_LEN : 1 + rand64() % SHORT_UNLOAD_MAX;
      response = chance(75);
      if (u % 50 == 0) $display("xmask: unload %0d, %0d shifts", u, unload_length);
      for (int j = 0; j < unload_length; j++) begin
        string where;
        where = $sformatf("unload %0d shift %0d", u, j);
        idle(rand64() % 3, where);

        // Write the mask in the first shift's cycle, or mid-unload
        cycle(1'b1, len_t'(j), response, j == unload_length - 1, chance(j == 0 ? 30 : 8),
              mask_t'(chance(50) ? rand64() : 64'h0), where);

        if (u == UNLOADS / 2 && j == unload_length / 2) begin
          $display("xmask: reset in mid-unload");
          mask_write = 1'b1;
          mask_value = '1;
          sample = 1'b1;
          reset_dut();
          break;
        end
      end
      idle(rand64() % 4, $sformatf("after unload %0d", u));
    end

    $display("xmask: first shift in the cycle after reset");
    reset_dut();
    cycle(1'b1, '0, 1'b1, 1'b0, 1'b1, 16'h00ff, "first shift after reset");
    cycle(1'b1, len_t'(1), 1'b1, 1'b1, 1'b0, '0, "second shift after reset");

    $display("xmask: %0d cut bits, %0d masked bits, %0d shifts without response", cut_bits,
             masked_bits, no_response_shifts);
    if (cut_bits == 0 || masked_bits == 0 || no_response_shifts == 0)
      $fatal(1, "a masking case was never exercised");
    $display("xmask: %0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
