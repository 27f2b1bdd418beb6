// Reference TAP controller for the instrument network checks

module sc_ijtag_ref
  import sc_pkg::*;
(
    input  logic       i_tck,
    input  logic       i_trst_n,
    input  logic       i_tms,
    input  logic       i_tdi,
    output tap_state_e o_state,
    output logic       o_ijtag
);

  tap_state_e                state_r;
  logic       [IR_WIDTH-1:0] ir_shift_r;
  logic       [IR_WIDTH-1:0] ir_r;

  // Follow the IEEE 1149.1 state diagram
  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      state_r <= TAP_TEST_LOGIC_RESET;
    end else if (i_tms) begin
      case (state_r)
        TAP_TEST_LOGIC_RESET, TAP_SELECT_IR: state_r <= TAP_TEST_LOGIC_RESET;
        TAP_RUN_IDLE, TAP_UPDATE_DR, TAP_UPDATE_IR: state_r <= TAP_SELECT_DR;
        TAP_SELECT_DR: state_r <= TAP_SELECT_IR;
        TAP_CAPTURE_DR, TAP_SHIFT_DR: state_r <= TAP_EXIT1_DR;
        TAP_EXIT1_DR, TAP_EXIT2_DR: state_r <= TAP_UPDATE_DR;
        TAP_PAUSE_DR: state_r <= TAP_EXIT2_DR;
        TAP_CAPTURE_IR, TAP_SHIFT_IR: state_r <= TAP_EXIT1_IR;
        TAP_EXIT1_IR, TAP_EXIT2_IR: state_r <= TAP_UPDATE_IR;
        default: state_r <= TAP_EXIT2_IR;
      endcase
    end else begin
      case (state_r)
        TAP_SELECT_DR: state_r <= TAP_CAPTURE_DR;
        TAP_SELECT_IR: state_r <= TAP_CAPTURE_IR;
        TAP_CAPTURE_DR, TAP_SHIFT_DR, TAP_EXIT2_DR: state_r <= TAP_SHIFT_DR;
        TAP_EXIT1_DR, TAP_PAUSE_DR: state_r <= TAP_PAUSE_DR;
        TAP_CAPTURE_IR, TAP_SHIFT_IR, TAP_EXIT2_IR: state_r <= TAP_SHIFT_IR;
        TAP_EXIT1_IR, TAP_PAUSE_IR: state_r <= TAP_PAUSE_IR;
        default: state_r <= TAP_RUN_IDLE;
      endcase
    end
  end

  // Capture and shift the instruction
  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      ir_shift_r <= '0;
    end else if (state_r == TAP_CAPTURE_IR) begin
      ir_shift_r <= IR_CAPTURE;
    end else if (state_r == TAP_SHIFT_IR) begin
      ir_shift_r <= {i_tdi, ir_shift_r[IR_WIDTH-1:1]};
    end
  end

  // Load the instruction on the falling edge
  always_ff @(negedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      ir_r <= IR_IDCODE;
    end else if (state_r == TAP_TEST_LOGIC_RESET) begin
      ir_r <= IR_IDCODE;
    end else if (state_r == TAP_UPDATE_IR) begin
      ir_r <= ir_shift_r;
    end
  end

  assign o_state = state_r;
  assign o_ijtag = (ir_r == IR_IJTAG);

endmodule
