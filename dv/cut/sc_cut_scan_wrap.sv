// Scan-stitched circuit under test as the LBIST manager sees it

module sc_cut_scan_wrap
  import sc_cut_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 128
) (
    input logic i_clk,
    input logic i_scan_en,

    input  logic [NUM_CHAINS-1:0] i_chain_si,
    output logic [NUM_CHAINS-1:0] o_chain_so
);

  // Functional outputs are not observed in LBIST
  logic     dec_valid;
  sample_t  dec_i;
  sample_t  dec_q;
  logic     bfly_valid;
  complex_t bfly_x;
  complex_t bfly_y;

  // Hold the functional inputs: reset released, every data input at 0
  sc_cut_scan u_cut (
      .i_clk              (i_clk),
      .i_rst_n            (1'b1),
      .i_adc_valid        (1'b0),
      .i_adc_i            ('0),
      .i_adc_q            ('0),
      .o_dec_valid        (dec_valid),
      .o_dec_i            (dec_i),
      .o_dec_q            (dec_q),
      .i_bfly_valid       (1'b0),
      .i_bfly_a           ('0),
      .i_bfly_b           ('0),
      .i_bfly_twiddle_addr('0),
      .o_bfly_valid       (bfly_valid),
      .o_bfly_x           (bfly_x),
      .o_bfly_y           (bfly_y),
      .i_scan_en          (i_scan_en),
      .i_chain_si         (i_chain_si),
      .o_chain_so         (o_chain_so)
  );

endmodule
