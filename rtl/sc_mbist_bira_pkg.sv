// Redundancy analysis state types

package sc_mbist_bira_pkg;

  import sc_mbist_pkg::*;

  // Control flops of one sub-analyzer: the slots that hold new spares, and
  // the overflow flag. The positions of its order that are used follow from
  // the occupied slots.
  typedef struct packed {
    logic                  overflow;
    logic [SPARE_IOS-1:0]  io_new;
    logic [SPARE_ROWS-1:0] row_new;
  } bira_sub_state_t;

  // Control flops of the analyzer: the valid bits of the initial repair and
  // every sub-analyzer, as the analysis of the memory under analysis sees them
  typedef struct packed {
    logic [SPARE_IOS-1:0]            initial_io_valid;
    logic [SPARE_ROWS-1:0]           initial_row_valid;
    bira_sub_state_t [ANALYZERS-1:0] sub;
  } bira_fdm_state_t;

  // Result of one memory's analysis, kept for the repair decision
  typedef struct packed {
    repair_t repair;
    logic    overflow;
    logic    new_spares;
  } bira_result_t;

endpackage
