// External instrument of the IEEE 1687 network

module tb_ijtag_instrument #(
    parameter int unsigned LENGTH = 4,
    parameter logic [15:0] CAPTURE_MASK = '0
) (
    input  logic              i_tck,
    input  logic              i_reset,
    input  logic              i_sel,
    input  logic              i_capture,
    input  logic              i_shift,
    input  logic              i_update,
    input  logic              i_si,
    output logic              o_so,
    output logic [LENGTH-1:0] o_shift,
    output logic [LENGTH-1:0] o_update
);

  logic [LENGTH-1:0] shift_r;
  logic [LENGTH-1:0] update_r;

  // Capture the update register with a mark, shift from the TDI end, update
  always_ff @(posedge i_tck or posedge i_reset) begin
    if (i_reset) begin
      shift_r  <= '0;
      update_r <= '0;
    end else begin
      if (i_sel && i_capture) begin
        shift_r <= update_r ^ CAPTURE_MASK[LENGTH-1:0];
      end else if (i_sel && i_shift) begin
        shift_r <= (shift_r >> 1) | (LENGTH'(i_si) << (LENGTH - 1));
      end
      if (i_sel && i_update) begin
        update_r <= shift_r;
      end
    end
  end

  assign o_so     = shift_r[0];
  assign o_shift  = shift_r;
  assign o_update = update_r;

endmodule
