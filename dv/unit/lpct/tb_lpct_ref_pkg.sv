// Reference arithmetic for the receiver testbenches

package tb_lpct_ref_pkg;
  import sc_pkg::nibble_t;
  import sc_tables_pkg::PS_ROW;

  // Ring feedback taps as the specification lists them
  localparam int RING_TAPS = 8;
  localparam int RING_TAP_SRC[RING_TAPS] = '{43, 27, 53, 57, 25, 35, 43, 13};
  localparam int RING_TAP_DST[RING_TAPS] = '{10, 17, 25, 29, 36, 48, 60, 62};

  // Step the ring: rotate, feedback from the old state, inject bits 16k+4b+3
  function automatic logic [63:0] ring_next(logic [63:0] r, nibble_t nib);
    logic [63:0] n;
    n = {r[62:0], r[63]};
    for (int t = 0; t < RING_TAPS; t++) n[RING_TAP_DST[t]] ^= r[RING_TAP_SRC[t]];
    for (int k = 0; k < 4; k++) begin
      for (int b = 0; b < 4; b++) n[16*k+4*b+3] ^= nib[k];
    end
    return n;
  endfunction

  // Compute one phase shifter output
  function automatic logic phase_out(logic [63:0] r, int o);
    return ^(r & PS_ROW[o]);
  endfunction

  // Shift one bit into the CRC-16
  function automatic logic [15:0] crc_bit(logic [15:0] crc, logic data_bit);
    logic feedback;
    feedback = crc[15] ^ data_bit;
    crc = {crc[14:0], 1'b0};
    if (feedback) crc ^= 16'h1021;
    return crc;
  endfunction

  // IDLE nibbles the tester sends before a RESUME
  localparam int RESUME_PREAMBLE = 12;

  // Compute the CRC-16 of the RESUME fields, each nibble bit 3 first
  function automatic logic [15:0] resume_crc(logic [15:0] index, logic [7:0] control);
    logic [23:0] fields;
    logic [15:0] crc;
    fields = {index, control};
    crc = 16'hffff;
    for (int k = 23; k >= 0; k--) crc = crc_bit(crc, fields[k]);
    return crc;
  endfunction

endpackage
