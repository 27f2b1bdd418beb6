// Shared types and encodings

package sc_pkg;

  // Sizes
  localparam int unsigned NUM_CHAINS = 128;
  localparam int unsigned NUM_GROUPS = 16;
  localparam int unsigned GROUP_SIZE = 8;
  localparam int unsigned NUM_CHANNELS = 4;
  localparam int unsigned RING_WIDTH = 64;
  localparam int unsigned PS_WIDTH = 144;
  localparam int unsigned CMP_WIDTH = 8;
  localparam int unsigned MISR_WIDTH = 64;
  localparam int unsigned MAX_CHAIN_LEN = 1200;
  localparam int unsigned LEN_WIDTH = 11;
  localparam int unsigned COUNT_WIDTH = 16;
  localparam int unsigned CRC_WIDTH = 16;
  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hffff;
  localparam logic [64:0] MISR_POLY = 65'h1_0000_0000_0000_001b;
  localparam int unsigned DICT_ENTRIES = 12;
  localparam int unsigned DICT_WORD = 32;
  localparam int unsigned SEG_WIDTH = 64;
  localparam int unsigned LOAD_BITS_WIDTH = 18;
  localparam int unsigned SLICE_BUFFER_DEPTH = 8;
  localparam int unsigned CUT_RESET_CYCLES = 16;

  typedef logic [NUM_CHAINS-1:0] slice_t;
  typedef logic [NUM_GROUPS-1:0] mask_t;
  typedef logic [3:0] nibble_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [LEN_WIDTH-1:0] len_t;
  typedef logic [LOAD_BITS_WIDTH-1:0] load_bits_t;

  // Stream nibbles (even parity, distance 2)
  localparam nibble_t NIB_IDLE = 4'h0;
  localparam nibble_t NIB_LINEAR_HOLD = 4'h3;
  localparam nibble_t NIB_LINEAR_NEW = 4'h5;
  localparam nibble_t NIB_LINEAR_FULL = 4'h6;
  localparam nibble_t NIB_CODEWORD = 4'h9;
  localparam nibble_t NIB_CONTROL = 4'ha;
  localparam nibble_t NIB_RESUME = 4'hc;
  localparam nibble_t HEADER_CHECK_SALT = 4'h5;
  localparam int unsigned RESUME_IDLE_MIN = 2;

  typedef enum logic [1:0] {
    MASK_HOLD = 2'd0,
    MASK_NEW  = 2'd1,
    MASK_FULL = 2'd2
  } mask_mode_e;

  // Codeword prefixes, most significant bit first in the stream
  localparam logic [3:0] CW_LITERAL = 4'b1000;
  localparam logic [3:0] CW_RUN = 4'b1001;
  localparam logic [3:0] CW_CONTROL = 4'b1010;
  localparam logic [3:0] CW_PAD = 4'b1011;
  localparam int unsigned LIT_LEN_BITS = 5;
  localparam int unsigned RUN_LEN_BITS = 11;
  localparam int unsigned DICT_INDEX_BITS = 4;

  typedef enum logic [3:0] {
    CTL_MASK       = 4'h1,
    CTL_EXPECT_LO  = 4'h2,
    CTL_EXPECT_HI  = 4'h3,
    CTL_MISR_RESET = 4'h4,
    CTL_DICT_WRITE = 4'h5,
    CTL_CRC        = 4'h6
  } ctl_op_e;

  // Scan-path owner
  typedef enum logic [1:0] {
    OWNER_NONE  = 2'b00,
    OWNER_ATE   = 2'b01,
    OWNER_LBIST = 2'b10,
    OWNER_MBIST = 2'b11
  } owner_e;

  // TAP controller states, IEEE 1149.1 encoding
  typedef enum logic [3:0] {
    TAP_EXIT2_DR         = 4'h0,
    TAP_EXIT1_DR         = 4'h1,
    TAP_SHIFT_DR         = 4'h2,
    TAP_PAUSE_DR         = 4'h3,
    TAP_SELECT_IR        = 4'h4,
    TAP_UPDATE_DR        = 4'h5,
    TAP_CAPTURE_DR       = 4'h6,
    TAP_SELECT_DR        = 4'h7,
    TAP_EXIT2_IR         = 4'h8,
    TAP_EXIT1_IR         = 4'h9,
    TAP_SHIFT_IR         = 4'ha,
    TAP_PAUSE_IR         = 4'hb,
    TAP_RUN_IDLE         = 4'hc,
    TAP_UPDATE_IR        = 4'hd,
    TAP_CAPTURE_IR       = 4'he,
    TAP_TEST_LOGIC_RESET = 4'hf
  } tap_state_e;

  // Instructions
  localparam int unsigned IR_WIDTH = 8;
  localparam logic [IR_WIDTH-1:0] IR_EXTEST = 8'h00;
  localparam logic [IR_WIDTH-1:0] IR_SAMPLE_PRELOAD = 8'h01;
  localparam logic [IR_WIDTH-1:0] IR_IDCODE = 8'h02;
  localparam logic [IR_WIDTH-1:0] IR_CWDATA = 8'h10;
  localparam logic [IR_WIDTH-1:0] IR_CONFIG = 8'h11;
  localparam logic [IR_WIDTH-1:0] IR_LBIST = 8'h12;
  localparam logic [IR_WIDTH-1:0] IR_STATUS = 8'h13;
  localparam logic [IR_WIDTH-1:0] IR_IJTAG = 8'h14;
  localparam logic [IR_WIDTH-1:0] IR_BYPASS = 8'hff;
  localparam logic [IR_WIDTH-1:0] IR_CAPTURE = 8'h01;
  localparam logic [31:0] IDCODE_DEFAULT = 32'h1a5c_c54b;

  // Register access through CONFIG and LBIST
  localparam int unsigned REG_ADDR_WIDTH = 6;
  localparam int unsigned REG_DR_WIDTH = 40;
  localparam int unsigned CWDATA_DR_WIDTH = 4;
  localparam int unsigned STATUS_DR_WIDTH = 192;

  typedef enum logic {
    TARGET_CONFIG = 1'b0,
    TARGET_LBIST  = 1'b1
  } reg_target_e;

  typedef struct packed {
    reg_target_e target;
    logic write;
    logic [REG_ADDR_WIDTH-1:0] addr;
    logic [31:0] wdata;
  } reg_req_t;

  typedef struct packed {
    logic error;
    logic [31:0] rdata;
  } reg_rsp_t;

  // Configuration register addresses
  localparam logic [REG_ADDR_WIDTH-1:0] CFG_CTRL = 6'h00;
  localparam logic [REG_ADDR_WIDTH-1:0] CFG_CHAIN_LEN = 6'h01;
  localparam logic [REG_ADDR_WIDTH-1:0] CFG_WARMUP = 6'h02;
  localparam logic [REG_ADDR_WIDTH-1:0] CFG_CAPTURE = 6'h03;
  localparam logic [REG_ADDR_WIDTH-1:0] CFG_DIAG = 6'h04;
  localparam logic [REG_ADDR_WIDTH-1:0] CFG_MASK = 6'h05;
  localparam logic [REG_ADDR_WIDTH-1:0] CFG_VERSION = 6'h3f;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam logic [LEN_WIDTH-1:0] CHAIN_LEN_RESET = 11'd1200;
  localparam logic [3:0] WARMUP_RESET = 4'd8;
  localparam logic [3:0] SETTLE_RESET = 4'd4;

  typedef struct packed {
    logic [3:0] rise_settle;
    logic [3:0] fall_settle;
    logic double_pulse;
  } capture_cfg_t;

  // Status snapshot, also the STATUS data register from bit 0 up
  typedef struct packed {
    logic [MISR_WIDTH-1:0] signature;
    logic [15:0] snapshot_seq;
    logic [7:0] control_error_count;
    logic [7:0] control_commit_count;
    count_t frame_error_count;
    count_t load_error_count;
    count_t mismatch_count;
    count_t first_fail_index;
    count_t capture_count;
    logic [4:0] reserved;
    logic refused;
    logic alarm;
    logic overrun;
    logic resume_wait;
    logic control_error;
    logic frame_error;
    logic load_error;
    logic fail;
    logic compare_done;
    logic owned;
    logic core_ready;
  } status_t;

endpackage
