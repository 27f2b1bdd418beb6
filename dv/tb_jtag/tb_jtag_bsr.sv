// Boundary-scan register model

module tb_jtag_bsr #(
    parameter int CELLS = 24,
    parameter int INPUT_CELLS = 12
) (
    input  logic             i_tck,
    input  logic             i_tdi,
    input  logic             i_capture,
    input  logic             i_shift,
    input  logic             i_update,
    input  logic             i_extest,
    input  logic [CELLS-1:0] i_pin,
    input  logic [CELLS-1:0] i_core,
    output logic             o_tdo,
    output logic [CELLS-1:0] o_pin,
    output logic [CELLS-1:0] o_update
);

  logic [CELLS-1:0] shift_r;
  logic [CELLS-1:0] update_r;
  logic [CELLS-1:0] observed;

  // Input cells see the pad, output cells the driven pad
  for (genvar index = 0; index < CELLS; index++) begin : g_cell
    if (index < INPUT_CELLS) begin : g_input
      assign observed[index] = i_pin[index];
      assign o_pin[index] = i_pin[index];
    end else begin : g_output
      assign o_pin[index] = i_extest ? update_r[index] : i_core[index];
      assign observed[index] = o_pin[index];
    end
  end

  // Capture and shift on the rising edge, cell 0 nearest TDO
  always @(posedge i_tck) begin
    if (i_capture) shift_r <= observed;
    else if (i_shift) shift_r <= {i_tdi, shift_r[CELLS-1:1]};
  end

  // Update latches on the falling edge in Update-DR
  always @(negedge i_tck) begin
    if (i_update) update_r <= shift_r;
  end

  assign o_tdo = shift_r[0];
  assign o_update = update_r;

  // Clear the latches at time zero
  initial begin
    shift_r  = '0;
    update_r = '0;
  end

  // Control strobes are exclusive
  property p_one_strobe;
    @(posedge i_tck) $onehot0(
        {i_capture, i_shift, i_update}
    );
  endproperty
  a_one_strobe :
  assert property (p_one_strobe)
  else $error("boundary-scan strobes overlap");

endmodule
