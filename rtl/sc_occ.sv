// On-chip clock controller and scan-path ownership

// i_slice_valid: o_chain_si holds a slice that has not been shifted yet.
// o_shift_pulse: the CUT shifts at the closing edge of this cycle; the slice
// must stay on o_chain_si through this cycle.
// i_capture_start: the last load shift has been issued, scan enable may fall.
// i_capture_decide with i_capture_take: pulse the capture (1) or skip it (0).
// i_capture_owed: a take decision follows next cycle, so a release waits.
// o_capture_pulsed: the last capture pulse of a taken decision is issued.
// o_capture_done: the capture window closed, scan enable is up and settled.
// o_holder names the requester from the request to the end of the release;
// o_owner names it only while the path may be used.
// The memory BIST holds the path with the CUT clock passing and scan enable
// low. o_mbist_grant is high while it may test the memories.
module sc_occ
  import sc_pkg::*;
  import sc_lbist_pkg::RESET_CYCLES_WIDTH;
(
    input logic i_clk,
    input logic i_rst_n,

    // Ownership
    input  logic   i_ate_req,
    input  logic   i_lbist_req,
    input  logic   i_mbist_req,
    output logic   o_mbist_grant,
    output logic   o_mbist_held,
    output logic   o_mbist_refused,
    output owner_e o_owner,
    output owner_e o_holder,
    output logic   o_path_ready,
    output logic   o_path_drop,
    output logic   o_refused,
    output logic   o_lbist_refused,
    output logic   o_idle,

    // Quiesce handshake
    output logic o_quiesce_req,
    input  logic i_quiesce_ack,

    input capture_cfg_t                          i_capture_cfg,
    input logic         [RESET_CYCLES_WIDTH-1:0] i_reset_cycles,

    // Shift and capture requests
    input  logic i_slice_valid,
    output logic o_shift_pulse,
    input  logic i_capture_start,
    input  logic i_capture_decide,
    input  logic i_capture_take,
    input  logic i_capture_owed,
    output logic o_capture_pulsed,
    output logic o_capture_done,

    // CUT
    output logic o_cut_clk,
    output logic o_scan_en,
    output logic o_cut_rst_n,

    // Fault detection partitions
    output sc_fdm_pkg::fdm_occ_t o_fdm_state,
    output logic                 o_check_error,

    // Enable of the CUT clock gate, for the capture pulse check
    output logic o_gate_en
);

  localparam int unsigned SETTLE_WIDTH = 4;
  localparam logic [SETTLE_WIDTH-1:0] SETTLE_MAX = '1;
  localparam int unsigned CUT_RESET_WIDTH = RESET_CYCLES_WIDTH;
  localparam logic [CUT_RESET_WIDTH-1:0] CUT_RESET_LAST = CUT_RESET_WIDTH'(CUT_RESET_CYCLES);

  // Even-weight codes, so one flipped bit never gives another legal state
  typedef enum logic [3:0] {
    ST_IDLE      = 4'b0000,
    ST_QUIESCE   = 4'b0011,
    ST_RISE      = 4'b0101,
    ST_OWNED     = 4'b0110,
    ST_RELEASE   = 4'b1001,
    ST_RESET     = 4'b1010,
    ST_MBIST     = 4'b1100,
    ST_MBIST_END = 4'b1111
  } state_e;

  typedef enum logic [1:0] {
    PH_SHIFT = 2'd0,
    PH_FALL  = 2'd1,
    PH_PULSE = 2'd2,
    PH_RISE  = 2'd3
  } phase_e;

  state_e                       state_r;
  state_e                       state_nxt;
  phase_e                       phase_r;
  phase_e                       phase_nxt;
  owner_e                       holder_r;
  owner_e                       holder_nxt;
  owner_e                       owner_r;
  owner_e                       owner_nxt;
  logic                         quiesce_req_r;
  logic                         quiesce_req_nxt;
  logic                         scan_en_r;
  logic                         scan_en_nxt;
  logic   [   SETTLE_WIDTH-1:0] stable_count_r;
  logic   [   SETTLE_WIDTH-1:0] stable_count_nxt;
  logic   [   SETTLE_WIDTH-1:0] stable_count_inc;
  logic                         gate_en_r;
  logic                         gate_en_nxt;
  logic                         shift_pulse_r;
  logic                         shift_pulse_nxt;
  logic                         capture_pulse_r;
  logic                         capture_pulse_nxt;
  logic                         second_pulse_r;
  logic                         second_pulse_nxt;
  logic                         decided_r;
  logic                         decided_nxt;
  logic                         take_r;
  logic                         take_nxt;
  logic                         release_r;
  logic                         release_nxt;
  logic                         path_ready_r;
  logic                         path_ready_nxt;
  logic                         capture_done_r;
  logic                         capture_done_nxt;
  logic                         refused_r;
  logic                         refused_nxt;
  logic                         ate_blocked_r;
  logic                         ate_blocked_nxt;
  logic                         lbist_blocked_r;
  logic                         lbist_blocked_nxt;
  logic                         mbist_blocked_r;
  logic                         mbist_blocked_nxt;
  logic                         mbist_grant_nxt;
  logic   [CUT_RESET_WIDTH-1:0] cut_reset_count_r;
  logic   [CUT_RESET_WIDTH-1:0] cut_reset_count_nxt;
  logic   [CUT_RESET_WIDTH-1:0] cut_reset_last;
  logic                         cut_rst_n_r;
  logic                         cut_rst_n_nxt;
  logic   [CUT_RESET_WIDTH-1:0] cut_hold_count_r;
  logic   [CUT_RESET_WIDTH-1:0] cut_hold_count_nxt;
  logic                         cut_hold_r;
  logic                         cut_hold_nxt;
  logic                         cut_hold_lbist_r;
  logic                         cut_hold_lbist_nxt;
  logic   [CUT_RESET_WIDTH-1:0] cut_hold_last;

  logic                         ate_want;
  logic                         lbist_want;
  logic                         mbist_want;
  logic                         ate_conflict;
  logic                         lbist_conflict;
  logic                         mbist_conflict;
  logic                         holder_req;
  logic                         leaving;
  logic                         decided;
  logic                         take;
  logic                         rise_settled;
  logic                         fall_settled;
  logic                         fall_settled_now;
  logic                         cut_reset_start;
  logic                         cut_released;

  // Decode requests
  assign ate_want = i_ate_req & ~ate_blocked_r;
  assign lbist_want = i_lbist_req & ~lbist_blocked_r;
  assign ate_conflict = ate_want & (state_r != ST_IDLE) & (holder_r != OWNER_ATE);
  assign mbist_want = i_mbist_req & ~mbist_blocked_r;
  assign lbist_conflict = lbist_want & (state_r != ST_IDLE) & (holder_r != OWNER_LBIST);
  assign mbist_conflict = mbist_want & (state_r != ST_IDLE) & (holder_r != OWNER_MBIST);
  assign holder_req = (holder_r == OWNER_LBIST) ? i_lbist_req :
      (holder_r == OWNER_MBIST) ? i_mbist_req : i_ate_req;
  assign leaving = ~holder_req | ~i_quiesce_ack | release_r;
  assign cut_released = cut_rst_n_r & ~cut_hold_r;

  // Count settle cycles. The count is how long scan enable has held its value,
  // so a CUT edge at the end of a cycle is allowed once it reaches the setting.
  assign stable_count_inc = (stable_count_r == SETTLE_MAX) ? SETTLE_MAX : stable_count_r + 1'b1;
  assign rise_settled = stable_count_inc >= i_capture_cfg.rise_settle;
  assign fall_settled = stable_count_inc >= i_capture_cfg.fall_settle;
  assign fall_settled_now = stable_count_r >= i_capture_cfg.fall_settle;

  // Merge the capture decision
  assign decided = decided_r | i_capture_decide;
  assign take = decided_r ? take_r : i_capture_take;

  // Sequence ownership and the capture window
  always_comb begin
    state_nxt         = state_r;
    phase_nxt         = phase_r;
    holder_nxt        = holder_r;
    scan_en_nxt       = scan_en_r;
    shift_pulse_nxt   = 1'b0;
    capture_pulse_nxt = 1'b0;
    second_pulse_nxt  = 1'b0;
    decided_nxt       = decided_r;
    take_nxt          = take_r;
    release_nxt       = release_r;
    capture_done_nxt  = 1'b0;
    refused_nxt       = ate_conflict | lbist_conflict | mbist_conflict;

    unique case (state_r)
      // Take the path for the tester, the memory BIST or LBIST, in this order.
      // The holder, scan enable and the release flag are cleared here, so
      // that a flip of any of them while the path is free is undone at the
      // next edge.
      ST_IDLE: begin
        holder_nxt  = OWNER_NONE;
        scan_en_nxt = 1'b0;
        release_nxt = 1'b0;
        if (cut_released && ate_want) begin
          state_nxt  = ST_QUIESCE;
          holder_nxt = OWNER_ATE;
        end else if (cut_released && mbist_want) begin
          state_nxt  = ST_MBIST;
          holder_nxt = OWNER_MBIST;
        end else if (cut_released && lbist_want) begin
          state_nxt  = ST_QUIESCE;
          holder_nxt = OWNER_LBIST;
        end
      end

      ST_QUIESCE: begin
        scan_en_nxt = 1'b0;
        if (!holder_req) begin
          state_nxt  = ST_IDLE;
          holder_nxt = OWNER_NONE;
        end else if (i_quiesce_ack) begin
          state_nxt   = ST_RISE;
          scan_en_nxt = 1'b1;
        end
      end

      // The memory BIST waits for the acknowledge, holds the path and
      // releases it in states of its own, with the grant kept in the owner.
      // OWNER_MBIST is one bit away from the other owners, so a holder bit
      // flipped in another owner's state must never give a reachable value.
      ST_MBIST: begin
        scan_en_nxt = 1'b0;
        if (owner_r != OWNER_MBIST && !holder_req) begin
          state_nxt  = ST_IDLE;
          holder_nxt = OWNER_NONE;
        end else if (owner_r == OWNER_MBIST && leaving) begin
          state_nxt   = ST_MBIST_END;
          refused_nxt = refused_nxt | ~i_quiesce_ack;
        end
      end

      // Scan enable stayed low and the CUT was clocked functionally, so the
      // release needs neither a settle wait nor a CUT reset
      ST_MBIST_END: begin
        scan_en_nxt = 1'b0;
        state_nxt   = ST_IDLE;
        holder_nxt  = OWNER_NONE;
      end

      ST_RISE: begin
        if (leaving) begin
          state_nxt   = ST_RELEASE;
          scan_en_nxt = 1'b0;
          refused_nxt = refused_nxt | ~i_quiesce_ack;
        end else if (rise_settled) begin
          state_nxt       = ST_OWNED;
          phase_nxt       = PH_SHIFT;
          shift_pulse_nxt = i_slice_valid;
        end
      end

      ST_OWNED: begin
        // Flag a lost acknowledge once
        if (!i_quiesce_ack && !release_r) begin
          refused_nxt = 1'b1;
        end

        unique case (phase_r)
          // A take decision owed for the last load shift holds the release
          PH_SHIFT: begin
            if (leaving && !(i_capture_start && i_capture_owed)) begin
              state_nxt   = ST_RELEASE;
              scan_en_nxt = 1'b0;
            end else if (i_capture_start) begin
              phase_nxt   = PH_FALL;
              scan_en_nxt = 1'b0;
              decided_nxt = i_capture_decide;
              take_nxt    = i_capture_take;
            end else begin
              shift_pulse_nxt = i_slice_valid & ~shift_pulse_r & rise_settled;
            end
          end

          // A decided take is a committed pair, so a release waits for it
          PH_FALL: begin
            decided_nxt = decided;
            take_nxt    = take;
            if (decided && take) begin
              release_nxt = leaving;
              if (fall_settled) begin
                phase_nxt         = PH_PULSE;
                capture_pulse_nxt = 1'b1;
                second_pulse_nxt  = i_capture_cfg.double_pulse;
              end
            end else if (leaving && !i_capture_owed) begin
              state_nxt = ST_RELEASE;
            end else if (decided && fall_settled_now) begin
              phase_nxt   = PH_RISE;
              scan_en_nxt = 1'b1;
            end
          end

          PH_PULSE: begin
            decided_nxt = 1'b0;
            if (second_pulse_r) begin
              capture_pulse_nxt = 1'b1;
              release_nxt       = leaving;
            end else if (leaving) begin
              state_nxt   = ST_RELEASE;
              release_nxt = 1'b0;
            end else begin
              phase_nxt   = PH_RISE;
              scan_en_nxt = 1'b1;
            end
          end

          PH_RISE: begin
            if (leaving) begin
              state_nxt   = ST_RELEASE;
              scan_en_nxt = 1'b0;
            end else if (rise_settled) begin
              phase_nxt        = PH_SHIFT;
              capture_done_nxt = 1'b1;
              shift_pulse_nxt  = i_slice_valid;
            end
          end

          default: begin
            phase_nxt = PH_SHIFT;
          end
        endcase
      end

      // Scan enable always rose before a release, so an LBIST release
      // resets the CUT before the functional side gets it back
      ST_RELEASE: begin
        scan_en_nxt = 1'b0;
        release_nxt = 1'b0;
        decided_nxt = 1'b0;
        if (fall_settled && holder_r == OWNER_LBIST) begin
          state_nxt = ST_RESET;
        end else if (fall_settled) begin
          state_nxt  = ST_IDLE;
          holder_nxt = OWNER_NONE;
        end
      end

      // Hand the path back one cycle after the CUT reset is released
      ST_RESET: begin
        scan_en_nxt = 1'b0;
        if (cut_released) begin
          state_nxt  = ST_IDLE;
          holder_nxt = OWNER_NONE;
        end
      end

      // Leave an illegal state through the release while a holder is named,
      // so that scan enable settles low and an LBIST holder gets its CUT
      // reset before the request drops
      default: begin
        state_nxt   = (holder_r == OWNER_NONE) ? ST_IDLE : ST_RELEASE;
        scan_en_nxt = 1'b0;
      end
    endcase
  end

  // Derive the quiesce request from the next state, high in every state but
  // idle, so that a flipped request lasts one cycle at most
  assign quiesce_req_nxt = state_nxt != ST_IDLE;

  // Derive the registered outputs
  // The owner is reported only while it may use the path, so the receiver
  // drops its scan outputs before the CUT clock returns to pass-through
  assign path_ready_nxt = (state_nxt == ST_OWNED) & ~release_nxt;
  assign mbist_grant_nxt = (state_r == ST_MBIST) & (state_nxt == ST_MBIST) & i_quiesce_ack;
  assign owner_nxt = (path_ready_nxt | mbist_grant_nxt) ? holder_nxt : OWNER_NONE;
  assign gate_en_nxt = (state_nxt == ST_IDLE) | (state_nxt == ST_QUIESCE) |
      (state_nxt == ST_RESET) | (state_nxt == ST_MBIST) | (state_nxt == ST_MBIST_END) |
      shift_pulse_nxt | capture_pulse_nxt;
  assign stable_count_nxt = (scan_en_nxt != scan_en_r) ? SETTLE_WIDTH'(1) : stable_count_inc;
  assign ate_blocked_nxt = i_ate_req & (ate_blocked_r | ate_conflict);
  assign lbist_blocked_nxt = i_lbist_req & (lbist_blocked_r | lbist_conflict);
  assign mbist_blocked_nxt = i_mbist_req & (mbist_blocked_r | mbist_conflict);

  // Hold the CUT in reset for CUT_RESET_CYCLES cycles after the core leaves
  // reset, and for i_reset_cycles cycles after an LBIST release
  assign cut_reset_start = (state_r == ST_RELEASE) & (state_nxt == ST_RESET);
  assign cut_reset_last = (state_r == ST_RESET) ? i_reset_cycles : CUT_RESET_LAST;

  always_comb begin
    cut_reset_count_nxt = cut_reset_count_r;
    cut_rst_n_nxt       = cut_rst_n_r;
    if (cut_reset_start) begin
      cut_reset_count_nxt = CUT_RESET_WIDTH'(1);
      cut_rst_n_nxt       = 1'b0;
    end else if (!cut_rst_n_r) begin
      if (cut_reset_count_r >= cut_reset_last) begin
        cut_rst_n_nxt = 1'b1;
      end else begin
        cut_reset_count_nxt = cut_reset_count_r + 1'b1;
      end
    end
  end

  // Time the same length a second time with inverted flops and a flag of its
  // own for the LBIST length. o_cut_rst_n needs both timers, so one flipped
  // flop, the state included, can neither release the CUT early nor end the
  // sequence. The count is the complement of the first one, so synthesis
  // does not merge the two and the proofs see a bitwise relation.
  assign cut_hold_last = cut_hold_lbist_r ? i_reset_cycles : CUT_RESET_LAST;

  always_comb begin
    cut_hold_count_nxt = cut_hold_count_r;
    cut_hold_nxt       = cut_hold_r;
    cut_hold_lbist_nxt = cut_hold_lbist_r;
    if (cut_reset_start) begin
      cut_hold_count_nxt = ~CUT_RESET_WIDTH'(1);
      cut_hold_nxt       = 1'b1;
      cut_hold_lbist_nxt = 1'b1;
    end else if (cut_hold_r) begin
      if (~cut_hold_count_r >= cut_hold_last) begin
        cut_hold_nxt       = 1'b0;
        cut_hold_lbist_nxt = 1'b0;
      end else begin
        cut_hold_count_nxt = cut_hold_count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= ST_IDLE;
      phase_r           <= PH_SHIFT;
      holder_r          <= OWNER_NONE;
      owner_r           <= OWNER_NONE;
      quiesce_req_r     <= 1'b0;
      scan_en_r         <= 1'b0;
      stable_count_r    <= SETTLE_MAX;
      gate_en_r         <= 1'b1;
      shift_pulse_r     <= 1'b0;
      capture_pulse_r   <= 1'b0;
      second_pulse_r    <= 1'b0;
      decided_r         <= 1'b0;
      take_r            <= 1'b0;
      release_r         <= 1'b0;
      path_ready_r      <= 1'b0;
      capture_done_r    <= 1'b0;
      refused_r         <= 1'b0;
      ate_blocked_r     <= 1'b0;
      lbist_blocked_r   <= 1'b0;
      mbist_blocked_r   <= 1'b0;
      cut_reset_count_r <= '0;
      cut_rst_n_r       <= 1'b0;
      cut_hold_count_r  <= '1;
      cut_hold_r        <= 1'b1;
      cut_hold_lbist_r  <= 1'b0;
    end else begin
      state_r           <= state_nxt;
      phase_r           <= phase_nxt;
      holder_r          <= holder_nxt;
      owner_r           <= owner_nxt;
      quiesce_req_r     <= quiesce_req_nxt;
      scan_en_r         <= scan_en_nxt;
      stable_count_r    <= stable_count_nxt;
      gate_en_r         <= gate_en_nxt;
      shift_pulse_r     <= shift_pulse_nxt;
      capture_pulse_r   <= capture_pulse_nxt;
      second_pulse_r    <= second_pulse_nxt;
      decided_r         <= decided_nxt;
      take_r            <= take_nxt;
      release_r         <= release_nxt;
      path_ready_r      <= path_ready_nxt;
      capture_done_r    <= capture_done_nxt;
      refused_r         <= refused_nxt;
      ate_blocked_r     <= ate_blocked_nxt;
      lbist_blocked_r   <= lbist_blocked_nxt;
      mbist_blocked_r   <= mbist_blocked_nxt;
      cut_reset_count_r <= cut_reset_count_nxt;
      cut_rst_n_r       <= cut_rst_n_nxt;
      cut_hold_count_r  <= cut_hold_count_nxt;
      cut_hold_r        <= cut_hold_nxt;
      cut_hold_lbist_r  <= cut_hold_lbist_nxt;
    end
  end

  // Gate the CUT clock
  sc_clkgate u_cut_clkgate (
      .i_clk    (i_clk),
      .i_en     (gate_en_r),
      .i_test_en(1'b0),
      .o_gclk   (o_cut_clk)
  );

  assign o_owner = owner_r;
  assign o_holder = holder_r;
  assign o_path_ready = path_ready_r;
  assign o_refused = refused_r;
  assign o_lbist_refused = lbist_blocked_r;
  assign o_mbist_grant = (owner_r == OWNER_MBIST);
  assign o_mbist_held = (holder_r == OWNER_MBIST);
  assign o_mbist_refused = mbist_blocked_r;
  assign o_idle = (state_r == ST_IDLE) & ~quiesce_req_r;
  assign o_quiesce_req = quiesce_req_r;
  assign o_shift_pulse = shift_pulse_r;
  assign o_capture_pulsed = capture_pulse_r & ~second_pulse_r;
  assign o_capture_done = capture_done_r;
  assign o_scan_en = scan_en_r;
  assign o_cut_rst_n = cut_released;

  // The two CUT reset timers disagree
  assign o_check_error = cut_rst_n_r == cut_hold_r;
  assign o_gate_en = gate_en_r;

  // The owner leaves at the next edge, where the receiver also clears the
  // chain inputs, so they are zero from the first cycle without an owner
  assign o_path_drop = (owner_r != OWNER_NONE) && (owner_nxt == OWNER_NONE);

  // Expose the control flops
  assign o_fdm_state.owner = '{
          state: state_r,
          phase: phase_r,
          holder: holder_r,
          owner: owner_r,
          quiesce_req: quiesce_req_r,
          scan_en: scan_en_r,
          path_ready: path_ready_r,
          release_pending: release_r,
          cut_rst_n: cut_rst_n_r
      };
  assign o_fdm_state.pulse = '{
          gate_en: gate_en_r,
          shift_pulse: shift_pulse_r,
          capture_pulse: capture_pulse_r,
          second_pulse: second_pulse_r,
          decided: decided_r,
          take: take_r,
          capture_done: capture_done_r,
          refused: refused_r,
          ate_blocked: ate_blocked_r,
          lbist_blocked: lbist_blocked_r,
          mbist_blocked: mbist_blocked_r
      };

