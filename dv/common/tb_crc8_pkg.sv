// CRC-8/AUTOSAR reference of the testbenches

package tb_crc8_pkg;

  typedef logic [7:0] crc8_table_t[256];

  // Build the byte table of polynomial 0x2F
  function automatic crc8_table_t build_table();
    crc8_table_t table_out;
    for (int value = 0; value < 256; value++) begin
      logic [7:0] remainder;
      remainder = 8'(value);
      repeat (8) remainder = remainder[7] ? {remainder[6:0], 1'b0} ^ 8'h2f : {remainder[6:0], 1'b0};
      table_out[value] = remainder;
    end
    return table_out;
  endfunction

  const crc8_table_t CRC8_TABLE = build_table();

  // CRC over the low bytes of a value, most significant byte first, with the
  // initial value and final XOR 0xFF
  function automatic logic [7:0] crc8(logic [63:0] value, int bytes);
    logic [7:0] crc;
    crc = 8'hff;
    for (int b = bytes - 1; b >= 0; b--) crc = CRC8_TABLE[crc^value[8*b+:8]];
    return crc ^ 8'hff;
  endfunction

  // Compare with the check values of the CRC-8/AUTOSAR specification
  function automatic bit crc8_reference_ok();
    return crc8(64'h0000_0000, 4) === 8'h12 && crc8(64'hf2_0183, 3) === 8'hc2 &&
        crc8(64'h0faa_0055, 4) === 8'hc6 && crc8(64'h00ff_5511, 4) === 8'h77 &&
        crc8(64'h92_6b55, 3) === 8'h33 && crc8(64'hffff_ffff, 4) === 8'h6c;
  endfunction

endpackage
