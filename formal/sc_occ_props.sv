// Clock controller proof harness

module sc_occ_props
  import sc_pkg::*;
#(
    parameter int unsigned SHIFT_BOUND = 2,
    parameter logic [2:0] CHECKS = 3'b111
) (
    input logic         i_step,
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_ate_req,
    input logic         i_lbist_req,
    input logic         i_quiesce_ack,
    input capture_cfg_t i_capture_cfg,
    input logic         i_slice_valid,
    input logic         i_capture_start,
    input logic         i_capture_decide,
    input logic         i_capture_take
);

  localparam int unsigned SETTLE_WIDTH = 4;
  localparam int unsigned WAIT_WIDTH = $clog2(SHIFT_BOUND + 2);

  // Property groups
  localparam int unsigned CHECK_OWNERSHIP = 0;
  localparam int unsigned CHECK_PULSES = 1;
  localparam int unsigned CHECK_PROGRESS = 2;

  // Formal step state
  logic clk_r = 1'b1;

  // Ghost state, updated at every core edge
  logic started_r = 1'b0;
  logic rst_n_r = 1'b0;
  capture_cfg_t cfg_r;
  owner_e last_owner_r = OWNER_NONE;
  logic idle_since_owner_r = 1'b0;
  logic ate_req_r = 1'b0;
  logic lbist_req_r = 1'b0;
  logic ack_r = 1'b0;
  logic scan_en_r = 1'b0;
  logic tested_r = 1'b0;
  logic capture_pulse_r = 1'b0;
  logic [1:0] window_pulses_r = '0;
  logic shift_pulse_r = 1'b0;
  logic [SETTLE_WIDTH-1:0] scan_en_age_r = '0;
  logic [WAIT_WIDTH-1:0] shift_wait_r = '0;

  owner_e owner;
  logic path_ready;
  logic refused;
  logic quiesce_req;
  logic shift_pulse;
  logic capture_done;
  logic cut_clk;
  logic scan_en;
  logic cut_rst_n;
  logic cut_pulse;
  logic capture_pulse;
  logic shift_ready;
  logic checking;
  sc_fdm_pkg::fdm_occ_t fdm_state;

  sc_occ u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_ate_req       (i_ate_req),
      .i_lbist_req     (i_lbist_req),
      .o_owner         (owner),
      .o_path_ready    (path_ready),
      .o_refused       (refused),
      .o_quiesce_req   (quiesce_req),
      .i_quiesce_ack   (i_quiesce_ack),
      .i_capture_cfg   (i_capture_cfg),
      .i_slice_valid   (i_slice_valid),
      .o_shift_pulse   (shift_pulse),
      .i_capture_start (i_capture_start),
      .i_capture_decide(i_capture_decide),
      .i_capture_take  (i_capture_take),
      .o_capture_done  (capture_done),
      .o_cut_clk       (cut_clk),
      .o_scan_en       (scan_en),
      .o_cut_rst_n     (cut_rst_n),
      .o_fdm_state     (fdm_state)
  );

  // Alternate the core clock from step to step
  always_ff @(posedge i_step) begin
    clk_r <= i_clk;
  end

  // In a step with a core edge the CUT clock shows whether it pulses there.
  // A pulse with scan enable low inside a test, before the path returns to
  // functional mode, is a capture pulse.
  assign cut_pulse = i_clk && cut_clk;
  assign capture_pulse = cut_pulse && !scan_en && tested_r && quiesce_req;
  assign shift_ready = path_ready && scan_en && (scan_en_age_r >= cfg_r.rise_settle) &&
      i_slice_valid && !i_capture_start;
  assign checking = i_clk && rst_n_r && started_r;

  // Track the previous cycle
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_r <= i_rst_n && started_r;
    cfg_r <= i_capture_cfg;
    ate_req_r <= i_ate_req;
    lbist_req_r <= i_lbist_req;
    ack_r <= i_quiesce_ack;
    scan_en_r <= scan_en;
    shift_pulse_r <= shift_pulse;
    // A core reset ends the test and holds the CUT in reset, so it may cut a pair
    capture_pulse_r <= capture_pulse && rst_n_r;

    // Remember the last owner and whether the path went idle since
    if (owner != OWNER_NONE) begin
      last_owner_r <= owner;
      idle_since_owner_r <= 1'b0;
    end else if (!quiesce_req) begin
      idle_since_owner_r <= 1'b1;
    end

    // A test runs from the rise of scan enable until the path is idle again
    if (!rst_n_r || !quiesce_req) begin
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

    // Count cycles of scan enable at its value
    if (scan_en != scan_en_r) begin
      scan_en_age_r <= SETTLE_WIDTH'(1);
    end else if (scan_en_age_r != '1) begin
      scan_en_age_r <= scan_en_age_r + 1'b1;
    end

    // Count cycles that a slice waits on a settled, owned path
    if (rst_n_r && shift_ready && !shift_pulse) begin
      if (shift_wait_r != '1) begin
        shift_wait_r <= shift_wait_r + 1'b1;
      end
    end else begin
      shift_wait_r <= '0;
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

    // The capture settings change only while the path is idle
    if (started_r && quiesce_req) begin
      assume (i_capture_cfg == cfg_r);
    end
  end

  // Reachable cases, so that no proof above holds vacuously
  always_comb begin
    if (checking) begin
      cover ((owner == OWNER_LBIST) && (last_owner_r == OWNER_ATE));
      cover (capture_pulse && capture_pulse_r && cfg_r.double_pulse);
      cover (capture_pulse && !cfg_r.double_pulse);
      cover (shift_pulse && (shift_wait_r == WAIT_WIDTH'(SHIFT_BOUND - 1)));
    end
  end

  // Properties, checked at every core edge
  always_comb begin
    if (checking && CHECKS[CHECK_OWNERSHIP]) begin
      // At most one owner, and only while it asks for the path
      assert (owner != owner_e'(2'b11));
      if (owner == OWNER_ATE) begin
        assert (ate_req_r);
      end
      if (owner == OWNER_LBIST) begin
        assert (lbist_req_r);
      end
      if (path_ready) begin
        assert (owner != OWNER_NONE);
      end

      // The owner changes only through idle
      if ((owner != OWNER_NONE) && (last_owner_r != OWNER_NONE) && (owner != last_owner_r)) begin
        assert (idle_since_owner_r);
      end

      // Scan enable rises only after the acknowledge and only under the request
      if (scan_en && !scan_en_r) begin
        assert (ack_r);
      end
      if (scan_en) begin
        assert (quiesce_req);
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

      // At most a launch-capture pair per window, on consecutive cycles,
      // and never split
      if (tested_r && quiesce_req) begin
        assert (window_pulses_r <= (cfg_r.double_pulse ? 2'd2 : 2'd1));
      end
      if (capture_pulse_r && (window_pulses_r == 2'd1) && cfg_r.double_pulse) begin
        assert (capture_pulse);
      end
    end

    // A slice on a settled, owned path is shifted within SHIFT_BOUND cycles
    if (checking && CHECKS[CHECK_PROGRESS]) begin
      assert (shift_wait_r < WAIT_WIDTH'(SHIFT_BOUND));
    end
  end

endmodule