`ifndef SYNTHESIS
  // Scan enable never rises without the acknowledge
  a_scan_en_rise_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      scan_en_r
  ) |-> $past(
      i_quiesce_ack
  ))
  else $error("scan enable rose without the quiesce acknowledge");

  a_scan_en_quiesce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_en_r |-> quiesce_req_r)
  else $error("scan enable high without a quiesce request");

  a_shift_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shift_pulse_r |=> !shift_pulse_r)
  else $error("shift pulses on consecutive cycles");

  a_shift_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shift_pulse_r |-> scan_en_r && (stable_count_r >= $past(
      i_capture_cfg.rise_settle
  )))
  else $error("shift pulse with scan enable low or settling");

  a_capture_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_pulse_r |-> !scan_en_r && (stable_count_r >= $past(
      i_capture_cfg.fall_settle
  )))
  else $error("capture pulse with scan enable high or settling");

  a_pulse_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(shift_pulse_r && capture_pulse_r))
  else $error("shift and capture pulse in one cycle");

  a_double_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_pulse_r && second_pulse_r |=> capture_pulse_r && !second_pulse_r)
  else $error("double pulse split");

  a_pulse_pair_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_pulse_r && $past(
      capture_pulse_r
  ) |=> !capture_pulse_r)
  else $error("more than two capture pulses in a row");

  a_gate_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gate_en_r |-> (state_r == ST_IDLE) || (state_r == ST_QUIESCE) || (state_r == ST_RESET) ||
      (state_r == ST_MBIST) || (state_r == ST_MBIST_END) || shift_pulse_r || capture_pulse_r)
  else $error("CUT pulse outside pass-through, shift or capture");

  a_test_pulse_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shift_pulse_r || capture_pulse_r |-> state_r == ST_OWNED)
  else $error("test pulse while the path is not owned");

  a_cut_reset_functional :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cut_released |-> !scan_en_r && gate_en_r)
  else $error("CUT reset without a running clock or with scan enable high");

  a_path_drop_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_path_drop |=> owner_r == OWNER_NONE)
  else $error("path drop without the owner leaving");

  a_owner_leaves_by_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owner_r != OWNER_NONE && !o_path_drop |=> owner_r != OWNER_NONE)
  else $error("owner left without a path drop");

  a_no_shift_at_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_path_drop |-> !shift_pulse_nxt)
  else $error("shift pulse issued on the edge that drops the path");
  a_reset_after_lbist :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_RESET |-> holder_r == OWNER_LBIST && quiesce_req_r && !scan_en_r)
  else $error("CUT reset sequence outside an LBIST release");

  a_release_after_cut_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_RESET && !cut_released |=> quiesce_req_r)
  else $error("quiesce request dropped while the CUT is in reset");

  a_quiesce_req_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiesce_req_r == (state_r != ST_IDLE))
  else $error("quiesce request out of step with the clock controller state");

  a_idle_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_IDLE |-> holder_r == OWNER_NONE && !scan_en_r && !release_r)
  else $error("holder, scan enable or release flag set while the path is free");

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r inside {ST_IDLE, ST_QUIESCE,
      ST_RISE, ST_OWNED, ST_RELEASE, ST_RESET, ST_MBIST, ST_MBIST_END})
  else $error("clock controller state is not a legal code");

  a_path_ready_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) path_ready_r |-> owner_r != OWNER_NONE)
  else $error("path ready without an owner");

  // Memory BIST: scan enable low and the clock passing while it holds the path
  a_mbist_scan_en_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) holder_r == OWNER_MBIST |-> !scan_en_r)
  else $error("scan enable high while the memory BIST holds the path");

  a_mbist_clock_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      holder_r == OWNER_MBIST |-> gate_en_r && cut_released && !shift_pulse_r && !capture_pulse_r)
  else $error("CUT clock stopped, test pulse or CUT reset while the memory BIST holds the path");

  a_mbist_grant_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mbist_grant |-> $past(
      i_quiesce_ack && i_mbist_req
  ))
  else $error("memory BIST grant without the acknowledge or the request");

  a_mbist_grant_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mbist_grant |-> holder_r == OWNER_MBIST && owner_r == OWNER_MBIST && !path_ready_r)
  else $error("memory BIST grant while it is not the holder");

  a_mbist_grant_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mbist_grant |-> state_r == ST_MBIST)
  else $error("memory BIST grant outside its hold state");

  a_mbist_refused_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      mbist_blocked_r
  ) |-> $past(
      holder_r inside {OWNER_ATE, OWNER_LBIST}
  ))
  else $error("memory BIST refused while no other owner holds the path");

  a_mbist_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {ST_MBIST, ST_MBIST_END} |-> holder_r == OWNER_MBIST && quiesce_req_r)
  else $error("memory BIST state without the memory BIST as holder");

  a_mbist_holder_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      holder_r == OWNER_MBIST |-> state_r inside {ST_MBIST, ST_MBIST_END})
  else $error("memory BIST as holder outside its own states");

  a_mbist_refused_not_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mbist_blocked_r |-> holder_r != OWNER_MBIST && $past(
      i_mbist_req
  ))
  else $error("memory BIST refused while it holds the path or without a request");

  // Every taken decision gets its pulses before the release
  a_owed_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_OWNED && phase_r == PH_FALL && !decided && i_capture_owed |=>
      state_r == ST_OWNED && phase_r == PH_FALL)
  else $error("release taken with a capture decision owed");

  a_take_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_OWNED && phase_r == PH_FALL && decided && take |=>
      state_r == ST_OWNED && phase_r inside {PH_FALL, PH_PULSE})
  else $error("release taken before the pulses of a taken capture");

  a_pulse_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_OWNED && phase_r == PH_PULSE |-> capture_pulse_r)
  else $error("pulse phase without a capture pulse");

  a_pulsed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_capture_pulsed |=> !o_capture_pulsed)
  else $error("one capture reported as pulsed twice");

`endif

endmodule
