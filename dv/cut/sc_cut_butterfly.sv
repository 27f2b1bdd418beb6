// Radix-2 range-FFT butterfly

module sc_cut_butterfly
  import sc_cut_pkg::*;
  import sc_cut_twiddle_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic          i_valid,
    input complex_t      i_a,
    input complex_t      i_b,
    input twiddle_addr_t i_twiddle_addr,

    output logic     o_valid,
    output complex_t o_x,
    output complex_t o_y
);

  localparam int unsigned STAGES = 5;

  typedef logic signed [SUM_WIDTH-1:0] sum_t;
  typedef logic signed [BUTTERFLY_WIDTH-1:0] butterfly_t;

  localparam sum_t ROTATE_ROUND = sum_t'(1) <<< (FRACTION_BITS - 1);
  localparam butterfly_t SAMPLE_MAX = butterfly_t'(2 ** (SAMPLE_WIDTH - 1) - 1);
  localparam butterfly_t SAMPLE_MIN = -butterfly_t'(2 ** (SAMPLE_WIDTH - 1));
  localparam product_t PRODUCT_LIMIT = product_t'(2 ** (PRODUCT_WIDTH - 2));
  localparam rotated_t ROTATED_LIMIT = rotated_t'(46342);

  logic             [STAGES-1:0] valid_r;
  complex_t                      a_in_r;
  complex_t                      b_in_r;
  twiddle_addr_t                 twiddle_addr_r;
  complex_t                      a_fetch_r;
  complex_t                      b_fetch_r;
  complex_twiddle_t              twiddle_r;
  complex_t                      a_product_r;
  product_t                      product_rr_r;
  product_t                      product_ii_r;
  product_t                      product_ri_r;
  product_t                      product_ir_r;
  complex_t                      a_rotated_r;
  rotated_t                      rotated_re_r;
  rotated_t                      rotated_im_r;
  complex_t                      x_r;
  complex_t                      y_r;

  sum_t                          rotated_re_sum;
  sum_t                          rotated_im_sum;
  rotated_t                      rotated_re_nxt;
  rotated_t                      rotated_im_nxt;
  complex_t                      x_nxt;
  complex_t                      y_nxt;

  // Round half up and drop the last bit
  function automatic sample_t halve_saturate(butterfly_t value);
    butterfly_t rounded;
    rounded = (value + butterfly_t'(1)) >>> 1;
    if (rounded > SAMPLE_MAX) begin
      return sample_t'(SAMPLE_MAX);
    end
    if (rounded < SAMPLE_MIN) begin
      return sample_t'(SAMPLE_MIN);
    end
    return sample_t'(rounded);
  endfunction

  // Rotate back to Q1.15 with rounding
  assign rotated_re_sum = sum_t'(product_rr_r) - sum_t'(product_ii_r) + ROTATE_ROUND;
  assign rotated_im_sum = sum_t'(product_ri_r) + sum_t'(product_ir_r) + ROTATE_ROUND;
  assign rotated_re_nxt = rotated_t'(rotated_re_sum >>> FRACTION_BITS);
  assign rotated_im_nxt = rotated_t'(rotated_im_sum >>> FRACTION_BITS);

  // Add and subtract, scaled by one half
  always_comb begin
    x_nxt.re = halve_saturate(butterfly_t'(a_rotated_r.re) + butterfly_t'(rotated_re_r));
    x_nxt.im = halve_saturate(butterfly_t'(a_rotated_r.im) + butterfly_t'(rotated_im_r));
    y_nxt.re = halve_saturate(butterfly_t'(a_rotated_r.re) - butterfly_t'(rotated_re_r));
    y_nxt.im = halve_saturate(butterfly_t'(a_rotated_r.im) - butterfly_t'(rotated_im_r));
  end

  // Valid pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  // Datapath, no reset
  always_ff @(posedge i_clk) begin
    a_in_r         <= i_a;
    b_in_r         <= i_b;
    twiddle_addr_r <= i_twiddle_addr;

    a_fetch_r      <= a_in_r;
    b_fetch_r      <= b_in_r;
    twiddle_r      <= TWIDDLE_TABLE[twiddle_addr_r];

    a_product_r    <= a_fetch_r;
    product_rr_r   <= b_fetch_r.re * twiddle_r.re;
    product_ii_r   <= b_fetch_r.im * twiddle_r.im;
    product_ri_r   <= b_fetch_r.re * twiddle_r.im;
    product_ir_r   <= b_fetch_r.im * twiddle_r.re;

    a_rotated_r    <= a_product_r;
    rotated_re_r   <= rotated_re_nxt;
    rotated_im_r   <= rotated_im_nxt;

    x_r            <= x_nxt;
    y_r            <= y_nxt;
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_x     = x_r;
  assign o_y     = y_r;

`ifndef SYNTHESIS
  // Check the product range: |b w| stays below 2^30
  a_product_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[2] |-> product_rr_r <= PRODUCT_LIMIT && product_rr_r >= -PRODUCT_LIMIT);

  // Check the rotation range: |b w| stays below 2^15 sqrt(2)
  a_rotated_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[3] |-> rotated_re_r <= ROTATED_LIMIT && rotated_re_r >= -ROTATED_LIMIT
                && rotated_im_r <= ROTATED_LIMIT && rotated_im_r >= -ROTATED_LIMIT);
`endif

endmodule
