// Segment insertion bit of the instrument network

module sc_ijtag_sib (
    input logic i_tck,
    input logic i_trst_n,
    input logic i_tap_reset,

    // On the active path, and the TAP's decoded data register states
    input logic i_active,
    input logic i_capture,
    input logic i_shift,
    input logic i_update,

    // Scan input and the output of the hosted segment
    input logic i_si,
    input logic i_segment_so,

    output logic o_shift,
    output logic o_update,
    output logic o_update_nxt
);

  logic capture_en;
  logic shift_en;
  logic update_en;
  logic shift_r;
  logic shift_nxt;
  logic update_r;
  logic update_nxt;

  // Gate the enables with the active path
  assign capture_en = i_active && i_capture;
  assign shift_en   = i_active && i_shift;
  assign update_en  = i_active && i_update;

  // Shift cell: capture the update cell, shift through the hosted segment when open
  always_comb begin
    shift_nxt = shift_r;
    if (i_tap_reset) begin
      shift_nxt = 1'b0;
    end else if (capture_en) begin
      shift_nxt = update_r;
    end else if (shift_en) begin
      shift_nxt = update_r ? i_segment_so : i_si;
    end
  end

  // Update cell
  always_comb begin
    update_nxt = update_r;
    if (i_tap_reset) begin
      update_nxt = 1'b0;
    end else if (update_en) begin
      update_nxt = shift_r;
    end
  end

  // The TAP-domain reset acts asynchronously, as on every TAP flop
  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      shift_r  <= 1'b0;
      update_r <= 1'b0;
    end else begin
      shift_r  <= shift_nxt;
      update_r <= update_nxt;
    end
  end

  assign o_shift      = shift_r;
  assign o_update     = update_r;
  assign o_update_nxt = update_nxt;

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

  property p_hold_off_path;
    @(posedge i_tck) disable iff (!checked_r) !i_active && !i_tap_reset |=> $stable(
        shift_r
    ) && $stable(
        update_r
    );
  endproperty
  a_hold_off_path :
  assert property (p_hold_off_path);

  property p_update_only_at_update_dr;
    @(posedge i_tck) disable iff (!checked_r) !update_en && !i_tap_reset |=> $stable(
        update_r
    );
  endproperty
  a_update_only_at_update_dr :
  assert property (p_update_only_at_update_dr);

  property p_closed_after_reset;
    @(posedge i_tck) disable iff (!checked_r) i_tap_reset |=> !update_r && !shift_r;
  endproperty
  a_closed_after_reset :
  assert property (p_closed_after_reset);
`endif

endmodule
