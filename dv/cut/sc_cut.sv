// Radar back-end slice used as the LBIST circuit under test

module sc_cut
  import sc_cut_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ADC samples
    input logic    i_adc_valid,
    input sample_t i_adc_i,
    input sample_t i_adc_q,

    // Decimated samples
    output logic    o_dec_valid,
    output sample_t o_dec_i,
    output sample_t o_dec_q,

    // Butterfly operands from the FFT buffer
    input logic          i_bfly_valid,
    input complex_t      i_bfly_a,
    input complex_t      i_bfly_b,
    input twiddle_addr_t i_bfly_twiddle_addr,

    // Butterfly results
    output logic     o_bfly_valid,
    output complex_t o_bfly_x,
    output complex_t o_bfly_y
);

  sc_cut_decimator u_decimator (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_adc_valid),
      .i_sample_i(i_adc_i),
      .i_sample_q(i_adc_q),
      .o_valid   (o_dec_valid),
      .o_sample_i(o_dec_i),
      .o_sample_q(o_dec_q)
  );

  sc_cut_butterfly u_butterfly (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_bfly_valid),
      .i_a           (i_bfly_a),
      .i_b           (i_bfly_b),
      .i_twiddle_addr(i_bfly_twiddle_addr),
      .o_valid       (o_bfly_valid),
      .o_x           (o_bfly_x),
      .o_y           (o_bfly_y)
  );

`ifndef SYNTHESIS
  // Check the decimated rate: at most one output in any two cycles
  a_decimated_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dec_valid |=> !o_dec_valid);
`endif

endmodule
