// Instrument on one external port of the network

module tb_jtag_instr #(
    parameter int LENGTH = 8
) (
    input  logic              i_tck,
    input  logic              i_reset,
    input  logic              i_select,
    input  logic              i_capture,
    input  logic              i_shift,
    input  logic              i_update,
    input  logic              i_si,
    output logic              o_so,
    output logic [LENGTH-1:0] o_value,
    output logic [      15:0] o_count
);

  // Capture pattern multiplier, as in the reference model
  localparam logic [63:0] CAPTURE_KEY = 64'h9e37_79b9_7f4a_7c15;

  logic [LENGTH-1:0] shift_r;
  logic [LENGTH-1:0] update_r;
  logic [      15:0] count_r;
  logic [      63:0] pattern;

  // The capture is the update register XOR a pattern of the update count
  assign pattern = 64'(count_r) * CAPTURE_KEY;

  always_ff @(posedge i_tck or posedge i_reset) begin
    if (i_reset) begin
      shift_r  <= '0;
      update_r <= '0;
      count_r  <= '0;
    end else if (i_select) begin
      if (i_capture) shift_r <= update_r ^ pattern[LENGTH-1:0];
      else if (i_shift) shift_r <= (shift_r >> 1) | (LENGTH'(i_si) << (LENGTH - 1));
      if (i_update) begin
        update_r <= shift_r;
        count_r  <= count_r + 16'd1;
      end
    end
  end

  assign o_so    = shift_r[0];
  assign o_value = update_r;
  assign o_count = count_r;

  // The network never asks for two operations at once
  a_one_operation :
  assert property (@(posedge i_tck) disable iff (i_reset) i_select |-> $onehot0(
      {i_capture, i_shift, i_update}
  ))
  else
    $fatal(
        1,
        "instrument of %0d bits: capture %b shift %b update %b together",
        LENGTH,
        i_capture,
        i_shift,
        i_update
    );

endmodule
