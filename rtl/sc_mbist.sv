// Memory BIST with repair

module sc_mbist
  import sc_mbist_pkg::*;
  import sc_mbist_regs_pkg::*;
  import sc_mbist_ctl_pkg::*;
  import sc_apb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_por_n,

    // APB4 register page
    input  logic     i_req_valid,
    input  logic     i_req_enable,
    input  apb_req_t i_req,
    output apb_rsp_t o_rsp,

    // Register-access TDR on the instrument network, TCK domain
    input  logic i_tck,
    input  logic i_tap_reset,
    input  logic i_tdr_select,
    input  logic i_tdr_capture,
    input  logic i_tdr_shift,
    input  logic i_tdr_update,
    input  logic i_tdr_si,
    output logic o_tdr_so,

    // Functional side
    input logic i_mbist_start,
    input logic i_wake_req,
    input logic i_quiesce_ack,
    input logic i_alarm,

    // Clock controller
    output logic o_occ_req,
    input  logic i_occ_grant,
    input  logic i_occ_held,
    input  logic i_occ_refused,

    // Collars
    output mem_req_t                 o_test_req,
    output logic      [NUM_MEMS-1:0] o_test_select,
    input  mem_data_t [NUM_MEMS-1:0] i_test_rdata,
    output repair_t                  o_repair     [NUM_MEMS],

    // Fuse box
    output logic       o_fuse_req,
    output fuse_addr_t o_fuse_addr,
    input  logic       i_fuse_valid,
    input  fuse_word_t i_fuse_rdata,

    // Interrupt, fault line and fault detection
    output logic                           o_irq,
    output logic                           o_fault,
    output logic       [MB_CHECK_BITS-1:0] o_parity_error,
    output fdm_mbist_t                     o_fdm_state
);

  // Register accesses of the TDR
  logic                                tdr_req_valid;
  mb_access_req_t                      tdr_req;
  logic                                tdr_rsp_valid;
  mb_access_rsp_t                      tdr_rsp;

  // Register file to the core
  logic                                start;
  logic                                stop;
  logic                                clear;
  mb_config_t                          run_config;
  algorithm_t                          user;
  mb_retention_t                       retention;
  mb_watchdog_t                        watchdog;
  mb_quiesce_t                         quiesce_timeout;
  logic                                irq_en;
  logic                                stage_write;
  mem_index_t                          stage_mem;
  repair_t                             stage_repair;
  logic           [MB_PARITY_BITS-1:0] regs_parity_error;

  // Core to the register file
  logic                                busy;
  logic                                started;
  logic                                start_event;
  logic                                done;
  logic                                fail;
  logic                                aborted;
  logic                                verify;
  logic                                refused;
  mem_index_t                          mem;
  mem_result_e                         result              [  NUM_MEMS];
  logic           [      NUM_MEMS-1:0] new_repair;
  logic           [      NUM_MEMS-1:0] overflow;
  fail_count_t                         count_run           [  NUM_MEMS];
  fail_count_t                         count_verify        [  NUM_MEMS];
  logic                                first_fail_valid;
  fail_word_t                          first_fail;
  logic                                first_fail_verify;
  fuse_status_e                        fuse_status;
  logic                                fuse_crc_error;
  fuse_word_t                          fuse_record         [FUSE_WORDS];
  logic           [      NUM_MEMS-1:0] staged_valid;
  logic                                repair_parity_error;
  logic                                stage_error;
  logic                                staged_error;
  logic                                initial_error;
  logic                                result_error;
  logic                                analysis_error;
  logic                                verify_select_error;
  logic                                seq_check_error;
  repair_t                             repair              [  NUM_MEMS];

  // Packed forms for the register file
  mb_mem_report_t [      NUM_MEMS-1:0] reports;
  fail_count_t    [      NUM_MEMS-1:0] count_run_packed;
  fail_count_t    [      NUM_MEMS-1:0] count_verify_packed;
  repair_t        [      NUM_MEMS-1:0] repair_packed;
  fuse_word_t     [    FUSE_WORDS-1:0] record_packed;
  logic                                unused_fail;
  logic                                unused_irq_en;

  // Register-access TDR
  sc_mbist_tdr u_tdr (
      .i_tck      (i_tck),
      .i_tap_reset(i_tap_reset),
      .i_select   (i_tdr_select),
      .i_capture  (i_tdr_capture),
      .i_shift    (i_tdr_shift),
      .i_update   (i_tdr_update),
      .i_si       (i_tdr_si),
      .o_so       (o_tdr_so),
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_req_valid(tdr_req_valid),
      .o_req      (tdr_req),
      .i_rsp_valid(tdr_rsp_valid),
      .i_rsp      (tdr_rsp)
  );

  // Register file
  sc_mbist_regs u_regs (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_req_valid          (i_req_valid),
      .i_req_enable         (i_req_enable),
      .i_req                (i_req),
      .o_rsp                (o_rsp),
      .i_tdr_req_valid      (tdr_req_valid),
      .i_tdr_req            (tdr_req),
      .o_tdr_rsp_valid      (tdr_rsp_valid),
      .o_tdr_rsp            (tdr_rsp),
      .o_start              (start),
      .o_stop               (stop),
      .o_clear              (clear),
      .o_config             (run_config),
      .o_user               (user),
      .o_retention          (retention),
      .o_watchdog           (watchdog),
      .o_quiesce_timeout    (quiesce_timeout),
      .o_irq_en             (irq_en),
      .o_stage_write        (stage_write),
      .o_stage_mem          (stage_mem),
      .o_stage_repair       (stage_repair),
      .i_busy               (busy),
      .i_start_event        (start_event),
      .i_started            (started),
      .i_done               (done),
      .i_aborted            (aborted),
      .i_verify             (verify),
      .i_mem                (mem),
      .i_alarm              (i_alarm),
      .i_refused            (refused),
      .i_reports            (reports),
      .i_fail_count         (count_run_packed),
      .i_verify_fail_count  (count_verify_packed),
      .i_first_fail_valid   (first_fail_valid),
      .i_first_fail         (first_fail),
      .i_first_fail_verify  (first_fail_verify),
      .i_repair             (repair_packed),
      .i_staged_valid       (staged_valid),
      .i_repair_parity_error(repair_parity_error),
      .i_fuse_status        (fuse_status),
      .i_fuse_crc_error     (fuse_crc_error),
      .i_fuse_record        (record_packed),
      .o_irq                (o_irq),
      .o_parity_error       (regs_parity_error),
      .o_stage_error        (stage_error),
      .o_fdm_state          (o_fdm_state.regs)
  );

  // Run control, sequencer, comparator, analyzer and fuse
  sc_mbist_core u_core (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_por_n              (i_por_n),
      .i_start              (start),
      .i_stop               (stop),
      .i_clear              (clear),
      .i_mem_select         (run_config.mem_select),
      .i_algorithm          (run_config.algorithm),
      .i_user               (user),
      .i_background         (run_config.background),
      .i_row_fast           (run_config.row_fast),
      .i_addr_down          (run_config.addr_down),
      .i_repair_en          (run_config.repair_en),
      .i_retention          (retention),
      .i_watchdog           (watchdog),
      .i_quiesce_timeout    (quiesce_timeout),
      .i_stage_write        (stage_write),
      .i_stage_mem          (stage_mem),
      .i_stage_repair       (stage_repair),
      .o_staged_valid       (staged_valid),
      .o_busy               (busy),
      .o_started            (started),
      .o_start_event        (start_event),
      .o_done               (done),
      .o_fail               (fail),
      .o_aborted            (aborted),
      .o_verify             (verify),
      .o_refused            (refused),
      .o_mem                (mem),
      .o_result             (result),
      .o_new_repair         (new_repair),
      .o_overflow           (overflow),
      .o_count_run          (count_run),
      .o_count_verify       (count_verify),
      .o_first_fail_valid   (first_fail_valid),
      .o_first_fail         (first_fail),
      .o_first_fail_verify  (first_fail_verify),
      .o_fuse_status        (fuse_status),
      .o_fuse_crc_error     (fuse_crc_error),
      .o_fuse_record        (fuse_record),
      .i_mbist_start        (i_mbist_start),
      .i_wake_req           (i_wake_req),
      .i_quiesce_ack        (i_quiesce_ack),
      .i_alarm              (i_alarm),
      .o_occ_req            (o_occ_req),
      .i_occ_grant          (i_occ_grant),
      .i_occ_held           (i_occ_held),
      .i_occ_refused        (i_occ_refused),
      .o_test_req           (o_test_req),
      .o_test_select        (o_test_select),
      .i_test_rdata         (i_test_rdata),
      .o_repair             (repair),
      .o_fuse_req           (o_fuse_req),
      .o_fuse_addr          (o_fuse_addr),
      .i_fuse_valid         (i_fuse_valid),
      .i_fuse_rdata         (i_fuse_rdata),
      .o_fault              (o_fault),
      .o_parity_error       (repair_parity_error),
      .o_staged_error       (staged_error),
      .o_initial_error      (initial_error),
      .o_result_error       (result_error),
      .o_analysis_error     (analysis_error),
      .o_verify_select_error(verify_select_error),
      .o_seq_check_error    (seq_check_error),
      .o_fdm_state          (o_fdm_state.core)
  );

  // Pack the per-memory status for the register file
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_report
    assign reports[m] = '{overflow: overflow[m], repaired: new_repair[m], result: result[m]};
    assign count_run_packed[m] = count_run[m];
    assign count_verify_packed[m] = count_verify[m];
    assign repair_packed[m] = repair[m];
  end

  for (genvar k = 0; k < FUSE_WORDS; k++) begin : g_record
    assign record_packed[k] = fuse_record[k];
  end

  // The register file derives STATUS.FAIL from the reports itself
  assign unused_fail = fail;
  assign unused_irq_en = irq_en;

  assign o_repair = repair;
  // Gather the checks for the fault detection
  always_comb begin
    o_parity_error                         = '0;
    o_parity_error[MB_PARITY_BITS-1:0]     = regs_parity_error;
    o_parity_error[MB_CHECK_REPAIR]        = repair_parity_error;
    o_parity_error[MB_CHECK_STAGED]        = staged_error;
    o_parity_error[MB_CHECK_STAGE_WRITE]   = stage_error;
    o_parity_error[MB_CHECK_INITIAL]       = initial_error;
    o_parity_error[MB_CHECK_VERIFY_SELECT] = verify_select_error;
    o_parity_error[MB_CHECK_SEQ]           = seq_check_error;
    o_parity_error[MB_CHECK_RESULT]        = result_error;
    o_parity_error[MB_CHECK_ANALYSIS]      = analysis_error;
  end

endmodule
