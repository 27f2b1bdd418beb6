// LBIST manager

module sc_lbist
  import sc_pkg::*;
  import sc_lbist_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 register page
    input  logic                 i_req_valid,
    input  logic                 i_req_enable,
    input  sc_apb_pkg::apb_req_t i_req,
    output sc_apb_pkg::apb_rsp_t o_rsp,

    // TAP register access
    input  logic     i_tap_req_valid,
    input  reg_req_t i_tap_req,
    output logic     o_tap_rsp_valid,
    output reg_rsp_t o_tap_rsp,

    // Functional side and fault line
    input  logic i_lbist_start,
    input  logic i_wake_req,
    input  logic i_quiesce_ack,
    input  logic i_alarm,
    output logic o_irq,
    output logic o_fail,

    // Clock controller
    output logic                                  o_lbist_req,
    output capture_cfg_t                          o_capture_cfg,
    output len_t                                  o_chain_len,
    output logic         [RESET_CYCLES_WIDTH-1:0] o_reset_cycles,
    input  logic                                  i_path_ready,
    input  owner_e                                i_owner,
    input  owner_e                                i_holder,
    input  logic                                  i_lbist_refused,
    input  logic                                  i_occ_idle,
    output logic                                  o_slice_valid,
    input  logic                                  i_shift_pulse,
    output logic                                  o_capture_start,
    output logic                                  o_capture_decide,
    output logic                                  o_capture_take,
    input  logic                                  i_capture_pulsed,
    input  logic                                  i_capture_done,

    // Ring generator
    output logic                    o_ring_seed_load,
    output logic   [SEED_WIDTH-1:0] o_ring_seed,
    output logic                    o_ring_step,
    input  slice_t                  i_ring_slice,

    // Chains
    output slice_t o_chain_si,

    // Unload and mask
    output len_t  o_unload_index,
    output logic  o_unload_has_response,
    output logic  o_unload_last,
    output logic  o_mask_write,
    output mask_t o_mask_value,

    // MISR
    output logic                  o_misr_clear_signature,
    output logic                  o_checkpoint_en,
    input  logic [MISR_WIDTH-1:0] i_misr_signature,
    input  logic                  i_misr_unload_done,
    input  logic                  i_checkpoint_valid,
    input  logic [MISR_WIDTH-1:0] i_checkpoint,

    // Fault detection
    output logic                   [LB_PARITY_BITS-1:0] o_parity_error,
    output sc_fdm_pkg::fdm_lbist_t                      o_fdm_state
);

  // Register file to sequencer
  logic                                  start;
  logic                                  stop;
  lbist_session_t                        sessions          [NUM_SESSIONS];
  lbist_timing_t                         timing;
  logic           [   TIMEOUT_WIDTH-1:0] quiesce_timeout;
  logic           [  WATCHDOG_WIDTH-1:0] watchdog;
  logic                                  diag_en;
  logic                                  table_valid;
  session_index_t                        table_session;

  // Sequencer to register file
  logic                                  busy;
  logic                                  started;
  logic                                  start_event;
  logic                                  done;
  logic                                  report_write;
  session_index_t                        report_session;
  lbist_report_t                         report;
  logic                                  rerun;
  session_index_t                        session;
  lbist_state_e                          state;
  logic           [   PATTERN_WIDTH-1:0] progress_patterns;
  window_t                               progress_window;

  // Checkpoint table ports
  logic                                  regs_ram_en;
  logic                                  regs_ram_we;
  logic           [TABLE_ADDR_WIDTH-1:0] regs_ram_addr;
  logic           [      MISR_WIDTH-1:0] regs_ram_wdata;
  logic                                  seq_ram_en;
  logic           [TABLE_ADDR_WIDTH-1:0] seq_ram_addr;
  logic                                  ram_en;
  logic                                  ram_we;
  logic           [TABLE_ADDR_WIDTH-1:0] ram_addr;
  logic           [      MISR_WIDTH-1:0] ram_rdata;

  sc_lbist_regs u_regs (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_req_valid        (i_req_valid),
      .i_req_enable       (i_req_enable),
      .i_req              (i_req),
      .o_rsp              (o_rsp),
      .i_tap_req_valid    (i_tap_req_valid),
      .i_tap_req          (i_tap_req),
      .o_tap_rsp_valid    (o_tap_rsp_valid),
      .o_tap_rsp          (o_tap_rsp),
      .o_start            (start),
      .o_stop             (stop),
      .o_sessions         (sessions),
      .o_timing           (timing),
      .o_quiesce_timeout  (quiesce_timeout),
      .o_watchdog         (watchdog),
      .o_diag_en          (diag_en),
      .o_table_valid      (table_valid),
      .o_table_session    (table_session),
      .i_busy             (busy),
      .i_start_event      (start_event),
      .i_started          (started),
      .i_done             (done),
      .i_report_write     (report_write),
      .i_report_session   (report_session),
      .i_report           (report),
      .i_rerun            (rerun),
      .i_session          (session),
      .i_state            (state),
      .i_progress_patterns(progress_patterns),
      .i_progress_window  (progress_window),
      .i_alarm            (i_alarm),
      .i_misr_signature   (i_misr_signature),
      .i_checkpoint       (i_checkpoint),
      .o_irq              (o_irq),
      .o_fail             (o_fail),
      .o_ram_en           (regs_ram_en),
      .o_ram_we           (regs_ram_we),
      .o_ram_addr         (regs_ram_addr),
      .o_ram_wdata        (regs_ram_wdata),
      .i_ram_rdata        (ram_rdata),
      .o_parity_error     (o_parity_error),
      .o_fdm_state        (o_fdm_state.regs)
  );

  sc_lbist_seq u_seq (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_start               (start),
      .i_stop                (stop),
      .i_sessions            (sessions),
      .i_timing              (timing),
      .i_quiesce_timeout     (quiesce_timeout),
      .i_watchdog            (watchdog),
      .i_diag_en             (diag_en),
      .i_table_valid         (table_valid),
      .i_table_session       (table_session),
      .o_busy                (busy),
      .o_started             (started),
      .o_start_event         (start_event),
      .o_done                (done),
      .o_report_write        (report_write),
      .o_report_session      (report_session),
      .o_report              (report),
      .o_rerun               (rerun),
      .o_session             (session),
      .o_state               (state),
      .o_progress_patterns   (progress_patterns),
      .o_progress_window     (progress_window),
      .i_lbist_start         (i_lbist_start),
      .i_wake_req            (i_wake_req),
      .i_quiesce_ack         (i_quiesce_ack),
      .i_alarm               (i_alarm),
      .o_lbist_req           (o_lbist_req),
      .o_capture_cfg         (o_capture_cfg),
      .o_reset_cycles        (o_reset_cycles),
      .i_path_ready          (i_path_ready),
      .i_owner               (i_owner),
      .i_holder              (i_holder),
      .i_lbist_refused       (i_lbist_refused),
      .i_occ_idle            (i_occ_idle),
      .o_slice_valid         (o_slice_valid),
      .i_shift_pulse         (i_shift_pulse),
      .o_capture_start       (o_capture_start),
      .o_capture_decide      (o_capture_decide),
      .o_capture_take        (o_capture_take),
      .i_capture_pulsed      (i_capture_pulsed),
      .i_capture_done        (i_capture_done),
      .o_ring_seed_load      (o_ring_seed_load),
      .o_ring_seed           (o_ring_seed),
      .o_ring_step           (o_ring_step),
      .i_ring_slice          (i_ring_slice),
      .o_chain_si            (o_chain_si),
      .o_unload_index        (o_unload_index),
      .o_unload_has_response (o_unload_has_response),
      .o_unload_last         (o_unload_last),
      .o_mask_write          (o_mask_write),
      .o_mask_value          (o_mask_value),
      .o_misr_clear_signature(o_misr_clear_signature),
      .o_checkpoint_en       (o_checkpoint_en),
      .i_misr_signature      (i_misr_signature),
      .i_misr_unload_done    (i_misr_unload_done),
      .i_checkpoint_valid    (i_checkpoint_valid),
      .i_checkpoint          (i_checkpoint),
      .o_ram_en              (seq_ram_en),
      .o_ram_addr            (seq_ram_addr),
      .i_ram_rdata           (ram_rdata),
      .o_fdm_state           (o_fdm_state.seq)
  );

  // Give the table to the register file when it asks, else to the sequencer.
  // The register file finishes its table work in the first cycles of a run,
  // and the sequencer reads only at checkpoints of a re-run, far later.
  assign ram_en   = regs_ram_en | seq_ram_en;
  assign ram_we   = regs_ram_en & regs_ram_we;
  assign ram_addr = regs_ram_en ? regs_ram_addr : seq_ram_addr;

  sc_ram_1p #(
      .DEPTH(TABLE_DEPTH),
      .WIDTH(MISR_WIDTH)
  ) u_table (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(regs_ram_wdata),
      .o_rdata(ram_rdata)
  );

  // Chain length of the running session, for the capture pulse check
  assign o_chain_len = sessions[session].chain_len;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Check the table port ownership. The register file bounds its own use in
  // a run (a_ram_idle_or_run_start), and the two ports never meet.
  a_table_ports_apart :
  assert property (!(regs_ram_en && seq_ram_en))
  else $error("register file and sequencer accessed the table in one cycle");

  a_seq_table_busy :
  assert property (seq_ram_en |-> busy)
  else $error("sequencer read the table outside a run");
`endif

endmodule
