// LBIST session sequencer

module sc_lbist_seq
  import sc_pkg::*;
  import sc_lbist_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register file
    input  logic                                i_start,
    input  logic                                i_stop,
    input  lbist_session_t                      i_sessions         [NUM_SESSIONS],
    input  lbist_timing_t                       i_timing,
    input  logic           [ TIMEOUT_WIDTH-1:0] i_quiesce_timeout,
    input  logic           [WATCHDOG_WIDTH-1:0] i_watchdog,
    input  logic                                i_diag_en,
    input  logic                                i_table_valid,
    input  session_index_t                      i_table_session,
    output logic                                o_busy,
    output logic                                o_started,
    output logic                                o_done,
    output logic                                o_report_write,
    output session_index_t                      o_report_session,
    output lbist_report_t                       o_report,
    output logic                                o_rerun,
    output session_index_t                      o_session,
    output lbist_state_e                        o_state,
    output logic           [ PATTERN_WIDTH-1:0] o_progress_patterns,
    output window_t                             o_progress_window,

    // Functional side
    input logic i_lbist_start,
    input logic i_wake_req,
    input logic i_quiesce_ack,
    input logic i_alarm,

    // Clock controller
    output logic                                  o_lbist_req,
    output capture_cfg_t                          o_capture_cfg,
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

    // Checkpoint table
    output logic                        o_ram_en,
    output logic [TABLE_ADDR_WIDTH-1:0] o_ram_addr,
    input  logic [      MISR_WIDTH-1:0] i_ram_rdata,

    // Fault detection partitions
    output sc_fdm_pkg::fdm_lb_seq_t o_fdm_state
);

  // An abort before the clock controller has taken the request waits this
  // many request cycles, so that a tie lost to the tester is refused and
  // flagged also when the run is aborted in it. An abort after it, or a
  // quiesce timeout, does not wait, as no acknowledge may be taken after it.
  localparam int unsigned REQUEST_SETTLE = 3;
  localparam int unsigned REQUEST_AGE_WIDTH = $clog2(REQUEST_SETTLE + 1);
  localparam logic [REQUEST_AGE_WIDTH-1:0] REQUEST_AGE_MAX = REQUEST_AGE_WIDTH'(REQUEST_SETTLE);
  localparam logic [TIMEOUT_WIDTH-1:0] QUIESCE_EDGE_FIRST = TIMEOUT_WIDTH'(1);

  // A new session waits this many cycles after the last shift, so that no
  // unload of the previous one reaches the MISR after the signature clear
  localparam int unsigned DRAIN_CYCLES = 4;
  localparam int unsigned DRAIN_WIDTH = $clog2(DRAIN_CYCLES + 1);

  // Signature compare in 16-bit slices, one register stage
  localparam int unsigned COMPARE_SLICE = 16;
  localparam int unsigned COMPARE_SLICES = MISR_WIDTH / COMPARE_SLICE;

  localparam session_index_t LAST_SESSION = session_index_t'(NUM_SESSIONS - 1);
  localparam int unsigned PENDING_WIDTH = 2;
  localparam logic [PENDING_WIDTH-1:0] PENDING_MAX = '1;
  localparam logic [PENDING_WIDTH-1:0] PENDING_ONE = 1;

  typedef logic [COMPARE_SLICES-1:0] compare_t;

  // Compare two signatures slice by slice
  function automatic compare_t compare_slices(input logic [MISR_WIDTH-1:0] a,
                                              input logic [MISR_WIDTH-1:0] b);
    compare_t equal;
    for (int unsigned k = 0; k < COMPARE_SLICES; k++) begin
      equal[k] = a[k*COMPARE_SLICE+:COMPARE_SLICE] == b[k*COMPARE_SLICE+:COMPARE_SLICE];
    end
    return equal;
  endfunction

  // Build a report
  function automatic lbist_report_t make_report(input lbist_result_e result,
                                                input lbist_cause_e cause, input lbist_diag_e diag,
                                                input window_t window);
    lbist_report_t report;
    report.result = result;
    report.cause  = cause;
    report.diag   = diag;
    report.window = window;
    return report;
  endfunction

  // Run control
  lbist_state_e                           state_r;
  lbist_state_e                           state_nxt;
  logic                                   busy_r;
  logic                                   busy_nxt;
  logic                                   started_r;
  logic                                   started_nxt;
  logic                                   done_r;
  logic                                   done_nxt;
  logic                                   lbist_start_prev_r;
  logic                                   request_r;
  logic                                   request_nxt;
  logic                                   requested_r;
  logic                                   requested_nxt;
  logic                                   refused_seen_r;
  logic                                   refused_seen_nxt;
  logic                                   owned_r;
  logic                                   owned_nxt;
  logic           [REQUEST_AGE_WIDTH-1:0] request_age_r;
  logic           [REQUEST_AGE_WIDTH-1:0] request_age_nxt;
  logic           [    TIMEOUT_WIDTH-1:0] quiesce_edge_r;
  logic           [    TIMEOUT_WIDTH-1:0] quiesce_edge_nxt;
  logic                                   ack_seen_r;
  logic                                   ack_seen_nxt;
  logic           [   WATCHDOG_WIDTH-1:0] watchdog_count_r;
  logic           [   WATCHDOG_WIDTH-1:0] watchdog_count_nxt;
  logic                                   abort_pending_r;
  logic                                   abort_pending_nxt;
  lbist_cause_e                           cause_r;
  lbist_cause_e                           cause_nxt;

  // Session control
  session_index_t                         session_r;
  session_index_t                         session_nxt;
  logic                                   session_started_r;
  logic                                   session_started_nxt;
  logic                                   rerun_r;
  logic                                   rerun_nxt;
  logic                                   session_failed_r;
  logic                                   session_failed_nxt;
  logic                                   session_ended_r;
  logic                                   session_ended_nxt;
  session_index_t                         report_index_r;
  session_index_t                         report_index_nxt;
  logic                                   report_write_r;
  logic                                   report_write_nxt;
  session_index_t                         report_session_r;
  session_index_t                         report_session_nxt;
  lbist_report_t                          report_r;
  lbist_report_t                          report_nxt;
  logic                                   seed_load_r;
  logic                                   seed_load_nxt;
  logic                                   mask_write_r;
  logic                                   mask_write_nxt;
  logic                                   clear_signature_r;
  logic                                   clear_signature_nxt;
  logic                                   capture_start_r;
  logic                                   capture_start_nxt;
  logic                                   capture_pending_r;
  logic                                   capture_pending_nxt;
  logic           [    PATTERN_WIDTH-1:0] capture_count_r;
  logic           [    PATTERN_WIDTH-1:0] capture_count_nxt;
  logic           [    PENDING_WIDTH-1:0] unload_pending_r;
  logic           [    PENDING_WIDTH-1:0] unload_pending_nxt;
  logic           [      DRAIN_WIDTH-1:0] drain_r;
  logic           [      DRAIN_WIDTH-1:0] drain_nxt;

  // Load side
  logic                                   load_active_r;
  logic                                   load_active_nxt;
  len_t                                   load_index_r;
  len_t                                   load_index_nxt;
  logic           [    PATTERN_WIDTH-1:0] load_pattern_r;
  logic           [    PATTERN_WIDTH-1:0] load_pattern_nxt;
  logic                                   load_flush_r;
  logic                                   load_flush_nxt;
  logic                                   load_response_r;
  logic                                   load_response_nxt;
  logic                                   chain_valid_r;
  logic                                   chain_valid_nxt;
  slice_t                                 chain_r;
  len_t                                   chain_index_r;
  logic                                   chain_last_r;
  logic                                   chain_last_nxt;
  logic                                   chain_response_r;
  logic                                   chain_response_nxt;

  // Checkpoints and signature compare
  window_t                                window_r;
  window_t                                window_nxt;
  logic                                   ram_en_r;
  logic                                   ram_en_nxt;
  window_t                                ram_addr_r;
  window_t                                ram_addr_nxt;
  logic                                   table_read_r;
  logic                                   table_equal_valid_r;
  compare_t                               table_equal_r;
  logic                                   final_sample_r;
  logic                                   final_sample_nxt;
  logic                                   final_equal_valid_r;
  logic                                   final_equal_valid_nxt;
  compare_t                               final_equal_r;

  // Decoded conditions
  lbist_session_t                         session;
  len_t                                   last_index;
  window_t                                last_window;
  logic           [     NUM_SESSIONS-1:0] enabled;
  logic           [     NUM_SESSIONS-1:0] candidates;
  logic                                   candidate_found;
  session_index_t                         candidate;
  logic                                   start_event;
  logic                                   path_ours;
  logic                                   holder_ours;
  logic                                   withdraw_now;
  logic                                   in_session;
  logic                                   abortable;
  logic                                   request_settled;
  logic                                   quiesce_sample;
  logic                                   quiesce_timeout;
  logic                                   ack_lost;
  logic                                   watchdog_hit;
  logic                                   path_lost;
  logic                                   abort_event;
  lbist_cause_e                           abort_cause;
  logic                                   abort_any;
  lbist_result_e                          abort_result;
  logic                                   quiet;
  logic                                   shifted;
  logic                                   shifted_last;
  logic                                   prime_now;
  logic                                   load_start_ok;
  logic                                   load_go;
  logic                                   table_busy;
  logic                                   table_mismatch;
  logic                                   final_ready;
  logic                                   final_match;
  logic                                   flush_unload_done;
  logic                                   checkpoint_compare;
  logic                                   diag_go;
  logic                                   seed_enter;
  logic                                   report_here;

  // Decode the running session
  assign session = i_sessions[session_r];
  assign last_index = session.chain_len - 1'b1;
  assign last_window = session.patterns_m1[PATTERN_WIDTH-1-:TABLE_ADDR_WIDTH];

  // Pick the next enabled session
  always_comb begin
    candidate_found = 1'b0;
    candidate       = '0;
    for (int unsigned s = 0; s < NUM_SESSIONS; s++) begin
      enabled[s]    = i_sessions[s].enable;
      candidates[s] = enabled[s] & (~session_started_r | (session_index_t'(s) > session_r));
    end
    for (int s = NUM_SESSIONS - 1; s >= 0; s--) begin
      if (candidates[s]) begin
        candidate_found = 1'b1;
        candidate       = session_index_t'(s);
      end
    end
  end

  // Decode run events
  assign start_event = i_start | (i_lbist_start & ~lbist_start_prev_r);
  assign path_ours = i_path_ready & (i_owner == OWNER_LBIST);
  assign holder_ours = i_holder == OWNER_LBIST;
  assign in_session = (state_r == LB_ST_SEED) | (state_r == LB_ST_SHIFT) |
      (state_r == LB_ST_CAPTURE) | (state_r == LB_ST_FLUSH) | (state_r == LB_ST_COMPARE);
  assign abortable = (state_r == LB_ST_QUIESCE) | (state_r == LB_ST_NEXT) | in_session;
  assign request_settled = request_age_r == REQUEST_AGE_MAX;

  // Mark the edges at which the clock controller holds o_quiesce_req for this
  // run. The holder tells it apart from a request of the tester, which wins a
  // tie and is refused only one cycle later.
  assign quiesce_sample = requested_r & holder_ours;

  // Detect the abort causes
  assign quiesce_timeout = (state_r == LB_ST_QUIESCE) & quiesce_sample & ~ack_seen_r &
      ~i_quiesce_ack & (quiesce_edge_r >= i_quiesce_timeout);
  assign ack_lost = (state_r == LB_ST_QUIESCE) & ack_seen_r & ~path_ours & ~i_quiesce_ack;
  assign watchdog_hit = in_session & (watchdog_count_r == i_watchdog);
  assign path_lost = owned_r & ~path_ours & ((state_r == LB_ST_NEXT) | in_session);

  always_comb begin
    abort_event = abortable;
    abort_cause = CAUSE_NONE;
    if (i_alarm) begin
      abort_cause = CAUSE_ALARM;
    end else if ((state_r == LB_ST_QUIESCE) && requested_r && i_lbist_refused) begin
      abort_cause = CAUSE_REFUSED;
    end else if (i_wake_req) begin
      abort_cause = CAUSE_WAKE;
    end else if (i_stop) begin
      abort_cause = CAUSE_STOP;
    end else if (watchdog_hit) begin
      abort_cause = CAUSE_WATCHDOG;
    end else if (quiesce_timeout || ack_lost || path_lost) begin
      abort_cause = CAUSE_QUIESCE;
    end else begin
      abort_event = 1'b0;
    end
  end

  assign abort_any = abort_pending_r | abort_event;
  assign abort_result = (cause_r == CAUSE_ALARM) ? RES_FAIL : RES_ABORTED;

  // Withdraw the request in the cycle of a wake, stop or alarm once the clock
  // controller holds it, so that an acknowledge of the same cycle raises no
  // scan enable
  assign withdraw_now = (state_r == LB_ST_QUIESCE) & request_r & holder_ours &
      (abort_pending_r | i_alarm | i_wake_req | i_stop);

  // Decode the load and shift handshake
  assign shifted = chain_valid_r & i_shift_pulse;
  assign shifted_last = shifted & chain_last_r;
  assign prime_now = (state_r == LB_ST_SEED) & ~seed_load_r;
  assign load_start_ok = prime_now | ((state_r == LB_ST_CAPTURE) & i_capture_done);
  assign quiet = ~capture_pending_r & ~chain_valid_r & (drain_r == '0);

  // Decode the compares
  assign table_busy = ram_en_r | table_read_r | table_equal_valid_r;
  assign table_mismatch = rerun_r & in_session & table_equal_valid_r & ~(&table_equal_r);
  assign final_ready = (state_r == LB_ST_COMPARE) & final_equal_valid_r & ~table_busy;
  assign final_match = &final_equal_r;
  assign flush_unload_done = (state_r == LB_ST_COMPARE) & i_misr_unload_done &
      (unload_pending_r == PENDING_ONE);
  assign checkpoint_compare = i_checkpoint_valid & rerun_r & in_session & ~table_mismatch &
      (window_r != last_window);
  assign diag_go = i_diag_en & i_table_valid & (i_table_session == session_r);

  // Issue the next slice while the chain register is free
  assign load_go = load_active_r & ~abort_any & ~table_mismatch & (~chain_valid_r | shifted) &
      ((load_index_r != '0) ? ((state_r == LB_ST_SHIFT) | (state_r == LB_ST_FLUSH)) :
                              load_start_ok);

  // Sequence the run
  always_comb begin
    state_nxt           = state_r;
    busy_nxt            = busy_r;
    started_nxt         = 1'b0;
    done_nxt            = 1'b0;
    request_nxt         = request_r;
    requested_nxt       = requested_r;
    refused_seen_nxt    = refused_seen_r;
    owned_nxt           = owned_r;
    request_age_nxt     = request_age_r;
    quiesce_edge_nxt    = quiesce_edge_r;
    ack_seen_nxt        = ack_seen_r;
    watchdog_count_nxt  = watchdog_count_r;
    abort_pending_nxt   = abort_pending_r | abort_event;
    cause_nxt           = cause_r;
    session_nxt         = session_r;
    session_started_nxt = session_started_r;
    rerun_nxt           = rerun_r;
    session_failed_nxt  = session_failed_r;
    session_ended_nxt   = session_ended_r;
    report_index_nxt    = report_index_r;
    report_write_nxt    = 1'b0;
    report_session_nxt  = report_session_r;
    report_nxt          = report_r;
    seed_load_nxt       = 1'b0;
    mask_write_nxt      = 1'b0;
    clear_signature_nxt = 1'b0;
    capture_start_nxt   = 1'b0;
    capture_count_nxt   = capture_count_r;
    final_sample_nxt    = 1'b0;
    seed_enter          = 1'b0;
    report_here         = 1'b0;

    // Keep the first cause of an abort
    if (!abort_pending_r && abort_event) begin
      cause_nxt = abort_cause;
    end
    // Note a refusal also after a quiesce timeout, which can withdraw the
    // request before the refusal of a tie lost to the tester arrives
    if (requested_r && i_lbist_refused) begin
      refused_seen_nxt = 1'b1;
    end
    if (in_session) begin
      watchdog_count_nxt = watchdog_count_r + 1'b1;
    end

    unique case (state_r)
      LB_ST_IDLE: begin
        if (start_event) begin
          state_nxt           = LB_ST_QUIESCE;
          busy_nxt            = 1'b1;
          started_nxt         = 1'b1;
          requested_nxt       = 1'b0;
          refused_seen_nxt    = 1'b0;
          owned_nxt           = 1'b0;
          request_age_nxt     = '0;
          quiesce_edge_nxt    = QUIESCE_EDGE_FIRST;
          ack_seen_nxt        = 1'b0;
          abort_pending_nxt   = 1'b0;
          cause_nxt           = CAUSE_NONE;
          session_nxt         = '0;
          session_started_nxt = 1'b0;
          rerun_nxt           = 1'b0;
          session_failed_nxt  = 1'b0;
          session_ended_nxt   = 1'b0;
        end
      end

      // Check the start conditions in the cycle after the start, so that a
      // descriptor written in the cycle of the start is used
      LB_ST_QUIESCE: begin
        if (!requested_r) begin
          if (abort_any) begin
            state_nxt        = LB_ST_REPORT;
            report_index_nxt = '0;
          end else if (enabled == '0) begin
            state_nxt = LB_ST_RELEASE;
          end else begin
            request_nxt   = 1'b1;
            requested_nxt = 1'b1;
          end
        end else begin
          // Count the request cycles and the quiesce edges
          if (!request_settled) begin
            request_age_nxt = request_age_r + 1'b1;
          end
          if (quiesce_sample && quiesce_edge_r != '1) begin
            quiesce_edge_nxt = quiesce_edge_r + 1'b1;
          end
          if (quiesce_sample && i_quiesce_ack) begin
            ack_seen_nxt = 1'b1;
          end

          if (abort_any && (request_settled || quiesce_timeout || holder_ours)) begin
            state_nxt        = LB_ST_REPORT;
            request_nxt      = 1'b0;
            report_index_nxt = '0;
          end else if (path_ours && !abort_any) begin
            state_nxt = LB_ST_NEXT;
            owned_nxt = 1'b1;
          end
        end
      end

      // Start the next enabled session once the previous one has drained
      LB_ST_NEXT: begin
        if (abort_any) begin
          state_nxt        = LB_ST_REPORT;
          request_nxt      = 1'b0;
          owned_nxt        = 1'b0;
          report_index_nxt = session_started_r ? session_r : '0;
        end else if (quiet) begin
          if (candidate_found) begin
            seed_enter          = 1'b1;
            session_nxt         = candidate;
            session_started_nxt = 1'b1;
            rerun_nxt           = 1'b0;
            session_failed_nxt  = 1'b0;
            session_ended_nxt   = 1'b0;
            report_write_nxt    = 1'b1;
            report_session_nxt  = candidate;
            report_nxt          = make_report(RES_RUNNING, CAUSE_NONE, DIAG_NONE, '0);
          end else begin
            state_nxt   = LB_ST_RELEASE;
            request_nxt = 1'b0;
            owned_nxt   = 1'b0;
          end
        end
      end

      LB_ST_SEED, LB_ST_SHIFT, LB_ST_CAPTURE, LB_ST_FLUSH, LB_ST_COMPARE: begin
        // Track the load and the capture window
        if (state_r == LB_ST_SEED && prime_now) begin
          state_nxt = LB_ST_SHIFT;
        end
        if (state_r == LB_ST_SHIFT && shifted_last) begin
          state_nxt         = LB_ST_CAPTURE;
          capture_start_nxt = ~abort_any & ~table_mismatch;
        end
        if (state_r == LB_ST_CAPTURE && i_capture_done) begin
          state_nxt = (capture_count_r == session.patterns_m1) ? LB_ST_FLUSH : LB_ST_SHIFT;
        end
        if (state_r == LB_ST_FLUSH && shifted_last) begin
          state_nxt = LB_ST_COMPARE;
        end
        if (flush_unload_done) begin
          final_sample_nxt = 1'b1;
        end

        // Report a decision, then take a pending abort in the next state
        if (table_mismatch) begin
          state_nxt          = LB_ST_NEXT;
          rerun_nxt          = 1'b0;
          session_failed_nxt = 1'b0;
          session_ended_nxt  = 1'b1;
          report_write_nxt   = 1'b1;
          report_session_nxt = session_r;
          report_nxt         = make_report(RES_FAIL, CAUSE_MISMATCH, DIAG_FOUND, ram_addr_r);
        end else if (final_ready) begin
          state_nxt          = LB_ST_NEXT;
          report_write_nxt   = 1'b1;
          report_session_nxt = session_r;
          if (rerun_r) begin
            rerun_nxt = 1'b0;
            session_failed_nxt = 1'b0;
            session_ended_nxt = 1'b1;
            report_nxt = final_match ? make_report(RES_FAIL, CAUSE_MISMATCH, DIAG_NOT_REPRODUCED, '0
                ) : make_report(RES_FAIL, CAUSE_MISMATCH, DIAG_FOUND, last_window);
          end else if (final_match) begin
            session_ended_nxt = 1'b1;
            report_nxt        = make_report(RES_PASS, CAUSE_NONE, DIAG_NONE, '0);
          end else begin
            report_nxt = make_report(RES_FAIL, CAUSE_MISMATCH, DIAG_NONE, '0);
            if (diag_go) begin
              session_failed_nxt = 1'b1;
              if (!abort_any) begin
                seed_enter = 1'b1;
                rerun_nxt  = 1'b1;
              end
            end else begin
              session_ended_nxt = 1'b1;
            end
          end
        end else if (abort_any) begin
          state_nxt         = LB_ST_REPORT;
          request_nxt       = 1'b0;
          owned_nxt         = 1'b0;
          capture_start_nxt = 1'b0;
          report_index_nxt  = session_r;
        end
      end

      // Give every session that has not ended the abort result, one per cycle
      LB_ST_REPORT: begin
        report_session_nxt = report_index_r;
        if (session_started_r && report_index_r == session_r) begin
          if (session_failed_r) begin
            report_here = 1'b1;
            report_nxt  = make_report(RES_FAIL, CAUSE_MISMATCH, DIAG_UNKNOWN, '0);
          end else if (!session_ended_r) begin
            report_here = 1'b1;
            report_nxt  = make_report(abort_result, cause_r, DIAG_NONE, '0);
          end
        end else if (enabled[report_index_r]) begin
          report_here = 1'b1;
          report_nxt  = make_report(abort_result, cause_r, DIAG_NONE, '0);
        end
        report_write_nxt = report_here;
        if (report_index_r == LAST_SESSION) begin
          state_nxt = LB_ST_RELEASE;
        end else begin
          report_index_nxt = report_index_r + 1'b1;
        end
        rerun_nxt          = 1'b0;
        session_failed_nxt = 1'b0;
      end

      // Wait for the clock controller to hand the path back. A refused or
      // never raised request left it with another owner or idle, which the
      // holder must confirm, so that one flipped flag cannot end the run
      // inside the CUT reset sequence. The tester gets the path only after
      // the release, and its holder code is two flips away from ours.
      LB_ST_RELEASE: begin
        request_nxt = 1'b0;
        owned_nxt   = 1'b0;
        if (i_occ_idle || (i_holder == OWNER_ATE) ||
            ((!requested_r || refused_seen_r) && !holder_ours)) begin
          state_nxt = LB_ST_IDLE;
          busy_nxt  = 1'b0;
          done_nxt  = 1'b1;
        end
      end

      default: begin
        state_nxt   = LB_ST_IDLE;
        busy_nxt    = 1'b0;
        request_nxt = 1'b0;
        owned_nxt   = 1'b0;
      end
    endcase

    // Count every capture that completes, also one that a stop or an abort
    // lets finish after the run has left the capture state
    if (capture_pending_r && i_capture_done) begin
      capture_count_nxt = capture_count_r + 1'b1;
    end

    // Load the seed, clear the signature and write the mask of a session
    if (seed_enter) begin
      state_nxt           = LB_ST_SEED;
      seed_load_nxt       = 1'b1;
      mask_write_nxt      = 1'b1;
      clear_signature_nxt = 1'b1;
      watchdog_count_nxt  = '0;
      capture_count_nxt   = '0;
    end
  end

  // Count the unloads that end with a response until the MISR has taken them
  always_comb begin
    unload_pending_nxt = unload_pending_r;
    if (state_r == LB_ST_IDLE) begin
      unload_pending_nxt = '0;
    end else if (shifted_last && chain_response_r && !i_misr_unload_done) begin
      if (unload_pending_r != PENDING_MAX) unload_pending_nxt = unload_pending_r + 1'b1;
    end else if (!(shifted_last && chain_response_r) && i_misr_unload_done) begin
      if (unload_pending_r != '0) unload_pending_nxt = unload_pending_r - 1'b1;
    end
  end

  // Track the capture window and the unload drain
  assign capture_pending_nxt = (state_r != LB_ST_IDLE) &
      (capture_start_nxt | (capture_pending_r & ~i_capture_done));
  assign drain_nxt = (chain_valid_r | i_shift_pulse) ? DRAIN_WIDTH'(DRAIN_CYCLES) :
      (drain_r != '0) ? drain_r - 1'b1 : drain_r;

  // Count slices, patterns and the flush of the load
  always_comb begin
    load_active_nxt    = load_active_r;
    load_index_nxt     = load_index_r;
    load_pattern_nxt   = load_pattern_r;
    load_flush_nxt     = load_flush_r;
    load_response_nxt  = load_response_r;
    chain_valid_nxt    = chain_valid_r;
    chain_last_nxt     = chain_last_r;
    chain_response_nxt = chain_response_r;

    if (seed_enter) begin
      load_active_nxt   = 1'b1;
      load_index_nxt    = '0;
      load_pattern_nxt  = '0;
      load_flush_nxt    = 1'b0;
      load_response_nxt = 1'b0;
    end else if (load_go) begin
      chain_valid_nxt    = 1'b1;
      chain_last_nxt     = load_index_r == last_index;
      chain_response_nxt = load_response_r;
      if (load_index_r == last_index) begin
        load_index_nxt    = '0;
        load_response_nxt = 1'b1;
        if (load_flush_r) begin
          load_active_nxt = 1'b0;
        end else if (load_pattern_r == session.patterns_m1) begin
          load_flush_nxt = 1'b1;
        end else begin
          load_pattern_nxt = load_pattern_r + 1'b1;
        end
      end else begin
        load_index_nxt = load_index_r + 1'b1;
      end
    end else if (shifted) begin
      chain_valid_nxt = 1'b0;
    end

    // Withdraw the slice on an abort or a stop. A shift already granted for
    // it still happens, so the data stay and the unload is marked empty.
    if ((abort_any || table_mismatch || !in_session) && !seed_enter) begin
      load_active_nxt = 1'b0;
      if (!load_go) begin
        chain_valid_nxt    = 1'b0;
        chain_last_nxt     = 1'b0;
        chain_response_nxt = 1'b0;
      end
    end
  end

  // Count checkpoints and read the table entry of each one in the re-run
  always_comb begin
    window_nxt   = window_r;
    ram_en_nxt   = 1'b0;
    ram_addr_nxt = ram_addr_r;
    if (seed_enter) begin
      window_nxt = '0;
    end else if (i_checkpoint_valid && in_session && window_r != last_window) begin
      window_nxt = window_r + 1'b1;
    end
    if (checkpoint_compare) begin
      ram_en_nxt   = 1'b1;
      ram_addr_nxt = window_r;
    end
  end

  // Hold the final compare until the decision takes it
  assign final_equal_valid_nxt = ~seed_enter & in_session & (final_sample_r |
      (final_equal_valid_r & ~final_ready));

  // Register the run control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r             <= LB_ST_IDLE;
      busy_r              <= 1'b0;
      started_r           <= 1'b0;
      done_r              <= 1'b0;
      lbist_start_prev_r  <= 1'b1;
      request_r           <= 1'b0;
      requested_r         <= 1'b0;
      refused_seen_r      <= 1'b0;
      owned_r             <= 1'b0;
      request_age_r       <= '0;
      quiesce_edge_r      <= QUIESCE_EDGE_FIRST;
      ack_seen_r          <= 1'b0;
      watchdog_count_r    <= '0;
      abort_pending_r     <= 1'b0;
      cause_r             <= CAUSE_NONE;
      session_r           <= '0;
      session_started_r   <= 1'b0;
      rerun_r             <= 1'b0;
      session_failed_r    <= 1'b0;
      session_ended_r     <= 1'b0;
      report_index_r      <= '0;
      report_write_r      <= 1'b0;
      report_session_r    <= '0;
      report_r            <= REPORT_RESET;
      seed_load_r         <= 1'b0;
      mask_write_r        <= 1'b0;
      clear_signature_r   <= 1'b0;
      capture_start_r     <= 1'b0;
      capture_pending_r   <= 1'b0;
      capture_count_r     <= '0;
      unload_pending_r    <= '0;
      drain_r             <= '0;
      final_sample_r      <= 1'b0;
      final_equal_valid_r <= 1'b0;
    end else begin
      state_r             <= state_nxt;
      busy_r              <= busy_nxt;
      started_r           <= started_nxt;
      done_r              <= done_nxt;
      lbist_start_prev_r  <= i_lbist_start;
      request_r           <= request_nxt;
      requested_r         <= requested_nxt;
      refused_seen_r      <= refused_seen_nxt;
      owned_r             <= owned_nxt;
      request_age_r       <= request_age_nxt;
      quiesce_edge_r      <= quiesce_edge_nxt;
      ack_seen_r          <= ack_seen_nxt;
      watchdog_count_r    <= watchdog_count_nxt;
      abort_pending_r     <= (state_nxt == LB_ST_IDLE) ? 1'b0 : abort_pending_nxt;
      cause_r             <= cause_nxt;
      session_r           <= session_nxt;
      session_started_r   <= session_started_nxt;
      rerun_r             <= rerun_nxt;
      session_failed_r    <= session_failed_nxt;
      session_ended_r     <= session_ended_nxt;
      report_index_r      <= report_index_nxt;
      report_write_r      <= report_write_nxt;
      report_session_r    <= report_session_nxt;
      report_r            <= report_nxt;
      seed_load_r         <= seed_load_nxt;
      mask_write_r        <= mask_write_nxt;
      clear_signature_r   <= clear_signature_nxt;
      capture_start_r     <= capture_start_nxt;
      capture_pending_r   <= capture_pending_nxt;
      capture_count_r     <= capture_count_nxt;
      unload_pending_r    <= unload_pending_nxt;
      drain_r             <= drain_nxt;
      final_sample_r      <= final_sample_nxt;
      final_equal_valid_r <= final_equal_valid_nxt;
    end
  end

  // Register the load side
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_active_r    <= 1'b0;
      load_index_r     <= '0;
      load_pattern_r   <= '0;
      load_flush_r     <= 1'b0;
      load_response_r  <= 1'b0;
      chain_valid_r    <= 1'b0;
      chain_r          <= '0;
      chain_index_r    <= '0;
      chain_last_r     <= 1'b0;
      chain_response_r <= 1'b0;
    end else begin
      load_active_r    <= load_active_nxt;
      load_index_r     <= load_index_nxt;
      load_pattern_r   <= load_pattern_nxt;
      load_flush_r     <= load_flush_nxt;
      load_response_r  <= load_response_nxt;
      chain_valid_r    <= chain_valid_nxt;
      chain_last_r     <= chain_last_nxt;
      chain_response_r <= chain_response_nxt;
      if (load_go) begin
        chain_r       <= i_ring_slice;
        chain_index_r <= load_index_r;
      end
    end
  end

  // Register the checkpoint and final compares
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r            <= '0;
      ram_en_r            <= 1'b0;
      ram_addr_r          <= '0;
      table_read_r        <= 1'b0;
      table_equal_valid_r <= 1'b0;
      table_equal_r       <= '1;
      final_equal_r       <= '0;
    end else begin
      window_r            <= window_nxt;
      ram_en_r            <= ram_en_nxt;
      ram_addr_r          <= ram_addr_nxt;
      table_read_r        <= ram_en_r & ~seed_enter;
      table_equal_valid_r <= table_read_r & ~seed_enter;
      if (table_read_r) begin
        table_equal_r <= compare_slices(i_checkpoint, i_ram_rdata);
      end
      // Clear the final compare at every seed load, so that a compare flag
      // raised too early finds a mismatch and never a stale match
      if (final_sample_r) begin
        final_equal_r <= compare_slices(i_misr_signature, session.expected);
      end else if (seed_enter) begin
        final_equal_r <= '0;
      end
    end
  end

  // Drive the outputs
  // Busy falls at the edge where the register file takes the done pulse. Done
  // also needs the idle state, so that a flipped done flop reports no end.
  assign o_busy = busy_r | done_r;
  assign o_started = started_r;
  assign o_done = done_r & (state_r == LB_ST_IDLE);
  assign o_report_write = report_write_r;
  assign o_report_session = report_session_r;
  assign o_report = report_r;
  assign o_rerun = rerun_r;
  assign o_session = session_r;
  assign o_state = state_r;
  assign o_progress_patterns = capture_count_r;
  assign o_progress_window = window_r;

  assign o_lbist_req = request_r & ~withdraw_now;
  assign o_capture_cfg = '{
          rise_settle: i_timing.rise_settle,
          fall_settle: i_timing.fall_settle,
          double_pulse: session.double_pulse
      };
  assign o_reset_cycles = i_timing.reset_cycles;
  assign o_slice_valid = chain_valid_r;
  assign o_capture_start = capture_start_r;
  assign o_capture_decide = capture_start_r;
  assign o_capture_take = capture_start_r;

  assign o_ring_seed_load = seed_load_r;
  assign o_ring_seed = session.seed;
  assign o_ring_step = load_go;
  assign o_chain_si = chain_r;

  assign o_unload_index = chain_index_r;
  assign o_unload_has_response = chain_response_r;
  assign o_unload_last = chain_last_r;
  assign o_mask_write = mask_write_r;
  assign o_mask_value = session.mask;

  assign o_misr_clear_signature = clear_signature_r;
  // The last window ends at the final signature, so no checkpoint is taken there
  assign o_checkpoint_en = owned_r & (window_r != last_window);

  assign o_ram_en = ram_en_r;
  assign o_ram_addr = ram_addr_r;

  // Expose the control flops
  assign o_fdm_state.run = '{
          state: state_r,
          busy: busy_r,
          started: started_r,
          done: done_r,
          request: request_r,
          requested: requested_r,
          refused_seen: refused_seen_r,
          owned: owned_r,
          abort_pending: abort_pending_r,
          ack_seen: ack_seen_r,
          request_age: request_age_r
      };
  assign o_fdm_state.session = '{
          session_started: session_started_r,
          rerun: rerun_r,
          session_failed: session_failed_r,
          session_ended: session_ended_r,
          report_write: report_write_r,
          report_result: report_r.result,
          seed_load: seed_load_r,
          mask_write: mask_write_r,
          clear_signature: clear_signature_r
      };
  assign o_fdm_state.capture = '{
          capture_start: capture_start_r,
          capture_pending: capture_pending_r,
          unload_pending: unload_pending_r,
          chain_last: chain_last_r,
          chain_response: chain_response_r
      };
  assign o_fdm_state.load = '{
          load_active: load_active_r,
          load_flush: load_flush_r,
          load_response: load_response_r,
          chain_valid: chain_valid_r,
          drain: drain_r
      };
  assign o_fdm_state.compare = '{
          ram_en: ram_en_r,
          table_read: table_read_r,
          table_equal_valid: table_equal_valid_r,
          final_sample: final_sample_r,
          final_equal_valid: final_equal_valid_r
      };

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Shadow state for the report checks
  logic [NUM_SESSIONS-1:0] shadow_final_r;
  logic [NUM_SESSIONS-1:0] shadow_fail_r;
  logic                    shadow_run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_final_r <= '0;
      shadow_fail_r  <= '0;
      shadow_run_r   <= 1'b0;
    end else begin
      if (started_r) begin
        shadow_final_r <= '0;
        shadow_fail_r  <= '0;
        shadow_run_r   <= 1'b1;
      end else if (report_write_r && report_r.result != RES_RUNNING) begin
        shadow_final_r[report_session_r] <= 1'b1;
        if (report_r.result == RES_FAIL) shadow_fail_r[report_session_r] <= 1'b1;
      end
      if (done_r) shadow_run_r <= 1'b0;
    end
  end

  // Check the legal state codes
  a_state_legal :
  assert property (state_r inside {LB_ST_IDLE, LB_ST_QUIESCE, LB_ST_SEED, LB_ST_SHIFT,
      LB_ST_CAPTURE, LB_ST_FLUSH, LB_ST_COMPARE, LB_ST_NEXT, LB_ST_RELEASE, LB_ST_REPORT})
  else $error("sequencer state is not a legal code");

  // Check the request and the ownership
  a_request_held :
  assert property ($fell(request_r) |-> state_r inside {LB_ST_REPORT, LB_ST_RELEASE})
  else $error("path request dropped during a run");

  a_timeout_withdraws :
  assert property (quiesce_timeout |=> !request_r && state_r == LB_ST_REPORT)
  else $error("path request held after a quiesce timeout");

  a_withdraw_kept :
  assert property (withdraw_now |=> !request_r && state_r == LB_ST_REPORT)
  else $error("path request withdrawn for one cycle only");

  a_request_in_run :
  assert property (request_r |-> busy_r)
  else $error("path request outside a run");

  a_shift_owned :
  assert property (o_slice_valid |-> owned_r && request_r)
  else $error("slice offered without owning the path");

  a_capture_owned :
  assert property (o_capture_start |-> owned_r && request_r)
  else $error("capture requested without owning the path");

  a_slice_in_load :
  assert property (o_slice_valid |-> state_r inside {LB_ST_SHIFT, LB_ST_FLUSH})
  else $error("slice offered outside a load");

  a_capture_after_last :
  assert property (o_capture_start |-> $past(shifted_last) && state_r == LB_ST_CAPTURE)
  else $error("capture requested without the last shift of a pattern");

  a_slice_held :
  assert property (chain_valid_r && !i_shift_pulse && !abort_any && !table_mismatch && in_session
      |=> chain_valid_r && $stable(
      chain_r
  ) && $stable(
      chain_index_r
  ))
  else $error("slice changed before its shift");

  a_session_enabled :
  assert property (in_session |-> session.enable)
  else $error("running session is not enabled");

  a_slice_index :
  assert property (chain_valid_r |-> chain_index_r <= last_index)
  else $error("slice index beyond the chain length");

  // Check the reports
  a_report_in_run :
  assert property (report_write_r |-> shadow_run_r && busy_r)
  else $error("report written outside a run");

  a_report_once :
  assert property (report_write_r && report_r.result != RES_RUNNING && shadow_final_r[report_session_r]
      |-> report_r.result == RES_FAIL && shadow_fail_r[report_session_r])
  else $error("second report for an ended session");

  a_fail_kept :
  assert property (report_write_r && shadow_fail_r[report_session_r] |-> report_r.result == RES_FAIL
      && report_r.cause == CAUSE_MISMATCH)
  else $error("a FAIL of this run was overwritten");

  a_running_once :
  assert property (report_write_r && report_r.result == RES_RUNNING |->
      !shadow_final_r[report_session_r])
  else $error("session restarted after its end");

  // Check the run boundaries
  a_done_once :
  assert property (done_r |-> shadow_run_r && !started_r)
  else $error("done without a started run");

  a_start_once :
  assert property (started_r |-> !shadow_run_r)
  else $error("run started twice");

  a_done_pulse :
  assert property (done_r |=> !done_r)
  else $error("done held for more than one cycle");

  a_busy_run :
  assert property (busy_r == (state_r != LB_ST_IDLE))
  else $error("busy does not match the state");

  // Check the table reads and the unload bookkeeping
  a_ram_rerun :
  assert property (ram_en_r |-> busy_r && $past(rerun_r))
  else $error("checkpoint table read outside a re-run");

  a_seed_quiet :
  assert property (seed_load_r |-> !capture_pending_r && !chain_valid_r)
  else $error("session started with a load or capture in flight");

  a_unload_balance :
  assert property (i_misr_unload_done && state_r != LB_ST_IDLE |-> unload_pending_r != '0 ||
      (shifted_last && chain_response_r))
  else $error("MISR finished an unload that was not issued");
`endif

endmodule
