// Clock controller unit testbench

module tb_occ;
  import sc_pkg::*;
  import sc_lbist_pkg::RESET_CYCLES_WIDTH;

  localparam int unsigned SESSIONS = 3000;
  localparam int unsigned SEED_OCC_SESSIONS = 32'd1200;
  localparam int unsigned CUT_RESET_LOW_CYCLES = 16;
  localparam int unsigned MIXED_SESSIONS = 2000;

  // Disturbances of a session
  typedef enum int {
    D_NONE,
    D_RELEASE,
    D_ACK_DROP,
    D_CONFLICT,
    D_RESET
  } disturb_e;

  // Trigger points of a disturbance
  typedef enum int {
    T_REQUEST,
    T_CAPTURE_START,
    T_DECIDE
  } trigger_e;

  // Model phases, also used to classify coverage
  typedef enum int {
    M_FUNC,
    M_WAIT,
    M_SETUP,
    M_SHIFT,
    M_CAP,
    M_RISE,
    M_RELEASE,
    M_CUT_RESET,
    M_MBIST
  } mode_e;

  typedef enum int {
    C_WAIT,
    C_SETUP,
    C_SHIFT,
    C_FALL_UNDECIDED,
    C_FALL_COMMITTED,
    C_PULSE,
    C_RISE,
    C_RELEASE,
    C_CUT_RESET,
    C_FUNC,
    C_MBIST,
    C_COUNT
  } class_e;

  // Stimulus phases
  typedef enum int {
    S_GAP,
    S_REQUEST,
    S_LOAD,
    S_CAPTURE,
    S_WAIT_DONE,
    S_HOLD,
    S_END
  } stim_e;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                                  rst_n;
  logic                                  ate_req;
  logic                                  lbist_req;
  logic                                  mbist_req;
  logic                                  quiesce_ack;
  capture_cfg_t                          cfg;
  logic                                  slice_valid;
  logic                                  capture_start;
  logic                                  capture_decide;
  logic                                  capture_take;
  logic                                  capture_owed;
  logic         [RESET_CYCLES_WIDTH-1:0] reset_cycles_cfg;

  owner_e                                owner;
  owner_e                                holder;
  logic                                  lbist_refused;
  logic                                  mbist_grant;
  logic                                  mbist_held;
  logic                                  mbist_refused;
  logic                                  gate_en;
  logic                                  idle;
  logic                                  path_ready;
  logic                                  refused;
  logic                                  quiesce_req;
  logic                                  shift_pulse;
  logic                                  capture_pulsed;
  logic                                  capture_done;
  logic                                  cut_clk;
  logic                                  scan_en;
  logic                                  cut_rst_n;
  logic                                  check_error;

  sc_occ u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ate_req       (ate_req),
      .i_lbist_req     (lbist_req),
      .i_mbist_req     (mbist_req),
      .o_mbist_grant   (mbist_grant),
      .o_mbist_held    (mbist_held),
      .o_mbist_refused (mbist_refused),
      .o_owner         (owner),
      .o_holder        (holder),
      .o_path_ready    (path_ready),
      .o_refused       (refused),
      .o_lbist_refused (lbist_refused),
      .o_idle          (idle),
      .o_quiesce_req   (quiesce_req),
      .i_quiesce_ack   (quiesce_ack),
      .i_capture_cfg   (cfg),
      .i_reset_cycles  (reset_cycles_cfg),
      .i_slice_valid   (slice_valid),
      .o_shift_pulse   (shift_pulse),
      .i_capture_start (capture_start),
      .i_capture_decide(capture_decide),
      .i_capture_take  (capture_take),
      .i_capture_owed  (capture_owed),
      .o_capture_pulsed(capture_pulsed),
      .o_capture_done  (capture_done),
      .o_cut_clk       (cut_clk),
      .o_scan_en       (scan_en),
      .o_cut_rst_n     (cut_rst_n),
      .o_check_error   (check_error),
      .o_gate_en       (gate_en)
  );

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------
  // Reference timing model, written from the clock controller rules

  int unsigned edge_index = 0;
  bit          checking = 1'b0;
  int unsigned errors = 0;
  int unsigned shift_edges = 0;
  int unsigned capture_edges = 0;
  int unsigned captures_taken = 0;
  int unsigned captures_skipped = 0;
  int unsigned refusals = 0;
  int unsigned cut_resets_checked = 0;
  int unsigned lbist_resets_checked = 0;
  int unsigned lbist_quiesce_abandoned = 0;
  int unsigned lbist_refused_cycles = 0;
  int unsigned long_resets_checked = 0;
  bit          flip_window = 1'b0;
  int unsigned check_error_cycles = 0;

  mode_e       mode;
  owner_e      m_holder;
  owner_e      m_owner;
  bit          m_scan_en;
  bit          m_quiesce_req;
  bit          se_q;
  bit          sp_q;
  int          t_se;
  int          t_ready;
  int          t_first;
  int          t_rise;
  int          t_done;
  int          t_release_end;
  int          pulses;
  int          pulses_seen;
  bit          decided;
  bit          take;
  bit          release_pending;
  bit          ate_blocked;
  bit          lbist_blocked;
  bit          mbist_blocked;
  int unsigned mbist_edges = 0;
  int unsigned mbist_grants = 0;
  int unsigned mbist_refused_cycles = 0;
  int unsigned rst_high_edges;
  int unsigned cut_low_cycles;
  bit          cut_reset_counting;
  int          t_cut_high;
  int unsigned lbist_low_cycles;
  int unsigned session_reset_cycles;
  bit          m_cut_rst_n;

  int unsigned cov_release                 [C_COUNT];
  int unsigned cov_ack_drop                [C_COUNT];
  int unsigned cov_conflict                [C_COUNT];
  int unsigned cov_reset                   [C_COUNT];
  // Refusals of the tester and LBIST under the memory BIST, and of the
  // memory BIST under the tester and LBIST
  int unsigned cov_mbist_refuses           [      2];
  int unsigned cov_mbist_refused           [      2];

  task automatic fail(string what);
    $display("ERROR edge %0d: %s (mode %s)", edge_index, what, mode.name());
    errors++;
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  task automatic expect_bit(string name, logic got, logic want);
    if (got !== want) fail($sformatf("%s is %b, expected %b", name, got, want));
  endtask

  function automatic class_e classify(int n);
    case (mode)
      M_WAIT: return C_WAIT;
      M_SETUP: return C_SETUP;
      M_SHIFT: return C_SHIFT;
      M_RISE: return C_RISE;
      M_RELEASE: return C_RELEASE;
      M_CUT_RESET: return C_CUT_RESET;
      M_MBIST: return C_MBIST;
      M_CAP: begin
        if (decided && take && n >= t_first) return C_PULSE;
        if (decided && take) return C_FALL_COMMITTED;
        return C_FALL_UNDECIDED;
      end
      default: return C_FUNC;
    endcase
  endfunction

  task automatic start_release(int n);
    mode            = M_RELEASE;
    release_pending = 1'b0;
    t_release_end   = max2(n + 1, t_se + int'(cfg.fall_settle) - 1);
  endtask

  task automatic set_scan_en(bit value, int n);
    if (m_scan_en != value) t_se = n;
    m_scan_en = value;
  endtask

  task automatic plan_capture(int n);
    int s;
    int f;
    s = t_se;
    f = int'(cfg.fall_settle);
    if (take) begin
      t_first     = max2(max2(n + 1, s + f), s + 2);
      pulses      = cfg.double_pulse ? 2 : 1;
      pulses_seen = 0;
      captures_taken++;
    end else begin
      t_rise = max2(n, s + f);
      captures_skipped++;
    end
  endtask

  // o_capture_pulsed of the cycle that ended
  logic pulsed_half = 1'b0;
  always @(negedge clk) pulsed_half <= capture_pulsed;

  // Sample one edge: inputs of the cycle that ended, outputs of the new one
  task automatic model_edge();
    int     n;
    int     r;
    int     f;
    bit     in_rst_n;
    bit     in_ate;
    bit     in_lbist;
    bit     in_mbist;
    bit     in_ack;
    bit     in_slice;
    bit     in_start;
    bit     in_decide;
    bit     in_take;
    bit     cut;
    bit     hreq;
    bit     leave;
    bit     ate_conflict;
    bit     lbist_conflict;
    bit     mbist_conflict;
    bit     ate_want;
    bit     lbist_want;
    bit     mbist_want;
    bit     passing;
    bit     cut_reset_done;
    bit     exp_sp;
    bit     exp_done;
    bit     exp_refused;
    bit     committed;
    bit     last_capture_edge;
    class_e where;

    n = int'(edge_index);
    r = int'(cfg.rise_settle);
    f = int'(cfg.fall_settle);
    in_rst_n = rst_n;
    in_ate = ate_req;
    in_lbist = lbist_req;
    in_mbist = mbist_req;
    in_ack = quiesce_ack;
    in_slice = slice_valid;
    in_start = capture_start;
    in_decide = capture_decide;
    in_take = capture_take;
    cut = cut_clk;

    // Check the CUT edge against the mode of the cycle that ended. The clock
    // passes for the memory BIST from its request to the end of its release.
    passing = mode == M_FUNC || mode == M_WAIT || mode == M_CUT_RESET || mode == M_MBIST ||
        (mode == M_RELEASE && m_holder == OWNER_MBIST);
    last_capture_edge = 1'b0;
    if (!checking) begin
      // Nothing is known before the first reset
    end else if (passing) begin
      if (!cut) fail("no CUT clock edge in pass-through, in the CUT reset or for the memory BIST");
      if (m_holder == OWNER_MBIST) begin
        if (sp_q) fail("shift pulse while the memory BIST holds the path");
        mbist_edges++;
      end
    end else if (cut) begin
      if (sp_q) begin
        if (!se_q) fail("shift edge with scan enable low");
        if (n - t_se < r) fail($sformatf("shift edge %0d cycles after scan enable rose", n - t_se));
        if (!in_slice) fail("shift edge without a waiting slice");
        shift_edges++;
      end else if (mode == M_CAP && decided && take && pulses_seen < pulses &&
                   n == t_first + pulses_seen) begin
        if (se_q) fail("capture edge with scan enable high");
        if (n - t_se < f) fail("capture edge inside the fall settle");
        pulses_seen++;
        capture_edges++;
        last_capture_edge = (pulses_seen == pulses);
      end else begin
        fail("unexpected CUT clock edge");
      end
    end else begin
      if (sp_q) fail("shift pulse without a CUT edge");
      if (mode == M_CAP && decided && take && pulses_seen < pulses && n == t_first + pulses_seen)
        fail("missing capture edge");
    end

    // The pulsed flag marks the cycle that ends with the last capture edge
    if (checking && pulsed_half !== last_capture_edge) begin
      fail("o_capture_pulsed out of step with the last capture edge");
    end

    // Spacing and acknowledge invariants
    if (checking && shift_pulse && sp_q) fail("shift pulses on consecutive cycles");
    if (checking && !se_q && scan_en && !in_ack) fail("scan enable rose without the acknowledge");

    exp_sp      = 1'b0;
    exp_done    = 1'b0;
    exp_refused = 1'b0;

    if (!in_rst_n) begin
      // Reset: everything back to functional mode
      if (checking && mode != M_FUNC) cov_reset[classify(n)]++;
      mode               = M_FUNC;
      m_holder           = OWNER_NONE;
      m_scan_en          = 1'b0;
      m_quiesce_req      = 1'b0;
      t_se               = n;
      decided            = 1'b0;
      take               = 1'b0;
      release_pending    = 1'b0;
      ate_blocked        = 1'b0;
      lbist_blocked      = 1'b0;
      mbist_blocked      = 1'b0;
      rst_high_edges     = 0;
      cut_low_cycles     = 0;
      cut_reset_counting = 1'b1;
      checking           = 1'b1;
    end else if (checking) begin
      cut_reset_done = rst_high_edges > CUT_RESET_LOW_CYCLES;
      if (!cut_rst_n && cut_reset_counting) cut_low_cycles++;
      rst_high_edges++;

      // Refuse the other requesters
      ate_want = in_ate && !ate_blocked;
      lbist_want = in_lbist && !lbist_blocked;
      mbist_want = in_mbist && !mbist_blocked;
      ate_conflict = ate_want && mode != M_FUNC && m_holder != OWNER_ATE;
      lbist_conflict = lbist_want && mode != M_FUNC && m_holder != OWNER_LBIST;
      mbist_conflict = mbist_want && mode != M_FUNC && m_holder != OWNER_MBIST;
      if (ate_conflict || lbist_conflict || mbist_conflict) begin
        exp_refused = 1'b1;
        cov_conflict[classify(n)]++;
        if (m_holder == OWNER_MBIST) cov_mbist_refuses[ate_conflict?0 : 1]++;
        if (mbist_conflict) cov_mbist_refused[(m_holder==OWNER_ATE)?0 : 1]++;
      end
      ate_blocked   = in_ate && (ate_blocked || ate_conflict);
      lbist_blocked = in_lbist && (lbist_blocked || lbist_conflict);
      mbist_blocked = in_mbist && (mbist_blocked || mbist_conflict);

      case (m_holder)
        OWNER_LBIST: hreq = in_lbist;
        OWNER_MBIST: hreq = in_mbist;
        default: hreq = in_ate;
      endcase
      leave = !hreq || !in_ack || release_pending;
      if (mode inside {M_WAIT, M_SETUP, M_SHIFT, M_CAP, M_RISE, M_MBIST} && !release_pending) begin
        if (!hreq && mode == M_WAIT && m_holder == OWNER_LBIST) lbist_quiesce_abandoned++;
        if (!hreq) cov_release[classify(n)]++;
        else if (!in_ack && mode != M_WAIT) cov_ack_drop[classify(n)]++;
      end
      if (mode inside {M_SETUP, M_SHIFT, M_CAP, M_RISE, M_MBIST} && !in_ack && !release_pending)
        exp_refused = 1'b1;

      case (mode)
        // The tester first, then the memory BIST, then LBIST
        M_FUNC: begin
          if (cut_reset_done && ate_want) begin
            mode          = M_WAIT;
            m_holder      = OWNER_ATE;
            m_quiesce_req = 1'b1;
          end else if (cut_reset_done && mbist_want) begin
            mode          = M_WAIT;
            m_holder      = OWNER_MBIST;
            m_quiesce_req = 1'b1;
          end else if (cut_reset_done && lbist_want) begin
            mode          = M_WAIT;
            m_holder      = OWNER_LBIST;
            m_quiesce_req = 1'b1;
          end
        end

        M_WAIT: begin
          if (!hreq) begin
            mode          = M_FUNC;
            m_holder      = OWNER_NONE;
            m_quiesce_req = 1'b0;
          end else if (in_ack && m_holder == OWNER_MBIST) begin
            mode = M_MBIST;
            mbist_grants++;
          end else if (in_ack) begin
            mode = M_SETUP;
            set_scan_en(1'b1, n);
            t_ready = n + max2(1, r - 1);
          end
        end

        M_SETUP: begin
          if (leave) begin
            set_scan_en(1'b0, n);
            start_release(n);
          end else if (n == t_ready) begin
            mode   = M_SHIFT;
            exp_sp = in_slice;
          end
        end

        M_SHIFT: begin
          if (leave) begin
            set_scan_en(1'b0, n);
            start_release(n);
          end else if (in_start) begin
            mode = M_CAP;
            set_scan_en(1'b0, n);
            decided = in_decide;
            take    = in_take;
            if (decided) plan_capture(n);
          end else begin
            exp_sp = in_slice && !sp_q && (n + 1 - t_se >= r);
          end
        end

        M_CAP: begin
          if (!decided && in_decide) begin
            decided = 1'b1;
            take    = in_take;
            plan_capture(n);
          end
          committed = decided && take;
          if (committed) begin
            if (leave) release_pending = 1'b1;
            if (n == t_first + pulses - 1) begin
              decided = 1'b0;
              if (release_pending) begin
                start_release(n);
              end else begin
                mode = M_RISE;
                set_scan_en(1'b1, n);
                t_done = n + max2(1, r - 1);
              end
            end
          end else if (leave) begin
            decided = 1'b0;
            start_release(n);
          end else if (decided && n == t_rise) begin
            decided = 1'b0;
            mode    = M_RISE;
            set_scan_en(1'b1, n);
            t_done = n + max2(1, r - 1);
          end
        end

        M_RISE: begin
          if (leave) begin
            set_scan_en(1'b0, n);
            start_release(n);
          end else if (n == t_done) begin
            mode     = M_SHIFT;
            exp_done = 1'b1;
            exp_sp   = in_slice;
          end
        end

        // The memory BIST keeps scan enable low and leaves after one release
        // cycle without a CUT reset
        M_MBIST: begin
          if (leave) begin
            mode          = M_RELEASE;
            t_release_end = n + 1;
          end
        end

        // Scan enable rose before every other release, so LBIST resets the CUT
        M_RELEASE: begin
          if (n == t_release_end && m_holder == OWNER_LBIST) begin
            mode             = M_CUT_RESET;
            t_cut_high       = n + max2(1, int'(session_reset_cycles));
            lbist_low_cycles = 0;
          end else if (n == t_release_end) begin
            mode          = M_FUNC;
            m_holder      = OWNER_NONE;
            m_quiesce_req = 1'b0;
          end
        end

        M_CUT_RESET: begin
          if (n == t_cut_high + 1) begin
            mode          = M_FUNC;
            m_holder      = OWNER_NONE;
            m_quiesce_req = 1'b0;
          end
        end

        default: fail("model in an unknown mode");
      endcase

      // Length of the reset sequence after an LBIST release, measured on the pin
      if (mode == M_CUT_RESET && !cut_rst_n) lbist_low_cycles++;
      if (mode == M_CUT_RESET && n == t_cut_high) begin
        if (lbist_low_cycles != session_reset_cycles)
          fail($sformatf(
               "LBIST CUT reset held for %0d cycles, expected %0d",
               lbist_low_cycles,
               session_reset_cycles
               ));
        lbist_resets_checked++;
        if (session_reset_cycles > 100) long_resets_checked++;
      end

      // CUT reset length after each core reset
      if (cut_reset_counting && cut_rst_n) begin
        if (cut_low_cycles != CUT_RESET_LOW_CYCLES)
          fail($sformatf(
               "CUT reset held for %0d cycles, expected %0d", cut_low_cycles, CUT_RESET_LOW_CYCLES
               ));
        cut_reset_counting = 1'b0;
        cut_resets_checked++;
      end
    end

    // Compare every output of the new cycle
    if (checking) begin
      expect_bit("o_scan_en", scan_en, m_scan_en);
      expect_bit("o_quiesce_req", quiesce_req, m_quiesce_req);
      expect_bit("o_shift_pulse", shift_pulse, exp_sp);
      expect_bit("o_capture_done", capture_done, exp_done);
      expect_bit("o_refused", refused, exp_refused);
      m_owner = ((mode inside {M_SHIFT, M_CAP, M_RISE}) && !release_pending) ? m_holder :
          (mode == M_MBIST) ? OWNER_MBIST : OWNER_NONE;
      expect_bit("o_path_ready", path_ready,
                 (mode inside {M_SHIFT, M_CAP, M_RISE}) && !release_pending);
      expect_bit("o_mbist_grant", mbist_grant, mode == M_MBIST);
      expect_bit("o_mbist_held", mbist_held, m_holder == OWNER_MBIST);
      expect_bit("o_mbist_refused", mbist_refused, mbist_blocked);
      if (m_holder == OWNER_MBIST) begin
        expect_bit("o_gate_en for the memory BIST", gate_en, 1'b1);
        expect_bit("o_scan_en for the memory BIST", scan_en, 1'b0);
      end
      m_cut_rst_n = (rst_high_edges > CUT_RESET_LOW_CYCLES) &&
          !(mode == M_CUT_RESET && n < t_cut_high);
      expect_bit("o_cut_rst_n", cut_rst_n, m_cut_rst_n);
      expect_bit("o_lbist_refused", lbist_refused, lbist_blocked);
      expect_bit("o_idle", idle, mode == M_FUNC && !m_quiesce_req);
      if (owner !== m_owner)
        fail($sformatf("o_owner is %s, expected %s", owner.name(), m_owner.name()));
      if (holder !== m_holder)
        fail($sformatf("o_holder is %s, expected %s", holder.name(), m_holder.name()));
      if (lbist_refused) lbist_refused_cycles++;
      if (mbist_refused) mbist_refused_cycles++;
      if (!cut_rst_n && scan_en) fail("scan enable high during the CUT reset");
      if (refused) refusals++;
      if (check_error) begin
        check_error_cycles++;
        if (!flip_window) fail("check error without a flipped flop");
      end
    end

    se_q = scan_en;
    sp_q = shift_pulse;
  endtask

  // Optional trace window: +trace_from=<edge> +trace_to=<edge>
  int unsigned trace_from = 0;
  int unsigned trace_to = 0;

  initial begin
    capture_owed = 1'b0;
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  always @(posedge clk) begin
    #1;
    model_edge();
    if (edge_index >= trace_from && edge_index < trace_to)
      $display(
          "edge %0d: %s %s sv=%b sp=%b se=%b cs=%b dec=%b done=%b ready=%b ate=%b lbist=%b ack=%b rst=%b cut_rst=%b ref=%b",
          edge_index,
          mode.name(),
          stim.name(),
          slice_valid,
          shift_pulse,
          scan_en,
          capture_start,
          capture_decide,
          capture_done,
          path_ready,
          ate_req,
          lbist_req,
          quiesce_ack,
          rst_n,
          cut_rst_n,
          lbist_refused
      );
    edge_index++;
  end

  // ---------------------------------------------------------------------
  // Functional side: the acknowledge follows the request after a delay

  bit force_ack_low = 1'b0;
  bit ack_manual = 1'b0;
  bit ack_value = 1'b0;

  always @(posedge clk) begin
    #3;
    if (force_ack_low || !rst_n) begin
      quiesce_ack <= 1'b0;
    end else if (ack_manual) begin
      quiesce_ack <= ack_value;
    end else if (quiesce_ack != quiesce_req && ($urandom_range(0, 2) == 0)) begin
      quiesce_ack <= quiesce_req;
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus: an sc_lpct-like requester and random disturbances

  stim_e    stim;
  owner_e   session_owner;
  owner_e   session_other;
  bit       mixed = 1'b0;
  int       hold_cycles;
  disturb_e disturb;
  trigger_e trigger;
  int       trigger_delay;
  int       gap_cycles;
  int       patterns_left;
  int       slices_left;
  int       slice_gap;
  int       decide_delay;
  bit       just_shifted;
  bit       last_shift_seen;
  bit       decided_sent;
  bit       disturb_armed;
  int       conflict_cycles;
  int       reset_cycles;
  int       late_conflict_delay;
  int       session_count = 0;
  stim_e    stim_last;
  int       stim_cycles = 0;

  task automatic set_req(owner_e who, bit value);
    case (who)
      OWNER_LBIST: lbist_req <= value;
      OWNER_MBIST: mbist_req <= value;
      default: ate_req <= value;
    endcase
  endtask

  task automatic set_holder_req(bit value);
    set_req(session_owner, value);
  endtask

  task automatic set_other_req(bit value);
    set_req(session_other, value);
  endtask

  // Pick one of the two owners other than this one
  function automatic owner_e pick_other(owner_e who);
    bit first;
    first = 1'($urandom_range(0, 1));
    case (who)
      OWNER_ATE: return first ? OWNER_LBIST : OWNER_MBIST;
      OWNER_LBIST: return first ? OWNER_ATE : OWNER_MBIST;
      default: return first ? OWNER_ATE : OWNER_LBIST;
    endcase
  endfunction

  task automatic new_session();
    int pick;
    cfg.fall_settle <= 4'($urandom_range(0, 3) == 0 ? $urandom_range(1, 15) : $urandom_range(1, 4));
    cfg.rise_settle <= 4'($urandom_range(0, 3) == 0 ? $urandom_range(1, 15) : $urandom_range(1, 4));
    cfg.double_pulse <= 1'($urandom_range(0, 1));
    session_owner = ($urandom_range(0, 1) == 0) ? OWNER_LBIST : OWNER_ATE;
    session_other = (session_owner == OWNER_LBIST) ? OWNER_ATE : OWNER_LBIST;
    session_reset_cycles = ($urandom_range(0, 19) == 0) ? $urandom_range(200, 255) :
        $urandom_range(1, 24);
    reset_cycles_cfg <= RESET_CYCLES_WIDTH'(session_reset_cycles);
    late_conflict_delay = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 40) : 0;
    pick = $urandom_range(0, 99);
    if (pick < 25) disturb = D_NONE;
    else if (pick < 45) disturb = D_RELEASE;
    else if (pick < 65) disturb = D_ACK_DROP;
    else if (pick < 85) disturb = D_CONFLICT;
    else disturb = D_RESET;
    pick = $urandom_range(0, 2);
    trigger = trigger_e'(pick);
    case (trigger)
      T_REQUEST: trigger_delay = $urandom_range(0, 40);
      T_CAPTURE_START: trigger_delay = $urandom_range(0, 8);
      default: trigger_delay = $urandom_range(0, 20);
    endcase
    disturb_armed = (disturb != D_NONE) && (trigger == T_REQUEST);
    patterns_left = $urandom_range(1, 4);
    gap_cycles    = $urandom_range(0, 6);

    // With the memory BIST, every owner takes part. The memory BIST holds
    // the path for a while and has no capture to trigger on.
    if (mixed) begin
      pick = $urandom_range(0, 2);
      session_owner = (pick == 0) ? OWNER_ATE : (pick == 1) ? OWNER_LBIST : OWNER_MBIST;
      session_other = pick_other(session_owner);
      hold_cycles = ($urandom_range(0, 4) == 0) ? $urandom_range(200, 600) : $urandom_range(1, 60);
      if (session_owner == OWNER_MBIST) begin
        trigger = T_REQUEST;
        trigger_delay = $urandom_range(0, 60);
        disturb_armed = disturb != D_NONE;
      end
    end
    session_count++;
    if (session_count % 100 == 0)
      $display(
          "session %0d: %0d shift edges, %0d capture edges, %0d refusals so far",
          session_count,
          shift_edges,
          capture_edges,
          refusals
      );
  endtask

  task automatic new_pattern();
    slices_left     = $urandom_range(1, 6);
    slice_gap       = $urandom_range(0, 2);
    last_shift_seen = 1'b0;
    decided_sent    = 1'b0;
    just_shifted    = 1'b0;
  endtask

  // Fire the session's disturbance
  task automatic fire_disturbance();
    disturb_armed = 1'b0;
    case (disturb)
      D_RELEASE: begin
        set_holder_req(1'b0);
        stim = S_END;
      end
      D_ACK_DROP: begin
        force_ack_low = 1'b1;
        stim = S_END;
      end
      D_CONFLICT: begin
        set_other_req(1'b1);
        conflict_cycles = $urandom_range(1, 6);
      end
      D_RESET: begin
        rst_n <= 1'b0;
        reset_cycles = $urandom_range(1, 4);
        stim = S_END;
      end
      default: ;
    endcase
  endtask

  // Hold the path for the memory BIST, then withdraw the request
  task automatic hold_step();
    if (hold_cycles > 0) begin
      hold_cycles--;
    end else begin
      set_holder_req(1'b0);
      stim = S_END;
    end
  endtask

  // Present slices; each one stays through its shift pulse cycle
  task automatic load_step();
    if (slice_valid && shift_pulse) begin
      slices_left--;
      just_shifted = 1'b1;
      slice_gap = $urandom_range(0, 3) == 0 ? $urandom_range(1, 3) : 0;
      if (slices_left == 0) begin
        stim = S_CAPTURE;
        decide_delay = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 20);
        if (disturb != D_NONE && trigger == T_CAPTURE_START) disturb_armed = 1'b1;
        if ($urandom_range(0, 1) == 0) begin
          capture_start <= 1'b1;
          last_shift_seen = 1'b1;
        end
      end
    end else if (slice_valid && !just_shifted) begin
      slice_valid <= 1'b1;
    end else begin
      just_shifted = 1'b0;
      if (slice_gap > 0) begin
        slice_gap--;
        slice_valid <= 1'b0;
      end else begin
        slice_valid <= 1'b1;
      end
    end
  endtask

  task automatic stimulus_step();
    // Stop on a stuck session
    if (stim == stim_last) stim_cycles++;
    else stim_cycles = 0;
    stim_last = stim;
    if (stim_cycles > 5000) $fatal(1, "TEST FAILED: stimulus stuck in %s", stim.name());


    capture_start  <= 1'b0;
    capture_decide <= 1'b0;
    capture_take   <= 1'b0;

    // Count down disturbances, then fire a new one
    if (conflict_cycles > 0) begin
      conflict_cycles--;
      if (conflict_cycles == 0) set_other_req(1'b0);
    end
    if (reset_cycles > 0) begin
      reset_cycles--;
      if (reset_cycles == 0) rst_n <= 1'b1;
    end
    if (disturb_armed) begin
      if (trigger_delay == 0) fire_disturbance();
      else trigger_delay--;
    end

    // Abandon the session once the path is lost
    if (stim inside {S_LOAD, S_CAPTURE, S_WAIT_DONE} && !path_ready) stim = S_END;
    if (stim == S_HOLD && !mbist_grant) stim = S_END;

    case (stim)
      S_GAP: begin
        slice_valid <= 1'b0;
        if (gap_cycles > 0) begin
          gap_cycles--;
        end else if (!quiesce_req && !quiesce_ack && reset_cycles == 0) begin
          new_session();
          set_holder_req(1'b1);
          stim = S_REQUEST;
        end
      end

      S_REQUEST: begin
        // The other side won the path, so this request stays refused: withdraw it
        if (holder != OWNER_NONE && holder != session_owner) begin
          stim = S_END;
        end else if (session_owner == OWNER_MBIST && mbist_grant) begin
          stim = S_HOLD;
        end else if (path_ready) begin
          new_pattern();
          stim = S_LOAD;
        end
      end

      S_HOLD: hold_step();

      S_LOAD: load_step();

      S_CAPTURE: begin
        // The next slice may wait through the capture window
        slice_valid <= (patterns_left > 1) && ($urandom_range(0, 3) == 0);
        if (!last_shift_seen) begin
          capture_start <= 1'b1;
          last_shift_seen = 1'b1;
          if (decide_delay == 0) begin
            capture_decide <= 1'b1;
            capture_take   <= 1'($urandom_range(0, 3) != 0);
            decided_sent = 1'b1;
          end
        end else if (!decided_sent) begin
          if (decide_delay <= 1) begin
            capture_decide <= 1'b1;
            capture_take   <= 1'($urandom_range(0, 3) != 0);
            decided_sent = 1'b1;
            if (disturb != D_NONE && trigger == T_DECIDE) disturb_armed = 1'b1;
          end else begin
            decide_delay--;
          end
        end
        if (decided_sent) stim = S_WAIT_DONE;
      end

      S_WAIT_DONE: begin
        if (capture_done) begin
          patterns_left--;
          if (patterns_left == 0) begin
            slice_valid <= 1'b0;
            set_holder_req(1'b0);
            stim = S_END;
          end else begin
            new_pattern();
            stim = S_LOAD;
            load_step();
          end
        end
      end

      S_END: begin
        if (!shift_pulse) slice_valid <= 1'b0;
        // Ask for the path from the other side while this one is released
        if (late_conflict_delay > 0 && conflict_cycles == 0) begin
          late_conflict_delay--;
          if (late_conflict_delay == 0 && quiesce_req) begin
            set_other_req(1'b1);
            conflict_cycles = $urandom_range(1, 6);
          end
        end
        // A request still waiting for the acknowledge is withdrawn later
        if (reset_cycles == 0 && (!quiesce_req || stim_cycles > 40)) begin
          set_holder_req(1'b0);
          if (conflict_cycles == 0) begin
            force_ack_low = 1'b0;
            gap_cycles    = $urandom_range(0, 4);
            stim          = S_GAP;
          end
        end
      end

      default: stim = S_GAP;
    endcase
  endtask

  // Advance one cycle in the stimulus phase of the cycle
  task automatic next_cycle();
    @(posedge clk);
    #2;
  endtask

  // Flip one CUT reset flop in the middle of a cycle and release the force
  // before the next edge, so the flop keeps the flipped value until its own
  // next-state logic writes it again. A counter gets its top bit flipped,
  // which brings its end nearer early in a sequence.
  task automatic flip_cut_reset_flop(int which);
    #1;
    case (which)
      0, 4: force u_dut.cut_rst_n_r = ~u_dut.cut_rst_n_r;
      1: force u_dut.cut_hold_r = ~u_dut.cut_hold_r;
      2: force u_dut.cut_reset_count_r = u_dut.cut_reset_count_r ^ 8'h80;
      default: force u_dut.cut_hold_count_r = u_dut.cut_hold_count_r ^ 8'h80;
    endcase
    #6;
    case (which)
      0, 4: release u_dut.cut_rst_n_r;
      1: release u_dut.cut_hold_r;
      2: release u_dut.cut_reset_count_r;
      default: release u_dut.cut_hold_count_r;
    endcase
  endtask

  // Run a CUT reset sequence with one flipped flop. The model still expects
  // the full length, and the check error must be raised.
  task automatic flipped_cut_reset(int which);
    int unsigned errors_before;
    int unsigned check_errors_before;
    string names[5] = '{
        "cut_rst_n_r",
        "cut_hold_r",
        "cut_reset_count_r",
        "cut_hold_count_r",
        "cut_rst_n_r after a core reset"
    };
    $display("flip of %s in the CUT reset sequence", names[which]);
    errors_before = errors;
    check_errors_before = check_error_cycles;
    if (which == 4) begin
      rst_n <= 1'b0;
      repeat (2) next_cycle();
      rst_n <= 1'b1;
      next_cycle();
    end else begin
      lbist_req <= 1'b1;
      while (!path_ready) next_cycle();
      lbist_req <= 1'b0;
      while (cut_rst_n) next_cycle();
    end
    repeat (3) next_cycle();
    flip_cut_reset_flop(which);
    while (!cut_rst_n || !idle) next_cycle();
    if (check_error_cycles == check_errors_before)
      fail($sformatf("no check error for %s", names[which]));
    if (errors != errors_before) fail($sformatf("flip of %s changed the CUT reset", names[which]));
  endtask

  // Flip cut_hold_r high outside a reset sequence, once the power-on sequence
  // has ended. The second timer restarts with its count at the power-on
  // length, which it has already reached, so it ends at the next edge and the
  // model still expects o_cut_rst_n high at every edge. The check error must
  // flag the flip before that edge.
  task automatic flipped_hold_outside_sequence();
    int unsigned errors_before;
    $display("flip of cut_hold_r outside a CUT reset sequence");
    errors_before = errors;
    rst_n <= 1'b0;
    repeat (2) next_cycle();
    rst_n <= 1'b1;
    next_cycle();
    while (!cut_rst_n || !idle) next_cycle();
    repeat (3) next_cycle();

    // Hold the flipped value to just before the edge and look at the check
    #1;
    force u_dut.cut_hold_r = 1'b1;
    #5;
    if (!check_error) fail("no check error for cut_hold_r outside a sequence");
    release u_dut.cut_hold_r;

    // Leave time for a reset that would run too long
    repeat (CUT_RESET_LOW_CYCLES + 60) next_cycle();
    if (!cut_rst_n) fail("CUT still in reset after a flip outside a sequence");
    if (errors != errors_before)
      fail("flip of cut_hold_r outside a sequence changed the CUT reset");
  endtask

  // ---------------------------------------------------------------------
  // Flips of the control flops while the path is free. Each flop is forced
  // from just after one edge to just before the next, so it holds the
  // flipped value for that cycle, and every output must be back in
  // functional mode from the next edge on. The assertions are off for the
  // flipped cycle, as they reject the flipped values.

  localparam int IDLE_FLIPS = 8;

  task automatic force_idle_flop(int which);
    unique case (which)
      0: force u_dut.quiesce_req_r = 1'b1;
      1: force u_dut.holder_r = OWNER_ATE;
      2: force u_dut.holder_r = OWNER_LBIST;
      3: force u_dut.holder_r = OWNER_MBIST;
      4: force u_dut.scan_en_r = 1'b1;
      5: force u_dut.release_r = 1'b1;
      6: force u_dut.state_r = type (u_dut.state_r)'(4'b0001);
      default: force u_dut.state_r = type (u_dut.state_r)'(4'b1000);
    endcase
  endtask

  task automatic release_idle_flop(int which);
    unique case (which)
      0: release u_dut.quiesce_req_r;
      1, 2, 3: release u_dut.holder_r;
      4: release u_dut.scan_en_r;
      5: release u_dut.release_r;
      default: release u_dut.state_r;
    endcase
  endtask

  task automatic flipped_idle_flop(int which);
    string names[IDLE_FLIPS] = '{
        "quiesce_req_r",
        "holder_r to the tester",
        "holder_r to LBIST",
        "holder_r to the memory BIST",
        "scan_en_r",
        "release_r",
        "state_r bit 0",
        "state_r bit 3"
    };
    bit flipped;
    $display("flip of %s while the path is free", names[which]);
    wait_free();
    repeat (3) next_cycle();
    $assertoff;
    #1;
    force_idle_flop(which);
    #1;
    flipped = (which == 0) ? (quiesce_req && !idle) : (which inside {1, 2, 3}) ?
        holder != OWNER_NONE : (which == 4) ? scan_en : (which == 5) ? u_dut.release_r : !idle;
    if (!flipped) fail($sformatf("flip of %s not seen at the outputs", names[which]));
    #4;
    release_idle_flop(which);
    next_cycle();
    if (quiesce_req || scan_en || holder != OWNER_NONE || owner != OWNER_NONE || !idle ||
        mbist_held || path_ready || u_dut.release_r || !gate_en)
      fail($sformatf("flip of %s not undone at the next edge", names[which]));
    $asserton;
    repeat (3) next_cycle();
  endtask

  // Flip the state code while LBIST owns the path. The illegal code must
  // release the path: scan enable falls at the next edge, the CUT reset runs
  // with the request held, and the request falls only after it. The model
  // does not follow the flip, so it is off until a core reset.
  task automatic flipped_owned_state();
    int unsigned reset_low;
    int unsigned waited;
    $display("flip of state_r bit 0 while LBIST owns the path");
    wait_free();
    lbist_req <= 1'b1;
    while (!path_ready) next_cycle();
    repeat (5) next_cycle();
    checking = 1'b0;
    $assertoff;
    #1;
    force u_dut.state_r = type (u_dut.state_r)'(u_dut.state_r ^ 4'b0001);
    #5;
    release u_dut.state_r;
    next_cycle();
    if (scan_en || !quiesce_req || path_ready || owner != OWNER_NONE || holder != OWNER_LBIST)
      fail("illegal state code did not start a release with the request held");
    $asserton;
    reset_low = 0;
    waited = 0;
    while (quiesce_req && waited < 200) begin
      if (!cut_rst_n) reset_low++;
      if (scan_en) fail("scan enable high after the illegal state code");
      next_cycle();
      waited++;
    end
    if (quiesce_req) fail("request still high 200 cycles after the illegal state code");
    if (reset_low != int'(reset_cycles_cfg))
      fail($sformatf(
           "CUT reset of %0d cycles after the illegal state code, expected %0d",
           reset_low,
           reset_cycles_cfg
           ));
    lbist_req <= 1'b0;
    rst_n <= 1'b0;
    repeat (2) next_cycle();
    rst_n <= 1'b1;
    next_cycle();
  endtask

  // ---------------------------------------------------------------------
  // Directed tests of the memory BIST as third owner. The model checks every
  // edge; these add the sequence that each case must show.

  int unsigned cut_edge_count = 0;
  always @(posedge cut_clk) cut_edge_count++;

  task automatic wait_free();
    while (!idle || !cut_rst_n) next_cycle();
  endtask

  // Check the outputs of a cycle in which the memory BIST holds the grant
  task automatic expect_granted(string where);
    expect_bit({"o_mbist_grant ", where}, mbist_grant, 1'b1);
    expect_bit({"o_mbist_held ", where}, mbist_held, 1'b1);
    expect_bit({"o_scan_en ", where}, scan_en, 1'b0);
    expect_bit({"o_gate_en ", where}, gate_en, 1'b1);
    expect_bit({"o_path_ready ", where}, path_ready, 1'b0);
    expect_bit({"o_shift_pulse ", where}, shift_pulse, 1'b0);
    expect_bit({"o_capture_done ", where}, capture_done, 1'b0);
    expect_bit({"o_cut_rst_n ", where}, cut_rst_n, 1'b1);
    if (owner !== OWNER_MBIST) fail($sformatf("o_owner is %s %s", owner.name(), where));
  endtask

  // Ask for the path from a free path and acknowledge after ack_delay cycles
  task automatic mbist_take(int ack_delay);
    wait_free();
    ack_value = 1'b0;
    mbist_req = 1'b1;
    next_cycle();
    expect_bit("o_quiesce_req after the request", quiesce_req, 1'b1);
    expect_bit("o_mbist_held after the request", mbist_held, 1'b1);
    expect_bit("o_mbist_grant before the acknowledge", mbist_grant, 1'b0);
    repeat (ack_delay) begin
      next_cycle();
      expect_bit("o_mbist_grant before the acknowledge", mbist_grant, 1'b0);
      expect_bit("o_scan_en in the quiesce wait", scan_en, 1'b0);
      expect_bit("o_gate_en in the quiesce wait", gate_en, 1'b1);
    end
    ack_value = 1'b1;
    next_cycle();
    expect_granted("after the acknowledge");
  endtask

  // Hold the grant with shift and capture requests that must have no effect
  task automatic mbist_hold(int cycles);
    int unsigned edges_before;
    edges_before = cut_edge_count;
    repeat (cycles) begin
      slice_valid = 1'($urandom_range(0, 1));
      capture_start = ($urandom_range(0, 19) == 0);
      capture_decide = ($urandom_range(0, 19) == 0);
      capture_take = 1'b1;
      next_cycle();
      expect_granted("in the hold");
    end
    slice_valid    = 1'b0;
    capture_start  = 1'b0;
    capture_decide = 1'b0;
    capture_take   = 1'b0;
    if (cut_edge_count - edges_before != cycles)
      fail($sformatf(
           "%0d CUT clock edges in %0d cycles of the hold", cut_edge_count - edges_before, cycles));
  endtask

  // The release after the grant falls: one cycle held, then idle
  task automatic expect_release(string cause);
    int unsigned edges_before;
    edges_before = cut_edge_count;
    expect_bit({"o_mbist_grant after ", cause}, mbist_grant, 1'b0);
    expect_bit({"o_mbist_held in the release after ", cause}, mbist_held, 1'b1);
    expect_bit({"o_quiesce_req in the release after ", cause}, quiesce_req, 1'b1);
    expect_bit({"o_gate_en in the release after ", cause}, gate_en, 1'b1);
    if (owner !== OWNER_NONE) fail($sformatf("o_owner is %s after %s", owner.name(), cause));
    next_cycle();
    expect_bit({"o_mbist_held after the release after ", cause}, mbist_held, 1'b0);
    expect_bit({"o_quiesce_req after the release after ", cause}, quiesce_req, 1'b0);
    expect_bit({"o_cut_rst_n after the release after ", cause}, cut_rst_n, 1'b1);
    if (cut_edge_count - edges_before != 1)
      fail({"CUT clock stopped in the release after ", cause});
  endtask

  task automatic test_mbist_take_hold_release();
    $display("memory BIST: take, hold for 5000 cycles, release on the request");
    mbist_take(3);
    mbist_hold(5000);
    mbist_req = 1'b0;
    next_cycle();
    expect_bit("o_refused after the request fell", refused, 1'b0);
    expect_release("the request fell");
    repeat (CUT_RESET_LOW_CYCLES + 4) begin
      next_cycle();
      expect_bit("o_cut_rst_n after the memory BIST release", cut_rst_n, 1'b1);
      expect_bit("o_idle after the memory BIST release", idle, 1'b1);
    end
  endtask

  task automatic test_mbist_ack_lost();
    $display("memory BIST: release on a lost acknowledge");
    mbist_take(0);
    mbist_hold(40);
    ack_value = 1'b0;
    next_cycle();
    expect_bit("o_refused at the lost acknowledge", refused, 1'b1);
    expect_release("the acknowledge fell");
    expect_bit("o_refused once", refused, 1'b0);

    // A request left high asks again and waits for a new acknowledge
    next_cycle();
    expect_bit("o_quiesce_req of the repeated request", quiesce_req, 1'b1);
    expect_bit("o_mbist_held of the repeated request", mbist_held, 1'b1);
    repeat (6) begin
      next_cycle();
      expect_bit("o_mbist_grant without the acknowledge", mbist_grant, 1'b0);
    end
    mbist_req = 1'b0;
    next_cycle();
    expect_bit("o_quiesce_req after the withdrawal", quiesce_req, 1'b0);
    expect_bit("o_mbist_held after the withdrawal", mbist_held, 1'b0);
  endtask

  task automatic test_mbist_refuses_others();
    $display("memory BIST: the tester and LBIST are refused while it holds the path");
    mbist_take(1);
    ate_req = 1'b1;
    next_cycle();
    expect_bit("o_refused for the tester", refused, 1'b1);
    expect_granted("with the tester refused");
    repeat (5) begin
      next_cycle();
      expect_bit("o_refused once for the tester", refused, 1'b0);
      expect_granted("with the tester refused");
    end
    ate_req   = 1'b0;
    lbist_req = 1'b1;
    next_cycle();
    expect_bit("o_refused for LBIST", refused, 1'b1);
    expect_bit("o_lbist_refused", lbist_refused, 1'b1);
    repeat (10) begin
      next_cycle();
      expect_bit("o_lbist_refused while LBIST asks", lbist_refused, 1'b1);
      expect_granted("with LBIST refused");
    end

    // LBIST stays refused after the memory BIST leaves, until it withdraws
    mbist_req = 1'b0;
    next_cycle();
    expect_release("the request fell with LBIST refused");
    repeat (10) begin
      next_cycle();
      expect_bit("o_quiesce_req with LBIST still refused", quiesce_req, 1'b0);
      expect_bit("o_lbist_refused after the release", lbist_refused, 1'b1);
    end
    lbist_req = 1'b0;
    next_cycle();
    expect_bit("o_lbist_refused after the withdrawal", lbist_refused, 1'b0);

    // The tester in the quiesce wait and in the release cycle
    ack_value = 1'b0;
    mbist_req = 1'b1;
    next_cycle();
    ate_req = 1'b1;
    next_cycle();
    expect_bit("o_refused for the tester in the quiesce wait", refused, 1'b1);
    expect_bit("o_mbist_held with the tester refused", mbist_held, 1'b1);
    ate_req   = 1'b0;
    ack_value = 1'b1;
    next_cycle();
    next_cycle();
    expect_granted("after the wait");
    mbist_req = 1'b0;
    next_cycle();
    ate_req = 1'b1;
    next_cycle();
    expect_bit("o_refused for the tester in the release cycle", refused, 1'b1);
    repeat (8) begin
      next_cycle();
      expect_bit("o_quiesce_req with the tester refused", quiesce_req, 1'b0);
    end
    ate_req = 1'b0;
    next_cycle();
  endtask

  // The memory BIST asks while the tester or LBIST holds the path
  task automatic test_mbist_refused(owner_e other);
    $display("memory BIST: refused while %s holds the path", other.name());
    wait_free();
    ack_value = 1'b1;
    set_req(other, 1'b1);
    next_cycle();
    while (!path_ready) next_cycle();
    mbist_req = 1'b1;
    next_cycle();
    expect_bit("o_mbist_refused", mbist_refused, 1'b1);
    expect_bit("o_refused for the memory BIST", refused, 1'b1);
    expect_bit("o_mbist_held while refused", mbist_held, 1'b0);
    repeat (20) begin
      next_cycle();
      expect_bit("o_mbist_refused while it asks", mbist_refused, 1'b1);
      expect_bit("o_mbist_grant while refused", mbist_grant, 1'b0);
      expect_bit("o_path_ready of the holder", path_ready, 1'b1);
      if (holder !== other) fail($sformatf("o_holder is %s", holder.name()));
    end

    // It stays refused through the release and after it, until it withdraws
    set_req(other, 1'b0);
    next_cycle();
    while (quiesce_req) begin
      next_cycle();
      expect_bit("o_mbist_refused in the release", mbist_refused, 1'b1);
      expect_bit("o_mbist_held in the release", mbist_held, 1'b0);
    end
    repeat (10) begin
      next_cycle();
      expect_bit("o_quiesce_req with the memory BIST refused", quiesce_req, 1'b0);
      expect_bit("o_mbist_refused after the release", mbist_refused, 1'b1);
    end
    mbist_req = 1'b0;
    next_cycle();
    expect_bit("o_mbist_refused after the withdrawal", mbist_refused, 1'b0);
  endtask

  // Requests in the same cycle: the tester, then the memory BIST, then LBIST
  task automatic simultaneous(bit ate, bit mbist, bit lbist, owner_e winner);
    $display("simultaneous requests: tester %0d, memory BIST %0d, LBIST %0d", ate, mbist, lbist);
    wait_free();
    ack_value = 1'b0;
    ate_req   = ate;
    mbist_req = mbist;
    lbist_req = lbist;
    next_cycle();
    if (holder !== winner)
      fail($sformatf("o_holder is %s, expected %s", holder.name(), winner.name()));
    next_cycle();
    expect_bit("o_mbist_refused of the loser", mbist_refused, mbist && winner != OWNER_MBIST);
    expect_bit("o_lbist_refused of the loser", lbist_refused, lbist && winner != OWNER_LBIST);
    expect_bit("o_mbist_held of the winner", mbist_held, winner == OWNER_MBIST);
    ack_value = 1'b1;
    next_cycle();
    next_cycle();
    if (winner == OWNER_MBIST) begin
      expect_granted("after winning");
    end else begin
      repeat (20) if (!path_ready) next_cycle();
      expect_bit("o_path_ready of the winner", path_ready, 1'b1);
    end
    ate_req   = 1'b0;
    mbist_req = 1'b0;
    lbist_req = 1'b0;
    wait_free();
  endtask

  // The memory BIST asks in the release of an LBIST run and in its CUT reset
  task automatic test_mbist_lbist_release(bit in_cut_reset);
    if (in_cut_reset) $display("memory BIST: request in the CUT reset of an LBIST run");
    else $display("memory BIST: request in the release of an LBIST run");
    wait_free();
    ack_value = 1'b1;
    lbist_req = 1'b1;
    next_cycle();
    while (!path_ready) next_cycle();
    repeat (4) next_cycle();
    lbist_req = 1'b0;
    next_cycle();
    if (in_cut_reset) while (cut_rst_n) next_cycle();
    mbist_req = 1'b1;
    next_cycle();
    expect_bit("o_mbist_refused", mbist_refused, 1'b1);
    expect_bit("o_mbist_held while LBIST releases", mbist_held, 1'b0);
    while (quiesce_req) begin
      next_cycle();
      expect_bit("o_mbist_refused until the path is free", mbist_refused, 1'b1);
      expect_bit("o_mbist_held while LBIST releases", mbist_held, 1'b0);
    end
    if (holder !== OWNER_NONE) fail("path not free after the LBIST release");
    repeat (3) next_cycle();
    expect_bit("o_quiesce_req with the memory BIST refused", quiesce_req, 1'b0);

    // Withdrawn and asked again, the request takes the free path
    mbist_req = 1'b0;
    next_cycle();
    expect_bit("o_mbist_refused after the withdrawal", mbist_refused, 1'b0);
    mbist_req = 1'b1;
    next_cycle();
    expect_bit("o_mbist_held of the new request", mbist_held, 1'b1);
    next_cycle();
    expect_granted("with the acknowledge still high");
    mbist_req = 1'b0;
    next_cycle();
    expect_release("the request fell");
  endtask

  // A request in the CUT reset after a core reset waits, and a core reset
  // under the memory BIST frees the path at once
  task automatic test_mbist_core_reset();
    $display("memory BIST: request in the CUT reset after a core reset, core reset in the hold");
    wait_free();
    ack_value = 1'b1;
    rst_n = 1'b0;
    repeat (2) next_cycle();
    rst_n = 1'b1;
    mbist_req = 1'b1;
    next_cycle();
    while (!cut_rst_n) begin
      expect_bit("o_quiesce_req in the CUT reset", quiesce_req, 1'b0);
      expect_bit("o_mbist_refused in the CUT reset", mbist_refused, 1'b0);
      next_cycle();
    end
    next_cycle();
    expect_bit("o_mbist_held after the CUT reset", mbist_held, 1'b1);
    next_cycle();
    expect_granted("after the CUT reset");
    mbist_hold(30);
    rst_n = 1'b0;
    next_cycle();
    expect_bit("o_mbist_grant in the core reset", mbist_grant, 1'b0);
    expect_bit("o_mbist_held in the core reset", mbist_held, 1'b0);
    expect_bit("o_quiesce_req in the core reset", quiesce_req, 1'b0);
    mbist_req = 1'b0;
    rst_n = 1'b1;
    next_cycle();
    wait_free();
  endtask

  // ---------------------------------------------------------------------
  // Directed tests of the tester release around a capture. The model does
  // not follow an owed decision, so it is off until the core reset at the end.

  int unsigned pulsed_count = 0;
  int unsigned edges_after_shift;
  int unsigned pulsed_after_shift;
  always @(posedge clk) if (rst_n && pulsed_half) pulsed_count++;

  // Take the path for the tester and issue the last load shift of a pattern.
  // With drop set, the request falls in the cycle of the capture start.
  task automatic tester_last_shift(input bit drop = 1'b0);
    wait_free();
    ate_req = 1'b1;
    while (!path_ready) next_cycle();
    slice_valid = 1'b1;
    while (!shift_pulse) next_cycle();
    next_cycle();
    edges_after_shift  = cut_edge_count;
    pulsed_after_shift = pulsed_count;
    slice_valid        = 1'b0;
    capture_start      = 1'b1;
    if (drop) ate_req = 1'b0;
    if (!drop) begin
      next_cycle();
      capture_start = 1'b0;
    end
  endtask

  // Wait for the end of the release and count the capture edges and the
  // pulsed flags since the given counts
  task automatic finish_release(input int unsigned edges_before, input int unsigned pulsed_before,
                                output int edges, output int flags);
    int waited;
    waited = 0;
    while (quiesce_req && waited < 200) begin
      next_cycle();
      waited++;
    end
    if (quiesce_req) fail("tester release did not end");
    edges = int'(cut_edge_count - edges_before);
    flags = int'(pulsed_count - pulsed_before);
  endtask

  // ATE_EN falls in the fall settle, or with the capture start when delay is
  // negative, with a take decision owed: the decision follows a cycle later
  // and gets its pulses before the release. Without an owed decision the
  // path is released with no pulse.
  task automatic test_owed_release(bit double_pulse, bit owed, int delay);
    int edges;
    int flags;
    int wanted;
    $display("tester release %0d cycles into the fall settle, owed %0d, double %0d", delay, owed,
             double_pulse);
    cfg = '{rise_settle: 4'd2, fall_settle: 4'd6, double_pulse: double_pulse};
    tester_last_shift(delay < 0);
    repeat (delay) next_cycle();
    ate_req      = 1'b0;
    capture_owed = owed;
    next_cycle();
    capture_start  = 1'b0;
    capture_owed   = 1'b0;
    capture_decide = owed;
    capture_take   = owed;
    next_cycle();
    capture_decide = 1'b0;
    capture_take   = 1'b0;
    finish_release(edges_after_shift, pulsed_after_shift, edges, flags);
    wanted = owed ? (double_pulse ? 2 : 1) : 0;
    if (edges != wanted || flags != (owed ? 1 : 0)) begin
      fail($sformatf(
           "%0d capture edges and %0d pulsed flags in the release, expected %0d and %0d",
           edges,
           flags,
           wanted,
           owed ? 1 : 0
           ));
    end
  endtask

  // The release comes up to three cycles after the last capture pulse,
  // before the rise settle ends: the capture is still reported as pulsed
  task automatic test_late_release(bit double_pulse, int delay);
    int edges;
    int flags;
    $display("tester release %0d cycles after the last capture pulse, double %0d", delay,
             double_pulse);
    cfg = '{rise_settle: 4'd8, fall_settle: 4'd2, double_pulse: double_pulse};
    tester_last_shift();
    capture_decide = 1'b1;
    capture_take   = 1'b1;
    next_cycle();
    capture_decide = 1'b0;
    capture_take   = 1'b0;
    while (!capture_pulsed) next_cycle();
    repeat (delay) next_cycle();
    ate_req = 1'b0;
    finish_release(edges_after_shift, pulsed_after_shift, edges, flags);
    if (edges != (double_pulse ? 2 : 1) || flags != 1) begin
      fail($sformatf("%0d capture edges and %0d pulsed flags for one capture", edges, flags));
    end
  endtask

  task automatic run_release_directed();
    ack_manual = 1'b1;
    ack_value  = 1'b1;
    checking   = 1'b0;
    for (int double_pulse = 0; double_pulse < 2; double_pulse++) begin
      for (int delay = -1; delay < 4; delay++) begin
        test_owed_release(1'(double_pulse), 1'b1, delay);
        test_owed_release(1'(double_pulse), 1'b0, delay);
        if (delay >= 0) test_late_release(1'(double_pulse), delay);
      end
    end
    cfg = '{rise_settle: 4'd4, fall_settle: 4'd4, double_pulse: 1'b1};
    rst_n <= 1'b0;
    repeat (2) next_cycle();
    rst_n <= 1'b1;
    next_cycle();
    ack_manual = 1'b0;
  endtask

  task automatic run_mbist_directed();
    ack_manual = 1'b1;
    ack_value  = 1'b0;
    test_mbist_take_hold_release();
    test_mbist_ack_lost();
    test_mbist_refuses_others();
    test_mbist_refused(OWNER_ATE);
    test_mbist_refused(OWNER_LBIST);
    simultaneous(1'b1, 1'b1, 1'b1, OWNER_ATE);
    simultaneous(1'b0, 1'b1, 1'b1, OWNER_MBIST);
    simultaneous(1'b1, 1'b1, 1'b0, OWNER_ATE);
    simultaneous(1'b1, 1'b0, 1'b1, OWNER_ATE);
    test_mbist_lbist_release(1'b0);
    test_mbist_lbist_release(1'b1);
    test_mbist_core_reset();
    ack_manual = 1'b0;
  endtask

  initial begin
    bit     ok;
    class_e where;
    $display("tb_occ: seed %0d, %0d sessions", SEED_OCC_SESSIONS, SESSIONS);
    void'($urandom(SEED_OCC_SESSIONS));
    rst_n                = 1'b0;
    ate_req              = 1'b0;
    lbist_req            = 1'b0;
    mbist_req            = 1'b0;
    quiesce_ack          = 1'b0;
    cfg                  = '{rise_settle: 4'd4, fall_settle: 4'd4, double_pulse: 1'b1};
    reset_cycles_cfg     = RESET_CYCLES_WIDTH'(16);
    session_reset_cycles = 16;
    late_conflict_delay  = 0;
    slice_valid          = 1'b0;
    capture_start        = 1'b0;
    capture_decide       = 1'b0;
    capture_take         = 1'b0;
    stim                 = S_GAP;
    gap_cycles           = 0;

    // Request in the first cycle after reset: it must wait for the CUT reset
    repeat (4) @(posedge clk);
    #2;
    rst_n = 1'b1;
    ate_req = 1'b1;
    session_owner = OWNER_ATE;
    disturb = D_NONE;
    stim = S_REQUEST;
    patterns_left = 2;

    while (session_count < SESSIONS) begin
      @(posedge clk);
      #2;
      stimulus_step();
    end

    // Let the last session drain
    repeat (200) begin
      @(posedge clk);
      #2;
      stimulus_step();
    end

    // Flip each CUT reset flop once, from functional mode with 40 reset cycles
    ate_req        <= 1'b0;
    lbist_req      <= 1'b0;
    slice_valid    <= 1'b0;
    capture_start  <= 1'b0;
    capture_decide <= 1'b0;
    capture_take   <= 1'b0;
    force_ack_low = 1'b0;
    while (!idle || !cut_rst_n || reset_cycles > 0) next_cycle();
    reset_cycles_cfg <= RESET_CYCLES_WIDTH'(40);
    session_reset_cycles = 40;
    flip_window = 1'b1;
    for (int which = 0; which < 5; which++) flipped_cut_reset(which);
    flipped_hold_outside_sequence();
    flip_window = 1'b0;
    for (int which = 0; which < IDLE_FLIPS; which++) flipped_idle_flop(which);
    flipped_owned_state();

    // Tester releases around a capture
    run_release_directed();

    // Memory BIST as a third owner, directed, then in random sessions with
    // the other two
    run_mbist_directed();
    $display("mixed sessions of the three owners: %0d", MIXED_SESSIONS);
    mixed         = 1'b1;
    session_count = 0;
    stim          = S_GAP;
    gap_cycles    = 0;
    while (session_count < MIXED_SESSIONS) begin
      @(posedge clk);
      #2;
      stimulus_step();
    end
    repeat (200) begin
      @(posedge clk);
      #2;
      stimulus_step();
    end

    $display("shift edges %0d, capture edges %0d, taken %0d, skipped %0d, refusals %0d",
             shift_edges, capture_edges, captures_taken, captures_skipped, refusals);
    $display("CUT reset lengths checked: %0d after a core reset, %0d after LBIST (%0d long)",
             cut_resets_checked, lbist_resets_checked, long_resets_checked);
    $display("LBIST requests withdrawn before the acknowledge: %0d, refused LBIST cycles: %0d",
             lbist_quiesce_abandoned, lbist_refused_cycles);

    // Every phase must have seen its disturbances
    ok = 1'b1;
    foreach (cov_release[c]) begin
      where = class_e'(c);
      $display("phase %-18s release %4d  ack drop %4d  conflict %4d  reset %4d", where.name(),
               cov_release[c], cov_ack_drop[c], cov_conflict[c], cov_reset[c]);
    end
    for (int c = C_WAIT; c <= C_RISE; c++) begin
      if (cov_release[c] == 0) begin
        where = class_e'(c);
        $display("ERROR: no release in phase %s", where.name());
        ok = 1'b0;
      end
      if (c != C_WAIT && cov_ack_drop[c] == 0) begin
        where = class_e'(c);
        $display("ERROR: no acknowledge drop in phase %s", where.name());
        ok = 1'b0;
      end
    end
    foreach (cov_conflict[c]) begin
      if (c <= C_CUT_RESET && cov_conflict[c] == 0) begin
        where = class_e'(c);
        $display("ERROR: no conflicting request in phase %s", where.name());
        ok = 1'b0;
      end
    end
    if (cov_reset[C_SHIFT] == 0 || cov_reset[C_PULSE] + cov_reset[C_FALL_COMMITTED] == 0) begin
      $display("ERROR: no reset in the shift or capture phase");
      ok = 1'b0;
    end
    if (lbist_resets_checked < 50 || long_resets_checked == 0) begin
      $display("ERROR: only %0d LBIST reset sequences checked, %0d long", lbist_resets_checked,
               long_resets_checked);
      ok = 1'b0;
    end
    if (lbist_quiesce_abandoned == 0 || lbist_refused_cycles == 0) begin
      $display("ERROR: no withdrawn or no refused LBIST request");
      ok = 1'b0;
    end
    $display("memory BIST: %0d grants, %0d CUT edges held, %0d refused cycles", mbist_grants,
             mbist_edges, mbist_refused_cycles);
    $display(
        "memory BIST refuses the tester %0d and LBIST %0d times, is refused by them %0d and %0d times",
        cov_mbist_refuses[0], cov_mbist_refuses[1], cov_mbist_refused[0], cov_mbist_refused[1]);
    if (cov_release[C_MBIST] == 0 || cov_ack_drop[C_MBIST] == 0 || cov_conflict[C_MBIST] == 0 ||
        cov_reset[C_MBIST] == 0) begin
      $display(
          "ERROR: a release, acknowledge drop, conflict or reset under the memory BIST is missing");
      ok = 1'b0;
    end
    foreach (cov_mbist_refuses[i]) begin
      if (cov_mbist_refuses[i] == 0 || cov_mbist_refused[i] == 0) begin
        $display("ERROR: a refusal between the memory BIST and another owner is missing");
        ok = 1'b0;
      end
    end
    if (mbist_grants < 100 || mbist_edges < 10000 || mbist_refused_cycles == 0) begin
      $display("ERROR: too few memory BIST grants, held cycles or refusals");
      ok = 1'b0;
    end
    if (cut_resets_checked < 10) begin
      $display("ERROR: only %0d CUT reset lengths checked", cut_resets_checked);
      ok = 1'b0;
    end
    if (shift_edges == 0 || captures_taken == 0 || captures_skipped == 0) ok = 1'b0;
    if (errors != 0 || !ok) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
