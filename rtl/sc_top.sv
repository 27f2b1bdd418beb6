// Sciacca-LBIST top level

module sc_top
  import sc_pkg::*;
  import sc_lbist_pkg::*;
  import sc_fdm_pkg::*;
  import sc_ijtag_pkg::*;
  import sc_mbist_pkg::*;
  import sc_mbist_regs_pkg::MB_CHECK_BITS;
  import sc_mbist_ctl_pkg::fdm_mbist_t;
#(
    parameter logic [31:0] IDCODE_VALUE = IDCODE_DEFAULT,
    parameter len_t CHAIN_LENGTHS[NUM_CHAINS] = '{default: len_t'(MAX_CHAIN_LEN)}
) (
    input logic i_clk,
    input logic i_rst_n,

    // TAP
    input  logic i_tck,
    input  logic i_trst_n,
    input  logic i_tms,
    input  logic i_tdi,
    output logic o_tdo,
    output logic o_tdo_en,

    // Boundary-scan register control
    output logic o_bsr_capture,
    output logic o_bsr_shift,
    output logic o_bsr_update,
    output logic o_bsr_extest,
    input  logic i_bsr_tdo,

    // External instrument ports of the IEEE 1687 network
    output logic [IJTAG_PORT_COUNT-1:0] o_ijtag_sel,
    output logic                        o_ijtag_capture,
    output logic                        o_ijtag_shift,
    output logic                        o_ijtag_update,
    output logic [IJTAG_PORT_COUNT-1:0] o_ijtag_si,
    input  logic [IJTAG_PORT_COUNT-1:0] i_ijtag_so,
    output logic                        o_ijtag_reset,

    // Low-pin-count channels
    input  logic [NUM_CHANNELS-1:0] i_chan,
    output logic [             1:0] o_resp,

    // Scan chains of the CUT
    output logic [NUM_CHAINS-1:0] o_chain_si,
    input  logic [NUM_CHAINS-1:0] i_chain_so,
    output logic                  o_scan_en,
    output logic                  o_cut_clk,
    output logic                  o_cut_rst_n,

    // Functional side
    output logic o_quiesce_req,
    input  logic i_quiesce_ack,
    input  logic i_wake_req,
    input  logic i_lbist_start,

    // Memory BIST
    input  logic                      i_por_n,
    input  logic                      i_mbist_start,
    output mem_req_t                  o_mem_test_req,
    output logic       [NUM_MEMS-1:0] o_mem_test_select,
    input  mem_data_t  [NUM_MEMS-1:0] i_mem_test_rdata,
    output repair_t    [NUM_MEMS-1:0] o_mem_repair,
    output logic                      o_fuse_req,
    output fuse_addr_t                o_fuse_addr,
    input  logic                      i_fuse_valid,
    input  fuse_word_t                i_fuse_rdata,

    // APB4 completer
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    // Safety controller and host
    output logic o_fault,
    output logic o_irq
);

  // Core reset synchronizer, asserted at once and released after two edges.
  // The core flops use a synchronous reset, so an assertion that misses an
  // edge only delays their reset by a cycle while i_rst_n stays low.
  logic rst_n;

  sc_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0),
      .ASYNC_RESET(1'b1)
  ) u_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (1'b1),
      .o_q    (rst_n)
  );

  // Power-on reset synchronizer of the repair words, built like the core one
  logic por_n;

  sc_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0),
      .ASYNC_RESET(1'b1)
  ) u_por_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_por_n),
      .i_d    (1'b1),
      .o_q    (por_n)
  );

  // TAP-domain reset, TRST or the power-on reset, both released
  // asynchronously as IEEE 1149.1 allows for TRST
  logic tap_rst_n;

  sc_rst_and u_tap_rst (
      .i_rst_a_n(i_trst_n),
      .i_rst_b_n(i_por_n),
      .o_rst_n  (tap_rst_n)
  );

  // Reset indications across the domains
  logic tap_reset;
  logic tap_reset_core;
  logic core_reset_tck;

  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b0)
  ) u_tap_reset_sync (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_peer_rst_n(~tap_reset),
      .o_peer_reset(tap_reset_core)
  );

  sc_sync_rst #(
      .STAGES     (2),
      .ASYNC_RESET(1'b1)
  ) u_core_reset_sync (
      .i_clk       (i_tck),
      .i_rst_n     (tap_rst_n),
      .i_peer_rst_n(rst_n),
      .o_peer_reset(core_reset_tck)
  );

  // Ownership seen from the TAP
  owner_e owner;
  logic   owned_core_nxt;
  logic   owned_core_r;
  logic   owned_tck;

  // Register the decode, so that the synchronizer samples one flop. The
  // owner flops can switch one after the other, and the decode of the two
  // could pulse on the way.
  assign owned_core_nxt = (owner == OWNER_ATE);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      owned_core_r <= 1'b0;
    end else begin
      owned_core_r <= owned_core_nxt;
    end
  end

  sc_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0),
      .ASYNC_RESET(1'b1)
  ) u_owned_sync (
      .i_clk  (i_tck),
      .i_rst_n(tap_rst_n),
      .i_d    (owned_core_r),
      .o_q    (owned_tck)
  );

  // TAP controller
  logic     ijtag_select;
  logic     ijtag_tdo;
  logic     tap_nib_valid;
  nibble_t  tap_nib_data;
  logic     tap_nib_ready;
  logic     tap_req_valid;
  reg_req_t tap_req;
  logic     tap_req_ready;
  logic     tap_rsp_valid;
  reg_rsp_t tap_rsp;
  logic     tap_snap_valid;
  status_t  tap_snap;

  sc_tap #(
      .IDCODE_VALUE(IDCODE_VALUE)
  ) u_tap (
      .i_tck          (i_tck),
      .i_trst_n       (tap_rst_n),
      .i_tms          (i_tms),
      .i_tdi          (i_tdi),
      .o_tdo          (o_tdo),
      .o_tdo_en       (o_tdo_en),
      .o_bsr_capture  (o_bsr_capture),
      .o_bsr_shift    (o_bsr_shift),
      .o_bsr_update   (o_bsr_update),
      .o_bsr_extest   (o_bsr_extest),
      .i_bsr_tdo      (i_bsr_tdo),
      .o_tap_reset    (tap_reset),
      .o_ijtag_select (ijtag_select),
      .o_ijtag_capture(o_ijtag_capture),
      .o_ijtag_shift  (o_ijtag_shift),
      .o_ijtag_update (o_ijtag_update),
      .i_ijtag_tdo    (ijtag_tdo),
      .i_core_reset   (core_reset_tck),
      .i_owned        (owned_tck),
      .o_nib_valid    (tap_nib_valid),
      .o_nib_data     (tap_nib_data),
      .i_nib_ready    (tap_nib_ready),
      .o_req_valid    (tap_req_valid),
      .o_req          (tap_req),
      .i_req_ready    (tap_req_ready),
      .i_rsp_valid    (tap_rsp_valid),
      .i_rsp          (tap_rsp),
      .i_snap_valid   (tap_snap_valid),
      .i_snap         (tap_snap)
  );

  // Instrument network, the IJTAG data register
  logic ijtag_parity_error;
  logic ijtag_parity_error_core;

  // Internal segments, the register-access TDRs of the block
  logic [IJTAG_INT_COUNT-1:0] ijtag_int_sel;
  logic [IJTAG_INT_COUNT-1:0] ijtag_int_si;
  logic [IJTAG_INT_COUNT-1:0] ijtag_int_so;

  sc_ijtag u_ijtag (
      .i_tck         (i_tck),
      .i_trst_n      (tap_rst_n),
      .i_tap_reset   (tap_reset),
      .i_select      (ijtag_select),
      .i_capture     (o_ijtag_capture),
      .i_shift       (o_ijtag_shift),
      .i_update      (o_ijtag_update),
      .i_tdi         (i_tdi),
      .o_tdo         (ijtag_tdo),
      .o_port_sel    (o_ijtag_sel),
      .o_port_si     (o_ijtag_si),
      .i_port_so     (i_ijtag_so),
      .o_int_sel     (ijtag_int_sel),
      .o_int_si      (ijtag_int_si),
      .i_int_so      (ijtag_int_so),
      .o_parity_error(ijtag_parity_error)
  );

  // The reset flop of the TAP is set by the TAP-domain reset at once and
  // stays set in Test-Logic-Reset, so it is the instruments' reset as it stands
  assign o_ijtag_reset = tap_reset;

  // Bring the network's parity error into the core for the alarm
  sc_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0),
      .ASYNC_RESET(1'b0)
  ) u_ijtag_parity_sync (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_d    (ijtag_parity_error),
      .o_q    (ijtag_parity_error_core)
  );

  // Compressed stream crossing
  logic    fifo_valid;
  nibble_t fifo_data;
  logic    fifo_ready;

  sc_afifo #(
      .WIDTH            (4),
      .DEPTH_LOG2       (3),
      .SYNC_STAGES      (3),
      .WRITE_ASYNC_RESET(1'b1),
      .READ_ASYNC_RESET (1'b0)
  ) u_stream_fifo (
      .i_wclk       (i_tck),
      .i_wrst_n     (tap_rst_n),
      .i_wpeer_reset(core_reset_tck),
      .i_wvalid     (tap_nib_valid),
      .i_wdata      (tap_nib_data),
      .o_wready     (tap_nib_ready),
      .i_rclk       (i_clk),
      .i_rrst_n     (rst_n),
      .i_rpeer_reset(tap_reset_core),
      .o_rvalid     (fifo_valid),
      .o_rdata      (fifo_data),
      .i_rready     (fifo_ready)
  );

  // Register access crossings. Test-Logic-Reset clears their TAP sides as
  // the TAP-domain reset does, so that the core can realign to them.
  logic     core_req_valid;
  reg_req_t core_req;
  logic     core_rsp_valid;
  reg_rsp_t core_rsp;
  logic     core_rsp_ready;

  sc_xhs #(
      .WIDTH          ($bits(reg_req_t)),
      .SYNC_STAGES    (3),
      .SRC_ASYNC_RESET(1'b1),
      .DST_ASYNC_RESET(1'b0)
  ) u_req_xhs (
      .i_src_clk       (i_tck),
      .i_src_rst_n     (tap_rst_n),
      .i_src_sync_rst_n(~tap_reset),
      .i_src_peer_reset(core_reset_tck),
      .i_src_valid     (tap_req_valid),
      .i_src_data      (tap_req),
      .o_src_ready     (tap_req_ready),
      .i_dst_clk       (i_clk),
      .i_dst_rst_n     (rst_n),
      .i_dst_sync_rst_n(1'b1),
      .i_dst_peer_reset(tap_reset_core),
      .o_dst_valid     (core_req_valid),
      .o_dst_data      (core_req)
  );

  sc_xhs #(
      .WIDTH          ($bits(reg_rsp_t)),
      .SYNC_STAGES    (3),
      .SRC_ASYNC_RESET(1'b0),
      .DST_ASYNC_RESET(1'b1)
  ) u_rsp_xhs (
      .i_src_clk       (i_clk),
      .i_src_rst_n     (rst_n),
      .i_src_sync_rst_n(1'b1),
      .i_src_peer_reset(tap_reset_core),
      .i_src_valid     (core_rsp_valid),
      .i_src_data      (core_rsp),
      .o_src_ready     (core_rsp_ready),
      .i_dst_clk       (i_tck),
      .i_dst_rst_n     (tap_rst_n),
      .i_dst_sync_rst_n(~tap_reset),
      .i_dst_peer_reset(core_reset_tck),
      .o_dst_valid     (tap_rsp_valid),
      .o_dst_data      (tap_rsp)
  );

  // Status snapshot crossing
  logic    core_snap_valid;
  status_t core_snap;
  logic    core_snap_ready;

  sc_xhs #(
      .WIDTH          ($bits(status_t)),
      .SYNC_STAGES    (3),
      .SRC_ASYNC_RESET(1'b0),
      .DST_ASYNC_RESET(1'b1)
  ) u_snap_xhs (
      .i_src_clk       (i_clk),
      .i_src_rst_n     (rst_n),
      .i_src_sync_rst_n(1'b1),
      .i_src_peer_reset(tap_reset_core),
      .i_src_valid     (core_snap_valid),
      .i_src_data      (core_snap),
      .o_src_ready     (core_snap_ready),
      .i_dst_clk       (i_tck),
      .i_dst_rst_n     (tap_rst_n),
      .i_dst_sync_rst_n(~tap_reset),
      .i_dst_peer_reset(core_reset_tck),
      .o_dst_valid     (tap_snap_valid),
      .o_dst_data      (tap_snap)
  );

  // LBIST register access from the TAP
  logic                            lbist_req_valid;
  reg_req_t                        lbist_req;
  logic                            lbist_rsp_valid;
  reg_rsp_t                        lbist_rsp;

  // Fault detection partitions, parity checks and alarm
  fdm_lpct_t                       lpct_fdm_state;
  fdm_occ_t                        occ_fdm_state;
  fdm_cwdec_t                      cw_fdm_state;
  fdm_lbist_t                      lbist_fdm_state;
  logic                            mask_parity_error;
  logic       [LB_PARITY_BITS-1:0] lbist_parity_error;
  logic                            capture_error;
  logic                            alarm;

  // Codeword decoder
  logic                            cw_flush;
  logic                            cw_dict_direct;
  load_bits_t                      cw_load_bits;
  logic                            cw_seg_last;
  logic                            cw_nib_valid;
  nibble_t                         cw_nib_data;
  logic                            cw_nib_last;
  logic                            cw_nib_ready;
  logic                            cw_seg_valid;
  logic       [               6:0] cw_seg_len;
  logic       [     SEG_WIDTH-1:0] cw_seg_data;
  logic                            cw_seg_ready;
  logic                            cw_ctl_valid;
  ctl_op_e                         cw_ctl_op;
  logic       [              31:0] cw_ctl_data;
  logic       [               3:0] cw_ctl_entry;
  logic       [               4:0] cw_ctl_len;
  logic                            cw_done;
  logic                            cw_error;
  logic                            cw_dict_write;
  logic       [               3:0] cw_dict_entry;
  logic       [               4:0] cw_dict_len;
  logic       [              31:0] cw_dict_data;
  logic       [  DICT_ENTRIES-1:0] cw_dict_parity_error;

  sc_cwdec u_cwdec (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_flush            (cw_flush),
      .i_dict_direct      (cw_dict_direct),
      .i_load_bits        (cw_load_bits),
      .i_nib_valid        (cw_nib_valid),
      .i_nib_data         (cw_nib_data),
      .i_nib_last         (cw_nib_last),
      .o_nib_ready        (cw_nib_ready),
      .o_seg_valid        (cw_seg_valid),
      .o_seg_len          (cw_seg_len),
      .o_seg_data         (cw_seg_data),
      .o_seg_last         (cw_seg_last),
      .i_seg_ready        (cw_seg_ready),
      .o_ctl_valid        (cw_ctl_valid),
      .o_ctl_op           (cw_ctl_op),
      .o_ctl_data         (cw_ctl_data),
      .o_ctl_entry        (cw_ctl_entry),
      .o_ctl_len          (cw_ctl_len),
      .o_done             (cw_done),
      .o_error            (cw_error),
      .i_dict_write       (cw_dict_write),
      .i_dict_entry       (cw_dict_entry),
      .i_dict_len         (cw_dict_len),
      .i_dict_data        (cw_dict_data),
      .o_dict_parity_error(cw_dict_parity_error),
      .o_fdm_state        (cw_fdm_state)
  );

  // Scan path of each owner, joined below by the holder of the path
  owner_e                                holder;
  logic                                  lbist_path;
  logic                                  lpct_ring_clear;
  logic                                  lpct_ring_step;
  nibble_t                               lpct_ring_inject;
  slice_t                                lpct_chain_si;
  capture_cfg_t                          lpct_capture_cfg;
  logic                                  lpct_slice_valid;
  logic                                  lpct_capture_start;
  logic                                  lpct_capture_decide;
  logic                                  lpct_capture_take;
  logic                                  lpct_capture_owed;
  len_t                                  lpct_unload_index;
  logic                                  lpct_unload_has_response;
  logic                                  lpct_unload_last;
  logic                                  lpct_mask_write;
  mask_t                                 lpct_mask_value;
  logic                                  lpct_misr_clear_signature;
  logic                                  lbist_path_req;
  capture_cfg_t                          lbist_capture_cfg;
  len_t                                  lbist_chain_len;
  logic         [RESET_CYCLES_WIDTH-1:0] lbist_reset_cycles;
  logic                                  lbist_slice_valid;
  logic                                  lbist_capture_start;
  logic                                  lbist_capture_decide;
  logic                                  lbist_capture_take;
  logic                                  lbist_seed_load;
  logic         [        SEED_WIDTH-1:0] lbist_seed;
  logic                                  lbist_ring_step;
  slice_t                                lbist_chain_si;
  len_t                                  lbist_unload_index;
  logic                                  lbist_unload_has_response;
  logic                                  lbist_unload_last;
  logic                                  lbist_mask_write;
  mask_t                                 lbist_mask_value;
  logic                                  lbist_misr_clear_signature;
  logic                                  lbist_checkpoint_en;
  logic                                  lbist_fail;
  logic                                  lbist_irq;

  // Ring generator and phase shifter
  logic                                  ring_clear;
  logic                                  ring_seed_load;
  logic                                  ring_step;
  nibble_t                               ring_inject;
  logic         [        RING_WIDTH-1:0] unused_ring_state;
  slice_t                                ring_slice;
  mask_t                                 ring_mask_bits;

  sc_ring u_ring (
      .i_clk      (i_clk),
      .i_rst_n    (rst_n),
      .i_clear    (ring_clear),
      .i_seed_load(ring_seed_load),
      .i_seed     (lbist_seed),
      .i_step     (ring_step),
      .i_inject   (ring_inject),
      .o_state    (unused_ring_state),
      .o_slice    (ring_slice),
      .o_mask_bits(ring_mask_bits)
  );

  // Clock controller and ownership
  logic         ate_req;
  logic         path_ready;
  logic         path_drop;
  logic         refused;
  logic         lbist_refused;
  logic         occ_idle;
  logic         occ_timer_error;
  capture_cfg_t capture_cfg;
  logic         slice_valid;
  logic         shift_pulse;
  logic         capture_start;
  logic         capture_decide;
  logic         capture_take;
  logic         capture_owed;
  logic         capture_pulsed;
  logic         capture_done;
  logic         cut_gate_en;
  logic         mbist_path_req;
  logic         mbist_grant;
  logic         mbist_held;
  logic         mbist_refused;

  sc_occ u_occ (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_ate_req       (ate_req),
      .i_lbist_req     (lbist_path_req),
      .i_mbist_req     (mbist_path_req),
      .o_mbist_grant   (mbist_grant),
      .o_mbist_held    (mbist_held),
      .o_mbist_refused (mbist_refused),
      .o_owner         (owner),
      .o_holder        (holder),
      .o_path_ready    (path_ready),
      .o_path_drop     (path_drop),
      .o_refused       (refused),
      .o_lbist_refused (lbist_refused),
      .o_idle          (occ_idle),
      .o_quiesce_req   (o_quiesce_req),
      .i_quiesce_ack   (i_quiesce_ack),
      .i_capture_cfg   (capture_cfg),
      .i_reset_cycles  (lbist_reset_cycles),
      .i_slice_valid   (slice_valid),
      .o_shift_pulse   (shift_pulse),
      .i_capture_start (capture_start),
      .i_capture_decide(capture_decide),
      .i_capture_take  (capture_take),
      .i_capture_owed  (capture_owed),
      .o_capture_pulsed(capture_pulsed),
      .o_capture_done  (capture_done),
      .o_cut_clk       (o_cut_clk),
      .o_scan_en       (o_scan_en),
      .o_cut_rst_n     (o_cut_rst_n),
      .o_fdm_state     (occ_fdm_state),
      .o_check_error   (occ_timer_error),
      .o_gate_en       (cut_gate_en)
  );

  // Receiver and hybrid controller
  logic                    lpct_shift_pulse;
  logic                    lpct_capture_pulsed;
  logic                    lpct_capture_done;
  logic                    lbist_shift_pulse;
  logic                    lbist_capture_pulsed;
  logic                    lbist_capture_done;
  len_t                    unload_index;
  logic                    unload_has_response;
  logic                    unload_last;
  logic                    mask_write;
  mask_t                   mask_value;
  mask_t                   mask;
  logic   [           2:0] diag_sel0;
  logic   [           2:0] diag_sel1;
  logic   [           1:0] diag;
  logic                    misr_clear;
  logic                    misr_clear_signature;
  logic                    misr_compare;
  logic   [MISR_WIDTH-1:0] misr_expected;
  logic   [MISR_WIDTH-1:0] misr_signature;
  logic                    misr_compare_done;
  logic                    misr_fail;
  count_t                  misr_first_fail_index;
  count_t                  misr_mismatch_count;
  count_t                  unused_misr_response_count;
  logic                    misr_unload_done;
  logic                    misr_checkpoint_valid;
  logic   [MISR_WIDTH-1:0] misr_checkpoint;
  logic   [           5:0] cfg_parity_error;

  // Pulses of the clock controller go to the holder only
  assign lpct_shift_pulse     = ~lbist_path & shift_pulse;
  assign lpct_capture_pulsed  = ~lbist_path & capture_pulsed;
  assign lpct_capture_done    = ~lbist_path & capture_done;
  assign lbist_shift_pulse    = lbist_path & shift_pulse;
  assign lbist_capture_pulsed = lbist_path & capture_pulsed;
  assign lbist_capture_done   = lbist_path & capture_done;

  sc_lpct u_lpct (
      .i_clk                  (i_clk),
      .i_rst_n                (rst_n),
      .i_tap_reset            (tap_reset_core),
      .i_fifo_valid           (fifo_valid),
      .i_fifo_data            (fifo_data),
      .o_fifo_ready           (fifo_ready),
      .i_req_valid            (core_req_valid),
      .i_req                  (core_req),
      .o_rsp_valid            (core_rsp_valid),
      .o_rsp                  (core_rsp),
      .i_rsp_ready            (core_rsp_ready),
      .o_snap_valid           (core_snap_valid),
      .o_snap                 (core_snap),
      .i_snap_ready           (core_snap_ready),
      .i_chan                 (i_chan),
      .o_resp                 (o_resp),
      .o_lbist_req_valid      (lbist_req_valid),
      .o_lbist_req            (lbist_req),
      .i_lbist_rsp_valid      (lbist_rsp_valid),
      .i_lbist_rsp            (lbist_rsp),
      .o_cw_flush             (cw_flush),
      .o_cw_dict_direct       (cw_dict_direct),
      .o_cw_load_bits         (cw_load_bits),
      .o_cw_nib_valid         (cw_nib_valid),
      .o_cw_nib_data          (cw_nib_data),
      .o_cw_nib_last          (cw_nib_last),
      .i_cw_nib_ready         (cw_nib_ready),
      .i_cw_seg_valid         (cw_seg_valid),
      .i_cw_seg_len           (cw_seg_len),
      .i_cw_seg_data          (cw_seg_data),
      .i_cw_seg_last          (cw_seg_last),
      .o_cw_seg_ready         (cw_seg_ready),
      .i_cw_ctl_valid         (cw_ctl_valid),
      .i_cw_ctl_op            (cw_ctl_op),
      .i_cw_ctl_data          (cw_ctl_data),
      .i_cw_ctl_entry         (cw_ctl_entry),
      .i_cw_ctl_len           (cw_ctl_len),
      .i_cw_done              (cw_done),
      .i_cw_error             (cw_error),
      .o_cw_dict_write        (cw_dict_write),
      .o_cw_dict_entry        (cw_dict_entry),
      .o_cw_dict_len          (cw_dict_len),
      .o_cw_dict_data         (cw_dict_data),
      .o_ring_clear           (lpct_ring_clear),
      .o_ring_step            (lpct_ring_step),
      .o_ring_inject          (lpct_ring_inject),
      .i_ring_slice           (ring_slice),
      .i_ring_mask_bits       (ring_mask_bits),
      .o_chain_si             (lpct_chain_si),
      .o_ate_req              (ate_req),
      .i_owner                (owner),
      .i_lbist_path           (lbist_path),
      .i_path_ready           (path_ready),
      .i_path_drop            (path_drop),
      .i_refused              (refused),
      .o_capture_cfg          (lpct_capture_cfg),
      .o_slice_valid          (lpct_slice_valid),
      .i_shift_pulse          (lpct_shift_pulse),
      .o_capture_start        (lpct_capture_start),
      .o_capture_decide       (lpct_capture_decide),
      .o_capture_take         (lpct_capture_take),
      .o_capture_owed         (lpct_capture_owed),
      .i_capture_pulsed       (lpct_capture_pulsed),
      .i_capture_done         (lpct_capture_done),
      .o_unload_index         (lpct_unload_index),
      .o_unload_has_response  (lpct_unload_has_response),
      .o_unload_last          (lpct_unload_last),
      .o_mask_write           (lpct_mask_write),
      .o_mask_value           (lpct_mask_value),
      .i_mask                 (mask),
      .o_diag_sel0            (diag_sel0),
      .o_diag_sel1            (diag_sel1),
      .i_diag                 (diag),
      .o_misr_clear           (misr_clear),
      .o_misr_clear_signature (lpct_misr_clear_signature),
      .o_misr_compare         (misr_compare),
      .o_misr_expected        (misr_expected),
      .i_misr_signature       (misr_signature),
      .i_misr_compare_done    (misr_compare_done),
      .i_misr_fail            (misr_fail),
      .i_misr_first_fail_index(misr_first_fail_index),
      .i_misr_mismatch_count  (misr_mismatch_count),
      .i_alarm                (alarm),
      .o_cfg_parity_error     (cfg_parity_error),
      .o_fdm_state            (lpct_fdm_state)
  );

  // Join the scan controls of LBIST and the tester by the holder. The holder
  // is set from the request to the end of the release, so a pair in progress
  // keeps its source. The memory BIST drives none of them.
  assign lbist_path = (holder == OWNER_LBIST);
  assign ring_clear = ~lbist_path & lpct_ring_clear;
  assign ring_seed_load = lbist_path & lbist_seed_load;
  assign ring_step = lbist_path ? lbist_ring_step : lpct_ring_step;
  assign ring_inject = lbist_path ? '0 : lpct_ring_inject;
  assign capture_cfg = lbist_path ? lbist_capture_cfg : lpct_capture_cfg;
  assign slice_valid = lbist_path ? lbist_slice_valid : lpct_slice_valid;
  assign capture_start = lbist_path ? lbist_capture_start : lpct_capture_start;
  assign capture_decide = lbist_path ? lbist_capture_decide : lpct_capture_decide;
  assign capture_take = lbist_path ? lbist_capture_take : lpct_capture_take;
  assign capture_owed = ~lbist_path & lpct_capture_owed;
  assign unload_index = lbist_path ? lbist_unload_index : lpct_unload_index;
  assign unload_has_response = lbist_path ? lbist_unload_has_response : lpct_unload_has_response;
  assign unload_last = lbist_path ? lbist_unload_last : lpct_unload_last;
  assign mask_write = lbist_path ? lbist_mask_write : lpct_mask_write;
  assign mask_value = lbist_path ? lbist_mask_value : lpct_mask_value;
  assign misr_clear_signature = lbist_path ? lbist_misr_clear_signature : lpct_misr_clear_signature;

  // Drive the chains only for LBIST or the tester. The memory BIST holds the
  // path with the CUT clocked functionally, so its chain inputs stay zero.
  always_comb begin
    unique case (owner)
      OWNER_LBIST: o_chain_si = lbist_chain_si;
      OWNER_ATE:   o_chain_si = lpct_chain_si;
      default:     o_chain_si = '0;
    endcase
  end

  // Unload path: capture and mask, compactor, MISR
  logic                   xm_valid;
  slice_t                 xm_data;
  logic                   xm_has_response;
  logic                   xm_last;
  logic                   cmp_valid;
  logic   [CMP_WIDTH-1:0] cmp_data;
  logic                   cmp_has_response;
  logic                   cmp_last;

  sc_xmask #(
      .CHAIN_LENGTHS(CHAIN_LENGTHS)
  ) u_xmask (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_mask_write  (mask_write),
      .i_mask_value  (mask_value),
      .o_mask        (mask),
      .i_sample      (shift_pulse),
      .i_so          (i_chain_so),
      .i_index       (unload_index),
      .i_has_response(unload_has_response),
      .i_last        (unload_last),
      .o_valid       (xm_valid),
      .o_data        (xm_data),
      .o_has_response(xm_has_response),
      .o_last        (xm_last),
      .o_parity_error(mask_parity_error)
  );

  sc_cmp u_cmp (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_valid       (xm_valid),
      .i_data        (xm_data),
      .i_has_response(xm_has_response),
      .i_last        (xm_last),
      .i_diag_sel0   (diag_sel0),
      .i_diag_sel1   (diag_sel1),
      .o_valid       (cmp_valid),
      .o_data        (cmp_data),
      .o_has_response(cmp_has_response),
      .o_last        (cmp_last),
      .o_diag        (diag)
  );

  sc_misr u_misr (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_clear           (misr_clear),
      .i_clear_signature (misr_clear_signature),
      .i_valid           (cmp_valid),
      .i_data            (cmp_data),
      .i_has_response    (cmp_has_response),
      .i_last            (cmp_last),
      .i_compare         (misr_compare),
      .i_expected        (misr_expected),
      .o_signature       (misr_signature),
      .o_compare_done    (misr_compare_done),
      .o_fail            (misr_fail),
      .o_first_fail_index(misr_first_fail_index),
      .o_mismatch_count  (misr_mismatch_count),
      .o_response_count  (unused_misr_response_count),
      .i_checkpoint_en   (lbist_checkpoint_en),
      .o_unload_done     (misr_unload_done),
      .o_checkpoint_valid(misr_checkpoint_valid),
      .o_checkpoint      (misr_checkpoint)
  );

  // APB4 front end and its register pages
  logic                 [sc_apb_pkg::APB_PAGES-1:0] apb_page_valid;
  logic                                             apb_page_enable;
  sc_apb_pkg::apb_req_t                             apb_page_req;
  sc_apb_pkg::apb_rsp_t                             apb_page_rsp    [sc_apb_pkg::APB_PAGES];

  sc_apb_fe u_apb_fe (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_pready     (o_pready),
      .o_prdata     (o_prdata),
      .o_pslverr    (o_pslverr),
      .o_page_valid (apb_page_valid),
      .o_page_enable(apb_page_enable),
      .o_page_req   (apb_page_req),
      .i_page_rsp   (apb_page_rsp)
  );

  // LBIST manager
  sc_lbist u_lbist (
      .i_clk                 (i_clk),
      .i_rst_n               (rst_n),
      .i_req_valid           (apb_page_valid[sc_apb_pkg::APB_PAGE_LBIST]),
      .i_req_enable          (apb_page_enable),
      .i_req                 (apb_page_req),
      .o_rsp                 (apb_page_rsp[sc_apb_pkg::APB_PAGE_LBIST]),
      .i_tap_req_valid       (lbist_req_valid),
      .i_tap_req             (lbist_req),
      .o_tap_rsp_valid       (lbist_rsp_valid),
      .o_tap_rsp             (lbist_rsp),
      .i_lbist_start         (i_lbist_start),
      .i_wake_req            (i_wake_req),
      .i_quiesce_ack         (i_quiesce_ack),
      .i_alarm               (alarm),
      .o_irq                 (lbist_irq),
      .o_fail                (lbist_fail),
      .o_lbist_req           (lbist_path_req),
      .o_capture_cfg         (lbist_capture_cfg),
      .o_chain_len           (lbist_chain_len),
      .o_reset_cycles        (lbist_reset_cycles),
      .i_path_ready          (path_ready),
      .i_owner               (owner),
      .i_holder              (holder),
      .i_lbist_refused       (lbist_refused),
      .i_occ_idle            (occ_idle),
      .o_slice_valid         (lbist_slice_valid),
      .i_shift_pulse         (lbist_shift_pulse),
      .o_capture_start       (lbist_capture_start),
      .o_capture_decide      (lbist_capture_decide),
      .o_capture_take        (lbist_capture_take),
      .i_capture_pulsed      (lbist_capture_pulsed),
      .i_capture_done        (lbist_capture_done),
      .o_ring_seed_load      (lbist_seed_load),
      .o_ring_seed           (lbist_seed),
      .o_ring_step           (lbist_ring_step),
      .i_ring_slice          (ring_slice),
      .o_chain_si            (lbist_chain_si),
      .o_unload_index        (lbist_unload_index),
      .o_unload_has_response (lbist_unload_has_response),
      .o_unload_last         (lbist_unload_last),
      .o_mask_write          (lbist_mask_write),
      .o_mask_value          (lbist_mask_value),
      .o_misr_clear_signature(lbist_misr_clear_signature),
      .o_checkpoint_en       (lbist_checkpoint_en),
      .i_misr_signature      (misr_signature),
      .i_misr_unload_done    (misr_unload_done),
      .i_checkpoint_valid    (misr_checkpoint_valid),
      .i_checkpoint          (misr_checkpoint),
      .o_parity_error        (lbist_parity_error),
      .o_fdm_state           (lbist_fdm_state)
  );

  // Memory BIST: its test request leaves and its read data enter through
  // one flop stage each, which COLLAR_LATENCY and READ_LATENCY count
  logic                           mbist_irq;
  logic                           mbist_fault;
  logic       [MB_CHECK_BITS-1:0] mbist_parity_error;
  fdm_mbist_t                     mbist_fdm_state;
  mem_req_t                       mbist_test_req;
  logic       [     NUM_MEMS-1:0] mbist_test_select;
  mem_data_t  [     NUM_MEMS-1:0] mem_test_rdata_r;
  repair_t                        mbist_repair       [NUM_MEMS];
  mem_req_t                       mem_test_req_r;
  logic       [     NUM_MEMS-1:0] mem_test_select_r;

  sc_mbist u_mbist (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_por_n       (por_n),
      .i_req_valid   (apb_page_valid[sc_apb_pkg::APB_PAGE_MBIST]),
      .i_req_enable  (apb_page_enable),
      .i_req         (apb_page_req),
      .o_rsp         (apb_page_rsp[sc_apb_pkg::APB_PAGE_MBIST]),
      .i_tck         (i_tck),
      .i_tap_reset   (tap_reset),
      .i_tdr_select  (ijtag_int_sel[IJTAG_INT_MBIST]),
      .i_tdr_capture (o_ijtag_capture),
      .i_tdr_shift   (o_ijtag_shift),
      .i_tdr_update  (o_ijtag_update),
      .i_tdr_si      (ijtag_int_si[IJTAG_INT_MBIST]),
      .o_tdr_so      (ijtag_int_so[IJTAG_INT_MBIST]),
      .i_mbist_start (i_mbist_start),
      .i_wake_req    (i_wake_req),
      .i_quiesce_ack (i_quiesce_ack),
      .i_alarm       (alarm),
      .o_occ_req     (mbist_path_req),
      .i_occ_grant   (mbist_grant),
      .i_occ_held    (mbist_held),
      .i_occ_refused (mbist_refused),
      .o_test_req    (mbist_test_req),
      .o_test_select (mbist_test_select),
      .i_test_rdata  (mem_test_rdata_r),
      .o_repair      (mbist_repair),
      .o_fuse_req    (o_fuse_req),
      .o_fuse_addr   (o_fuse_addr),
      .i_fuse_valid  (i_fuse_valid),
      .i_fuse_rdata  (i_fuse_rdata),
      .o_irq         (mbist_irq),
      .o_fault       (mbist_fault),
      .o_parity_error(mbist_parity_error),
      .o_fdm_state   (mbist_fdm_state)
  );

  // Register the collar ports. Address, write data and read data take no
  // reset: the first two load the sequencer's reset value during the reset,
  // and read data are compared only after a read.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      mem_test_req_r.enable <= 1'b0;
      mem_test_req_r.write  <= 1'b0;
      mem_test_select_r     <= '0;
    end else begin
      mem_test_req_r.enable <= mbist_test_req.enable;
      mem_test_req_r.write  <= mbist_test_req.write;
      mem_test_select_r     <= mbist_test_select;
    end
  end

  always_ff @(posedge i_clk) begin
    mem_test_req_r.addr  <= mbist_test_req.addr;
    mem_test_req_r.wdata <= mbist_test_req.wdata;
    mem_test_rdata_r     <= i_mem_test_rdata;
  end

  assign o_mem_test_req    = mem_test_req_r;
  assign o_mem_test_select = mem_test_select_r;

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_repair
    assign o_mem_repair[m] = mbist_repair[m];
  end

  // Count the CUT pulses of each capture window
  sc_fdm_capture u_fdm_capture (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_gate_en        (cut_gate_en),
      .i_scan_en        (o_scan_en),
      .i_quiesce_req    (o_quiesce_req),
      .i_cut_rst_n      (o_cut_rst_n),
      .i_lbist          (lbist_path),
      .i_mbist          (mbist_held),
      .i_double_pulse   (capture_cfg.double_pulse),
      .i_lbist_chain_len(lbist_chain_len),
      .o_error          (capture_error)
  );

  // Fault detection on the core's control flops
  sc_fdm u_fdm (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_lpct_state        (lpct_fdm_state),
      .i_occ_state         (occ_fdm_state),
      .i_cwdec_state       (cw_fdm_state),
      .i_lbist_state       (lbist_fdm_state),
      .i_mbist_state       (mbist_fdm_state),
      .i_cfg_parity_error  (cfg_parity_error),
      .i_dict_parity_error (cw_dict_parity_error),
      .i_mask_parity_error (mask_parity_error),
      .i_lbist_parity_error(lbist_parity_error),
      .i_mbist_parity_error(mbist_parity_error),
      .i_capture_error     (capture_error),
      .i_timer_error       (occ_timer_error),
      .i_ijtag_parity_error(ijtag_parity_error_core),
      .o_alarm             (alarm)
  );

  // Fault line: the alarm, a failed LBIST session of the last run, or a
  // memory BIST fault. Either manager raises the interrupt.
  assign o_fault = alarm | lbist_fail | mbist_fault;
  assign o_irq   = lbist_irq | mbist_irq;

`ifndef SYNTHESIS
  // Check the quiesce handshake at the CUT
  a_scan_en_after_ack :
  assert property (@(posedge i_clk) disable iff (!rst_n) $rose(o_scan_en) |-> $past(i_quiesce_ack))
  else $error("o_scan_en rose without i_quiesce_ack in the previous cycle");

  a_scan_en_under_request :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_scan_en |-> o_quiesce_req)
  else $error("o_scan_en high while o_quiesce_req is low");

  // Check that the alarm holds until the core reset and always drives the
  // fault line. A failed LBIST session also raises the line, and a start or
  // CLEAR drops that part.
  a_alarm_sticky :
  assert property (@(posedge i_clk) disable iff (!rst_n) alarm |=> alarm)
  else $error("fault detection alarm fell without a core reset");

  a_fault_follows_alarm :
  assert property (@(posedge i_clk) disable iff (!rst_n) alarm |-> o_fault)
  else $error("fault detection alarm without the fault line");

  // Check the chain inputs in functional mode and under the memory BIST
  a_chain_si_unowned :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      owner != OWNER_LBIST && owner != OWNER_ATE |-> o_chain_si == '0)
  else $error("o_chain_si not zero while neither LBIST nor the tester owns the scan path");

  // Check the memory BIST's hold of the path. The collar select leaves
  // through a flop, so the hold and the acknowledge are those of the cycle
  // before.
  a_test_select_held :
  assert property (@(posedge i_clk) disable iff (!rst_n) |o_mem_test_select |-> $past(
      mbist_held & mbist_grant & i_quiesce_ack
  ))
  else $error("collar test select without the memory BIST holding the path with the acknowledge");

  a_grant_after_ack :
  assert property (@(posedge i_clk) disable iff (!rst_n) mbist_grant |-> $past(i_quiesce_ack))
  else $error("memory BIST grant without the acknowledge at the edge before");

  a_no_scan_en_mbist :
  assert property (@(posedge i_clk) disable iff (!rst_n) mbist_held |-> !o_scan_en)
  else $error("o_scan_en high while the memory BIST holds the scan path");

  a_test_request_selected :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_mem_test_req.enable |-> $onehot(
      o_mem_test_select
  ))
  else $error("collar test request without exactly one test select");

  // Check that no TAP nibble crosses while either side is in reset
  a_no_read_in_reset :
  assert property (@(posedge i_clk) !(fifo_valid && fifo_ready && (!rst_n || tap_reset_core)))
  else $error("stream FIFO read while the core or the TAP is in reset");

  // The TAP-domain reset sets the TAP reset flop at once, so sampling that
  // flop on TCK also covers that reset without using it as data
  a_no_write_in_reset :
  assert property (@(posedge i_tck) !(tap_nib_valid && tap_nib_ready && (core_reset_tck || tap_reset)))
  else $error("stream FIFO written while the core or the TAP is in reset");
`endif

endmodule
