// Pin-level CUT and pin trace of the fault-injection campaign

module tb_campaign_cut
  import sc_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_cut_clk,
    input  logic                  i_scan_en,
    input  logic                  i_cut_rst_n,
    input  logic                  i_quiesce_req,
    input  logic                  i_quiesce_ack,
    input  logic [NUM_CHAINS-1:0] i_chain_si,
    output logic [NUM_CHAINS-1:0] o_chain_so
);

  logic   scan_en_half;
  logic   cut_rst_n_half;
  logic   ack_half;
  slice_t chain_si_half;
  bit     test_mode;
  bit     window_open;

  // Set by the campaign while a run is traced
  bit     counting;

  initial begin
    o_chain_so  = '0;
    test_mode   = 1'b0;
    window_open = 1'b0;
    counting    = 1'b0;
  end

  // Sample the pins in the low phase, before the next CUT edge
  always @(negedge i_clk) begin
    scan_en_half   <= i_scan_en;
    cut_rst_n_half <= i_cut_rst_n;
    ack_half       <= i_quiesce_ack;
    chain_si_half  <= i_chain_si;
  end

  // Act on a CUT pulse a few ns after the edge, then drive the new scan-out.
  // Test mode starts at the first shift pulse, so the functional pulses
  // before the acknowledge are not captures.
  always @(posedge i_clk) begin
    #3ns;
    if (tb_campaign_pkg::cut != null) begin
      if (counting) begin
        if (!cut_rst_n_half) tb_campaign_pkg::trace.reset_cycles++;
        if (scan_en_half && !ack_half) tb_campaign_pkg::trace.unacked_scan_cycles++;
      end
      if (!i_quiesce_req) begin
        test_mode   = 1'b0;
        window_open = 1'b0;
      end
      if (i_cut_clk) begin
        if (!cut_rst_n_half) begin
          test_mode   = 1'b0;
          window_open = 1'b0;
          tb_campaign_pkg::cut.scramble();
        end else if (i_quiesce_req && scan_en_half) begin
          test_mode   = 1'b1;
          window_open = 1'b0;
          tb_campaign_pkg::cut.shift(chain_si_half);
          if (counting) tb_campaign_pkg::trace.shift_pulses++;
        end else if (test_mode) begin
          if (!window_open) tb_campaign_pkg::cut.capture();
          window_open = 1'b1;
          if (counting) tb_campaign_pkg::trace.capture_pulses++;
        end
      end
      o_chain_so = tb_campaign_pkg::cut.scan_out();
    end
  end

endmodule
