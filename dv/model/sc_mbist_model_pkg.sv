// Memory BIST model imports

package sc_mbist_model_pkg;

  localparam int MBIST_NUM_MEMS = 4;
  localparam int MBIST_MAX_ELEMENTS = 8;
  localparam int MBIST_FUSE_WORDS = 11;

  // Fault kinds
  localparam int FAULT_STUCK_AT = 0;
  localparam int FAULT_TRANSITION = 1;
  localparam int FAULT_ADDRESS_NONE = 2;
  localparam int FAULT_ADDRESS_ALIAS = 3;
  localparam int FAULT_ADDRESS_MULTI = 4;
  localparam int FAULT_INVERSION = 5;
  localparam int FAULT_IDEMPOTENT = 6;
  localparam int FAULT_STATE = 7;
  localparam int FAULT_READ_DESTRUCTIVE = 8;
  localparam int FAULT_DECEPTIVE_READ = 9;
  localparam int FAULT_RETENTION = 10;

  // Fail-map kinds
  localparam int MAP_CELLS = 0;
  localparam int MAP_ROWS = 1;
  localparam int MAP_IOS = 2;
  localparam int MAP_MIXED = 3;

  // Geometry
  import "DPI-C" function int sc_mbist_words(input int mem);
  import "DPI-C" function int sc_mbist_width(input int mem);
  import "DPI-C" function int sc_mbist_col_bits(input int mem);
  import "DPI-C" function int sc_mbist_rows(input int mem);
  import "DPI-C" function longint sc_mbist_data_mask(input int mem);
  import "DPI-C" function int sc_mbist_neighbour(
    input  int mem,
    input  int row,
    input  int col,
    input  int bit_index,
    input  int direction,
    output int neighbour_row,
    output int neighbour_col,
    output int neighbour_bit
  );

  // Repair word
  import "DPI-C" function longint sc_mbist_repair_make(
    input int row_valid0,
    input int row0,
    input int row_valid1,
    input int row1,
    input int io_valid0,
    input int io0,
    input int io_valid1,
    input int io1
  );
  import "DPI-C" function int sc_mbist_repair_field(
    input longint word,
    input int field
  );

  // Algorithms, elements and backgrounds
  import "DPI-C" function int sc_mbist_algorithm_count(input int algorithm);
  import "DPI-C" function int sc_mbist_algorithm_checkerboard(input int algorithm);
  import "DPI-C" function int sc_mbist_algorithm_element(
    input int algorithm,
    input int element
  );
  import "DPI-C" function int sc_mbist_algorithm_ops_per_word(input int algorithm);
  import "DPI-C" function int sc_mbist_algorithm_pauses(input int algorithm);
  import "DPI-C" function void sc_mbist_user_set(
    input int count,
    input int elements[MBIST_MAX_ELEMENTS]
  );
  import "DPI-C" function longint sc_mbist_background_word(
    input int mem,
    input int background,
    input int row,
    input int col
  );
  import "DPI-C" function longint sc_mbist_op_data(
    input int mem,
    input int background,
    input int row,
    input int col,
    input int value
  );

  // Operation stream
  import "DPI-C" function void sc_mbist_stream_begin(
    input int mem_select,
    input int algorithm,
    input int background,
    input int row_fast,
    input int addr_down
  );
  import "DPI-C" function int sc_mbist_stream_step(
    output int mem,
    output int addr,
    output int row,
    output int col,
    output int write,
    output longint data,
    output int element,
    output int op,
    output int pause_before,
    output int mem_first,
    output int mem_last
  );
  import "DPI-C" function longint sc_mbist_stream_ops(
    input int mem_select,
    input int algorithm,
    input int background,
    input int row_fast,
    input int addr_down
  );

  // Memory models
  import "DPI-C" function int sc_mbist_mem_create(input int mem);
  import "DPI-C" function void sc_mbist_mem_destroy(input int handle);
  import "DPI-C" function void sc_mbist_mem_reset(input int handle);
  import "DPI-C" function void sc_mbist_mem_randomize(
    input int handle,
    input longint seed
  );
  import "DPI-C" function int sc_mbist_mem_inject_fault(
    input int handle,
    input int kind,
    input int row,
    input int col,
    input int bit_index,
    input int value,
    input int aggressor_row,
    input int aggressor_col,
    input int aggressor_bit,
    input int aggressor_value,
    input longint hold
  );
  import "DPI-C" function void sc_mbist_mem_clear_faults(input int handle);
  import "DPI-C" function void sc_mbist_mem_set_repair(
    input int handle,
    input longint repair
  );
  import "DPI-C" function longint sc_mbist_mem_repair(input int handle);
  import "DPI-C" function void sc_mbist_mem_write(
    input int handle,
    input int addr,
    input longint data
  );
  import "DPI-C" function longint sc_mbist_mem_read(
    input int handle,
    input int addr
  );
  import "DPI-C" function void sc_mbist_mem_idle(
    input int handle,
    input longint cycles
  );
  import "DPI-C" function longint sc_mbist_mem_time(input int handle);
  import "DPI-C" function int sc_mbist_mem_cell(
    input int handle,
    input int row,
    input int col,
    input int bit_index
  );

  // March run on memory models
  import "DPI-C" function longint sc_mbist_run(
    input int handles[MBIST_NUM_MEMS],
    input int mem_select,
    input int algorithm,
    input int background,
    input int row_fast,
    input int addr_down,
    input longint retention
  );
  import "DPI-C" function int sc_mbist_run_fail(
    input longint index,
    output int mem,
    output int row,
    output int col,
    output longint mask,
    output int element,
    output int op
  );
  import "DPI-C" function int sc_mbist_run_fail_count(input int mem);

  // Redundancy analysis
  import "DPI-C" function void sc_mbist_bira_clear(
    input int mem,
    input longint initial_repair
  );
  import "DPI-C" function void sc_mbist_bira_fail(
    input int mem,
    input int row,
    input longint mask
  );
  import "DPI-C" function int sc_mbist_bira_overflow(input int mem);
  import "DPI-C" function int sc_mbist_bira_analyzer_overflow(
    input int mem,
    input int analyzer
  );
  import "DPI-C" function longint sc_mbist_bira_repair(input int mem);
  import "DPI-C" function int sc_mbist_bira_new_spares(input int mem);
  import "DPI-C" function int sc_mbist_exhaustive_last(
    input int mem,
    input longint initial_repair
  );

  // Random fail maps
  import "DPI-C" function longint sc_mbist_failmap_generate(
    input int mem,
    input int kind,
    input int fuse,
    input int faulty_spares,
    input longint seed,
    input int algorithm
  );
  import "DPI-C" function longint sc_mbist_failmap_initial();
  import "DPI-C" function longint sc_mbist_failmap_verify(
    input longint repair,
    input int algorithm
  );

  // Result codes of mem_result_e
  localparam int RESULT_NOT_RUN = 0;
  localparam int RESULT_PASS = 1;
  localparam int RESULT_REPAIRED = 2;
  localparam int RESULT_FAIL = 3;
  localparam int RESULT_ABORTED = 4;
  localparam int RESULT_ABORTED_FAILS = 5;

  // Run control: run 1, repair decision per memory, soft repair, verify run
  import "DPI-C" function int sc_mbist_session(
    input int handles[MBIST_NUM_MEMS],
    input int mem_select,
    input int algorithm,
    input int background,
    input int row_fast,
    input int addr_down,
    input longint retention,
    input int repair_enable,
    input longint initial_repair[MBIST_NUM_MEMS],
    input longint abort_after
  );
  import "DPI-C" function int sc_mbist_session_result(input int mem);
  import "DPI-C" function int sc_mbist_session_fail_count(input int mem);
  import "DPI-C" function int sc_mbist_session_verify_count(input int mem);
  import "DPI-C" function int sc_mbist_session_overflow(input int mem);
  import "DPI-C" function int sc_mbist_session_new_repair(input int mem);
  import "DPI-C" function longint sc_mbist_session_repair(input int mem);
  import "DPI-C" function int sc_mbist_session_verify_select();
  import "DPI-C" function int sc_mbist_session_aborted();
  import "DPI-C" function int sc_mbist_session_fault();
  import "DPI-C" function longint sc_mbist_session_ops(input int verify);
  import "DPI-C" function int sc_mbist_session_first_fail(
    output int verify,
    output int mem,
    output int row,
    output int col,
    output longint mask,
    output int element,
    output int op
  );
  import "DPI-C" function longint sc_mbist_session_fail_words();
  import "DPI-C" function int sc_mbist_session_fail(
    input longint index,
    output int mem,
    output int row,
    output int col,
    output longint mask,
    output int element,
    output int op
  );
  import "DPI-C" function void sc_mbist_session_fuse(output int words[MBIST_FUSE_WORDS]);

  // Fuse record
  import "DPI-C" function int sc_mbist_crc16_word(
    input int crc,
    input int word
  );
  import "DPI-C" function void sc_mbist_fuse_build(
    input longint repairs[MBIST_NUM_MEMS],
    output int words[MBIST_FUSE_WORDS]
  );
  import "DPI-C" function int sc_mbist_fuse_parse(
    input int words[MBIST_FUSE_WORDS],
    output longint repairs[MBIST_NUM_MEMS]
  );

endpackage
