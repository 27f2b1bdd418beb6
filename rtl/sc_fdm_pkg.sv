// Fault detection partitions

package sc_fdm_pkg;

  localparam int unsigned RESULT_BITS = 4;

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

  // CODEWORD slice assembler
  typedef struct packed {
    logic frame;
    logic ring;
    logic started;
    logic crc_pend;
    logic pend_mask_valid;
    logic stage_mask_valid;
  } fdm_slice_t;

  typedef struct packed {
    fdm_rx_t    rx;
    fdm_seq_t   seq;
    fdm_ctl_t   ctl;
    fdm_regs_t  regs;
    fdm_src_t   src;
    fdm_slice_t slice;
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
    logic mbist_blocked;
  } fdm_occ_pulse_t;

  typedef struct packed {
    fdm_occ_owner_t owner;
    fdm_occ_pulse_t pulse;
  } fdm_occ_t;

  // LBIST sequencer, run control
  typedef struct packed {
    logic [4:0] state;
    logic       busy;
    logic       started;
    logic       done;
    logic       request;
    logic       requested;
    logic       refused_seen;
    logic       owned;
    logic       abort_pending;
    logic       ack_seen;
    logic [1:0] request_age;
  } fdm_lb_run_t;

  // LBIST abort detection, its flops of the run control partition
  typedef struct packed {
    logic       abort_pending;
    logic       ack_seen;
    logic [1:0] request_age;
  } fdm_lb_seq_abort_t;

  // LBIST sequencer, session control and report
  typedef struct packed {
    logic       session_started;
    logic       rerun;
    logic       session_failed;
    logic       session_ended;
    logic       report_write;
    logic [3:0] report_result;
    logic       seed_load;
    logic       mask_write;
    logic       clear_signature;
  } fdm_lb_session_t;

  // LBIST sequencer, capture request and unload bookkeeping
  typedef struct packed {
    logic       capture_start;
    logic       capture_pending;
    logic [1:0] unload_pending;
    logic       chain_last;
    logic       chain_response;
  } fdm_lb_capture_t;

  // LBIST sequencer, load
  typedef struct packed {
    logic       load_active;
    logic       load_flush;
    logic       load_response;
    logic       chain_valid;
    logic [2:0] drain;
  } fdm_lb_load_t;

  // LBIST sequencer, checkpoint and final compares
  typedef struct packed {
    logic ram_en;
    logic table_read;
    logic table_equal_valid;
    logic final_sample;
    logic final_equal_valid;
  } fdm_lb_compare_t;

  // LBIST load side
  typedef struct packed {
    fdm_lb_capture_t capture;
    fdm_lb_load_t    load;
    fdm_lb_compare_t compare;
  } fdm_lb_seq_load_t;

  typedef struct packed {
    fdm_lb_run_t     run;
    fdm_lb_session_t session;
    fdm_lb_capture_t capture;
    fdm_lb_load_t    load;
    fdm_lb_compare_t compare;
  } fdm_lb_seq_t;

  // LBIST register file, run pulses and flags
  typedef struct packed {
    logic start;
    logic stop;
    logic done;
    logic irq_done;
    logic irq;
    logic fail;
  } fdm_lb_control_t;

  // LBIST register file, TAP access
  typedef struct packed {
    logic tap_pending;
    logic tap_rsp_valid;
    logic tap_late;
    logic tap_late_high;
  } fdm_lb_tap_t;

  // LBIST register file, checkpoint table prefetch
  typedef struct packed {
    logic current_valid;
    logic next_valid;
    logic read_current;
    logic read_next;
    logic post_valid;
  } fdm_lb_prefetch_t;

  // LBIST register file, RESULT codes of two sessions, the lower session last
  localparam int unsigned RESULT_PAIR = 2;
  typedef struct packed {logic [RESULT_PAIR-1:0][RESULT_BITS-1:0] result;} fdm_lb_results_t;

  typedef struct packed {
    fdm_lb_control_t  control;
    fdm_lb_tap_t      tap;
    fdm_lb_prefetch_t prefetch;
    fdm_lb_results_t  results_hi;
    fdm_lb_results_t  results_lo;
  } fdm_lb_regs_t;

  typedef struct packed {
    fdm_lb_seq_t  seq;
    fdm_lb_regs_t regs;
  } fdm_lbist_t;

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
