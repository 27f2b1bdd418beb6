// Memory BIST run control

module sc_mbist_ctl
  import sc_mbist_pkg::*;
  import sc_mbist_seq_pkg::RETENTION_WIDTH;
  import sc_mbist_ctl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register file
    input  logic                              i_start,
    input  logic                              i_stop,
    input  logic                              i_clear,
    input  logic        [       NUM_MEMS-1:0] i_mem_select,
    input  logic                              i_repair_en,
    input  logic        [RETENTION_WIDTH-1:0] i_retention,
    input  logic        [ WATCHDOG_WIDTH-1:0] i_watchdog,
    input  logic        [  TIMEOUT_WIDTH-1:0] i_quiesce_timeout,
    output logic                              o_busy,
    output logic                              o_started,
    output logic                              o_start_event,
    output logic                              o_done,
    output logic                              o_fail,
    output logic                              o_aborted,
    output logic                              o_verify,
    output logic                              o_verify_run,
    output logic                              o_refused,
    output mem_result_e                       o_result         [NUM_MEMS],
    output logic        [       NUM_MEMS-1:0] o_new_repair,
    output logic        [       NUM_MEMS-1:0] o_overflow,
    output fail_count_t                       o_count_run      [NUM_MEMS],
    output fail_count_t                       o_count_verify   [NUM_MEMS],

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

    // Sequencer
    output logic                      o_seq_start,
    output logic                      o_seq_abort,
    output logic       [NUM_MEMS-1:0] o_seq_mem_select,
    input  logic                      i_seq_busy,
    input  logic                      i_seq_done,
    input  logic                      i_seq_mem_end,
    input  mem_index_t                i_seq_mem,
    input  logic                      i_seq_req_enable,
    input  logic       [NUM_MEMS-1:0] i_seq_select,

    // Comparator
    output logic        o_cmp_clear,
    input  logic        i_cmp_idle,
    input  logic        i_fail_valid,
    input  mem_index_t  i_fail_mem,
    input  fail_count_t i_fail_count[NUM_MEMS],

    // Redundancy analyzer and its result registers
    output logic                o_bira_clear,
    output logic                o_bira_enable,
    output logic                o_bira_run_end,
    input  logic [NUM_MEMS-1:0] i_bira_overflow,
    input  logic [NUM_MEMS-1:0] i_bira_new_spares,

    // Repair words
    output logic                o_hold_path,
    output logic                o_apply_staged,
    output logic                o_soft_write,
    output logic [NUM_MEMS-1:0] o_soft_select,
    input  logic                i_fuse_ready,
    input  logic                i_fuse_crc_error,

    // Collars
    output logic [NUM_MEMS-1:0] o_select,

    // Fault line and fault detection partitions
    output logic           o_fault,
    output logic           o_verify_select_error,
    output fdm_mbist_ctl_t o_fdm_state
);

  typedef logic [NUM_MEMS-1:0] mem_mask_t;

  // Run control
  ctl_state_e                             state_r;
  ctl_state_e                             state_nxt;
  logic                                   request_r;
  logic                                   request_nxt;
  logic                                   busy_r;
  logic                                   busy_nxt;
  logic                                   aborting_r;
  logic                                   aborting_nxt;
  logic                                   alarm_abort_r;
  logic                                   alarm_abort_nxt;
  logic                                   drain_r;
  logic                                   drain_nxt;
  logic                                   verify_r;
  logic                                   verify_nxt;
  logic                                   start_pulse_r;
  logic                                   start_pulse_nxt;
  // Held inverted, so that synthesis does not merge it with verify_r, which
  // is equal in every reachable state
  logic                                   soft_written_r;
  logic                                   soft_written_nxt;
  logic                                   done_r;
  logic                                   done_nxt;
  logic                                   refused_r;
  logic                                   refused_nxt;
  logic                                   started_r;
  logic                                   started_nxt;
  logic                                   mbist_start_prev_r;
  logic                                   fault_r;
  logic                                   fault_nxt;

  // Memories of the run
  mem_mask_t                              selected_r;
  mem_mask_t                              selected_nxt;
  mem_mask_t                              tested_r;
  mem_mask_t                              tested_nxt;
  mem_mask_t                              failed_r;
  mem_mask_t                              failed_nxt;
  mem_mask_t                              verify_select_r;
  mem_mask_t                              verify_select_nxt;
  logic                                   verify_select_write;
  logic                                   verify_select_parity_r;
  logic                                   verify_select_parity_nxt;
  result_set_t                            result_r;
  result_set_t                            result_nxt;
  mem_mask_t                              overflow_r;
  mem_mask_t                              overflow_nxt;
  fail_count_t                            count_run_r              [NUM_MEMS];
  fail_count_t                            count_run_nxt            [NUM_MEMS];

  // Timers
  logic        [       TIMEOUT_WIDTH-1:0] quiesce_count_r;
  logic        [       TIMEOUT_WIDTH-1:0] quiesce_count_nxt;
  logic        [WATCHDOG_COUNT_WIDTH-1:0] watchdog_count_r;
  logic        [WATCHDOG_COUNT_WIDTH-1:0] watchdog_count_nxt;
  logic        [WATCHDOG_COUNT_WIDTH-1:0] watchdog_limit;

  logic                                   start_event;
  logic                                   in_path;
  logic                                   in_test;
  logic                                   hold;
  logic                                   quiesce_timeout;
  logic                                   watchdog_hit;
  logic                                   path_lost;
  logic                                   abortable;
  logic                                   abort_event;
  logic                                   run_drained;
  mem_mask_t                              mem_end;
  mem_mask_t                              mem_fail;
  mem_mask_t                              overflow_now;
  mem_mask_t                              unrepairable;
  mem_mask_t                              need_repair;
  logic                                   go_soft;
  logic                                   any_fail_result;
  result_set_t                            final_result;

  // Decode run events
  assign start_event = i_start | (i_mbist_start & ~mbist_start_prev_r);
  assign in_path = (state_r == CTL_APPLY) | (state_r == CTL_RUN) | (state_r == CTL_SOFT) |
      (state_r == CTL_VERIFY);
  assign in_test = (state_r == CTL_RUN) | (state_r == CTL_VERIFY);
  assign hold = in_path & i_occ_grant & i_quiesce_ack;

  // A run aborted before its start has nothing to drain
  assign run_drained = (drain_r | aborting_r) & ~i_seq_busy & i_cmp_idle;

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_mem_event
    assign mem_end[m]  = i_seq_mem_end & (i_seq_mem == mem_index_t'(m));
    assign mem_fail[m] = i_fail_valid & (i_fail_mem == mem_index_t'(m));
  end

  // Detect the abort causes. The quiesce timeout also bounds the wait for
  // the fuse load, so that a silent fuse box cannot hold the path.
  assign quiesce_timeout = (state_r == CTL_QUIESCE) & (quiesce_count_r >= i_quiesce_timeout);
  assign watchdog_limit = WATCHDOG_COUNT_WIDTH'(i_watchdog) + WATCHDOG_COUNT_WIDTH'(i_retention);
  assign watchdog_hit = in_test & i_seq_busy & (watchdog_count_r >= watchdog_limit);
  assign path_lost = in_path & ~(i_occ_grant & i_quiesce_ack);
  assign abortable = (state_r == CTL_QUIESCE) | in_path;
  assign abort_event = abortable & ~aborting_r &
      (i_alarm | i_wake_req | i_stop | quiesce_timeout | watchdog_hit | path_lost);

  // Decide the soft repair after run 1 for each memory on its own, from its
  // result register. The analyzer is one cycle ahead of the latched overflow.
  assign overflow_now = overflow_r | i_bira_overflow;
  assign unrepairable = selected_r & failed_r & (overflow_now | ~i_bira_new_spares);
  assign need_repair = selected_r & failed_r & i_bira_new_spares & ~overflow_now;
  assign go_soft = i_repair_en & (need_repair != '0);

  // Give each memory its result at the end of the run. A FAIL is kept.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      final_result[m] = result_r[m];
      if (selected_r[m] && result_r[m] != MEM_FAIL) begin
        if (verify_r && verify_select_r[m]) begin
          final_result[m] = failed_r[m] ? MEM_FAIL : tested_r[m] ? MEM_REPAIRED : MEM_ABORTED_FAILS;
        end else if (failed_r[m]) begin
          final_result[m] = aborting_r ? MEM_ABORTED_FAILS : MEM_FAIL;
        end else if (tested_r[m]) begin
          final_result[m] = MEM_PASS;
        end else begin
          final_result[m] = MEM_ABORTED;
        end

        // Report no pass under the alarm, as the control state is suspect
        if (alarm_abort_r && final_result[m] == MEM_PASS) begin
          final_result[m] = MEM_ABORTED;
        end
        if (alarm_abort_r && final_result[m] == MEM_REPAIRED) begin
          final_result[m] = MEM_ABORTED_FAILS;
        end
      end
    end
  end

  // Sequence the run
  always_comb begin
    state_nxt           = state_r;
    request_nxt         = request_r;
    busy_nxt            = busy_r;
    aborting_nxt        = aborting_r | abort_event;
    alarm_abort_nxt     = alarm_abort_r | (abort_event & i_alarm);
    drain_nxt           = drain_r | (in_test & i_seq_done);
    verify_nxt          = verify_r;
    start_pulse_nxt     = 1'b0;
    soft_written_nxt    = ~soft_written_r;
    done_nxt            = 1'b0;
    started_nxt         = 1'b0;
    refused_nxt         = refused_r;
    selected_nxt        = selected_r;
    tested_nxt          = tested_r;
    failed_nxt          = failed_r;
    verify_select_nxt   = verify_select_r;
    verify_select_write = 1'b0;
    result_nxt          = result_r;
    overflow_nxt        = overflow_r;
    count_run_nxt       = count_run_r;
    quiesce_count_nxt   = quiesce_count_r;
    watchdog_count_nxt  = watchdog_count_r;

    // Track the memories under test
    if (in_test) begin
      tested_nxt = tested_r | mem_end;
      failed_nxt = failed_r | mem_fail;
    end

    // Latch FAIL at once: every sub-analyzer overflowed in run 1, or the
    // verify run failed. The result registers still show the last run in the
    // cycle of the analyzer's clear.
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      if (state_r == CTL_RUN && !start_pulse_r && selected_r[m] && i_bira_overflow[m]) begin
        overflow_nxt[m] = 1'b1;
        result_nxt[m]   = MEM_FAIL;
      end
      if (state_r == CTL_VERIFY && verify_select_r[m] && mem_fail[m]) begin
        result_nxt[m] = MEM_FAIL;
      end
    end

    // Count cycles without an operation while the sequencer runs
    if (!in_test || !i_seq_busy || i_seq_req_enable) begin
      watchdog_count_nxt = '0;
    end else if (!watchdog_hit) begin
      watchdog_count_nxt = watchdog_count_r + 1'b1;
    end

    unique case (state_r)
      // Clear busy and the path request while idle, so that a flip of either
      // can hold neither STATUS.BUSY nor the scan path
      CTL_IDLE: begin
        request_nxt = 1'b0;
        busy_nxt    = 1'b0;
        if (i_clear) begin
          refused_nxt         = 1'b0;
          aborting_nxt        = 1'b0;
          overflow_nxt        = '0;
          verify_nxt          = 1'b0;
          soft_written_nxt    = 1'b0;
          verify_select_nxt   = '0;
          verify_select_write = 1'b1;
          for (int unsigned m = 0; m < NUM_MEMS; m++) begin
            result_nxt[m]    = MEM_NOT_RUN;
            count_run_nxt[m] = '0;
          end
        end
        if (start_event && i_mem_select != '0) begin
          state_nxt           = CTL_QUIESCE;
          request_nxt         = 1'b1;
          busy_nxt            = 1'b1;
          started_nxt         = 1'b1;
          aborting_nxt        = 1'b0;
          alarm_abort_nxt     = 1'b0;
          drain_nxt           = 1'b0;
          verify_nxt          = 1'b0;
          soft_written_nxt    = 1'b0;
          refused_nxt         = 1'b0;
          selected_nxt        = i_mem_select;
          tested_nxt          = '0;
          failed_nxt          = '0;
          verify_select_nxt   = '0;
          verify_select_write = 1'b1;
          overflow_nxt        = '0;
          quiesce_count_nxt   = TIMEOUT_WIDTH'(1);
          for (int unsigned m = 0; m < NUM_MEMS; m++) begin
            result_nxt[m]    = MEM_NOT_RUN;
            count_run_nxt[m] = '0;
          end
        end
      end

      // Wait for the path and for the fuse load
      CTL_QUIESCE: begin
        if (quiesce_count_r != '1) begin
          quiesce_count_nxt = quiesce_count_r + 1'b1;
        end
        if (abort_event) begin
          state_nxt   = CTL_REPORT;
          request_nxt = 1'b0;
        end else if (i_occ_refused && !i_occ_grant) begin
          state_nxt   = CTL_RELEASE;
          request_nxt = 1'b0;
          refused_nxt = 1'b1;
        end else if (i_occ_grant && i_quiesce_ack && i_fuse_ready) begin
          state_nxt       = CTL_APPLY;
          start_pulse_nxt = 1'b1;
        end
      end

      // Staged repair words are applied in this cycle, run 1 starts in the next
      CTL_APPLY: begin
        if (abort_event) begin
          state_nxt   = CTL_REPORT;
          request_nxt = 1'b0;
        end else begin
          state_nxt       = CTL_RUN;
          start_pulse_nxt = 1'b1;
        end
      end

      // Run 1, then drain the reads in flight into the analyzers
      CTL_RUN: begin
        if (run_drained) begin
          drain_nxt = 1'b0;
          if (aborting_r || abort_event) begin
            state_nxt   = CTL_REPORT;
            request_nxt = 1'b0;
          end else if (go_soft) begin
            // An unrepairable memory is FAIL from here, so an abort of the
            // verify run cannot turn it into ABORTED WITH FAILS
            state_nxt           = CTL_SOFT;
            verify_select_nxt   = need_repair;
            verify_select_write = 1'b1;
            for (int unsigned m = 0; m < NUM_MEMS; m++) begin
              count_run_nxt[m] = i_fail_count[m];
              if (unrepairable[m]) begin
                result_nxt[m] = MEM_FAIL;
              end
            end
          end else begin
            state_nxt   = CTL_REPORT;
            request_nxt = 1'b0;
          end
        end
      end

      // Write the new repair words, then verify the repaired memories
      CTL_SOFT: begin
        if (abort_event) begin
          state_nxt   = CTL_REPORT;
          request_nxt = 1'b0;
        end else begin
          state_nxt        = CTL_VERIFY;
          verify_nxt       = 1'b1;
          soft_written_nxt = 1'b1;
          start_pulse_nxt  = 1'b1;
          tested_nxt       = tested_r & ~verify_select_r;
          failed_nxt       = failed_r & ~verify_select_r;
        end
      end

      CTL_VERIFY: begin
        if (run_drained) begin
          drain_nxt   = 1'b0;
          state_nxt   = CTL_REPORT;
          request_nxt = 1'b0;
        end
      end

      CTL_REPORT: begin
        state_nxt   = CTL_RELEASE;
        request_nxt = 1'b0;
        result_nxt  = final_result;
      end

      // Wait until the clock controller has handed the path back
      CTL_RELEASE: begin
        request_nxt = 1'b0;
        if (!i_occ_held) begin
          state_nxt = CTL_IDLE;
          busy_nxt  = 1'b0;
          done_nxt  = 1'b1;
        end
      end

      default: begin
        state_nxt   = CTL_IDLE;
        request_nxt = 1'b0;
        busy_nxt    = 1'b0;
      end
    endcase
  end

  // Drive the fault line from results, the fuse record and the alarm
  always_comb begin
    any_fail_result = 1'b0;
    for (int unsigned m = 0; m < NUM_MEMS; m++) begin
      if (result_r[m] == MEM_FAIL || result_r[m] == MEM_ABORTED_FAILS) begin
        any_fail_result = 1'b1;
      end
    end
  end

  assign fault_nxt = any_fail_result | i_fuse_crc_error | i_alarm;

  // Keep a parity bit over the verify selection, taken only when it is
  // written. A flip during the verify run would report a repaired memory
  // as PASS.
  assign verify_select_parity_nxt = verify_select_write ? ^verify_select_nxt :
      verify_select_parity_r;

  // Register the run control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r                <= CTL_IDLE;
      request_r              <= 1'b0;
      busy_r                 <= 1'b0;
      aborting_r             <= 1'b0;
      alarm_abort_r          <= 1'b0;
      drain_r                <= 1'b0;
      verify_r               <= 1'b0;
      start_pulse_r          <= 1'b0;
      soft_written_r         <= 1'b1;
      done_r                 <= 1'b0;
      refused_r              <= 1'b0;
      started_r              <= 1'b0;
      mbist_start_prev_r     <= 1'b1;
      fault_r                <= 1'b0;
      selected_r             <= '0;
      tested_r               <= '0;
      failed_r               <= '0;
      verify_select_r        <= '0;
      verify_select_parity_r <= 1'b0;
      overflow_r             <= '0;
      quiesce_count_r        <= '0;
      watchdog_count_r       <= '0;
      for (int unsigned m = 0; m < NUM_MEMS; m++) begin
        result_r[m]    <= MEM_NOT_RUN;
        count_run_r[m] <= '0;
      end
    end else begin
      state_r                <= state_nxt;
      request_r              <= request_nxt;
      busy_r                 <= busy_nxt;
      aborting_r             <= aborting_nxt;
      alarm_abort_r          <= alarm_abort_nxt;
      drain_r                <= drain_nxt;
      verify_r               <= verify_nxt;
      start_pulse_r          <= start_pulse_nxt;
      soft_written_r         <= ~soft_written_nxt;
      done_r                 <= done_nxt;
      refused_r              <= refused_nxt;
      started_r              <= started_nxt;
      mbist_start_prev_r     <= i_mbist_start;
      fault_r                <= fault_nxt;
      selected_r             <= selected_nxt;
      tested_r               <= tested_nxt;
      failed_r               <= failed_nxt;
      verify_select_r        <= verify_select_nxt;
      verify_select_parity_r <= verify_select_parity_nxt;
      result_r               <= result_nxt;
      overflow_r             <= overflow_nxt;
      quiesce_count_r        <= quiesce_count_nxt;
      watchdog_count_r       <= watchdog_count_nxt;
      count_run_r            <= count_run_nxt;
    end
  end

  // Drive the units of the run
  assign o_occ_req = request_r;
  assign o_hold_path = hold;
  assign o_apply_staged = (state_r == CTL_APPLY) & hold & ~abort_event;
  assign o_soft_write = (state_r == CTL_SOFT) & hold & ~abort_event;
  assign o_soft_select = verify_select_r;
  assign o_seq_start = start_pulse_r & in_test & ~aborting_r & ~abort_event;
  assign o_seq_abort = aborting_r | abort_event;
  assign o_seq_mem_select = verify_r ? verify_select_r : selected_r;
  assign o_cmp_clear = (start_pulse_r & in_test) | ((state_r == CTL_IDLE) & i_clear);
  assign o_bira_clear = start_pulse_r & (state_r == CTL_RUN);
  assign o_bira_enable = state_r == CTL_RUN;
  // Every marker of a run 1 that drained without an abort has reached the
  // analyzer, whatever aborts in this cycle
  assign o_bira_run_end = (state_r == CTL_RUN) & run_drained & ~aborting_r;

  // Test selects only while the path is held with the acknowledge
  assign o_select = i_seq_select & {NUM_MEMS{hold}};

  // Drive the status
  assign o_busy = busy_r;
  assign o_started = started_r;
  assign o_start_event = start_event;
  assign o_done = done_r;
  assign o_fail = any_fail_result;
  assign o_aborted = aborting_r;
  assign o_verify = verify_r & (state_r == CTL_VERIFY);
  assign o_verify_run = verify_r;
  assign o_refused = refused_r;
  assign o_overflow = overflow_r;
  assign o_new_repair = verify_select_r & {NUM_MEMS{~soft_written_r}};
  assign o_fault = fault_r;
  assign o_verify_select_error = verify_select_parity_r ^ (^verify_select_r);

  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_status
    assign o_result[m] = result_r[m];
    assign o_count_run[m] = verify_r ? count_run_r[m] : i_fail_count[m];
    assign o_count_verify[m] = verify_r ? i_fail_count[m] : '0;
  end

  // Expose the control flops
  assign o_fdm_state.run = '{
          state: state_r,
          request: request_r,
          busy: busy_r,
          aborting: aborting_r,
          alarm_abort: alarm_abort_r,
          drain: drain_r,
          verify: verify_r,
          start_pulse: start_pulse_r,
          soft_written: ~soft_written_r,
          done: done_r,
          refused: refused_r,
          started: started_r
      };
  assign o_fdm_state.mem = '{
          selected: selected_r,
          tested: tested_r,
          failed: failed_r,
          verify_select: verify_select_r
      };
  assign o_fdm_state.result = '{result: result_r, overflow: overflow_r};

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Check path ownership
  a_select_held :
  assert property (o_select != '0 |-> i_occ_grant && i_quiesce_ack && request_r)
  else $error("collar test select without the path and the acknowledge");

  a_repair_write_held :
  assert property (o_apply_staged || o_soft_write |-> o_hold_path)
  else $error("repair word write without the path");

  a_request_busy :
  assert property (request_r |-> busy_r && state_r != CTL_IDLE)
  else $error("path request while idle");

  a_test_owned :
  assert property (i_seq_req_enable |-> in_test)
  else $error("memory operation outside a run");

  // Check the results
  for (genvar m = 0; m < NUM_MEMS; m++) begin : g_result_check
    a_fail_kept :
    assert property (busy_r && result_r[m] == MEM_FAIL |=> result_r[m] == MEM_FAIL)
    else $error("FAIL of memory %0d changed during a run", m);

    a_overflow_fail :
    assert property (overflow_r[m] && busy_r |-> result_r[m] == MEM_FAIL)
    else $error("overflow of memory %0d without FAIL", m);
  end

  a_abort_quiet :
  assert property (aborting_r |-> !o_seq_start && !o_apply_staged && !o_soft_write)
  else $error("run step after an abort");

  a_verify_select_clean :
  assert property (verify_select_write |=> !o_verify_select_error)
  else $error("verify selection written out of step with its parity");

  a_soft_select_repaired :
  assert property (o_soft_write |-> o_soft_select != '0 && (o_soft_select & ~selected_r) == '0)
  else $error("soft repair without a selected memory to verify");

  // The soft repair writes only memories with new spares and no overflow
  a_soft_repairable :
  assert property (o_soft_write |-> (o_soft_select & (overflow_r | ~i_bira_new_spares)) == '0)
  else $error("soft repair of a memory without a repair");

  a_done_idle :
  assert property (done_r |-> !busy_r)
  else $error("done while a run is in progress");

  a_state_legal :
  assert property (state_r inside {CTL_IDLE, CTL_QUIESCE, CTL_APPLY, CTL_RUN, CTL_SOFT,
                                   CTL_VERIFY, CTL_REPORT, CTL_RELEASE})
  else $error("run control state is not a legal code");

  a_busy_state :
  assert property (busy_r == (state_r != CTL_IDLE))
  else $error("busy out of step with the run state");
`endif

endmodule
