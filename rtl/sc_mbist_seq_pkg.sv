// March sequencer states and fault detection partitions

package sc_mbist_seq_pkg;

  import sc_mbist_pkg::*;

  localparam int unsigned RETENTION_WIDTH = 24;

  typedef logic [RETENTION_WIDTH-1:0] retention_t;

  // Run state of the sequencer. Every legal code is at least two bits from
  // every other, so one flipped flop never gives another legal state.
  typedef enum logic [2:0] {
    SEQ_IDLE  = 3'b000,
    SEQ_RUN   = 3'b011,
    SEQ_PAUSE = 3'b101
  } seq_state_e;

  // Run partition: state, memory order and select
  typedef struct packed {
    seq_state_e          state;
    logic                mem_first;
    mem_index_t          mem;
    logic [NUM_MEMS-1:0] remaining;
    logic [NUM_MEMS-1:0] select;
    logic                busy;
    logic                done;
  } fdm_mbist_seq_run_t;

  // Step partition: element and operation indices and the request flags
  typedef struct packed {
    element_index_t element;
    op_index_t      op;
    logic           req_enable;
    logic           req_write;
    logic           expect_valid;
    logic           mem_start;
    logic           mem_end;
    logic           last;
  } fdm_mbist_seq_step_t;

  typedef struct packed {
    fdm_mbist_seq_run_t  run;
    fdm_mbist_seq_step_t step;
  } fdm_mbist_seq_t;

  // Request as the sequencer stores it. The write data is kept as its one
  // background bit and widened at the output, because synthesis merges flops
  // that always hold one value, and the request parity cannot see a flip of a
  // flop that stands for an even number of its bits.
  typedef struct packed {
    logic      enable;
    logic      write;
    mem_addr_t addr;
    logic      data;
  } seq_req_t;

  // Parity groups of the sequencer flops, each taken from the next values
  // and stored beside the group
  typedef struct packed {
    logic request;
    logic step;
    logic element;
    logic address;
    logic run;
    logic expected;
  } seq_parity_t;

  // Checks of the sequencer flops. Any set bit raises the check error.
  typedef struct packed {
    seq_parity_t parity;
    logic        op_range;
    logic        position;
    logic        geometry;
    logic        request_range;
    logic        select;
    logic        flags;
    logic        elements;
  } seq_check_t;

endpackage
