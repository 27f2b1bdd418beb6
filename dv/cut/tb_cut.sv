// Functional test of the circuit under test against its C model

module tb_cut;
  import sc_cut_pkg::*;

  import "DPI-C" function void sc_cut_model_butterfly(
    input  int a_re,
    input  int a_im,
    input  int b_re,
    input  int b_im,
    input  int twiddle_addr,
    output int x_re,
    output int x_im,
    output int y_re,
    output int y_im
  );
  import "DPI-C" function void sc_cut_model_cic_reset();
  import "DPI-C" function int sc_cut_model_cic_push(
    input  int sample_i,
    input  int sample_q,
    output int out_i,
    output int out_q
  );

  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned RESET_CYCLE = 17000;
  localparam int unsigned DRAIN_CYCLES = 200;
  localparam int unsigned MIN_BUTTERFLIES = 30000;
  localparam int unsigned MIN_DECIMATED = 3000;

  logic          clk;
  logic          rst_n;
  logic          adc_valid;
  sample_t       adc_i;
  sample_t       adc_q;
  logic          dec_valid;
  sample_t       dec_i;
  sample_t       dec_q;
  logic          bfly_valid;
  complex_t      bfly_a;
  complex_t      bfly_b;
  twiddle_addr_t bfly_twiddle_addr;
  logic          bfly_out_valid;
  complex_t      bfly_x;
  complex_t      bfly_y;

  complex_t      expected_x        [$];
  complex_t      expected_y        [$];
  sample_t       expected_i        [$];
  sample_t       expected_q        [$];
  int unsigned   errors = 0;
  int unsigned   butterflies = 0;
  int unsigned   decimated = 0;

  sc_cut u_cut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_adc_valid        (adc_valid),
      .i_adc_i            (adc_i),
      .i_adc_q            (adc_q),
      .o_dec_valid        (dec_valid),
      .o_dec_i            (dec_i),
      .o_dec_q            (dec_q),
      .i_bfly_valid       (bfly_valid),
      .i_bfly_a           (bfly_a),
      .i_bfly_b           (bfly_b),
      .i_bfly_twiddle_addr(bfly_twiddle_addr),
      .o_bfly_valid       (bfly_out_valid),
      .o_bfly_x           (bfly_x),
      .o_bfly_y           (bfly_y)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Draw a sample, full scale or zero one time in five
  function automatic sample_t draw_sample();
    int unsigned pick = $urandom_range(0, 19);
    case (pick)
      0: return sample_t'(16'h7fff);
      1: return sample_t'(16'h8000);
      2: return sample_t'(16'h8001);
      3: return '0;
      default: return sample_t'($urandom);
    endcase
  endfunction

  // Drive one cycle of inputs before the next rising edge
  task automatic drive(input logic take_adc, input logic take_bfly, input sample_t sample_i,
                       input sample_t sample_q, input complex_t a, input complex_t b,
                       input twiddle_addr_t addr);
    int x_re, x_im, y_re, y_im, out_i, out_q;
    adc_valid         = take_adc;
    adc_i             = sample_i;
    adc_q             = sample_q;
    bfly_valid        = take_bfly;
    bfly_a            = a;
    bfly_b            = b;
    bfly_twiddle_addr = addr;
    if (rst_n && take_adc) begin
      if (sc_cut_model_cic_push(int'(sample_i), int'(sample_q), out_i, out_q) != 0) begin
        expected_i.push_back(sample_t'(out_i));
        expected_q.push_back(sample_t'(out_q));
      end
    end
    if (rst_n && take_bfly) begin
      sc_cut_model_butterfly(int'(a.re), int'(a.im), int'(b.re), int'(b.im), int'(addr), x_re, x_im,
                             y_re, y_im);
      expected_x.push_back('{re: sample_t'(x_re), im: sample_t'(x_im)});
      expected_y.push_back('{re: sample_t'(y_re), im: sample_t'(y_im)});
    end
  endtask

  // Compare the outputs of the last rising edge
  task automatic check_outputs();
    complex_t x, y;
    sample_t i, q;
    if (!rst_n) begin
      return;
    end
    if (bfly_out_valid) begin
      if (expected_x.size() == 0) begin
        $display("ERROR: butterfly result without an operation in flight");
        errors++;
      end else begin
        x = expected_x.pop_front();
        y = expected_y.pop_front();
        if (bfly_x != x || bfly_y != y) begin
          $display(
              "ERROR: butterfly %0d: x (%0d, %0d) y (%0d, %0d), expected x (%0d, %0d) y (%0d, %0d)",
              butterflies, bfly_x.re, bfly_x.im, bfly_y.re, bfly_y.im, x.re, x.im, y.re, y.im);
          errors++;
        end
        butterflies++;
      end
    end
    if (dec_valid) begin
      if (expected_i.size() == 0) begin
        $display("ERROR: decimated sample that the model does not produce");
        errors++;
      end else begin
        i = expected_i.pop_front();
        q = expected_q.pop_front();
        if (dec_i != i || dec_q != q) begin
          $display("ERROR: decimated %0d: (%0d, %0d), expected (%0d, %0d)", decimated, dec_i,
                   dec_q, i, q);
          errors++;
        end
        decimated++;
      end
    end
  endtask

  // Apply a synchronous reset, dropping everything in flight
  task automatic apply_reset(input int unsigned cycles);
    rst_n = 1'b0;
    expected_x.delete();
    expected_y.delete();
    expected_i.delete();
    expected_q.delete();
    sc_cut_model_cic_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    complex_t a, b;
    sample_t sample_i;
    sample_t sample_q;
    logic    ramp_sign;

    // Reset falls before the first clock edge
    rst_n = 1'b1;
    drive(1'b0, 1'b0, '0, '0, '0, '0, '0);
    #1 rst_n = 1'b0;
    @(negedge clk);
    apply_reset(3);
    $display("tb_cut: out of reset");

    // Every twiddle address with full-scale operands
    for (int unsigned addr = 0; addr < TWIDDLE_COUNT; addr++) begin
      check_outputs();
      a = '{re: sample_t'(16'h7fff), im: sample_t'(16'h8000)};
      b = '{re: sample_t'(16'h7fff), im: sample_t'(16'h7fff)};
      drive(1'b1, 1'b1, sample_t'(16'h7fff), sample_t'(16'h8000), a, b, twiddle_addr_t'(addr));
      @(negedge clk);
      check_outputs();
      b = '{re: sample_t'(16'h8000), im: sample_t'(16'h8000)};
      drive(1'b1, 1'b1, sample_t'(16'h7fff), sample_t'(16'h8000), a, b, twiddle_addr_t'(addr));
      @(negedge clk);
    end
    $display("tb_cut: twiddle sweep done");

    // Random traffic with gaps, a full-scale ramp stretch and a reset in the middle
    ramp_sign = 1'b0;
    for (int unsigned cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      check_outputs();
      if (cycle == RESET_CYCLE) begin
        $display("tb_cut: reset in mid-traffic at cycle %0d", cycle);
        apply_reset(2);
        check_outputs();
      end
      a = '{re: draw_sample(), im: draw_sample()};
      b = '{re: draw_sample(), im: draw_sample()};
      if (cycle % 4000 < 400) begin
        ramp_sign = cycle % 8000 < 4000;
        sample_i  = ramp_sign ? sample_t'(16'h7fff) : sample_t'(16'h8000);
        sample_q  = ramp_sign ? sample_t'(16'h8000) : sample_t'(16'h7fff);
      end else begin
        sample_i = draw_sample();
        sample_q = draw_sample();
      end
      drive($urandom_range(0, 9) < 7, $urandom_range(0, 9) < 8, sample_i, sample_q, a, b,
            twiddle_addr_t'($urandom));
      @(negedge clk);
    end

    // Drain the pipelines
    for (int unsigned cycle = 0; cycle < DRAIN_CYCLES; cycle++) begin
      check_outputs();
      drive(1'b0, 1'b0, '0, '0, '0, '0, '0);
      @(negedge clk);
    end
    check_outputs();

    if (expected_x.size() != 0 || expected_i.size() != 0) begin
      $display("ERROR: %0d butterfly results and %0d decimated samples never came out",
               expected_x.size(), expected_i.size());
      errors++;
    end
    if (butterflies < MIN_BUTTERFLIES || decimated < MIN_DECIMATED) begin
      $display("ERROR: only %0d butterflies and %0d decimated samples compared", butterflies,
               decimated);
      errors++;
    end
    $display("tb_cut: %0d butterflies and %0d decimated samples compared, %0d errors", butterflies,
             decimated, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
