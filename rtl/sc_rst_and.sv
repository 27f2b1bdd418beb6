// Reset combination

module sc_rst_and (
    input  logic i_rst_a_n,
    input  logic i_rst_b_n,
    output logic o_rst_n
);

  assign o_rst_n = i_rst_a_n & i_rst_b_n;

endmodule
