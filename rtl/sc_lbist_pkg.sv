// LBIST manager types and encodings

package sc_lbist_pkg;

  import sc_pkg::*;

  // Sizes
  localparam int unsigned NUM_SESSIONS = 4;
  localparam int unsigned SESSION_INDEX_WIDTH = 2;
  localparam int unsigned TABLE_DEPTH = 256;
  localparam int unsigned TABLE_ADDR_WIDTH = 8;
  localparam int unsigned WINDOW_PATTERNS = 256;
  localparam int unsigned SEED_WIDTH = RING_WIDTH;
  localparam int unsigned PATTERN_WIDTH = 16;
  localparam int unsigned TIMEOUT_WIDTH = 16;
  localparam int unsigned WATCHDOG_WIDTH = 32;
  localparam int unsigned RESET_CYCLES_WIDTH = 8;

  typedef logic [SESSION_INDEX_WIDTH-1:0] session_index_t;
  typedef logic [TABLE_ADDR_WIDTH-1:0] window_t;

  // Register word addresses, shared by APB (byte address = 4 x word) and the
  // LBIST instruction of the TAP
  localparam logic [REG_ADDR_WIDTH-1:0] LB_CTRL = 6'h00;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_STATUS = 6'h01;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_IRQ = 6'h02;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_TIMING = 6'h03;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_QUIESCE_TIMEOUT = 6'h04;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_WATCHDOG = 6'h05;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_TABLE_TAG = 6'h06;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_TABLE_INDEX = 6'h07;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_TABLE_DATA_LO = 6'h08;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_TABLE_DATA_HI = 6'h09;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_CHECKPOINT_LO = 6'h0a;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_CHECKPOINT_HI = 6'h0b;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_SIGNATURE_LO = 6'h0c;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_SIGNATURE_HI = 6'h0d;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_PROGRESS = 6'h0e;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_VERSION = 6'h0f;
  localparam logic [REG_ADDR_WIDTH-1:0] LB_SESSION_BASE = 6'h10;
  localparam int unsigned SESSION_STRIDE = 8;

  // Word offsets inside a session descriptor
  localparam logic [2:0] LB_SEED_LO = 3'd0;
  localparam logic [2:0] LB_SEED_HI = 3'd1;
  localparam logic [2:0] LB_PATTERNS = 3'd2;
  localparam logic [2:0] LB_MODE = 3'd3;
  localparam logic [2:0] LB_MASK = 3'd4;
  localparam logic [2:0] LB_EXPECT_LO = 3'd5;
  localparam logic [2:0] LB_EXPECT_HI = 3'd6;
  localparam logic [2:0] LB_RESULT = 3'd7;

  localparam logic [31:0] LB_VERSION_VALUE = 32'h0001_0000;

  // Reset values
  localparam logic [SEED_WIDTH-1:0] SEED_RESET = 64'h1;
  localparam logic [3:0] LB_SETTLE_RESET = 4'd4;
  localparam logic [RESET_CYCLES_WIDTH-1:0] RESET_CYCLES_RESET = 8'd16;
  localparam logic [TIMEOUT_WIDTH-1:0] QUIESCE_TIMEOUT_RESET = 16'd1024;
  localparam logic [WATCHDOG_WIDTH-1:0] WATCHDOG_RESET = '1;

  // Session descriptor as the sequencer reads it
  typedef struct packed {
    logic enable;
    logic double_pulse;
    len_t chain_len;
    logic [PATTERN_WIDTH-1:0] patterns_m1;
    mask_t mask;
    logic [SEED_WIDTH-1:0] seed;
    logic [MISR_WIDTH-1:0] expected;
  } lbist_session_t;

  typedef struct packed {
    logic [3:0] fall_settle;
    logic [3:0] rise_settle;
    logic [RESET_CYCLES_WIDTH-1:0] reset_cycles;
  } lbist_timing_t;

  // Session result, even-weight codes so one flipped bit never gives another
  // legal value
  typedef enum logic [3:0] {
    RES_NONE    = 4'b0000,
    RES_RUNNING = 4'b0011,
    RES_PASS    = 4'b0101,
    RES_ABORTED = 4'b0110,
    RES_FAIL    = 4'b1001
  } lbist_result_e;

  typedef enum logic [2:0] {
    CAUSE_NONE     = 3'd0,
    CAUSE_MISMATCH = 3'd1,
    CAUSE_WAKE     = 3'd2,
    CAUSE_WATCHDOG = 3'd3,
    CAUSE_QUIESCE  = 3'd4,
    CAUSE_ALARM    = 3'd5,
    CAUSE_STOP     = 3'd6,
    CAUSE_REFUSED  = 3'd7
  } lbist_cause_e;

  typedef enum logic [1:0] {
    DIAG_NONE           = 2'd0,
    DIAG_FOUND          = 2'd1,
    DIAG_NOT_REPRODUCED = 2'd2,
    DIAG_UNKNOWN        = 2'd3
  } lbist_diag_e;

  typedef struct packed {
    lbist_result_e result;
    lbist_cause_e cause;
    lbist_diag_e diag;
    window_t window;
  } lbist_report_t;

  localparam lbist_report_t REPORT_RESET = '{
      result: RES_NONE,
      cause: CAUSE_NONE,
      diag: DIAG_NONE,
      window: '0
  };

  // Sequencer state, even-weight codes so one flipped bit never gives another
  // legal state
  typedef enum logic [4:0] {
    LB_ST_IDLE    = 5'b00000,
    LB_ST_QUIESCE = 5'b00011,
    LB_ST_SEED    = 5'b00101,
    LB_ST_SHIFT   = 5'b00110,
    LB_ST_CAPTURE = 5'b01001,
    LB_ST_FLUSH   = 5'b01010,
    LB_ST_COMPARE = 5'b01100,
    LB_ST_NEXT    = 5'b01111,
    LB_ST_RELEASE = 5'b10001,
    LB_ST_REPORT  = 5'b10010
  } lbist_state_e;

  // Register file fields and fault detection sizes

  // Register width
  localparam int unsigned LB_DATA_WIDTH = 32;

  // Field positions, least significant bit of each field
  localparam int unsigned LB_CTRL_START = 0;
  localparam int unsigned LB_CTRL_STOP = 1;
  localparam int unsigned LB_CTRL_IRQ_EN = 2;
  localparam int unsigned LB_CTRL_DIAG_EN = 3;
  localparam int unsigned LB_CTRL_CLEAR = 4;
  localparam int unsigned LB_STATUS_BUSY = 0;
  localparam int unsigned LB_STATUS_DONE = 1;
  localparam int unsigned LB_STATUS_FAIL = 2;
  localparam int unsigned LB_STATUS_ABORTED = 3;
  localparam int unsigned LB_STATUS_ALARM = 4;
  localparam int unsigned LB_STATUS_RERUN = 5;
  localparam int unsigned LB_STATUS_SESSION = 6;
  localparam int unsigned LB_STATUS_STATE = 8;
  localparam int unsigned LB_IRQ_DONE = 0;
  localparam int unsigned LB_TIMING_FALL = 0;
  localparam int unsigned LB_TIMING_RISE = 4;
  localparam int unsigned LB_TIMING_RESET_CYCLES = 8;
  localparam int unsigned LB_TAG_SESSION = 0;
  localparam int unsigned LB_TAG_VALID = 8;
  localparam int unsigned LB_PROGRESS_PATTERNS = 0;
  localparam int unsigned LB_PROGRESS_WINDOW = 16;
  localparam int unsigned LB_MODE_LEN = 0;
  localparam int unsigned LB_MODE_DOUBLE = 16;
  localparam int unsigned LB_MODE_ENABLE = 31;
  localparam int unsigned LB_RESULT_RESULT = 0;
  localparam int unsigned LB_RESULT_CAUSE = 4;
  localparam int unsigned LB_RESULT_DIAG = 8;
  localparam int unsigned LB_RESULT_WINDOW = 16;
  localparam int unsigned LB_SETTLE_WIDTH = 4;

  // Parity bits: CTRL, TIMING, QUIESCE_TIMEOUT, WATCHDOG and TABLE_TAG, then
  // the seven stored words of each descriptor, session 0 first
  localparam int unsigned LB_PARITY_GLOBAL = 5;
  localparam int unsigned LB_DESCRIPTOR_STORED = 7;
  localparam int unsigned LB_PARITY_BITS = LB_PARITY_GLOBAL + NUM_SESSIONS * LB_DESCRIPTOR_STORED;

endpackage
