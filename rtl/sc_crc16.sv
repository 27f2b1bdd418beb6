// Parallel CRC-16 update

// i_data[0] enters the CRC first.
module sc_crc16 #(
    parameter int unsigned DATA_WIDTH = 128
) (
    input  logic [          15:0] i_crc,
    input  logic [DATA_WIDTH-1:0] i_data,
    output logic [          15:0] o_crc
);
endmodule
