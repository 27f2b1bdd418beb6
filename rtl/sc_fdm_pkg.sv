// Fault detection partitions

package sc_fdm_pkg;

  // Frame receiver, frame state
  typedef struct packed {
    logic [3:0] state;
    logic [1:0] mode;
    logic [1:0] idle_count;
    logic       waiting;
  } fdm_rx_frame_t;

  // Frame receiver, decoder handshake
  typedef struct packed {
    logic ctl_bad;
    logic cw_done;
    logic cw_error;
    logic cw_nib_valid;
    logic cw_nib_last;
  } fdm_rx_decode_t;

  typedef struct packed {
    fdm_rx_frame_t  frame;
    fdm_rx_decode_t decode;
  } fdm_rx_t;

  // Load sequencer, slice path
  typedef struct packed {
    logic       ring_pending;
    logic       ring_last;
    logic       chain_valid;
    logic       chain_last;
    logic       chain_response;
    logic       fill;
    logic       owed;
    logic [2:0] drain;
  } fdm_seq_load_t;

  // Load sequencer, capture handshake
  typedef struct packed {
    logic [1:0] cap_state;
    logic       dec_valid;
    logic       dec_take;
    logic [1:0] dec_mode;
    logic       suppress;
    logic       response;
    logic       capture_start;
    logic       capture_decide;
    logic       capture_take;
    logic       mask_write;
  } fdm_seq_capture_t;

  typedef struct packed {
    fdm_seq_load_t    load;
    fdm_seq_capture_t capture;
  } fdm_seq_t;

  // CONTROL staging
  typedef struct packed {
    logic       open;
    logic       error;
    logic       pending;
    logic [2:0] dict_count;
    logic       mask_write;
    logic       misr_clear;
    logic       misr_compare;
    logic       dict_write;
    logic       committed;
  } fdm_ctl_t;

  // Register access and mode bits
  typedef struct packed {
    logic ate_en;
    logic chan_en;
    logic diag_en;
    logic ctrl_parity;
    logic clear;
    logic mask_write;
    logic rsp_valid;
    logic lbist_wait;
    logic lbist_req_valid;
    logic snap_valid;
  } fdm_regs_t;

  // Nibble source
  typedef struct packed {
    logic phase;
    logic src_tap;
    logic overrun;
    logic overflow;
  } fdm_src_t;

  typedef struct packed {
    fdm_rx_t   rx;
    fdm_seq_t  seq;
    fdm_ctl_t  ctl;
    fdm_regs_t regs;
    fdm_src_t  src;
  } fdm_lpct_t;

  // Clock controller, ownership sequence
  typedef struct packed {
    logic [3:0] state;
    logic [1:0] phase;
    logic [1:0] holder;
    logic [1:0] owner;
    logic       quiesce_req;
    logic       scan_en;
    logic       path_ready;
    logic       release_pending;
    logic       cut_rst_n;
  } fdm_occ_owner_t;

  // Clock controller, pulses and request flags
  typedef struct packed {
    logic gate_en;
    logic shift_pulse;
    logic capture_pulse;
    logic second_pulse;
    logic decided;
    logic take;
    logic capture_done;
    logic refused;
    logic ate_blocked;
    logic lbist_blocked;
  } fdm_occ_pulse_t;

  typedef struct packed {
    fdm_occ_owner_t owner;
    fdm_occ_pulse_t pulse;
  } fdm_occ_t;

  // Codeword decoder
  typedef struct packed {
    logic       active;
    logic       state;
    logic       last_seen;
    logic       seg_valid;
    logic       ctl_valid;
    logic [3:0] ctl_op;
    logic       done;
    logic       error;
    logic       seg_last;
    logic       crc_wait;
    logic       crc_early;
  } fdm_cwdec_t;

endpackage
