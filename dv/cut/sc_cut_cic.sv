// CIC decimation filter, one channel

module sc_cut_cic
  import sc_cut_pkg::*;
(
    input logic i_clk,

    input logic    i_valid,
    input sample_t i_sample,
    input logic    i_take,
    input logic    i_comb_step,

    output sample_t o_sample
);

  localparam cic_t ROUND = cic_t'(1) <<< (CIC_GROWTH - 1);

  cic_t    integrator_r [CIC_STAGES];
  cic_t    integrator_nxt [CIC_STAGES];
  cic_t    decimated_r;
  cic_t    delay_r [CIC_STAGES];
  cic_t    comb_r [CIC_STAGES];
  sample_t out_r;
  sample_t out_nxt;
  cic_t    rounded;

  // Integrators, each fed by the previous stage's register
  always_comb begin
    integrator_nxt[0] = integrator_r[0] + cic_t'(i_sample);
    for (int unsigned k = 1; k < CIC_STAGES; k++) begin
      integrator_nxt[k] = integrator_r[k] + integrator_r[k-1];
    end
  end

  // Scale by the filter gain 2^12 with rounding. A full-scale input gives at
  // most 32767 x 4096 + 2048, so the rounding never wraps and needs no saturation.
  assign rounded = comb_r[CIC_STAGES-1] + ROUND;
  assign out_nxt = sample_t'(rounded >>> CIC_GROWTH);

  // Filter state is not reset: the combs cancel any start value, and the
  // decimator holds back the outputs until it has been flushed
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      integrator_r <= integrator_nxt;
    end
    if (i_take) begin
      decimated_r <= integrator_r[CIC_STAGES-1];
    end
    if (i_comb_step) begin
      delay_r[0] <= decimated_r;
      comb_r[0]  <= decimated_r - delay_r[0];
      for (int unsigned k = 1; k < CIC_STAGES; k++) begin
        delay_r[k] <= comb_r[k-1];
        comb_r[k]  <= comb_r[k-1] - delay_r[k];
      end
      out_r <= out_nxt;
    end
  end

  assign o_sample = out_r;

`ifndef SYNTHESIS
  // Check the strobes: a comb step never meets a take
  a_take_comb_apart :
  assert property (@(posedge i_clk) !(i_take && i_comb_step));
`endif

endmodule
