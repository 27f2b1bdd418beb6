// LBIST session model imports

package sc_lbist_model_pkg;

  localparam int LBIST_WINDOW_PATTERNS = 256;
  localparam int LBIST_MAX_PATTERNS = 65536;
  localparam int LBIST_MAX_WINDOWS = 256;
  localparam int LBIST_MAX_DEFECTS = 64;

  // Runs of a scheduled defect
  localparam int LBIST_RUN_FIRST = 1;
  localparam int LBIST_RUN_RERUN = 2;
  localparam int LBIST_RUN_BOTH = 3;

  // Scheduled defects
  import "DPI-C" function void sc_lbist_model_reset();
  import "DPI-C" function void sc_lbist_model_defect_window(
    input int chain,
    input int cell_index,
    input int stuck_value,
    input int first_pattern,
    input int last_pattern,
    input int runs
  );
  import "DPI-C" function int sc_lbist_model_cut_capture(
    input int pattern,
    input int run,
    input int chain,
    input int cell_index,
    input int self,
    input int right,
    input int other
  );

  // Session
  import "DPI-C" function int sc_lbist_model_run(
    input longint seed,
    input int patterns,
    input int chain_len,
    input int mask,
    input int double_pulse,
    input int run
  );

  // Results of the last run
  import "DPI-C" function longint sc_lbist_model_signature();
  import "DPI-C" function longint sc_lbist_model_checkpoint(input int window);
  import "DPI-C" function longint sc_lbist_model_signature_after(input longint shifts);
  import "DPI-C" function int sc_lbist_model_windows();
  import "DPI-C" function int sc_lbist_model_load_bit(
    input int pattern,
    input int chain,
    input int cell_index
  );
  import "DPI-C" function int sc_lbist_model_x_leak();
  import "DPI-C" function int sc_lbist_model_first_failing_window(
    input longint expected_table[LBIST_MAX_WINDOWS],
    input int table_entries,
    input longint expected
  );
  import "DPI-C" function int sc_lbist_model_selftest();

endpackage
