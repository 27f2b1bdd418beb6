// Memory BIST types and tables

package sc_mbist_pkg;

  // Memories and their geometry
  localparam int unsigned NUM_MEMS = 4;
  localparam int unsigned MEM_INDEX_WIDTH = $clog2(NUM_MEMS);
  localparam int unsigned MEM_ADDR_WIDTH = 12;
  localparam int unsigned MEM_DATA_WIDTH = 64;
  localparam int unsigned ROW_WIDTH = 9;
  localparam int unsigned COL_WIDTH = 3;
  localparam int unsigned IO_WIDTH = $clog2(MEM_DATA_WIDTH);
  localparam int unsigned SPARE_ROWS = 2;
  localparam int unsigned SPARE_IOS = 2;

  typedef logic [MEM_INDEX_WIDTH-1:0] mem_index_t;
  typedef logic [MEM_ADDR_WIDTH-1:0] mem_addr_t;
  typedef logic [MEM_DATA_WIDTH-1:0] mem_data_t;
  typedef logic [ROW_WIDTH-1:0] row_t;
  typedef logic [COL_WIDTH-1:0] col_t;
  typedef logic [IO_WIDTH-1:0] io_t;

  // A word address is {row, column}; the column takes the low COL_BITS bits
  typedef struct packed {
    logic [MEM_ADDR_WIDTH:0] words;
    logic [IO_WIDTH:0]       width;
    logic [1:0]              col_bits;
  } geometry_t;

  localparam geometry_t GEOMETRY[NUM_MEMS] = '{
      '{words: 13'd4096, width: 7'd32, col_bits: 2'd3},
      '{words: 13'd4096, width: 7'd32, col_bits: 2'd3},
      '{words: 13'd2048, width: 7'd24, col_bits: 2'd2},
      '{words: 13'd256, width: 7'd64, col_bits: 2'd1}
  };

  // Repair word of one memory. Spare row i replaces logical row row[i];
  // spare IO j serves data bit io[j] in every word, spare rows included.
  typedef struct packed {
    logic [SPARE_IOS-1:0]                 io_valid;
    logic [SPARE_IOS-1:0][IO_WIDTH-1:0]   io;
    logic [SPARE_ROWS-1:0]                row_valid;
    logic [SPARE_ROWS-1:0][ROW_WIDTH-1:0] row;
  } repair_t;

  localparam int unsigned REPAIR_WIDTH = $bits(repair_t);

  // Broadcast test request to the collars
  typedef struct packed {
    logic      enable;
    logic      write;
    mem_addr_t addr;
    mem_data_t wdata;
  } mem_req_t;

  // Read latency from the sequencer's request to the read data at the
  // comparator: the sc_top output flop, the collar (request register,
  // memory, read data register) and the sc_top input flop
  localparam int unsigned COLLAR_LATENCY = 3;
  localparam int unsigned READ_LATENCY = COLLAR_LATENCY + 2;

  // March operations and elements
  localparam int unsigned MAX_ELEMENTS = 8;
  localparam int unsigned MAX_OPS = 6;
  localparam int unsigned ELEMENT_INDEX_WIDTH = $clog2(MAX_ELEMENTS);
  localparam int unsigned OP_INDEX_WIDTH = $clog2(MAX_OPS);
  localparam int unsigned OP_COUNT_WIDTH = $clog2(MAX_OPS + 1);
  localparam int unsigned ELEMENT_COUNT_WIDTH = $clog2(MAX_ELEMENTS + 1);

  typedef logic [ELEMENT_INDEX_WIDTH-1:0] element_index_t;
  typedef logic [OP_INDEX_WIDTH-1:0] op_index_t;

  // value 0 is the background, 1 its inverse
  typedef struct packed {
    logic write;
    logic value;
  } march_op_t;

  // Register layout: ops[11:0] (op i in bits 2i+1:2i), count[14:12],
  // down[16], pause[17]. A pause element waits RETENTION cycles before its
  // first operation.
  typedef struct packed {
    logic                      pause;
    logic                      down;
    logic                      reserved;
    logic [OP_COUNT_WIDTH-1:0] count;
    march_op_t [MAX_OPS-1:0]   ops;
  } march_element_t;

  localparam int unsigned ELEMENT_WIDTH = $bits(march_element_t);

  typedef enum logic [2:0] {
    ALG_MATS_PLUS    = 3'd0,
    ALG_MARCH_C      = 3'd1,
    ALG_MARCH_SS     = 3'd2,
    ALG_CHECKERBOARD = 3'd3,
    ALG_USER         = 3'd4
  } algorithm_e;

  typedef enum logic [1:0] {
    BG_SOLID         = 2'd0,
    BG_CHECKERBOARD  = 2'd1,
    BG_ROW_STRIPE    = 2'd2,
    BG_COLUMN_STRIPE = 2'd3
  } background_e;

  typedef struct packed {
    logic [ELEMENT_COUNT_WIDTH-1:0]    count;
    logic                              checkerboard;
    march_element_t [MAX_ELEMENTS-1:0] elements;
  } algorithm_t;

  // Element constructors for the built-in table
  localparam march_op_t W0 = '{write: 1'b1, value: 1'b0};
  localparam march_op_t W1 = '{write: 1'b1, value: 1'b1};
  localparam march_op_t R0 = '{write: 1'b0, value: 1'b0};
  localparam march_op_t R1 = '{write: 1'b0, value: 1'b1};

  function automatic march_element_t element(
      logic down, logic pause, logic [OP_COUNT_WIDTH-1:0] count, march_op_t op0,
      march_op_t op1 = '0, march_op_t op2 = '0, march_op_t op3 = '0, march_op_t op4 = '0,
      march_op_t op5 = '0);
    march_element_t e;
    e = '0;
    e.pause = pause;
    e.down = down;
    e.count = count;
    e.ops[0] = op0;
    e.ops[1] = op1;
    e.ops[2] = op2;
    e.ops[3] = op3;
    e.ops[4] = op4;
    e.ops[5] = op5;
    return e;
  endfunction

  // Built-in algorithms. Elements without a direction in the usual notation
  // run up.
  function automatic algorithm_t builtin(algorithm_e algorithm);
    algorithm_t a;
    a = '0;
    unique case (algorithm)
      ALG_MATS_PLUS: begin
        a.count = 4'd3;
        a.elements[0] = element(1'b0, 1'b0, 3'd1, W0);
        a.elements[1] = element(1'b0, 1'b0, 3'd2, R0, W1);
        a.elements[2] = element(1'b1, 1'b0, 3'd2, R1, W0);
      end
      ALG_MARCH_C: begin
        a.count = 4'd6;
        a.elements[0] = element(1'b0, 1'b0, 3'd1, W0);
        a.elements[1] = element(1'b0, 1'b0, 3'd2, R0, W1);
        a.elements[2] = element(1'b0, 1'b0, 3'd2, R1, W0);
        a.elements[3] = element(1'b1, 1'b0, 3'd2, R0, W1);
        a.elements[4] = element(1'b1, 1'b0, 3'd2, R1, W0);
        a.elements[5] = element(1'b0, 1'b0, 3'd1, R0);
      end
      ALG_MARCH_SS: begin
        a.count = 4'd6;
        a.elements[0] = element(1'b0, 1'b0, 3'd1, W0);
        a.elements[1] = element(1'b0, 1'b0, 3'd5, R0, R0, W0, R0, W1);
        a.elements[2] = element(1'b0, 1'b0, 3'd5, R1, R1, W1, R1, W0);
        a.elements[3] = element(1'b1, 1'b0, 3'd5, R0, R0, W0, R0, W1);
        a.elements[4] = element(1'b1, 1'b0, 3'd5, R1, R1, W1, R1, W0);
        a.elements[5] = element(1'b0, 1'b0, 3'd1, R0);
      end
      ALG_CHECKERBOARD: begin
        a.count = 4'd4;
        a.checkerboard = 1'b1;
        a.elements[0] = element(1'b0, 1'b0, 3'd1, W0);
        a.elements[1] = element(1'b0, 1'b1, 3'd1, R0);
        a.elements[2] = element(1'b0, 1'b0, 3'd1, W1);
        a.elements[3] = element(1'b0, 1'b1, 3'd1, R1);
      end
      default: ;
    endcase
    return a;
  endfunction

  // Expected read of the sequencer, given with its request
  typedef struct packed {
    mem_index_t     mem;
    row_t           row;
    col_t           col;
    mem_data_t      data;
    element_index_t element;
    op_index_t      op;
  } expect_t;

  // Fail word of one failing read; mask bits above the memory width are 0
  typedef struct packed {
    mem_index_t     mem;
    row_t           row;
    col_t           col;
    mem_data_t      mask;
    element_index_t element;
    op_index_t      op;
  } fail_word_t;

  localparam int unsigned FAIL_COUNT_WIDTH = 16;
  typedef logic [FAIL_COUNT_WIDTH-1:0] fail_count_t;

  // Redundancy analysis: one sub-analyzer per order of the four spares
  localparam int unsigned ANALYZERS = 6;
  localparam int unsigned SPARES = SPARE_ROWS + SPARE_IOS;

  typedef enum logic {
    SPARE_ROW = 1'b0,
    SPARE_IO  = 1'b1
  } spare_kind_e;

  typedef logic [SPARES-1:0] spare_order_t;

  // Bit k is the kind of the k-th spare used: RRII, RIRI, RIIR, IRRI, IRIR, IIRR
  localparam spare_order_t SPARE_ORDER[ANALYZERS] = '{
      4'b1100,
      4'b1010,
      4'b0110,
      4'b1001,
      4'b0101,
      4'b0011
  };

  // Per-memory result
  typedef enum logic [2:0] {
    MEM_NOT_RUN       = 3'd0,
    MEM_PASS          = 3'd1,
    MEM_REPAIRED      = 3'd2,
    MEM_FAIL          = 3'd3,
    MEM_ABORTED       = 3'd4,
    MEM_ABORTED_FAILS = 3'd5
  } mem_result_e;

  // Fuse record: marker, packed repair words of every memory, CRC-16
  localparam int unsigned FUSE_WORD_WIDTH = 16;
  localparam int unsigned FUSE_DATA_WORDS = (NUM_MEMS * REPAIR_WIDTH + FUSE_WORD_WIDTH - 1) /
      FUSE_WORD_WIDTH;
  localparam int unsigned FUSE_WORDS = FUSE_DATA_WORDS + 2;
  localparam int unsigned FUSE_ADDR_WIDTH = $clog2(FUSE_WORDS);
  localparam int unsigned FUSE_MARKER_WORD = 0;
  localparam int unsigned FUSE_CRC_WORD = FUSE_WORDS - 1;

  typedef logic [FUSE_WORD_WIDTH-1:0] fuse_word_t;
  typedef logic [FUSE_ADDR_WIDTH-1:0] fuse_addr_t;

  // An unprogrammed box reads 0; a programmed marker differs from it in 8 bits
  localparam fuse_word_t FUSE_MARKER_BLANK = 16'h0000;
  localparam fuse_word_t FUSE_MARKER_PROGRAMMED = 16'h5a3c;

  typedef enum logic [1:0] {
    FUSE_READING   = 2'd0,
    FUSE_BLANK     = 2'd1,
    FUSE_LOADED    = 2'd2,
    FUSE_CRC_ERROR = 2'd3
  } fuse_status_e;

endpackage
