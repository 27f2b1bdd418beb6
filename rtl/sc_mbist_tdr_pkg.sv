// Memory BIST register-access TDR format

package sc_mbist_tdr_pkg;

  import sc_mbist_regs_pkg::MB_DATA_WIDTH;
  import sc_mbist_regs_pkg::MB_WORD_WIDTH;

  // Shifted in
  localparam int unsigned TDR_WORD = MB_DATA_WIDTH;
  localparam int unsigned TDR_WRITE = TDR_WORD + MB_WORD_WIDTH;
  localparam int unsigned TDR_TAG = TDR_WRITE + 1;
  localparam int unsigned TDR_CHECK = TDR_TAG + 1;
  localparam int unsigned TDR_CHECK_WIDTH = 8;
  localparam int unsigned TDR_WIDTH = TDR_CHECK + TDR_CHECK_WIDTH;

  // Captured
  localparam int unsigned TDR_DONE = 32;
  localparam int unsigned TDR_REFUSED = 33;
  localparam int unsigned TDR_READY = 34;
  localparam int unsigned TDR_DROPPED = 35;
  localparam int unsigned TDR_REJECTED = 36;

  // Check field: CRC-8/AUTOSAR over bits 39:0, bit 39 first
  localparam int unsigned TDR_CHECK_POLY = 'h2F;
  localparam int unsigned TDR_CHECK_INIT = 'hFF;
  localparam int unsigned TDR_CHECK_XOROUT = 'hFF;

  typedef logic [TDR_WIDTH-1:0] tdr_word_t;
  typedef logic [TDR_CHECK-1:0] tdr_payload_t;
  typedef logic [TDR_CHECK_WIDTH-1:0] tdr_check_t;

endpackage
