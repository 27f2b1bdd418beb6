// SG13G2 clock gate

module sc_clkgate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_gclk
);

  logic gate;

  // Merge the test enable ahead of the cell latch because the cell has no TE pin
  assign gate = i_en | i_test_en;

  sg13g2_lgcp_1 u_cell (
      .CLK (i_clk),
      .GATE(gate),
      .GCLK(o_gclk)
  );

endmodule
