// Instrument network proof harness

module sc_ijtag_props
  import sc_pkg::*;
  import sc_ijtag_pkg::*;
#(
    parameter logic [3:0] CHECKS = 4'b1111
) (
    input logic                            i_step,
    input logic                            i_tck,
    input logic                            i_trst_n,
    input logic                            i_tms,
    input logic                            i_tdi,
    input logic     [IJTAG_PORT_COUNT-1:0] i_ijtag_so,
    input logic     [ IJTAG_INT_COUNT-1:0] i_int_so,
    input logic                            i_bsr_tdo,
    input logic                            i_core_reset,
    input logic                            i_owned,
    input logic                            i_nib_ready,
    input logic                            i_req_ready,
    input logic                            i_rsp_valid,
    input reg_rsp_t                        i_rsp,
    input logic                            i_snap_valid,
    input status_t                         i_snap
);

  localparam int unsigned LENGTH_WIDTH = 8;
  localparam int unsigned RESET_LENGTH = top_count();

  // Property groups
  localparam int unsigned CHECK_ENABLES = 0;
  localparam int unsigned CHECK_HOLD = 1;
  localparam int unsigned CHECK_PATH = 2;
  localparam int unsigned CHECK_PARITY = 3;

  // Top-level SIBs, the path after a TAP reset
  function automatic int unsigned top_count();
    int unsigned count;
    count = 0;
    for (int sib = 0; sib < IJTAG_SIB_COUNT; sib++) begin
      if (IJTAG_PARENT[sib] < 0) begin
        count++;
      end
    end
    return count;
  endfunction

  typedef logic [IJTAG_SIB_COUNT-1:0] sibs_t;
  typedef logic [LENGTH_WIDTH-1:0] length_t;

  // Formal step state
  logic tck_r = 1'b0;
  logic started_r = 1'b0;

  // TAP and network, wired as in sc_top
  logic tdo;
  logic tdo_en;
  logic bsr_capture;
  logic bsr_shift;
  logic bsr_update;
  logic bsr_extest;
  logic tap_reset;
  logic ijtag_select;
  logic ijtag_capture;
  logic ijtag_shift;
  logic ijtag_update;
  logic ijtag_tdo;
  logic nib_valid;
  nibble_t nib_data;
  logic req_valid;
  reg_req_t req;
  logic [IJTAG_PORT_COUNT-1:0] ijtag_sel;
  logic [IJTAG_PORT_COUNT-1:0] ijtag_si;
  logic [IJTAG_INT_COUNT-1:0] int_sel;
  logic [IJTAG_INT_COUNT-1:0] int_si;
  logic parity_error;

  // Reference TAP
  tap_state_e state;
  logic ijtag;

  // Active path of the reference, from the update cells
  sibs_t open;
  sibs_t active;
  sibs_t selected;
  length_t length;

  // Ghost state before the last rising TCK edge
  sibs_t past_shift_r;
  sibs_t past_update_r;
  sibs_t past_active_r;
  logic past_update_dr_r;
  logic past_reset_r;
  length_t past_length_r;
  logic [IJTAG_INT_COUNT-1:0] past_int_sel_r;
  logic past_ijtag_r;

  // The power-on reset enters the TAP domain as TRST does, so TRST alone
  // stands for both here
  sc_tap u_tap (
      .i_tck          (i_tck),
      .i_trst_n       (i_trst_n),
      .i_tms          (i_tms),
      .i_tdi          (i_tdi),
      .o_tdo          (tdo),
      .o_tdo_en       (tdo_en),
      .o_bsr_capture  (bsr_capture),
      .o_bsr_shift    (bsr_shift),
      .o_bsr_update   (bsr_update),
      .o_bsr_extest   (bsr_extest),
      .i_bsr_tdo      (i_bsr_tdo),
      .o_tap_reset    (tap_reset),
      .o_ijtag_select (ijtag_select),
      .o_ijtag_capture(ijtag_capture),
      .o_ijtag_shift  (ijtag_shift),
      .o_ijtag_update (ijtag_update),
      .i_ijtag_tdo    (ijtag_tdo),
      .i_core_reset   (i_core_reset),
      .i_owned        (i_owned),
      .o_nib_valid    (nib_valid),
      .o_nib_data     (nib_data),
      .i_nib_ready    (i_nib_ready),
      .o_req_valid    (req_valid),
      .o_req          (req),
      .i_req_ready    (i_req_ready),
      .i_rsp_valid    (i_rsp_valid),
      .i_rsp          (i_rsp),
      .i_snap_valid   (i_snap_valid),
      .i_snap         (i_snap)
  );

  sc_ijtag u_ijtag (
      .i_tck         (i_tck),
      .i_trst_n      (i_trst_n),
      .i_tap_reset   (tap_reset),
      .i_select      (ijtag_select),
      .i_capture     (ijtag_capture),
      .i_shift       (ijtag_shift),
      .i_update      (ijtag_update),
      .i_tdi         (i_tdi),
      .o_tdo         (ijtag_tdo),
      .o_port_sel    (ijtag_sel),
      .o_port_si     (ijtag_si),
      .i_port_so     (i_ijtag_so),
      .o_int_sel     (int_sel),
      .o_int_si      (int_si),
      .i_int_so      (i_int_so),
      .o_parity_error(parity_error)
  );

  sc_ijtag_ref u_ref (
      .i_tck   (i_tck),
      .i_trst_n(i_trst_n),
      .i_tms   (i_tms),
      .i_tdi   (i_tdi),
      .o_state (state),
      .o_ijtag (ijtag)
  );

  // Alternate TCK from step to step
  always_ff @(posedge i_step) begin
    tck_r     <= i_tck;
    started_r <= 1'b1;
  end

  // Place the SIBs and add up the path from the update cells
  assign open = u_ijtag.update_r;

  sc_ijtag_path #(
      .LENGTH_WIDTH(LENGTH_WIDTH)
  ) u_path (
      .i_ijtag   (ijtag),
      .i_open    (open),
      .o_active  (active),
      .o_selected(selected),
      .o_length  (length)
  );

  // Record the cells, the path and the TAP state at every rising edge
  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      past_shift_r     <= '0;
      past_update_r    <= '0;
      past_active_r    <= '0;
      past_update_dr_r <= 1'b0;
      past_reset_r     <= 1'b1;
      past_length_r    <= LENGTH_WIDTH'(RESET_LENGTH);
      past_int_sel_r   <= '0;
      past_ijtag_r     <= 1'b0;
    end else begin
      past_shift_r     <= u_ijtag.shift_r;
      past_update_r    <= u_ijtag.update_r;
      past_active_r    <= active;
      past_update_dr_r <= ijtag && (state == TAP_UPDATE_DR);
      past_reset_r     <= (state == TAP_TEST_LOGIC_RESET);
      past_length_r    <= length;
      past_int_sel_r   <= int_sel;
      past_ijtag_r     <= ijtag;
    end
  end

  // Environment
  always_comb begin
    assume (i_step);
    assume (i_tck != tck_r);

    // Start in TRST
    if (!started_r) begin
      assume (!i_trst_n);
    end
  end

  // Reachable cases, so that no proof above holds vacuously
  always_comb begin
    for (int port = 0; port < IJTAG_PORT_COUNT; port++) begin
      cover (ijtag_sel[port] && ijtag_update);
    end
    for (int segment = 0; segment < IJTAG_INT_COUNT; segment++) begin
      cover (int_sel[segment] && ijtag_update);
      cover (past_int_sel_r[segment] && !int_sel[segment] && past_update_dr_r);
    end
    cover (ijtag_capture && (length > LENGTH_WIDTH'(IJTAG_SIB_COUNT)));
    cover (past_update_dr_r && (length != past_length_r));
    cover (!ijtag && (open != '0) && (state == TAP_SHIFT_DR));
  end

  // Properties
  always_comb begin
    if (CHECKS[CHECK_ENABLES]) begin
      // Enables exactly in the data register states of IJTAG
      assert (ijtag_capture == (ijtag && (state == TAP_CAPTURE_DR)));
      assert (ijtag_shift == (ijtag && (state == TAP_SHIFT_DR)));
      assert (ijtag_update == (ijtag && (state == TAP_UPDATE_DR)));
      assert (tap_reset == (state == TAP_TEST_LOGIC_RESET));

      // A port or internal segment selected exactly with IJTAG, no TAP reset and
      // every SIB above it open, since the selects gate the shared enables
      for (int sib = 0; sib < IJTAG_SIB_COUNT; sib++) begin
        if (IJTAG_PORT[sib] >= 0) begin
          assert (ijtag_sel[IJTAG_PORT[sib]] == (selected[sib] && !tap_reset));
        end
        if (IJTAG_INT[sib] >= 0) begin
          assert (int_sel[IJTAG_INT[sib]] == (selected[sib] && !tap_reset));
        end
      end
    end

    // A SIB off the active path keeps both cells
    if (CHECKS[CHECK_HOLD]) begin
      for (int sib = 0; sib < IJTAG_SIB_COUNT; sib++) begin
        assert (past_active_r[sib] || past_reset_r ||
                ((u_ijtag.shift_r[sib] == past_shift_r[sib]) &&
                 (u_ijtag.update_r[sib] == past_update_r[sib])));
      end
    end

    // The path changes only at Update-DR of IJTAG or a TAP reset
    if (CHECKS[CHECK_PATH]) begin
      assert (past_update_dr_r || past_reset_r || (u_ijtag.update_r == past_update_r));
      assert (past_update_dr_r || past_reset_r || (length == past_length_r));

      // Under IJTAG an internal segment joins or leaves the path only at
      // Update-DR or a TAP reset, never during a scan
      assert (past_update_dr_r || past_reset_r || (state == TAP_TEST_LOGIC_RESET) || !ijtag ||
              !past_ijtag_r || (int_sel == past_int_sel_r));
    end

    // A fault-free network never raises its parity error
    if (CHECKS[CHECK_PARITY]) begin
      assert (!parity_error);
    end
  end

  // No enable inside a SIB off the active path
  for (genvar sib = 0; sib < IJTAG_SIB_COUNT; sib++) begin : g_sib
    always_comb begin
      if (CHECKS[CHECK_HOLD]) begin
        assert (active[sib] || !(u_ijtag.g_sib[sib].u_sib.capture_en ||
                                 u_ijtag.g_sib[sib].u_sib.shift_en ||
                                 u_ijtag.g_sib[sib].u_sib.update_en));
      end
    end
  end

endmodule
