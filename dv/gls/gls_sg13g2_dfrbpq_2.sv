// Delayed flop of the routed netlist

`timescale 1ns / 10ps

module gls_sg13g2_dfrbpq_2 (
    output wire Q,
    input  wire CLK,
    input  wire D,
    input  wire RESET_B
);

  localparam realtime CLOCK_TO_Q = 0.1;

  wire q_cell;

  sg13g2_dfrbpq_2 u_cell (
      .Q      (q_cell),
      .CLK    (CLK),
      .D      (D),
      .RESET_B(RESET_B)
  );

  // Delay the output by 100 ps, as gls_sg13g2_dfrbpq_1 does
  assign #(CLOCK_TO_Q) Q = q_cell;

endmodule
