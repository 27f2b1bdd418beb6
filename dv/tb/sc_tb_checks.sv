// Always-on invariant checks at the CUT and response ports

module sc_tb_checks
  import sc_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_cut_clk,
    input logic                  i_scan_en,
    input logic [NUM_CHAINS-1:0] i_chain_si,
    input logic                  i_cut_rst_n,
    input logic                  i_quiesce_req,
    input logic                  i_quiesce_ack
);

  localparam int unsigned RESET_SETTLE = 4;
  localparam int unsigned CUT_RESET_LOW_LAST = 18;
  localparam int unsigned CUT_RESET_HIGH_FIRST = 20;

  logic        reset_applied;
  int unsigned reset_low_count;
  int unsigned edge_since_release;
  longint      cycle;
  longint      last_shift_cycle;
  logic        scan_en_half;
  longint      shift_pulses;
  longint      capture_pulses;
  bit          check_functional;
  int unsigned cut_reset_errors;
  int unsigned functional_errors;
  bit          cut_reset_seen_high;
  longint      req_low_cycle;

  initial begin
    reset_applied       = 1'b0;
    reset_low_count     = 0;
    edge_since_release  = 0;
    cycle               = 0;
    last_shift_cycle    = -10;
    shift_pulses        = 0;
    capture_pulses      = 0;
    check_functional    = 1'b1;
    cut_reset_errors    = 0;
    functional_errors   = 0;
    cut_reset_seen_high = 1'b1;
  end

  // Track the core reset as the ports see it, edge 0 is the first edge with i_rst_n high
  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      reset_low_count++;
      if (reset_low_count >= RESET_SETTLE) reset_applied = 1'b1;
      edge_since_release = 0;
    end else begin
      if (reset_low_count > 0) edge_since_release = 0;
      else edge_since_release++;
      reset_low_count = 0;
    end

    // Check the CUT reset, the sampled value belongs to the cycle before the edge
    if (sc_tb_pkg::check_cut_reset && reset_applied && i_rst_n) begin
      if (i_cut_rst_n === 1'b1 && !cut_reset_seen_high)
        $display(
            "checks: o_cut_rst_n first sampled high at edge %0d after reset", edge_since_release
        );
      cut_reset_seen_high = (i_cut_rst_n === 1'b1);
      if (edge_since_release <= CUT_RESET_LOW_LAST && i_cut_rst_n !== 1'b0) begin
        $display(
            "checks: o_cut_rst_n sampled high at edge %0d after reset, expected low to edge %0d",
            edge_since_release, CUT_RESET_LOW_LAST);
        cut_reset_errors++;
      end
      if (edge_since_release >= CUT_RESET_HIGH_FIRST && i_cut_rst_n !== 1'b1) begin
        $display("checks: o_cut_rst_n sampled low at edge %0d after reset", edge_since_release);
        cut_reset_errors++;
      end
    end
  end

  wire checks_on = reset_applied && (i_rst_n || reset_low_count >= RESET_SETTLE);

  // Sample scan enable in the low phase, before the next CUT edge
  always @(negedge i_clk) scan_en_half <= i_scan_en;

  // Count shift pulses and check their spacing, a few ns after the edge
  always @(posedge i_clk) begin
    #3ns;
    if (i_cut_clk && checks_on && i_quiesce_req) begin
      if (scan_en_half) begin
        if (cycle - last_shift_cycle < 2)
          $fatal(
              1,
              "checks: shift pulses %0d cycles apart at cycle %0d",
              cycle - last_shift_cycle,
              cycle
          );
        last_shift_cycle = cycle;
        shift_pulses++;
      end else begin
        capture_pulses++;
      end
    end
  end

  // Functional mode outputs, counted and reported at the end of the test
  always @(posedge i_clk) begin
    if (i_quiesce_req) req_low_cycle = cycle + 1;
    if (checks_on && check_functional && !i_quiesce_req) begin
      if (i_scan_en !== 1'b0 || i_chain_si !== '0) begin
        if (functional_errors < 4)
          $display(
              "checks: o_scan_en %b o_chain_si %h in functional mode at cycle %0d, %0d cycles after o_quiesce_req fell",
              i_scan_en,
              i_chain_si,
              cycle,
              cycle - req_low_cycle
          );
        functional_errors++;
      end
    end
  end

  // Scan enable rises only with the quiesce acknowledge
  property p_scan_en_needs_ack;
    @(posedge i_clk) disable iff (!checks_on) $rose(
        i_scan_en
    ) |-> $past(
        i_quiesce_ack
    ) && i_quiesce_req;
  endproperty
  a_scan_en_needs_ack :
  assert property (p_scan_en_needs_ack)
  else $fatal(1, "checks: o_scan_en rose without i_quiesce_ack");

  // Scan enable falls one cycle after the acknowledge is withdrawn
  property p_scan_en_drops;
    @(posedge i_clk) disable iff (!checks_on) !i_quiesce_ack |=> !i_scan_en;
  endproperty
  a_scan_en_drops :
  assert property (p_scan_en_drops)
  else $fatal(1, "checks: o_scan_en still high a cycle after i_quiesce_ack fell");

endmodule
