// Memory BIST register map and types

package sc_mbist_regs_pkg;

  import sc_mbist_pkg::*;

  // Word addresses, shared by the APB page (byte address = 4 x word) and the
  // register-access TDR
  localparam int unsigned MB_WORD_WIDTH = 6;
  localparam int unsigned MB_DATA_WIDTH = 32;

  typedef logic [MB_WORD_WIDTH-1:0] mb_word_t;
  typedef logic [MB_DATA_WIDTH-1:0] mb_data_t;

  localparam mb_word_t MB_CTRL = 6'h00;
  localparam mb_word_t MB_STATUS = 6'h01;
  localparam mb_word_t MB_IRQ = 6'h02;
  localparam mb_word_t MB_CONFIG = 6'h03;
  localparam mb_word_t MB_RETENTION = 6'h04;
  localparam mb_word_t MB_WATCHDOG = 6'h05;
  localparam mb_word_t MB_QUIESCE_TIMEOUT = 6'h06;
  localparam mb_word_t MB_USER_COUNT = 6'h07;
  localparam mb_word_t MB_USER_ELEMENT = 6'h08;
  localparam mb_word_t MB_RESULT = 6'h10;
  localparam mb_word_t MB_FAIL_COUNT = 6'h14;
  localparam mb_word_t MB_REPAIR = 6'h18;
  localparam mb_word_t MB_FIRST_FAIL = 6'h20;
  localparam mb_word_t MB_FIRST_FAIL_MASK_LO = 6'h21;
  localparam mb_word_t MB_FIRST_FAIL_MASK_HI = 6'h22;
  localparam mb_word_t MB_FUSE_STATUS = 6'h24;
  localparam mb_word_t MB_FUSE_RECORD = 6'h28;
  localparam mb_word_t MB_VERSION = 6'h3f;

  localparam int unsigned MB_FUSE_RECORD_WORDS = (FUSE_WORDS + 1) / 2;
  localparam mb_data_t MB_VERSION_VALUE = 32'h0001_0000;

  // Fields
  localparam int unsigned MB_CTRL_START = 0;
  localparam int unsigned MB_CTRL_STOP = 1;
  localparam int unsigned MB_CTRL_IRQ_EN = 2;
  localparam int unsigned MB_CTRL_CLEAR = 3;

  localparam int unsigned MB_STATUS_BUSY = 0;
  localparam int unsigned MB_STATUS_DONE = 1;
  localparam int unsigned MB_STATUS_FAIL = 2;
  localparam int unsigned MB_STATUS_ABORTED = 3;
  localparam int unsigned MB_STATUS_ALARM = 4;
  localparam int unsigned MB_STATUS_VERIFY = 5;
  localparam int unsigned MB_STATUS_MEM = 6;
  localparam int unsigned MB_STATUS_FUSE = 8;
  localparam int unsigned MB_STATUS_REFUSED = 10;
  localparam int unsigned MB_STATUS_PARITY = 11;

  localparam int unsigned MB_IRQ_DONE = 0;

  localparam int unsigned MB_CONFIG_SELECT = 0;
  localparam int unsigned MB_CONFIG_ALGORITHM = 4;
  localparam int unsigned MB_CONFIG_BACKGROUND = 8;
  localparam int unsigned MB_CONFIG_ROW_FAST = 12;
  localparam int unsigned MB_CONFIG_ADDR_DOWN = 13;
  localparam int unsigned MB_CONFIG_REPAIR_EN = 16;

  localparam int unsigned MB_ELEMENT_COUNT = 2 * MAX_OPS;
  localparam int unsigned MB_ELEMENT_RESERVED = MB_ELEMENT_COUNT + OP_COUNT_WIDTH;

  localparam int unsigned MB_RESULT_RESULT = 0;
  localparam int unsigned MB_RESULT_REPAIRED = 3;
  localparam int unsigned MB_RESULT_OVERFLOW = 4;

  localparam int unsigned MB_FAIL_COUNT_VERIFY = 16;
  localparam int unsigned MB_REPAIR_HI_PENDING = 31;

  localparam int unsigned MB_FIRST_VALID = 0;
  localparam int unsigned MB_FIRST_MEM = 1;
  localparam int unsigned MB_FIRST_ROW = 3;
  localparam int unsigned MB_FIRST_COL = 12;
  localparam int unsigned MB_FIRST_ELEMENT = 15;
  localparam int unsigned MB_FIRST_OP = 18;
  localparam int unsigned MB_FIRST_VERIFY = 21;

  localparam int unsigned MB_FUSE_STATUS_STATUS = 0;
  localparam int unsigned MB_FUSE_STATUS_CRC = 2;

  // Stored widths
  localparam int unsigned MB_RETENTION_WIDTH = 24;
  localparam int unsigned MB_WATCHDOG_WIDTH = 24;
  localparam int unsigned MB_QUIESCE_WIDTH = 16;
  localparam int unsigned MB_SELECT_WIDTH = NUM_MEMS;
  localparam int unsigned MB_ALGORITHM_WIDTH = $bits(algorithm_e);
  localparam int unsigned MB_BACKGROUND_WIDTH = $bits(background_e);
  localparam int unsigned MB_REPAIR_HI_WIDTH = REPAIR_WIDTH - MB_DATA_WIDTH;

  typedef logic [MB_RETENTION_WIDTH-1:0] mb_retention_t;
  typedef logic [MB_WATCHDOG_WIDTH-1:0] mb_watchdog_t;
  typedef logic [MB_QUIESCE_WIDTH-1:0] mb_quiesce_t;

  // Run configuration of the CONFIG register
  typedef struct packed {
    logic [MB_SELECT_WIDTH-1:0] mem_select;
    algorithm_e                 algorithm;
    background_e                background;
    logic                       row_fast;
    logic                       addr_down;
    logic                       repair_en;
  } mb_config_t;

  // Reset values: a run from the start pin tests every memory with March C-
  // and repairs, 10 ms retention pauses at 80 MHz
  localparam mb_config_t MB_CONFIG_RESET = '{
      mem_select: '1,
      algorithm: ALG_MARCH_C,
      background: BG_SOLID,
      row_fast: 1'b0,
      addr_down: 1'b0,
      repair_en: 1'b1
  };
  localparam mb_retention_t MB_RETENTION_RESET = 24'd800_000;
  localparam mb_watchdog_t MB_WATCHDOG_RESET = '1;
  localparam mb_quiesce_t MB_QUIESCE_RESET = 16'd1024;

  // The user algorithm resets to MATS+, a valid encoding
  localparam algorithm_t MB_USER_RESET = builtin(ALG_MATS_PLUS);

  // Parity bits of the stored registers, one per register
  localparam int unsigned MB_PARITY_IRQ_EN = 0;
  localparam int unsigned MB_PARITY_CONFIG = 1;
  localparam int unsigned MB_PARITY_RETENTION = 2;
  localparam int unsigned MB_PARITY_WATCHDOG = 3;
  localparam int unsigned MB_PARITY_QUIESCE = 4;
  localparam int unsigned MB_PARITY_USER_COUNT = 5;
  localparam int unsigned MB_PARITY_ELEMENT = 6;
  localparam int unsigned MB_PARITY_REPAIR_LO = MB_PARITY_ELEMENT + MAX_ELEMENTS;
  localparam int unsigned MB_PARITY_BITS = MB_PARITY_REPAIR_LO + NUM_MEMS;

  // Checks of the block that follow the register parity bits in the check
  // vector of sc_mbist
  localparam int unsigned MB_CHECK_REPAIR = MB_PARITY_BITS;
  localparam int unsigned MB_CHECK_STAGED = MB_PARITY_BITS + 1;
  localparam int unsigned MB_CHECK_STAGE_WRITE = MB_PARITY_BITS + 2;
  localparam int unsigned MB_CHECK_INITIAL = MB_PARITY_BITS + 3;
  localparam int unsigned MB_CHECK_VERIFY_SELECT = MB_PARITY_BITS + 4;
  localparam int unsigned MB_CHECK_SEQ = MB_PARITY_BITS + 5;
  localparam int unsigned MB_CHECK_RESULT = MB_PARITY_BITS + 6;
  localparam int unsigned MB_CHECK_ANALYSIS = MB_PARITY_BITS + 7;
  localparam int unsigned MB_CHECK_BITS = MB_PARITY_BITS + 8;

  // Per-memory report of the run control
  typedef struct packed {
    logic        overflow;
    logic        repaired;
    mem_result_e result;
  } mb_mem_report_t;

  // Register access from the TDR
  typedef struct packed {
    logic     write;
    mb_word_t word;
    mb_data_t wdata;
  } mb_access_req_t;

  typedef struct packed {
    logic     error;
    mb_data_t rdata;
  } mb_access_rsp_t;

  // Control flops of the register file for fault detection
  typedef struct packed {
    logic start;
    logic stop;
    logic clear;
    logic stage_write;
    logic done;
    logic irq_done;
    logic irq;
    logic tdr_pending;
    logic tdr_rsp_valid;
  } mb_regs_fdm_t;

endpackage
