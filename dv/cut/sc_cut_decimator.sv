// Decimation filter for the I and Q samples of the ADC

module sc_cut_decimator
  import sc_cut_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic    i_valid,
    input sample_t i_sample_i,
    input sample_t i_sample_q,

    output logic    o_valid,
    output sample_t o_sample_i,
    output sample_t o_sample_q
);

  localparam phase_t LAST_PHASE = phase_t'(DECIMATION - 1);
  localparam warmup_t WARM = warmup_t'(CIC_WARMUP);

  logic    valid_r;
  sample_t sample_i_r;
  sample_t sample_q_r;
  phase_t  phase_r;
  phase_t  phase_nxt;
  logic    comb_step_r;
  warmup_t warmup_r;
  warmup_t warmup_nxt;
  logic    out_valid_r;
  logic    take;

  assign take = valid_r && phase_r == LAST_PHASE;

  // Count input samples modulo the decimation factor
  always_comb begin
    phase_nxt = phase_r;
    if (valid_r) begin
      phase_nxt = phase_r + 1'b1;
    end
  end

  // Count comb steps up to the flush length
  always_comb begin
    warmup_nxt = warmup_r;
    if (comb_step_r && warmup_r != WARM) begin
      warmup_nxt = warmup_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= 1'b0;
      phase_r     <= '0;
      comb_step_r <= 1'b0;
      warmup_r    <= '0;
      out_valid_r <= 1'b0;
    end else begin
      valid_r     <= i_valid;
      phase_r     <= phase_nxt;
      comb_step_r <= take;
      warmup_r    <= warmup_nxt;
      out_valid_r <= comb_step_r && warmup_r == WARM;
    end
  end

  // Input samples, no reset
  always_ff @(posedge i_clk) begin
    sample_i_r <= i_sample_i;
    sample_q_r <= i_sample_q;
  end

  sc_cut_cic u_cic_i (
      .i_clk      (i_clk),
      .i_valid    (valid_r),
      .i_sample   (sample_i_r),
      .i_take     (take),
      .i_comb_step(comb_step_r),
      .o_sample   (o_sample_i)
  );

  sc_cut_cic u_cic_q (
      .i_clk      (i_clk),
      .i_valid    (valid_r),
      .i_sample   (sample_q_r),
      .i_take     (take),
      .i_comb_step(comb_step_r),
      .o_sample   (o_sample_q)
  );

  assign o_valid = out_valid_r;

`ifndef SYNTHESIS
  // Check the decimation: a comb step follows every take and nothing else
  a_comb_step_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) comb_step_r == $past(take));

  // Check the flush counter bound
  a_warmup_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) warmup_r <= WARM);
`endif

endmodule
