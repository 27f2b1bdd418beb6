// SG13G2 reset combination

module sc_rst_and (
    input  logic i_rst_a_n,
    input  logic i_rst_b_n,
    output logic o_rst_n
);

  logic rst_n;

  // Keep the gate out of the mapped logic, so that the reset stays free of
  // glitches, and drive the reset pins of a whole domain from the strongest buffer
  sg13g2_and2_1 u_and (
      .A(i_rst_a_n),
      .B(i_rst_b_n),
      .X(rst_n)
  );

  sg13g2_buf_16 u_buf (
      .A(rst_n),
      .X(o_rst_n)
  );

endmodule
