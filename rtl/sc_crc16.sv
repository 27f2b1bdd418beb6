// Parallel CRC-16 update

// i_data[0] enters the CRC first.
module sc_crc16 #(
    parameter int unsigned DATA_WIDTH = 128
) (
    input  logic [          15:0] i_crc,
    input  logic [DATA_WIDTH-1:0] i_data,
    output logic [          15:0] o_crc
);

  import sc_pkg::CRC_POLY;

  // Unroll the shift form, one data bit per step
  always_comb begin
    logic [15:0] crc;
    logic        feedback;
    crc = i_crc;
    for (int unsigned bit_index = 0; bit_index < DATA_WIDTH; bit_index++) begin
      feedback = crc[15] ^ i_data[bit_index];
      crc      = {crc[14:0], 1'b0} ^ (feedback ? CRC_POLY : 16'h0000);
    end
    o_crc = crc;
  end

  // Parameter check
  if (DATA_WIDTH == 0) begin : g_bad_width
    $error("sc_crc16 needs at least one data bit");
  end

endmodule
