// IEEE 1687 instrument network

module sc_ijtag
  import sc_ijtag_pkg::*;
(
    input logic i_tck,
    input logic i_trst_n,
    input logic i_tap_reset,

    // IJTAG instruction and the data register states of the TAP
    input logic i_select,
    input logic i_capture,
    input logic i_shift,
    input logic i_update,

    input  logic i_tdi,
    output logic o_tdo,

    // External instrument ports
    output logic [IJTAG_PORT_COUNT-1:0] o_port_sel,
    output logic [IJTAG_PORT_COUNT-1:0] o_port_si,
    input  logic [IJTAG_PORT_COUNT-1:0] i_port_so,

    // Internal segments, each a register-access TDR of the block
    output logic [IJTAG_INT_COUNT-1:0] o_int_sel,
    output logic [IJTAG_INT_COUNT-1:0] o_int_si,
    input  logic [IJTAG_INT_COUNT-1:0] i_int_so,

    // Parity of the update cells, registered on TCK
    output logic o_parity_error
);

  // Cells of every SIB, bit i is table row i
  logic [IJTAG_SIB_COUNT-1:0] shift_r;
  logic [IJTAG_SIB_COUNT-1:0] update_r;
  logic [IJTAG_SIB_COUNT-1:0] update_nxt;

  // Path of the current scan
  logic [IJTAG_SIB_COUNT-1:0] active;
  logic [IJTAG_SIB_COUNT-1:0] selected;
  logic [IJTAG_SIB_COUNT-1:0] scan_in;
  logic [IJTAG_SIB_COUNT-1:0] segment_so;

  // Parity
  logic                       parity_r;
  logic                       parity_nxt;
  logic                       parity_error_r;
  logic                       parity_error_nxt;

  // Build the network from the table
  for (genvar sib = 0; sib < IJTAG_SIB_COUNT; sib++) begin : g_sib

    // Place the SIB on the active path
    if (IJTAG_PARENT[sib] < 0) begin : g_top
      assign active[sib] = i_select;
    end else begin : g_nested
      assign active[sib] = selected[IJTAG_PARENT[sib]];
    end

    assign selected[sib] = active[sib] && update_r[sib];

    // Connect the scan input to the previous SIB or to the segment input
    if (IJTAG_PREV[sib] >= 0) begin : g_after_prev
      assign scan_in[sib] = shift_r[IJTAG_PREV[sib]];
    end else if (IJTAG_PARENT[sib] >= 0) begin : g_segment_first
      assign scan_in[sib] = scan_in[IJTAG_PARENT[sib]];
    end else begin : g_path_first
      assign scan_in[sib] = i_tdi;
    end

    // Take the hosted segment's output from its last SIB, its port or its internal TDR
    if (IJTAG_LAST_CHILD[sib] >= 0) begin : g_host_sibs
      assign segment_so[sib] = shift_r[IJTAG_LAST_CHILD[sib]];
    end else if (IJTAG_PORT[sib] >= 0) begin : g_host_port
      assign segment_so[sib]             = i_port_so[IJTAG_PORT[sib]];
      assign o_port_sel[IJTAG_PORT[sib]] = selected[sib];
      assign o_port_si[IJTAG_PORT[sib]]  = scan_in[sib];
    end else if (IJTAG_INT[sib] >= 0) begin : g_host_internal
      assign segment_so[sib]           = i_int_so[IJTAG_INT[sib]];
      assign o_int_sel[IJTAG_INT[sib]] = selected[sib];
      assign o_int_si[IJTAG_INT[sib]]  = scan_in[sib];
    end else begin : g_host_none
      $error("sc_ijtag: SIB %0d hosts no SIBs, port or internal segment", sib);
    end

    sc_ijtag_sib u_sib (
        .i_tck       (i_tck),
        .i_trst_n    (i_trst_n),
        .i_tap_reset (i_tap_reset),
        .i_active    (active[sib]),
        .i_capture   (i_capture),
        .i_shift     (i_shift),
        .i_update    (i_update),
        .i_si        (scan_in[sib]),
        .i_segment_so(segment_so[sib]),
        .o_shift     (shift_r[sib]),
        .o_update    (update_r[sib]),
        .o_update_nxt(update_nxt[sib])
    );

    // Check the table row
    if (IJTAG_PARENT[sib] >= sib) begin : g_bad_parent
      $error("sc_ijtag: SIB %0d comes before its parent", sib);
    end
    if (IJTAG_DEPTH[sib] != ((IJTAG_PARENT[sib] < 0) ? 0 : IJTAG_DEPTH[IJTAG_PARENT[sib]] + 1) ||
        IJTAG_DEPTH[sib] > int'(IJTAG_MAX_DEPTH)) begin : g_bad_depth
      $error("sc_ijtag: depth of SIB %0d differs from its parent's", sib);
    end
  end

  // Drive TDO from the end of the path
  assign o_tdo = shift_r[IJTAG_TOP_LAST];

  // Write the parity of the new update cells at Update-DR and reset
  always_comb begin
    parity_nxt = parity_r;
    if (i_tap_reset) begin
      parity_nxt = 1'b0;
    end else if (i_update) begin
      parity_nxt = ^update_nxt;
    end
  end

  // Check the update cells in every cycle
  assign parity_error_nxt = (^update_r) != parity_r;

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      parity_r       <= 1'b0;
      parity_error_r <= 1'b0;
    end else begin
      parity_r       <= parity_nxt;
      parity_error_r <= parity_error_nxt;
    end
  end

  assign o_parity_error = parity_error_r;

  // Assertions
`ifndef SYNTHESIS
  bit checked_r;

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      checked_r <= 1'b0;
    end else begin
      checked_r <= 1'b1;
    end
  end

  property p_enables_need_instruction;
    @(posedge i_tck) disable iff (!checked_r) i_capture || i_shift || i_update |-> i_select;
  endproperty
  a_enables_need_instruction :
  assert property (p_enables_need_instruction);

  property p_enables_exclusive;
    @(posedge i_tck) disable iff (!checked_r) $onehot0(
        {i_capture, i_shift, i_update}
    );
  endproperty
  a_enables_exclusive :
  assert property (p_enables_exclusive);

  property p_selects_need_instruction;
    @(posedge i_tck) disable iff (!checked_r) (active != '0) || (o_port_sel != '0) ||
        (o_int_sel != '0) |-> i_select;
  endproperty
  a_selects_need_instruction :
  assert property (p_selects_need_instruction);

  property p_path_changes_at_update;
    @(posedge i_tck) disable iff (!checked_r) !i_update && !i_tap_reset |=> $stable(
        update_r
    );
  endproperty
  a_path_changes_at_update :
  assert property (p_path_changes_at_update);

  property p_closed_after_reset;
    @(posedge i_tck) disable iff (!checked_r) i_tap_reset |=> (update_r == '0) && !i_select;
  endproperty
  a_closed_after_reset :
  assert property (p_closed_after_reset);

  property p_parity_holds;
    @(posedge i_tck) disable iff (!checked_r) !parity_error_nxt;
  endproperty
  a_parity_holds :
  assert property (p_parity_holds);
`endif

endmodule
