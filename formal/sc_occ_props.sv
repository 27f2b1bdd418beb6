// Clock controller proof harness

module sc_occ_props
  import sc_pkg::*;
  import sc_lbist_pkg::RESET_CYCLES_WIDTH;
#(
    parameter int unsigned SHIFT_BOUND = 2,
    parameter int unsigned RELEASE_BOUND = 2,
    parameter logic [3:0] CHECKS = 4'b1111
) (
    input logic                                  i_step,
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_ate_req,
    input logic                                  i_lbist_req,
    input logic                                  i_mbist_req,
    input logic                                  i_quiesce_ack,
    input capture_cfg_t                          i_capture_cfg,
    input logic         [RESET_CYCLES_WIDTH-1:0] i_reset_cycles,
    input logic                                  i_slice_valid,
    input logic                                  i_capture_start,
    input logic                                  i_capture_decide,
    input logic                                  i_capture_take
);

  localparam int unsigned SETTLE_WIDTH = 4;
  localparam logic [SETTLE_WIDTH-1:0] SETTLE_MAX = '1;
  localparam int unsigned WAIT_WIDTH = $clog2(SHIFT_BOUND + 2);
  localparam int unsigned RELEASE_WAIT_WIDTH = $clog2(RELEASE_BOUND + 2);
  localparam int unsigned SEQUENCE_WIDTH = RESET_CYCLES_WIDTH + 1;

  // Property groups
  localparam int unsigned CHECK_OWNERSHIP = 0;
  localparam int unsigned CHECK_PULSES = 1;
  localparam int unsigned CHECK_PROGRESS = 2;
  localparam int unsigned CHECK_SEQUENCE = 3;

  // Encodings of the clock controller states that the sequence invariants name
  localparam logic [3:0] OCC_ST_IDLE = 4'b0000;
  localparam logic [3:0] OCC_ST_RESET = 4'b1010;

  // Formal step state
  logic clk_r = 1'b1;

  // Ghost state, updated at every core edge
  logic started_r = 1'b0;
  logic rst_n_r = 1'b0;
  logic rst_n_prev_r = 1'b0;
  capture_cfg_t cfg_r;
  logic [RESET_CYCLES_WIDTH-1:0] reset_cycles_r;
  owner_e last_owner_r = OWNER_NONE;
  owner_e owner_r = OWNER_NONE;
  owner_e holder_r = OWNER_NONE;
  logic idle_since_owner_r = 1'b0;
  logic ate_req_r = 1'b0;
  logic lbist_req_r = 1'b0;
  logic lbist_refused_r = 1'b0;
  logic mbist_req_r = 1'b0;
  logic mbist_refused_r = 1'b0;
  logic mbist_grant_r = 1'b0;
  logic mbist_release_r = 1'b0;
  logic mbist_released_r = 1'b0;
  logic ate_blocked_r = 1'b0;
  logic lbist_blocked_r = 1'b0;
  logic mbist_blocked_r = 1'b0;
  logic ate_free_r = 1'b0;
  logic lbist_free_r = 1'b0;
  logic mbist_free_r = 1'b0;
  logic [1:0] mbist_hold_r = '0;
  logic ack_r = 1'b0;
  logic quiesce_req_r = 1'b0;
  logic path_drop_r = 1'b0;
  logic scan_en_r = 1'b0;
  logic cut_rst_n_r = 1'b0;
  logic rose_r = 1'b0;
  logic tested_r = 1'b0;
  logic capture_pulse_r = 1'b0;
  logic [1:0] window_pulses_r = '0;
  logic shift_pulse_r = 1'b0;
  logic [SETTLE_WIDTH-1:0] scan_en_age_r = '0;
  logic [WAIT_WIDTH-1:0] shift_wait_r = '0;
  logic sequence_r = 1'b0;
  logic [SEQUENCE_WIDTH-1:0] sequence_count_r = '0;
  logic sequence_done_r = 1'b0;
  logic [RELEASE_WAIT_WIDTH-1:0] release_wait_r = '0;

  owner_e owner;
  owner_e holder;
  logic path_ready;
  logic path_drop;
  logic refused;
  logic lbist_refused;
  logic mbist_grant;
  logic mbist_held;
  logic mbist_refused;
  logic idle;
  logic quiesce_req;
  logic shift_pulse;
  logic capture_done;
  logic cut_clk;
  logic scan_en;
  logic cut_rst_n;
  logic check_error;
  logic cut_pulse;
  logic capture_pulse;
  logic shift_ready;
  logic checking;
  logic [SETTLE_WIDTH-1:0] scan_en_age;
  logic holder_req_r;
  logic sequence_now;
  logic sequence_start;
  logic sequence_end;
  logic [SEQUENCE_WIDTH-1:0] sequence_count;
  logic quiesce_drop;
  sc_fdm_pkg::fdm_occ_t fdm_state;
  logic lbist_cut_reset;

  sc_occ u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_ate_req       (i_ate_req),
      .i_lbist_req     (i_lbist_req),
      .i_mbist_req     (i_mbist_req),
      .o_mbist_grant   (mbist_grant),
      .o_mbist_held    (mbist_held),
      .o_mbist_refused (mbist_refused),
      .o_owner         (owner),
      .o_holder        (holder),
      .o_path_ready    (path_ready),
      .o_path_drop     (path_drop),
      .o_refused       (refused),
      .o_lbist_refused (lbist_refused),
      .o_idle          (idle),
      .o_quiesce_req   (quiesce_req),
      .i_quiesce_ack   (i_quiesce_ack),
      .i_capture_cfg   (i_capture_cfg),
      .i_reset_cycles  (i_reset_cycles),
      .i_slice_valid   (i_slice_valid),
      .o_shift_pulse   (shift_pulse),
      .i_capture_start (i_capture_start),
      .i_capture_decide(i_capture_decide),
      .i_capture_take  (i_capture_take),
      .i_capture_owed  (1'b0),
      .o_capture_pulsed(),
      .o_capture_done  (capture_done),
      .o_cut_clk       (cut_clk),
      .o_scan_en       (scan_en),
      .o_cut_rst_n     (cut_rst_n),
      .o_fdm_state     (fdm_state),
      .o_check_error   (check_error)
  );

  // Alternate the core clock from step to step
  always_ff @(posedge i_step) begin
    clk_r <= i_clk;
  end

  // In a step with a core edge the CUT clock shows whether it pulses there.
  // A pulse with scan enable low and the CUT out of reset inside a test, before
  // the path returns to functional mode, is a capture pulse. The pulses of
  // the CUT reset sequence after an LBIST release are not, so a test ends
  // where the CUT reset starts.
  assign cut_pulse = i_clk && cut_clk;
  assign capture_pulse = cut_pulse && !scan_en && tested_r && quiesce_req && cut_rst_n;
  assign shift_ready = path_ready && scan_en && (scan_en_age_r >= cfg_r.rise_settle) &&
      i_slice_valid && !i_capture_start;
  assign checking = i_clk && rst_n_r && started_r;

  // Age of scan enable including the current cycle
  always_comb begin
    if (scan_en != scan_en_r) begin
      scan_en_age = SETTLE_WIDTH'(1);
    end else if (scan_en_age_r == SETTLE_MAX) begin
      scan_en_age = SETTLE_MAX;
    end else begin
      scan_en_age = scan_en_age_r + 1'b1;
    end
  end

  // Find the CUT reset sequence. A low period of o_cut_rst_n that starts at a
  // core edge outside reset is the sequence, one that a core reset starts or
  // joins is the reset of the CUT with the core.
  assign sequence_now = !cut_rst_n && rst_n_prev_r && (cut_rst_n_r || sequence_r);
  assign sequence_start = sequence_now && cut_rst_n_r;
  assign sequence_end = cut_rst_n && sequence_r;
  assign sequence_count = !sequence_now ? '0 : sequence_start ? SEQUENCE_WIDTH'(1) :
      (sequence_count_r == '1) ? sequence_count_r : sequence_count_r + 1'b1;
  assign holder_req_r = (holder_r == OWNER_LBIST) ? lbist_req_r :
      (holder_r == OWNER_MBIST) ? mbist_req_r : ate_req_r;
  assign quiesce_drop = quiesce_req_r && !quiesce_req && rst_n_prev_r;

  // The first CUT reset timer runs in the CUT reset state of the controller
  assign lbist_cut_reset = (u_dut.state_r == OCC_ST_RESET) && !u_dut.cut_rst_n_r;

  // Track the previous cycle
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_r <= i_rst_n && started_r;
    rst_n_prev_r <= rst_n_r;
    cfg_r <= i_capture_cfg;
    reset_cycles_r <= i_reset_cycles;
    owner_r <= owner;
    holder_r <= holder;
    ate_req_r <= i_ate_req;
    lbist_req_r <= i_lbist_req;
    lbist_refused_r <= lbist_refused;
    mbist_req_r <= i_mbist_req;
    mbist_refused_r <= mbist_refused;
    mbist_grant_r <= mbist_grant;
    mbist_release_r <= rst_n_r && mbist_grant && !(i_mbist_req && i_quiesce_ack);
    mbist_released_r <= mbist_release_r;

    // A request made while another owner holds the path, from its request to
    // the end of its release, is refused until it is withdrawn. The free
    // requests are those the path may take at this edge.
    ate_free_r <= i_ate_req && !ate_blocked_r;
    lbist_free_r <= i_lbist_req && !lbist_blocked_r;
    mbist_free_r <= i_mbist_req && !mbist_blocked_r;
    if (!rst_n_r) begin
      ate_blocked_r   <= 1'b0;
      lbist_blocked_r <= 1'b0;
      mbist_blocked_r <= 1'b0;
    end else begin
      ate_blocked_r <= i_ate_req &&
          (ate_blocked_r || ((holder != OWNER_NONE) && (holder != OWNER_ATE)));
      lbist_blocked_r <= i_lbist_req &&
          (lbist_blocked_r || ((holder != OWNER_NONE) && (holder != OWNER_LBIST)));
      mbist_blocked_r <= i_mbist_req &&
          (mbist_blocked_r || ((holder != OWNER_NONE) && (holder != OWNER_MBIST)));
    end

    // Count the cycles of a memory BIST grant, up to three
    if (!mbist_grant) begin
      mbist_hold_r <= '0;
    end else if (mbist_hold_r != '1) begin
      mbist_hold_r <= mbist_hold_r + 1'b1;
    end
    ack_r <= i_quiesce_ack;
    quiesce_req_r <= quiesce_req;
    path_drop_r <= path_drop;
    scan_en_r <= scan_en;
    cut_rst_n_r <= cut_rst_n;
    shift_pulse_r <= shift_pulse;
    scan_en_age_r <= scan_en_age;
    sequence_r <= sequence_now;
    sequence_count_r <= sequence_count;
    // A core reset ends the test and holds the CUT in reset, so it may cut a pair
    capture_pulse_r <= capture_pulse && rst_n_r;

    // Remember the last owner and whether the path went idle since
    if (owner != OWNER_NONE) begin
      last_owner_r <= owner;
      idle_since_owner_r <= 1'b0;
    end else if (!quiesce_req) begin
      idle_since_owner_r <= 1'b1;
    end

    // Note whether scan enable rose since the quiesce request
    if (!rst_n_r || !quiesce_req) begin
      rose_r <= 1'b0;
    end else if (scan_en) begin
      rose_r <= 1'b1;
    end

    // A test runs from the rise of scan enable until the path is idle again
    // or the CUT reset starts
    if (!rst_n_r || !quiesce_req || !cut_rst_n) begin
      tested_r <= 1'b0;
    end else if (scan_en) begin
      tested_r <= 1'b1;
    end

    // Count capture pulses in each window of scan enable low
    if (scan_en || !tested_r || !quiesce_req) begin
      window_pulses_r <= '0;
    end else if (capture_pulse && (window_pulses_r != '1)) begin
      window_pulses_r <= window_pulses_r + 1'b1;
    end

    // Count cycles that a slice waits on a settled, owned path
    if (rst_n_r && shift_ready && !shift_pulse) begin
      if (shift_wait_r != '1) begin
        shift_wait_r <= shift_wait_r + 1'b1;
      end
    end else begin
      shift_wait_r <= '0;
    end

    // Remember a finished CUT reset sequence until the request drops
    if (!rst_n_r || !quiesce_req) begin
      sequence_done_r <= 1'b0;
    end else if (sequence_end) begin
      sequence_done_r <= 1'b1;
    end

    // Count cycles that the request stays up after the CUT reset sequence
    if (rst_n_r && quiesce_req && (sequence_done_r || sequence_end)) begin
      if (release_wait_r != '1) begin
        release_wait_r <= release_wait_r + 1'b1;
      end
    end else begin
      release_wait_r <= '0;
    end
  end

  // Environment
  always_comb begin
    assume (i_step);
    assume (i_clk != clk_r);

    // Start in reset
    if (!started_r) begin
      assume (!i_rst_n);
    end

    // TIMING.RESET_CYCLES is 1 to 255
    assume (i_reset_cycles != '0);

    // The capture and reset settings change only while the path is idle
    if (started_r && quiesce_req) begin
      assume (i_capture_cfg == cfg_r);
      assume (i_reset_cycles == reset_cycles_r);
    end
  end

  // Reachable cases, so that no proof above holds vacuously
  always_comb begin
    if (checking) begin
      cover ((owner == OWNER_LBIST) && (last_owner_r == OWNER_ATE));
      cover ((owner == OWNER_ATE) && (last_owner_r == OWNER_LBIST));
      cover (capture_pulse && capture_pulse_r && cfg_r.double_pulse);
      cover (capture_pulse && !cfg_r.double_pulse);
      cover (capture_pulse && capture_pulse_r && (holder == OWNER_LBIST) && lbist_req_r &&
             !i_lbist_req);
      cover (shift_pulse && (shift_wait_r == WAIT_WIDTH'(SHIFT_BOUND - 1)));
      cover (sequence_end && (sequence_count_r == SEQUENCE_WIDTH'(3)));
      cover (quiesce_drop && sequence_done_r);
      cover (quiesce_drop && (holder_r == OWNER_LBIST) && !rose_r);
      cover (release_wait_r == RELEASE_WAIT_WIDTH'(RELEASE_BOUND - 1));
      cover ((owner == OWNER_MBIST) && (last_owner_r == OWNER_LBIST));
      cover ((owner == OWNER_ATE) && (last_owner_r == OWNER_MBIST));
      cover (mbist_grant && (mbist_hold_r == 2'd3) && lbist_refused && ate_req_r);
      cover (mbist_refused && !mbist_refused_r && (holder == OWNER_ATE));
      cover (mbist_refused && !mbist_refused_r && (holder == OWNER_LBIST) && !cut_rst_n);
      cover (mbist_grant_r && !mbist_grant && !ack_r && mbist_req_r);
      cover ((holder == OWNER_MBIST) && (holder_r == OWNER_NONE) && lbist_req_r);
    end
  end

  // Properties, checked at every core edge
  always_comb begin
    if (checking && CHECKS[CHECK_OWNERSHIP]) begin
      // One owner, and only while it asks for the path. The memory BIST owns
      // the path exactly while it has the grant, which implies the acknowledge.
      if (owner == OWNER_ATE) begin
        assert (ate_req_r);
      end
      if (owner == OWNER_LBIST) begin
        assert (lbist_req_r);
      end
      assert ((owner == OWNER_MBIST) == mbist_grant);
      if (mbist_grant) begin
        assert (mbist_req_r && ack_r && (holder == OWNER_MBIST) && !path_ready);
      end
      if (path_ready) begin
        assert ((owner == OWNER_ATE) || (owner == OWNER_LBIST));
      end
      assert (mbist_held == (holder == OWNER_MBIST));
      if (owner != OWNER_NONE) begin
        assert (owner == holder);
      end
      if (path_ready) begin
        assert (owner != OWNER_NONE);
      end

      // The holder keeps the path from its request to the end of the release
      assert ((holder != OWNER_NONE) == quiesce_req);
      if ((holder != OWNER_NONE) && (holder_r != OWNER_NONE)) begin
        assert (holder == holder_r);
      end
      if ((holder == OWNER_ATE) && (holder_r == OWNER_NONE)) begin
        assert (ate_req_r);
      end
      if ((holder == OWNER_LBIST) && (holder_r == OWNER_NONE)) begin
        assert (lbist_req_r && !lbist_refused_r);
      end
      if ((holder == OWNER_MBIST) && (holder_r == OWNER_NONE)) begin
        assert (mbist_req_r && !mbist_refused_r);
      end

      // The tester takes a free path first, then the memory BIST, then LBIST
      if (rst_n_prev_r && (holder_r == OWNER_NONE) && (holder != OWNER_NONE)) begin
        if (ate_free_r) begin
          assert (holder == OWNER_ATE);
        end else if (mbist_free_r) begin
          assert (holder == OWNER_MBIST);
        end else begin
          assert (holder == OWNER_LBIST);
        end
      end

      // The refused flags are exactly the refused requests, and the memory
      // BIST is refused only by another holder
      assert (lbist_refused == lbist_blocked_r);
      assert (mbist_refused == mbist_blocked_r);
      if (rst_n_prev_r && mbist_refused && !mbist_refused_r) begin
        assert ((holder_r == OWNER_ATE) || (holder_r == OWNER_LBIST));
      end

      // Scan enable never rises while the memory BIST holds the path, and its
      // release hands the path back one cycle after the grant falls
      if (holder == OWNER_MBIST) begin
        assert (!scan_en && cut_rst_n);
      end
      if (rst_n_prev_r && mbist_grant_r && mbist_req_r && ack_r) begin
        assert (mbist_grant);
      end
      if (rst_n_prev_r && mbist_release_r) begin
        assert (!mbist_grant && (holder == OWNER_MBIST) && quiesce_req);
      end
      if (rst_n_prev_r && mbist_released_r) begin
        assert ((holder == OWNER_NONE) && !quiesce_req);
      end
      if (idle) begin
        assert ((holder == OWNER_NONE) && !quiesce_req && !scan_en);
      end

      // A refused LBIST request stays refused until it is withdrawn
      if (lbist_refused) begin
        assert (lbist_req_r);
      end
      if (rst_n_prev_r && lbist_refused_r && lbist_req_r) begin
        assert (lbist_refused);
      end

      // The owner leaves exactly at the edge after a path drop
      if (rst_n_prev_r && path_drop_r) begin
        assert ((owner_r != OWNER_NONE) && (owner == OWNER_NONE));
      end
      if (rst_n_prev_r && (owner_r != OWNER_NONE) && (owner == OWNER_NONE)) begin
        assert (path_drop_r);
      end

      // The owner changes only through idle
      if ((owner != OWNER_NONE) && (last_owner_r != OWNER_NONE) && (owner != last_owner_r)) begin
        assert (idle_since_owner_r);
      end

      // Scan enable rises only after the acknowledge under the holder's
      // request, is high only with the quiesce request and never in CUT reset
      if (scan_en && !scan_en_r) begin
        assert (ack_r && holder_req_r);
      end
      if (scan_en) begin
        assert (quiesce_req);
      end
      if (!cut_rst_n) begin
        assert (!scan_en);
      end

      // The two timers of the CUT reset agree without a fault
      assert (!check_error);

      // The CUT reset sequence follows only an LBIST ownership in which scan
      // enable rose and ends before the quiesce request drops. Its length is
      // the task sequence.
      if (sequence_start) begin
        assert ((holder == OWNER_LBIST) && rose_r && quiesce_req);
      end
      if (sequence_now) begin
        assert (quiesce_req);
      end
      if (quiesce_drop) begin
        assert (cut_rst_n_r);
        assert (sequence_done_r == ((holder_r == OWNER_LBIST) && rose_r));
      end
    end

    if (checking && CHECKS[CHECK_PULSES]) begin
      // Shift pulses are at least two cycles apart
      assert (!(shift_pulse && shift_pulse_r));

      // Inside a test with scan enable high the CUT clock pulses exactly
      // with the shift pulse
      if (tested_r && scan_en) begin
        assert (cut_pulse == shift_pulse);
      end

      // After scan enable fell in an ownership, the CUT clock waits
      // FALL_SETTLE cycles, for a capture, the CUT reset and pass-through alike
      if (cut_pulse && !scan_en && rose_r) begin
        assert (scan_en_age >= cfg_r.fall_settle);
      end

      // The CUT clock runs while the CUT is in reset and while the memory
      // BIST holds the path, without shift pulses or capture ends
      if (!cut_rst_n) begin
        assert (cut_pulse);
      end
      if (holder == OWNER_MBIST) begin
        assert (cut_pulse && !shift_pulse && !capture_done);
      end

      // At most a launch-capture pair per window, on consecutive cycles,
      // and never split
      if (tested_r && quiesce_req) begin
        assert (window_pulses_r <= (cfg_r.double_pulse ? 2'd2 : 2'd1));
      end
      if (capture_pulse_r && (window_pulses_r == 2'd1) && cfg_r.double_pulse) begin
        assert (capture_pulse);
      end
    end

    // The CUT reset sequence lasts exactly i_reset_cycles cycles. The
    // property-directed engine learns a comparison of two 8-bit counts only
    // frame by frame, so this group is proved by induction, with invariants
    // of the two CUT reset timers that tie them to the sequence seen at the
    // output.
    if (started_r && CHECKS[CHECK_SEQUENCE]) begin
      if (sequence_now) begin
        assert (sequence_count <= SEQUENCE_WIDTH'(i_reset_cycles));
      end
      if (i_clk && sequence_end) begin
        assert (sequence_count_r == SEQUENCE_WIDTH'(i_reset_cycles));
      end

      // The quiesce request is high in every state but idle
      assert (quiesce_req == (u_dut.state_r != OCC_ST_IDLE));

      // The second timer runs exactly while the first one does, on the
      // complement of its count, and with the LBIST length exactly while the
      // first one runs in the CUT reset state
      assert (u_dut.cut_hold_r == !u_dut.cut_rst_n_r);
      if (!u_dut.cut_rst_n_r) begin
        assert (u_dut.cut_hold_count_r == ~u_dut.cut_reset_count_r);
      end
      assert (u_dut.cut_hold_lbist_r == lbist_cut_reset);

      // In the CUT reset state the running count is 1 to i_reset_cycles, and
      // in the sequence it is the number of its cycles so far
      if (lbist_cut_reset) begin
        assert ((u_dut.cut_reset_count_r != '0) && (u_dut.cut_reset_count_r <= i_reset_cycles));
      end
      if (sequence_now) begin
        assert (lbist_cut_reset && (sequence_count == SEQUENCE_WIDTH'(u_dut.cut_reset_count_r)));
      end
    end

    if (checking && CHECKS[CHECK_PROGRESS]) begin
      // A slice on a settled, owned path is shifted within SHIFT_BOUND cycles
      assert (shift_wait_r < WAIT_WIDTH'(SHIFT_BOUND));

      // The quiesce request drops within RELEASE_BOUND cycles of the end of
      // the CUT reset sequence
      assert (release_wait_r < RELEASE_WAIT_WIDTH'(RELEASE_BOUND));
    end
  end

endmodule
