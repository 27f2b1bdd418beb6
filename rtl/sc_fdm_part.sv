// Partition value check

module sc_fdm_part #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned COUNT = 1,
    parameter logic [WIDTH-1:0] LEGAL[COUNT] = '{default: '0}
) (
    input  logic [WIDTH-1:0] i_value,
    output logic             o_legal
);

  // Compare with every reachable value in parallel
  always_comb begin
    o_legal = 1'b0;
    for (int unsigned index = 0; index < COUNT; index++) begin
      if (i_value == LEGAL[index]) o_legal = 1'b1;
    end
  end

endmodule
