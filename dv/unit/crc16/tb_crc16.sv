// CRC-16 unit test

module tb_crc16;

  localparam int unsigned WIDE = 128;
  localparam int unsigned NARROW = 4;
  localparam int unsigned RANDOM_ROUNDS = 2000;
  localparam int unsigned CHECK_SEED = 32'h5eed_c16c;

  logic [15:0] wide_crc_in;
  logic [WIDE-1:0] wide_data;
  logic [15:0] wide_crc_out;
  logic [15:0] narrow_crc_in;
  logic [NARROW-1:0] narrow_data;
  logic [15:0] narrow_crc_out;

  sc_crc16 #(
      .DATA_WIDTH(WIDE)
  ) u_wide (
      .i_crc (wide_crc_in),
      .i_data(wide_data),
      .o_crc (wide_crc_out)
  );

  sc_crc16 #(
      .DATA_WIDTH(NARROW)
  ) u_narrow (
      .i_crc (narrow_crc_in),
      .i_data(narrow_data),
      .o_crc (narrow_crc_out)
  );

  // Bit-serial reference: x^16 + x^12 + x^5 + 1, most significant bit out first
  function automatic logic [15:0] crc_bit(logic [15:0] crc, logic data_bit);
    logic feedback;
    feedback = crc[15] ^ data_bit;
    crc = {crc[14:0], 1'b0};
    if (feedback) crc ^= 16'h1021;
    return crc;
  endfunction

  initial begin
    logic        [15:0] expected;
    logic        [15:0] running;
    string              text;
    int unsigned        seed;

    seed = CHECK_SEED;
    void'($urandom(seed));

    // Check value of "123456789" through the 4-bit instance, high nibble first
    text = "123456789";
    running = 16'hffff;
    for (int i = 0; i < text.len(); i++) begin
      for (int half = 1; half >= 0; half--) begin
        logic [3:0] nib;
        nib = text[i] >> (4 * half);
        narrow_crc_in = running;
        narrow_data = {nib[0], nib[1], nib[2], nib[3]};
        #1;
        running = narrow_crc_out;
      end
    end
    $display("check value of \"123456789\": %h", running);
    if (running !== 16'h29b1) $fatal(1, "check value %h, expected 29b1", running);

    // Same string through the 128-bit instance in 72 leading bits of one word
    wide_data = '0;
    for (int i = 0; i < text.len(); i++) begin
      for (int b = 0; b < 8; b++) wide_data[8*i+b] = text[i][7-b];
    end
    expected = 16'hffff;
    for (int k = 0; k < WIDE; k++) expected = crc_bit(expected, wide_data[k]);
    wide_crc_in = 16'hffff;
    #1;
    if (wide_crc_out !== expected)
      $fatal(1, "wide string: %h, expected %h", wide_crc_out, expected);

    // Random states and data against the serial reference
    for (int unsigned round = 0; round < RANDOM_ROUNDS; round++) begin
      wide_crc_in = 16'($urandom());
      for (int w = 0; w < WIDE / 32; w++) wide_data[32*w+:32] = $urandom();
      narrow_crc_in = 16'($urandom());
      narrow_data   = 4'($urandom());
      #1;
      expected = wide_crc_in;
      for (int k = 0; k < WIDE; k++) expected = crc_bit(expected, wide_data[k]);
      if (wide_crc_out !== expected) begin
        $fatal(1, "round %0d wide: %h, expected %h", round, wide_crc_out, expected);
      end
      expected = narrow_crc_in;
      for (int k = 0; k < NARROW; k++) expected = crc_bit(expected, narrow_data[k]);
      if (narrow_crc_out !== expected) begin
        $fatal(1, "round %0d narrow: %h, expected %h", round, narrow_crc_out, expected);
      end
      if (round % 500 == 0) $display("random round %0d matches", round);
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
