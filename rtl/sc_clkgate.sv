// Latch-based clock gate

module sc_clkgate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

  logic en_latch;

  // Hold the enable while the clock is high
  always_latch begin
    if (!i_clk) begin
      en_latch = i_en | i_test_en;
    end
  end

  assign o_gclk = i_clk & en_latch;

  // Assertions
`ifndef SYNTHESIS
  logic en_at_rise;
  bit   rise_seen;

  always_ff @(posedge i_clk) begin
    en_at_rise <= en_latch;
    rise_seen  <= 1'b1;
  end

  property p_enable_held_high;
    @(negedge i_clk) rise_seen |-> (en_latch == en_at_rise);
  endproperty
  a_enable_held_high :
  assert property (p_enable_held_high);
`endif

endmodule
