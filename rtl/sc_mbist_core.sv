// Memory BIST core: run control, sequencer, comparator, analyzer and fuse

module sc_mbist_core
  import sc_mbist_pkg::*;
  import sc_mbist_seq_pkg::*;
  import sc_mbist_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_por_n,

    // Register file: control and configuration
    input logic                             i_start,
    input logic                             i_stop,
    input logic                             i_clear,
    input logic        [      NUM_MEMS-1:0] i_mem_select,
    input algorithm_e                       i_algorithm,
    input algorithm_t                       i_user,
    input background_e                      i_background,
    input logic                             i_row_fast,
    input logic                             i_addr_down,
    input logic                             i_repair_en,
    input retention_t                       i_retention,
    input logic        [WATCHDOG_WIDTH-1:0] i_watchdog,
    input logic        [ TIMEOUT_WIDTH-1:0] i_quiesce_timeout,

    // Register file: staged repair words
    input  logic                      i_stage_write,
    input  mem_index_t                i_stage_mem,
    input  repair_t                   i_stage_repair,
    output logic       [NUM_MEMS-1:0] o_staged_valid,

    // Register file: status and results
    output logic                        o_busy,
    output logic                        o_started,
    output logic                        o_start_event,
    output logic                        o_done,
    output logic                        o_fail,
    output logic                        o_aborted,
    output logic                        o_verify,
    output logic                        o_refused,
    output mem_index_t                  o_mem,
    output mem_result_e                 o_result           [  NUM_MEMS],
    output logic         [NUM_MEMS-1:0] o_new_repair,
    output logic         [NUM_MEMS-1:0] o_overflow,
    output fail_count_t                 o_count_run        [  NUM_MEMS],
    output fail_count_t                 o_count_verify     [  NUM_MEMS],
    output logic                        o_first_fail_valid,
    output fail_word_t                  o_first_fail,
    output logic                        o_first_fail_verify,
    output fuse_status_e                o_fuse_status,
    output logic                        o_fuse_crc_error,
    output fuse_word_t                  o_fuse_record      [FUSE_WORDS],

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

    // Fault line and fault detection
    output logic            o_fault,
    output logic            o_parity_error,
    output logic            o_staged_error,
    output logic            o_initial_error,
    output logic            o_result_error,
    output logic            o_analysis_error,
    output logic            o_verify_select_error,
    output logic            o_seq_check_error,
    output fdm_mbist_core_t o_fdm_state
);

  // Run control
  logic                       seq_start;
  logic                       seq_abort;
  logic        [NUM_MEMS-1:0] seq_mem_select;
  logic                       seq_busy;
  logic                       seq_done;
  logic                       seq_mem_start;
  logic                       seq_mem_end;
  mem_index_t                 seq_mem;
  mem_req_t                   seq_req;
  logic        [NUM_MEMS-1:0] seq_select;
  logic                       expect_valid;
  expect_t                    expect_word;
  logic                       cmp_clear;
  logic                       cmp_idle;
  logic                       fail_valid;
  fail_word_t                 fail_word;
  fail_count_t [NUM_MEMS-1:0] fail_count;
  fail_count_t                fail_count_list  [NUM_MEMS];
  logic                       end_valid;
  mem_index_t                 end_mem;
  logic                       bira_clear;
  logic                       bira_enable;
  logic                       bira_run_end;
  logic        [NUM_MEMS-1:0] bira_overflow;
  logic        [NUM_MEMS-1:0] bira_new_spares;
  repair_t                    bira_repair      [NUM_MEMS];
  logic                       hold_path;
  mem_req_t                   test_req;
  logic                       apply_staged;
  logic                       soft_write;
  logic        [NUM_MEMS-1:0] soft_select;
  logic                       verify_run;
  repair_t                    repair           [NUM_MEMS];
  repair_t                    staged           [NUM_MEMS];
  repair_t                    unused_staged    [NUM_MEMS];
  logic                       unused_mem_start;
  fail_word_t                 unused_fail_word;

  // Run and verify sequence
  sc_mbist_ctl u_ctl (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_start              (i_start),
      .i_stop               (i_stop),
      .i_clear              (i_clear),
      .i_mem_select         (i_mem_select),
      .i_repair_en          (i_repair_en),
      .i_retention          (i_retention),
      .i_watchdog           (i_watchdog),
      .i_quiesce_timeout    (i_quiesce_timeout),
      .o_busy               (o_busy),
      .o_started            (o_started),
      .o_start_event        (o_start_event),
      .o_done               (o_done),
      .o_fail               (o_fail),
      .o_aborted            (o_aborted),
      .o_verify             (o_verify),
      .o_verify_run         (verify_run),
      .o_refused            (o_refused),
      .o_result             (o_result),
      .o_new_repair         (o_new_repair),
      .o_overflow           (o_overflow),
      .o_count_run          (o_count_run),
      .o_count_verify       (o_count_verify),
      .i_mbist_start        (i_mbist_start),
      .i_wake_req           (i_wake_req),
      .i_quiesce_ack        (i_quiesce_ack),
      .i_alarm              (i_alarm),
      .o_occ_req            (o_occ_req),
      .i_occ_grant          (i_occ_grant),
      .i_occ_held           (i_occ_held),
      .i_occ_refused        (i_occ_refused),
      .o_seq_start          (seq_start),
      .o_seq_abort          (seq_abort),
      .o_seq_mem_select     (seq_mem_select),
      .i_seq_busy           (seq_busy),
      .i_seq_done           (seq_done),
      .i_seq_mem_end        (seq_mem_end),
      .i_seq_mem            (seq_mem),
      .i_seq_req_enable     (seq_req.enable),
      .i_seq_select         (seq_select),
      .o_cmp_clear          (cmp_clear),
      .i_cmp_idle           (cmp_idle),
      .i_fail_valid         (fail_valid),
      .i_fail_mem           (fail_word.mem),
      .i_fail_count         (fail_count_list),
      .o_bira_clear         (bira_clear),
      .o_bira_enable        (bira_enable),
      .o_bira_run_end       (bira_run_end),
      .i_bira_overflow      (bira_overflow),
      .i_bira_new_spares    (bira_new_spares),
      .o_hold_path          (hold_path),
      .o_apply_staged       (apply_staged),
      .o_soft_write         (soft_write),
      .o_soft_select        (soft_select),
      .i_fuse_ready         (o_fuse_status != FUSE_READING),
      .i_fuse_crc_error     (o_fuse_crc_error),
      .o_select             (o_test_select),
      .o_fault              (o_fault),
      .o_verify_select_error(o_verify_select_error),
      .o_fdm_state          (o_fdm_state.ctl)
  );

  // March sequencer
  sc_mbist_seq u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (seq_start),
      .i_mem_select  (seq_mem_select),
      .i_algorithm   (i_algorithm),
      .i_user        (i_user),
      .i_background  (i_background),
      .i_row_fast    (i_row_fast),
      .i_addr_down   (i_addr_down),
      .i_retention   (i_retention),
      .i_abort       (seq_abort),
      .o_busy        (seq_busy),
      .o_done        (seq_done),
      .o_mem_start   (seq_mem_start),
      .o_mem_end     (seq_mem_end),
      .o_mem         (seq_mem),
      .o_req         (seq_req),
      .o_select      (seq_select),
      .o_expect_valid(expect_valid),
      .o_expect      (expect_word),
      .o_fdm_state   (o_fdm_state.seq),
      .o_check_error (o_seq_check_error)
  );

  // Read compare
  sc_mbist_cmp u_cmp (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (cmp_clear),
      .i_expect_valid    (expect_valid & hold_path),
      .i_expect          (expect_word),
      .i_end_valid       (seq_mem_end & hold_path),
      .i_end_mem         (seq_mem),
      .i_rdata           (i_test_rdata),
      .o_fail_valid      (fail_valid),
      .o_fail            (fail_word),
      .o_end_valid       (end_valid),
      .o_end_mem         (end_mem),
      .o_fail_count      (fail_count),
      .o_first_fail_valid(o_first_fail_valid),
      .o_first_fail      (o_first_fail),
      .o_idle            (cmp_idle)
  );

  // Redundancy analysis, one analyzer for the memories in turn
  sc_mbist_bira u_bira (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (bira_clear),
      .i_enable        (bira_enable),
      .i_select        (seq_mem_select),
      .i_run_end       (bira_run_end),
      .i_repair        (repair),
      .i_fail_valid    (fail_valid),
      .i_fail_mem      (fail_word.mem),
      .i_fail_row      (fail_word.row),
      .i_fail_mask     (fail_word.mask),
      .i_end_valid     (end_valid),
      .i_end_mem       (end_mem),
      .o_result_repair (bira_repair),
      .o_overflow      (bira_overflow),
      .o_new_spares    (bira_new_spares),
      .o_initial_error (o_initial_error),
      .o_result_error  (o_result_error),
      .o_analysis_error(o_analysis_error),
      .o_fdm_state     (o_fdm_state.bira)
  );

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_count
    assign fail_count_list[m] = fail_count[m];
  end

  // Fuse record and repair words
  sc_mbist_fuse u_fuse (
      .i_clk         (i_clk),
      .i_por_n       (i_por_n),
      .i_rst_n       (i_rst_n),
      .o_fuse_req    (o_fuse_req),
      .o_fuse_addr   (o_fuse_addr),
      .i_fuse_valid  (i_fuse_valid),
      .i_fuse_rdata  (i_fuse_rdata),
      .o_status      (o_fuse_status),
      .o_crc_error   (o_fuse_crc_error),
      .i_stage_write (i_stage_write),
      .i_stage_mem   (i_stage_mem),
      .i_stage_repair(i_stage_repair),
      .o_staged_valid(o_staged_valid),
      .o_staged      (staged),
      .o_staged_error(o_staged_error),
      .i_hold_path   (hold_path),
      .i_apply_staged(apply_staged),
      .i_soft_write  (soft_write),
      .i_soft_select (soft_select),
      .i_soft_repair (bira_repair),
      .o_repair      (repair),
      .o_parity_error(o_parity_error),
      .o_record      (o_fuse_record),
      .o_fdm_state   (o_fdm_state.fuse)
  );

  // The staged words are read back through the repair registers' pending bit only
  assign unused_staged = staged;
  assign unused_mem_start = seq_mem_start;
  assign unused_fail_word = fail_word;

  // Drive the collars and the status
  // A request in the cycle in which the path is lost is dropped, and so is
  // its compare, because the collars no longer take it
  always_comb begin
    test_req        = seq_req;
    test_req.enable = seq_req.enable & hold_path;
  end

  assign o_test_req = test_req;
  assign o_repair = repair;
  assign o_mem = seq_mem;
  assign o_first_fail_verify = verify_run;

endmodule
