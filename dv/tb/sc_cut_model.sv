// Pin-level circuit under test

module sc_cut_model
  import sc_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_cut_clk,
    input  logic                  i_scan_en,
    input  logic                  i_cut_rst_n,
    input  logic [NUM_CHAINS-1:0] i_chain_si,
    output logic [NUM_CHAINS-1:0] o_chain_so,
    input  logic                  i_quiesce_req
);

  logic   scan_en_half;
  logic   cut_rst_n_half;
  slice_t chain_si_half;
  bit     test_mode;
  bit     in_capture;
  int     capture_pattern;
  int     pulses_in_window;
  longint cycle;

  initial begin
    o_chain_so       = '0;
    test_mode        = 1'b0;
    in_capture       = 1'b0;
    capture_pattern  = 0;
    pulses_in_window = 0;
    cycle            = 0;
  end

  // Sample the scan inputs in the low phase, before the next CUT edge
  always @(negedge i_clk) begin
    scan_en_half   <= i_scan_en;
    cut_rst_n_half <= i_cut_rst_n;
    chain_si_half  <= i_chain_si;
  end

  // Act on a CUT pulse a few ns after the edge, then drive the new scan-out
  always @(posedge i_clk) begin
    cycle++;
    #3ns;
    // A reset pulse, as after an LBIST run, ends test mode without a capture
    if (!i_quiesce_req || (i_cut_clk && !cut_rst_n_half)) begin
      test_mode  = 1'b0;
      in_capture = 1'b0;
    end else if (i_cut_clk && sc_tb_pkg::cut != null) begin
      if (scan_en_half) begin
        if (in_capture && pulses_in_window != sc_tb_pkg::capture_pulses_expected)
          $fatal(
              1,
              "cut: %0d capture pulses in a window, expected %0d",
              pulses_in_window,
              sc_tb_pkg::capture_pulses_expected
          );
        test_mode  = 1'b1;
        in_capture = 1'b0;
        sc_tb_pkg::cut.shift(chain_si_half);
      end else if (test_mode && sc_tb_pkg::cut.loaded) begin
        // Apply the capture function once per window, the launch pulse of a
        // double pulse is counted but not modelled, as in the reference model.
        if (!in_capture) begin
          capture_pattern = sc_tb_pkg::cut.check_load();
          if (capture_pattern % sc_tb_pkg::load_report_interval == 0)
            $display(
                "cut: pattern %0d load matches the model after %0d shifts, capturing at cycle %0d",
                capture_pattern,
                sc_tb_pkg::cut.shifts,
                cycle
            );
          pulses_in_window = 0;
          sc_tb_pkg::cut.window_cycles.push_back(cycle);
          sc_tb_pkg::cut.capture(capture_pattern);
        end
        in_capture = 1'b1;
        pulses_in_window++;
      end
    end
    if (sc_tb_pkg::cut != null) o_chain_so = sc_tb_pkg::cut.scan_out();
  end

endmodule
