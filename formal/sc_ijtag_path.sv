// Reference active path of the instrument network

module sc_ijtag_path
  import sc_ijtag_pkg::*;
#(
    parameter int unsigned LENGTH_WIDTH = 8
) (
    input  logic                       i_ijtag,
    input  logic [IJTAG_SIB_COUNT-1:0] i_open,
    output logic [IJTAG_SIB_COUNT-1:0] o_active,
    output logic [IJTAG_SIB_COUNT-1:0] o_selected,
    output logic [   LENGTH_WIDTH-1:0] o_length
);

  typedef logic [LENGTH_WIDTH-1:0] length_t;

  // Place every SIB as the shared definitions do: on the path with IJTAG at
  // the top level or inside a selected segment, selected when also open
  always_comb begin
    for (int sib = 0; sib < IJTAG_SIB_COUNT; sib++) begin
      o_active[sib]   = (IJTAG_PARENT[sib] < 0) ? i_ijtag : o_selected[IJTAG_PARENT[sib]];
      o_selected[sib] = o_active[sib] && i_open[sib];
    end
  end

  // Add up the path as IJTAG would see it. Instrument k's TDR counts k + 1
  // bits, so that opening or closing any one port changes the length, and an
  // internal segment counts its register-access TDR. A parent comes before
  // its rows in the table, so the segments add up from the last row.
  always_comb begin
    length_t hosted[IJTAG_SIB_COUNT];
    o_length = '0;
    for (int sib = 0; sib < IJTAG_SIB_COUNT; sib++) begin
      hosted[sib] = (IJTAG_PORT[sib] >= 0) ? LENGTH_WIDTH'(IJTAG_PORT[sib] + 1) :
          (IJTAG_INT[sib] >= 0) ? LENGTH_WIDTH'(IJTAG_INT_LENGTH[IJTAG_INT[sib]]) : '0;
    end
    for (int sib = IJTAG_SIB_COUNT - 1; sib >= 0; sib--) begin
      if (IJTAG_PARENT[sib] < 0) begin
        o_length = o_length + 1'b1 + (i_open[sib] ? hosted[sib] : '0);
      end else begin
        hosted[IJTAG_PARENT[sib]] = hosted[IJTAG_PARENT[sib]] + 1'b1 +
            (i_open[sib] ? hosted[sib] : '0);
      end
    end
  end

endmodule
