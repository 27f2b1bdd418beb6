// Compactor testbench

module tb_cmp;
  import sc_pkg::*;

  typedef logic [CMP_WIDTH-1:0] column_t;

  localparam logic [63:0] STIMULUS_SEED = 64'h0000_0000_c0de_0128;
  localparam int unsigned RANDOM_CYCLES = 20000;

  logic          clk;
  logic          rst_n;
  logic          valid;
  slice_t        data;
  logic          has_response;
  logic          last;
  logic    [2:0] diag_sel0;
  logic    [2:0] diag_sel1;
  logic          valid_out;
  column_t       data_out;
  logic          has_response_out;
  logic          last_out;
  logic    [1:0] diag_out;

  sc_cmp u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_valid       (valid),
      .i_data        (data),
      .i_has_response(has_response),
      .i_last        (last),
      .i_diag_sel0   (diag_sel0),
      .i_diag_sel1   (diag_sel1),
      .o_valid       (valid_out),
      .o_data        (data_out),
      .o_has_response(has_response_out),
      .o_last        (last_out),
      .o_diag        (diag_out)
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

  // Columns from the specification: odd-weight bytes in increasing order
  column_t columns[NUM_CHAINS];

  function automatic column_t reference(slice_t bits);
    column_t outputs;
    for (int k = 0; k < CMP_WIDTH; k++) begin
      outputs[k] = 1'b0;
      for (int c = 0; c < chains; c++) if (columns[c][k]) outputs[k] ^= bits[c];
    end
    return outputs;
  endfunction

  // Expected outputs after the coming edge
  logic              model_valid;
  column_t           model_data;
  logic              model_has_response;
  logic              model_last;
  logic        [1:0] model_diag;
  int unsigned       checks = 0;

  task automatic check_outputs(string where);
    if (valid_out !== model_valid)
      $fatal(1, "%s: valid %b, expected %b", where, valid_out, model_valid);
    if (model_valid) begin
      if (data_out !== model_data)
        $fatal(1, "%s: outputs %h, expected %h", where, data_out, model_data);
      if (has_response_out !== model_has_response || last_out !== model_last)
        $fatal(
            1,
            "%s: tags %b%b, expected %b%b",
            where,
            has_response_out,
            last_out,
            model_has_response,
            model_last
        );
      if (diag_out !== model_diag)
        $fatal(1, "%s: diagnostic outputs %b, expected %b", where, diag_out, model_diag);
    end
    checks++;
  endtask

  // Drive one cycle and advance the model
  task automatic cycle(logic in_valid, slice_t bits, string where);
    column_t expected;
    valid = in_valid;
    data = bits;
    has_response = chance(50);
    last = chance(50);
    diag_sel0 = 3'(rand64());
    diag_sel1 = 3'(rand64());
    expected = reference(bits);
    model_valid = in_valid;
    if (in_valid) begin
      model_data = expected;
      model_has_response = has_response;
      model_last = last;
      model_diag = {expected[diag_sel1], expected[diag_sel0]};
    end
    @(posedge clk);
    #1;
    valid = 1'b0;
    check_outputs(where);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_valid = 1'b0;
    check_outputs("after reset");
  endtask

  // Drive one error pattern and require a visible, correct result
  int unsigned patterns = 0;
  task automatic failing_chains(slice_t bits, string where);
    cycle(1'b1, bits, where);
    if (data_out == '0) $fatal(1, "%s: failing chains %h give all-zero outputs", where, bits);
    patterns++;
  endtask

  initial begin
    column_t candidate;
    int unsigned found;

    chains = NUM_CHAINS;
    valid = 1'b0;
    data = '0;
    has_response = 1'b0;
    last = 1'b0;
    diag_sel0 = '0;
    diag_sel1 = '0;

    $display("cmp: columns against the specification");
    found = 0;
    for (int value = 0; value < 256 && found < NUM_CHAINS; value++) begin
      candidate = column_t'(value);
      if ($countones(candidate) % 2 == 1) begin
        columns[found] = candidate;
        found++;
      end
    end
    for (int c = 0; c < NUM_CHAINS; c++) begin
      if (sc_tables_pkg::CMP_COLUMN[c] != columns[c])
        $fatal(
            1, "table column %0d is %h, expected %h", c, sc_tables_pkg::CMP_COLUMN[c], columns[c]
        );
    end

    $display("cmp: reset from random state");
    reset_dut();

    $display("cmp: %0d random cycles", RANDOM_CYCLES);
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      cycle(chance(70), {rand64(), rand64()}, $sformatf("random cycle %0d", n));
      if (n == RANDOM_CYCLES / 2) begin
        $display("cmp: reset in mid-traffic, valid in the first cycle after it");
        valid = 1'b1;
        reset_dut();
        cycle(1'b1, {rand64(), rand64()}, "first cycle after reset");
      end
    end

    $display("cmp: every single, double and triple failing chain");
    for (int a = 0; a < chains; a++) begin
      failing_chains(slice_t'(1) << a, $sformatf("chain %0d", a));
      for (int b = 0; b < a; b++) begin
        failing_chains((slice_t'(1) << a) | (slice_t'(1) << b), $sformatf("chains %0d %0d", b, a));
        for (int c = 0; c < b; c++) begin
          failing_chains((slice_t'(1) << a) | (slice_t'(1) << b) | (slice_t'(1) << c), $sformatf(
                         "chains %0d %0d %0d", c, b, a));
        end
      end
      if (a % 32 == 31) $display("cmp: %0d error patterns so far", patterns);
    end
    if (patterns != 128 + 128 * 127 / 2 + 128 * 127 * 126 / 6)
      $fatal(1, "ran %0d error patterns instead of every one", patterns);

    $display("cmp: %0d checks", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
