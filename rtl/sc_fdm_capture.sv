// Capture pulse count check

module sc_fdm_capture
  import sc_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Clock controller
    input logic i_gate_en,
    input logic i_scan_en,
    input logic i_quiesce_req,
    input logic i_cut_rst_n,

    // Configuration of the holder of the path
    input logic i_lbist,
    input logic i_mbist,
    input logic i_double_pulse,
    input len_t i_lbist_chain_len,

    output logic o_error
);

  localparam int unsigned PULSE_COUNT_WIDTH = 2;
  localparam logic [PULSE_COUNT_WIDTH-1:0] PULSES_SINGLE = 2'd1;
  localparam logic [PULSE_COUNT_WIDTH-1:0] PULSES_DOUBLE = 2'd2;
  localparam logic [PULSE_COUNT_WIDTH-1:0] PULSE_COUNT_MAX = '1;
  localparam len_t SHIFT_COUNT_MAX = '1;

  logic                         scan_en_r;
  logic                         window_r;
  logic                         window_nxt;
  logic [PULSE_COUNT_WIDTH-1:0] pulse_count_r;
  logic [PULSE_COUNT_WIDTH-1:0] pulse_count_nxt;
  logic [PULSE_COUNT_WIDTH-1:0] expected_r;
  logic [PULSE_COUNT_WIDTH-1:0] expected_nxt;
  logic                         lbist_r;
  logic                         lbist_nxt;
  logic                         loaded_r;
  logic                         loaded_nxt;
  len_t                         shift_count_r;
  len_t                         shift_count_nxt;
  logic                         error_r;
  logic                         error_nxt;

  logic                         in_test;
  logic                         opening;
  logic                         closing;
  logic                         in_window;
  logic                         capture_pulse;
  logic                         shift_pulse;
  logic                         count_ok;
  logic                         mbist_scan_en;

  // Find the capture windows. The CUT reset sequence and pass-through end a
  // window, because their clock pulses are not captures.
  assign in_test = i_quiesce_req & i_cut_rst_n;
  assign opening = scan_en_r & ~i_scan_en & in_test;
  assign closing = window_r & (i_scan_en | ~in_test);
  assign in_window = opening | (window_r & ~closing);

  // Classify the pulses of the gate enable
  assign capture_pulse = in_window & i_gate_en;
  assign shift_pulse = in_test & i_scan_en & i_gate_en;

  // Count pulses and shifts, and take the configuration at the opening
  always_comb begin
    pulse_count_nxt = pulse_count_r;
    expected_nxt    = expected_r;
    lbist_nxt       = lbist_r;
    loaded_nxt      = loaded_r;
    shift_count_nxt = shift_count_r;

    if (opening) begin
      pulse_count_nxt = {1'b0, capture_pulse};
      expected_nxt    = i_double_pulse ? PULSES_DOUBLE : PULSES_SINGLE;
      lbist_nxt       = i_lbist;
      loaded_nxt      = shift_count_r >= i_lbist_chain_len;
      shift_count_nxt = '0;
    end else if (capture_pulse && pulse_count_r != PULSE_COUNT_MAX) begin
      pulse_count_nxt = pulse_count_r + 1'b1;
    end

    if (shift_pulse && shift_count_r != SHIFT_COUNT_MAX) begin
      shift_count_nxt = shift_count_r + 1'b1;
    end
  end

  // Check the count when the window closes. A window without pulses is a
  // suppressed capture or a release, which the LBIST manager only has when
  // the path is released. An LBIST capture also needs a whole load before it.
  always_comb begin
    if (pulse_count_r == expected_r) begin
      count_ok = ~lbist_r | loaded_r;
    end else begin
      count_ok = (pulse_count_r == '0) & ~(lbist_r & i_scan_en);
    end
  end

  // The memory BIST holds the path with the clock passing and scan enable
  // low, which opens no window. Scan enable high under it is an error.
  assign mbist_scan_en = i_mbist & i_scan_en;

  assign window_nxt = in_window;
  assign error_nxt = (closing & ~count_ok) | mbist_scan_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_en_r     <= 1'b0;
      window_r      <= 1'b0;
      pulse_count_r <= '0;
      expected_r    <= PULSES_SINGLE;
      lbist_r       <= 1'b0;
      loaded_r      <= 1'b0;
      shift_count_r <= '0;
      error_r       <= 1'b0;
    end else begin
      scan_en_r     <= i_scan_en;
      window_r      <= window_nxt;
      pulse_count_r <= pulse_count_nxt;
      expected_r    <= expected_nxt;
      lbist_r       <= lbist_nxt;
      loaded_r      <= loaded_nxt;
      shift_count_r <= shift_count_nxt;
      error_r       <= error_nxt;
    end
  end

  assign o_error = error_r;

`ifndef SYNTHESIS
  a_window_scan_en_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_window |-> !i_scan_en && in_test)
  else $error("capture window counted with scan enable high or outside test");

  a_window_opens_on_fall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(window_r) |-> $past(opening))
  else $error("capture window opened without a fall of scan enable");

  a_error_at_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_r |-> $past(
      closing || mbist_scan_en
  ))
  else $error("capture count error outside the close of a window");

  a_no_shift_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(shift_pulse && in_window))
  else $error("shift pulse counted inside a capture window");
`endif

endmodule
