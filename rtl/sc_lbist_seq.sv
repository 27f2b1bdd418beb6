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
    output logic                                o_start_event,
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

    // Checkpoint table
    output logic                        o_ram_en,
    output logic [TABLE_ADDR_WIDTH-1:0] o_ram_addr,
    input  logic [      MISR_WIDTH-1:0] i_ram_rdata,

    // Fault detection partitions
    output sc_fdm_pkg::fdm_lb_seq_t o_fdm_state
);

  localparam session_index_t LAST_SESSION = session_index_t'(NUM_SESSIONS - 1);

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
  lbist_state_e                                      state_r;
  lbist_state_e                                      state_nxt;
  logic                                              busy_r;
  logic                                              busy_nxt;
  logic                                              started_r;
  logic                                              started_nxt;
  logic                                              done_r;
  logic                                              done_nxt;
  logic                                              request_r;
  logic                                              request_nxt;
  logic                                              requested_r;
  logic                                              requested_nxt;
  logic                                              refused_seen_r;
  logic                                              refused_seen_nxt;
  logic                                              owned_r;
  logic                                              owned_nxt;

  // Session control
  session_index_t                                    session_r;
  session_index_t                                    session_nxt;
  logic                                              session_started_r;
  logic                                              session_started_nxt;
  logic                                              rerun_r;
  logic                                              rerun_nxt;
  logic                                              session_failed_r;
  logic                                              session_failed_nxt;
  logic                                              session_ended_r;
  logic                                              session_ended_nxt;
  session_index_t                                    report_index_r;
  session_index_t                                    report_index_nxt;
  logic                                              report_write_r;
  logic                                              report_write_nxt;
  session_index_t                                    report_session_r;
  session_index_t                                    report_session_nxt;
  lbist_report_t                                     report_r;
  lbist_report_t                                     report_nxt;
  logic                                              seed_load_r;
  logic                                              seed_load_nxt;
  logic                                              mask_write_r;
  logic                                              mask_write_nxt;
  logic                                              clear_signature_r;
  logic                                              clear_signature_nxt;

  // Decoded conditions
  lbist_session_t                                    session;
  window_t                                           last_window;
  logic                          [ NUM_SESSIONS-1:0] enabled;
  logic                          [ NUM_SESSIONS-1:0] candidates;
  logic                                              candidate_found;
  session_index_t                                    candidate;
  logic                                              start_event;
  logic                                              holder_ours;
  logic                                              abort_any;
  lbist_cause_e                                      abort_cause;
  logic                                              path_ours;
  logic                                              request_settled;
  logic                                              quiesce_timeout;
  logic                                              withdraw_now;
  logic                                              run_end;
  logic                                              capture_start;
  logic                          [PATTERN_WIDTH-1:0] capture_count;
  logic                                              captured_all;
  sc_fdm_pkg::fdm_lb_seq_abort_t                     abort_fdm_state;
  lbist_result_e                                     abort_result;
  logic                                              quiet;
  logic                                              shifted_last;
  logic                                              prime_now;
  logic                                              table_mismatch;
  logic                                              final_ready;
  logic                                              final_match;
  window_t                                           checkpoint_window;
  sc_fdm_pkg::fdm_lb_seq_load_t                      load_fdm_state;
  logic                                              diag_go;
  logic                                              seed_enter;
  logic                                              report_here;

  // Decode the running session
  assign session = i_sessions[session_r];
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
  assign run_end = state_nxt == LB_ST_IDLE;
  assign path_ours = i_path_ready & (i_owner == OWNER_LBIST);
  assign holder_ours = i_holder == OWNER_LBIST;
  assign prime_now = (state_r == LB_ST_SEED) & ~seed_load_r;
  assign diag_go = i_diag_en & i_table_valid & (i_table_session == session_r);

  // Start, abort causes, quiesce timeout and watchdog
  sc_lbist_seq_abort u_abort (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_state          (state_r),
      .i_run_end        (run_end),
      .i_seed_enter     (seed_enter),
      .i_request        (request_r),
      .i_requested      (requested_r),
      .i_owned          (owned_r),
      .o_abort          (abort_any),
      .o_cause          (abort_cause),
      .o_result         (abort_result),
      .o_request_settled(request_settled),
      .o_quiesce_timeout(quiesce_timeout),
      .o_withdraw       (withdraw_now),
      .i_start          (i_start),
      .o_start          (start_event),
      .i_stop           (i_stop),
      .i_quiesce_timeout(i_quiesce_timeout),
      .i_watchdog       (i_watchdog),
      .i_lbist_start    (i_lbist_start),
      .i_wake_req       (i_wake_req),
      .i_quiesce_ack    (i_quiesce_ack),
      .i_alarm          (i_alarm),
      .i_path_ready     (i_path_ready),
      .i_owner          (i_owner),
      .i_holder         (i_holder),
      .i_lbist_refused  (i_lbist_refused),
      .o_fdm_state      (abort_fdm_state)
  );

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
    seed_enter          = 1'b0;
    report_here         = 1'b0;

    // Note a refusal also after a quiesce timeout, which can withdraw the
    // request before the refusal of a tie lost to the tester arrives
    if (requested_r && i_lbist_refused) begin
      refused_seen_nxt = 1'b1;
    end

    unique case (state_r)
      // Clear busy and the path request while idle, so that a flip of either
      // can hold neither STATUS.BUSY nor the scan path
      LB_ST_IDLE: begin
        busy_nxt    = 1'b0;
        request_nxt = 1'b0;
        if (start_event) begin
          state_nxt           = LB_ST_QUIESCE;
          busy_nxt            = 1'b1;
          started_nxt         = 1'b1;
          requested_nxt       = 1'b0;
          refused_seen_nxt    = 1'b0;
          owned_nxt           = 1'b0;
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
          state_nxt = LB_ST_CAPTURE;
        end
        if (state_r == LB_ST_CAPTURE && i_capture_done) begin
          state_nxt = captured_all ? LB_ST_FLUSH : LB_ST_SHIFT;
        end
        if (state_r == LB_ST_FLUSH && shifted_last) begin
          state_nxt = LB_ST_COMPARE;
        end

        // Report a decision, then take a pending abort in the next state
        if (table_mismatch) begin
          state_nxt          = LB_ST_NEXT;
          rerun_nxt          = 1'b0;
          session_failed_nxt = 1'b0;
          session_ended_nxt  = 1'b1;
          report_write_nxt   = 1'b1;
          report_session_nxt = session_r;
          report_nxt         = make_report(RES_FAIL, CAUSE_MISMATCH, DIAG_FOUND, o_ram_addr);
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
          state_nxt        = LB_ST_REPORT;
          request_nxt      = 1'b0;
          owned_nxt        = 1'b0;
          report_index_nxt = session_r;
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
            report_nxt  = make_report(abort_result, abort_cause, DIAG_NONE, '0);
          end
        end else if (enabled[report_index_r]) begin
          report_here = 1'b1;
          report_nxt  = make_report(abort_result, abort_cause, DIAG_NONE, '0);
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

    // Load the seed, clear the signature and write the mask of a session
    if (seed_enter) begin
      state_nxt           = LB_ST_SEED;
      seed_load_nxt       = 1'b1;
      mask_write_nxt      = 1'b1;
      clear_signature_nxt = 1'b1;
    end
  end

  // Register the run control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= LB_ST_IDLE;
      busy_r            <= 1'b0;
      started_r         <= 1'b0;
      done_r            <= 1'b0;
      request_r         <= 1'b0;
      requested_r       <= 1'b0;
      refused_seen_r    <= 1'b0;
      owned_r           <= 1'b0;
      session_r         <= '0;
      session_started_r <= 1'b0;
      rerun_r           <= 1'b0;
      session_failed_r  <= 1'b0;
      session_ended_r   <= 1'b0;
      report_index_r    <= '0;
      report_write_r    <= 1'b0;
      report_session_r  <= '0;
      report_r          <= REPORT_RESET;
      seed_load_r       <= 1'b0;
      mask_write_r      <= 1'b0;
      clear_signature_r <= 1'b0;
    end else begin
      state_r           <= state_nxt;
      busy_r            <= busy_nxt;
      started_r         <= started_nxt;
      done_r            <= done_nxt;
      request_r         <= request_nxt;
      requested_r       <= requested_nxt;
      refused_seen_r    <= refused_seen_nxt;
      owned_r           <= owned_nxt;
      session_r         <= session_nxt;
      session_started_r <= session_started_nxt;
      rerun_r           <= rerun_nxt;
      session_failed_r  <= session_failed_nxt;
      session_ended_r   <= session_ended_nxt;
      report_index_r    <= report_index_nxt;
      report_write_r    <= report_write_nxt;
      report_session_r  <= report_session_nxt;
      report_r          <= report_nxt;
      seed_load_r       <= seed_load_nxt;
      mask_write_r      <= mask_write_nxt;
      clear_signature_r <= clear_signature_nxt;
    end
  end

  // Load, capture, checkpoint and compare side
  sc_lbist_seq_load u_load (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_state              (state_r),
      .i_chain_len          (session.chain_len),
      .i_patterns_m1        (session.patterns_m1),
      .i_expected           (session.expected),
      .i_seed_enter         (seed_enter),
      .i_seed_load          (seed_load_r),
      .i_abort              (abort_any),
      .i_rerun              (rerun_r),
      .i_owned              (owned_r),
      .o_shifted_last       (shifted_last),
      .o_quiet              (quiet),
      .o_table_mismatch     (table_mismatch),
      .o_final_ready        (final_ready),
      .o_final_match        (final_match),
      .o_window             (checkpoint_window),
      .o_capture_count      (capture_count),
      .o_captured_all       (captured_all),
      .o_slice_valid        (o_slice_valid),
      .i_shift_pulse        (i_shift_pulse),
      .o_capture_start      (capture_start),
      .i_capture_pulsed     (i_capture_pulsed),
      .i_capture_done       (i_capture_done),
      .o_ring_step          (o_ring_step),
      .i_ring_slice         (i_ring_slice),
      .o_chain_si           (o_chain_si),
      .o_unload_index       (o_unload_index),
      .o_unload_has_response(o_unload_has_response),
      .o_unload_last        (o_unload_last),
      .o_checkpoint_en      (o_checkpoint_en),
      .i_misr_signature     (i_misr_signature),
      .i_misr_unload_done   (i_misr_unload_done),
      .i_checkpoint_valid   (i_checkpoint_valid),
      .i_checkpoint         (i_checkpoint),
      .o_ram_en             (o_ram_en),
      .o_ram_addr           (o_ram_addr),
      .i_ram_rdata          (i_ram_rdata),
      .o_fdm_state          (load_fdm_state)
  );

  // Drive the outputs
  // Busy falls at the edge where the register file takes the done pulse. Done
  // also needs the idle state, so that a flipped done flop reports no end.
  assign o_busy = busy_r | done_r;
  assign o_started = started_r;
  assign o_start_event = start_event;
  assign o_done = done_r & (state_r == LB_ST_IDLE);
  assign o_report_write = report_write_r;
  assign o_report_session = report_session_r;
  assign o_report = report_r;
  assign o_rerun = rerun_r;
  assign o_session = session_r;
  assign o_state = state_r;
  assign o_progress_patterns = capture_count;
  assign o_progress_window = checkpoint_window;

  assign o_lbist_req = request_r & ~withdraw_now;
  assign o_capture_cfg = '{
          rise_settle: i_timing.rise_settle,
          fall_settle: i_timing.fall_settle,
          double_pulse: session.double_pulse
      };
  assign o_reset_cycles = i_timing.reset_cycles;
  assign o_capture_start = capture_start;
  assign o_capture_decide = capture_start;
  assign o_capture_take = capture_start;

  assign o_ring_seed_load = seed_load_r;
  assign o_ring_seed = session.seed;

  assign o_mask_write = mask_write_r;
  assign o_mask_value = session.mask;

  assign o_misr_clear_signature = clear_signature_r;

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
          abort_pending: abort_fdm_state.abort_pending,
          ack_seen: abort_fdm_state.ack_seen,
          request_age: abort_fdm_state.request_age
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
  assign o_fdm_state.capture = load_fdm_state.capture;
  assign o_fdm_state.load = load_fdm_state.load;
  assign o_fdm_state.compare = load_fdm_state.compare;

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
  assert property (request_r |-> busy_r && state_r != LB_ST_IDLE)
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

  a_session_enabled :
  assert property (state_r inside {LB_ST_SEED, LB_ST_SHIFT, LB_ST_CAPTURE, LB_ST_FLUSH, LB_ST_COMPARE}
      |-> session.enable)
  else $error("running session is not enabled");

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

  // Check the table reads
  a_ram_rerun :
  assert property (o_ram_en |-> busy_r && $past(rerun_r))
  else $error("checkpoint table read outside a re-run");
`endif

endmodule
