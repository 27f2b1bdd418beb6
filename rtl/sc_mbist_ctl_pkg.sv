// Memory BIST run control types

package sc_mbist_ctl_pkg;

  import sc_mbist_pkg::*;

  localparam int unsigned WATCHDOG_WIDTH = 24;
  localparam int unsigned TIMEOUT_WIDTH = 16;

  // A pause adds up to RETENTION cycles without an operation to the watchdog
  // limit, so the watchdog count is one bit wider than its register
  localparam int unsigned WATCHDOG_COUNT_WIDTH = WATCHDOG_WIDTH + 1;

  // Run state. Every legal code has even weight, so one flipped flop never
  // gives another legal state.
  typedef enum logic [3:0] {
    CTL_IDLE    = 4'b0000,
    CTL_QUIESCE = 4'b0011,
    CTL_APPLY   = 4'b0101,
    CTL_RUN     = 4'b0110,
    CTL_SOFT    = 4'b1001,
    CTL_VERIFY  = 4'b1010,
    CTL_REPORT  = 4'b1100,
    CTL_RELEASE = 4'b1111
  } ctl_state_e;

  typedef mem_result_e [NUM_MEMS-1:0] result_set_t;

  // Run partition: state, handshake and run flags
  typedef struct packed {
    ctl_state_e state;
    logic       request;
    logic       busy;
    logic       aborting;
    logic       alarm_abort;
    logic       drain;
    logic       verify;
    logic       start_pulse;
    logic       soft_written;
    logic       done;
    logic       refused;
    logic       started;
  } fdm_mbist_ctl_run_t;

  // Memory partition: what a run has seen of each memory
  typedef struct packed {
    logic [NUM_MEMS-1:0] selected;
    logic [NUM_MEMS-1:0] tested;
    logic [NUM_MEMS-1:0] failed;
    logic [NUM_MEMS-1:0] verify_select;
  } fdm_mbist_ctl_mem_t;

  // Result partition
  typedef struct packed {
    result_set_t         result;
    logic [NUM_MEMS-1:0] overflow;
  } fdm_mbist_ctl_result_t;

  typedef struct packed {
    fdm_mbist_ctl_run_t    run;
    fdm_mbist_ctl_mem_t    mem;
    fdm_mbist_ctl_result_t result;
  } fdm_mbist_ctl_t;

  // Control flops of the memory BIST core and of the whole block
  typedef struct packed {
    fdm_mbist_ctl_t                     ctl;
    sc_mbist_seq_pkg::fdm_mbist_seq_t   seq;
    sc_mbist_bira_pkg::bira_fdm_state_t bira;
    sc_mbist_fuse_pkg::fdm_fuse_t       fuse;
  } fdm_mbist_core_t;

  typedef struct packed {
    fdm_mbist_core_t                 core;
    sc_mbist_regs_pkg::mb_regs_fdm_t regs;
  } fdm_mbist_t;

endpackage
