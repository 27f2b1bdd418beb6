// Fuse loader types

package sc_mbist_fuse_pkg;

  import sc_mbist_pkg::*;

  // Read sequence: reset, one request per word, done until the next power-on
  typedef enum logic [1:0] {
    FETCH_START = 2'b00,
    FETCH_WORD  = 2'b11,
    FETCH_DONE  = 2'b10
  } fetch_state_e;

  // Fault detection partitions: read sequence and repair hold
  typedef struct packed {
    fetch_state_e state;
    logic         request;
    fuse_addr_t   addr;
    logic         word_valid;
    fuse_addr_t   word_addr;
    fuse_status_e status;
  } fdm_fuse_read_t;

  typedef struct packed {
    logic [NUM_MEMS-1:0] staged_valid;
    logic [NUM_MEMS-1:0] parity;
    logic                parity_error;
  } fdm_fuse_hold_t;

  typedef struct packed {
    fdm_fuse_read_t read;
    fdm_fuse_hold_t hold;
  } fdm_fuse_t;

endpackage
