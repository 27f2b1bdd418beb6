// Instrument network enable, hold and path assertions

module sc_ijtag_sva
  import sc_pkg::*;
  import sc_ijtag_pkg::*;
(
    input logic                        i_tck,
    input logic                        i_trst_n,
    input logic                        i_tms,
    input logic                        i_tdi,
    input logic                        i_tap_reset,
    input logic                        i_capture,
    input logic                        i_shift,
    input logic                        i_update,
    input logic [IJTAG_PORT_COUNT-1:0] i_port_sel,
    input logic [ IJTAG_INT_COUNT-1:0] i_int_sel,
    input logic [ IJTAG_SIB_COUNT-1:0] i_shift_cells,
    input logic [ IJTAG_SIB_COUNT-1:0] i_update_cells,
    input logic [ IJTAG_SIB_COUNT-1:0] i_capture_en,
    input logic [ IJTAG_SIB_COUNT-1:0] i_shift_en,
    input logic [ IJTAG_SIB_COUNT-1:0] i_update_en,
    input logic                        i_parity_error
);

  localparam int unsigned LENGTH_WIDTH = 8;

  tap_state_e                        state;
  logic                              ijtag;
  logic        [IJTAG_SIB_COUNT-1:0] active;
  logic        [IJTAG_SIB_COUNT-1:0] selected;
  logic        [   LENGTH_WIDTH-1:0] length;
  logic                              update_dr;
  logic                              reset_state;
  logic                              trst_seen_r;

  // Hits of the properties that need a reachable case
  int unsigned                       hits_port_update = 0;
  int unsigned                       hits_int_update = 0;
  int unsigned                       hits_int_closed = 0;
  int unsigned                       hits_length_change = 0;
  int unsigned                       hits_held_off_path = 0;
  int unsigned                       hits_other_instruction = 0;

  sc_ijtag_ref u_ref (
      .i_tck   (i_tck),
      .i_trst_n(i_trst_n),
      .i_tms   (i_tms),
      .i_tdi   (i_tdi),
      .o_state (state),
      .o_ijtag (ijtag)
  );

  sc_ijtag_path #(
      .LENGTH_WIDTH(LENGTH_WIDTH)
  ) u_path (
      .i_ijtag   (ijtag),
      .i_open    (i_update_cells),
      .o_active  (active),
      .o_selected(selected),
      .o_length  (length)
  );

  assign update_dr   = ijtag && (state == TAP_UPDATE_DR);
  assign reset_state = (state == TAP_TEST_LOGIC_RESET);

  // Note a TRST pulse between two rising edges, which disable iff samples
  // only at the edges
  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      trst_seen_r <= 1'b1;
    end else begin
      trst_seen_r <= 1'b0;
    end
  end

  // Enables exactly in the data register states of IJTAG
  a_capture_state :
  assert property (@(posedge i_tck) disable iff (!i_trst_n)
      i_capture == (ijtag && (state == TAP_CAPTURE_DR)));

  a_shift_state :
  assert property (@(posedge i_tck) disable iff (!i_trst_n)
      i_shift == (ijtag && (state == TAP_SHIFT_DR)));

  a_update_state :
  assert property (@(posedge i_tck) disable iff (!i_trst_n) i_update == update_dr);

  a_reset_state :
  assert property (@(posedge i_tck) disable iff (!i_trst_n) i_tap_reset == reset_state);

  for (genvar sib = 0; sib < IJTAG_SIB_COUNT; sib++) begin : g_sib

    // A port or internal segment selected exactly with IJTAG, no TAP reset and
    // every SIB above it open
    if (IJTAG_PORT[sib] >= 0) begin : g_port
      a_port_select :
      assert property (@(posedge i_tck) disable iff (!i_trst_n)
          i_port_sel[IJTAG_PORT[sib]] == (selected[sib] && !reset_state));
    end
    if (IJTAG_INT[sib] >= 0) begin : g_internal
      a_internal_select :
      assert property (@(posedge i_tck) disable iff (!i_trst_n)
          i_int_sel[IJTAG_INT[sib]] == (selected[sib] && !reset_state));

      // Under IJTAG the segment joins or leaves the path only at Update-DR or a TAP reset
      a_internal_at_update :
      assert property (@(posedge i_tck) disable iff (!i_trst_n)
          ijtag && !update_dr && !reset_state ##1 ijtag |-> trst_seen_r || $stable(
          i_int_sel[IJTAG_INT[sib]]
      ));
    end

    // No enable inside a SIB off the active path, and both cells kept
    a_no_enable_off_path :
    assert property (@(posedge i_tck) disable iff (!i_trst_n)
        !active[sib] |-> !(i_capture_en[sib] || i_shift_en[sib] || i_update_en[sib]));

    a_hold_off_path :
    assert property (@(posedge i_tck) disable iff (!i_trst_n)
        !active[sib] && !reset_state |=>
        trst_seen_r || ($stable(
        i_shift_cells[sib]
    ) && $stable(
        i_update_cells[sib]
    )));
  end

  // The path changes only at Update-DR of IJTAG or a TAP reset
  a_open_at_update :
  assert property (@(posedge i_tck) disable iff (!i_trst_n)
      !update_dr && !reset_state |=> trst_seen_r || $stable(
      i_update_cells
  ));

  a_length_at_update :
  assert property (@(posedge i_tck) disable iff (!i_trst_n)
      !update_dr && !reset_state |=> trst_seen_r || $stable(
      length
  ));

  // A fault-free network never raises its parity error
  a_no_parity_error :
  assert property (@(posedge i_tck) disable iff (!i_trst_n) !i_parity_error);

  // Count the cases that exercise the properties
  always @(posedge i_tck) begin
    if (i_trst_n) begin
      if (update_dr && (i_port_sel != '0)) begin
        hits_port_update <= hits_port_update + 1;
      end
      if (update_dr && (i_int_sel != '0)) begin
        hits_int_update <= hits_int_update + 1;
      end
      if ((i_capture || i_shift || i_update) && (i_int_sel == '0) &&
          (i_update_cells & ~active) != '0) begin
        hits_int_closed <= hits_int_closed + 1;
      end
      if (update_dr && (i_update_cells != i_shift_cells)) begin
        hits_length_change <= hits_length_change + 1;
      end
      if ((i_capture || i_shift || i_update) && (active != '1)) begin
        hits_held_off_path <= hits_held_off_path + 1;
      end
      if (!ijtag && (state == TAP_SHIFT_DR) && (i_update_cells != '0)) begin
        hits_other_instruction <= hits_other_instruction + 1;
      end
    end
  end

endmodule
