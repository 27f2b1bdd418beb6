// Pin-level circuit under test for the LBIST testbench

module tb_lbist_cut
  import sc_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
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
  bit     window_open;
  int     window_pulses;
  longint cycle;

  initial begin
    o_chain_so    = '0;
    test_mode     = 1'b0;
    window_open   = 1'b0;
    window_pulses = 0;
    cycle         = 0;
  end

  // Sample the scan inputs in the low phase, before the next CUT edge
  always @(negedge i_clk) begin
    scan_en_half   <= i_scan_en;
    cut_rst_n_half <= i_cut_rst_n;
    chain_si_half  <= i_chain_si;
  end

  function automatic void end_window();
    if (window_open) tb_lbist_pkg::cut.close_window(window_pulses);
    window_open = 1'b0;
  endfunction

  // Act on a CUT pulse a few ns after the edge, then drive the new scan-out
  always @(posedge i_clk) begin
    cycle++;
    #3ns;
    if (tb_lbist_pkg::cut != null) begin
      if (!i_quiesce_req || !i_rst_n) begin
        end_window();
        test_mode = 1'b0;
      end
      if (i_cut_clk) begin
        if (!cut_rst_n_half) begin
          // A reset pulse ends test mode and leaves the flops unknown to the model
          end_window();
          test_mode = 1'b0;
          tb_lbist_pkg::cut.reset_pulse();
        end else if (i_quiesce_req && scan_en_half) begin
          end_window();
          test_mode = 1'b1;
          tb_lbist_pkg::cut.shift(chain_si_half, cycle);
        end else if (test_mode) begin
          if (!window_open) begin
            window_open   = 1'b1;
            window_pulses = 0;
            tb_lbist_pkg::cut.capture(cycle);
          end
          window_pulses++;
          if (window_pulses == 2) tb_lbist_pkg::cut.second_pulse(cycle);
        end
      end
      o_chain_so = tb_lbist_pkg::cut.scan_out();
    end
  end

endmodule
