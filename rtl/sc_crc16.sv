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

  typedef logic [15:0] crc_t;
  typedef logic [DATA_WIDTH-1:0] data_t;

  // Run the shift form on one set input bit
  function automatic crc_t shift_form(crc_t start, data_t data);
    crc_t crc;
    logic feedback;
    crc = start;
    for (int unsigned bit_index = 0; bit_index < DATA_WIDTH; bit_index++) begin
      feedback = crc[15] ^ data[bit_index];
      crc      = {crc[14:0], 1'b0} ^ (feedback ? CRC_POLY : 16'h0000);
    end
    return crc;
  endfunction

  // Build the update matrix once at elaboration. The unrolled shift form is a
  // chain of XORs as deep as DATA_WIDTH, so each output bit is written as one
  // XOR reduction over a constant mask, which synthesis balances.
  typedef struct packed {
    data_t data_mask;
    crc_t  crc_mask;
  } row_t;

  function automatic row_t matrix_row(logic [3:0] out_bit);
    row_t row;
    crc_t response;
    row = '0;
    for (int unsigned i = 0; i < DATA_WIDTH; i++) begin
      response = shift_form('0, data_t'(1) << i);
      row.data_mask[i] = response[out_bit];
    end
    for (int unsigned i = 0; i < 16; i++) begin
      response = shift_form(crc_t'(1) << i, '0);
      row.crc_mask[i] = response[out_bit];
    end
    return row;
  endfunction

  // Reduce each output bit
  for (genvar out_bit = 0; out_bit < 16; out_bit++) begin : g_out
    localparam row_t ROW = matrix_row(out_bit);
    assign o_crc[out_bit] = ^(i_data & ROW.data_mask) ^ ^(i_crc & ROW.crc_mask);
  end

  // Parameter check
  if (DATA_WIDTH == 0) begin : g_bad_width
    $error("sc_crc16 needs at least one data bit");
  end

endmodule
