// TAP testbench signals and pin checkers

interface tb_jtag_if #(
    parameter int BSR_CELLS = 24
);

  `include "sc_top_pins.svh"

  // Core clock and the power-on reset, which the tests assert only at power-up
  logic clk;
  logic por_n;

  // Update registers and counts of the instruments on the network ports
  logic [63:0] instr_value[sc_ijtag_pkg::IJTAG_PORT_COUNT];
  logic [15:0] instr_count[sc_ijtag_pkg::IJTAG_PORT_COUNT];

  // SIB update cells, and a request to flip one of them
  logic [sc_ijtag_pkg::IJTAG_SIB_COUNT-1:0] sib_update;
  int flip_sib = -1;
  bit detach_mbist_tdr = 1'b0;
  bit flip_done;
  bit alarm_expected;
  bit clk_run;

  // Fault detection tests
  int fdm_request = -1;
  bit fdm_done;
  bit fdm_found;
  int request_count;
  bit ack_enable;

  // Boundary-scan pins
  logic [BSR_CELLS-1:0] pin_in;
  logic [BSR_CELLS-1:0] core_out;
  logic [BSR_CELLS-1:0] pin_out;
  logic [BSR_CELLS-1:0] bsr_latch;

  // Checker state
  int cycle_count;
  bit edge_check_on;
  realtime fall_time;
  realtime trst_time;
  bit cut_check_on;
  int release_edge = -1;
  int cut_release_seen = -1;
  int cut_errors;
  string cut_first_error;

  // TDO and its enable move only on falling TCK edges, or with TRST
  always @(tdo or tdo_en) begin
    if (edge_check_on && trst_n === 1'b1 && $realtime != fall_time && $realtime != trst_time)
      $fatal(1, "o_tdo/o_tdo_en changed at %0.3f ns with no falling TCK edge", $realtime);
  end

  // Count core clock edges from the end of a core reset
  int reset_edges = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      release_edge = -1;
      reset_edges  = reset_edges < 1000 ? reset_edges + 1 : reset_edges;
    end else if (release_edge < 1000) begin
      release_edge = release_edge + 1;
      reset_edges  = 0;
    end
  end

  // Record the first CUT reset violation, report it when the window closes
  task automatic cut_violation(input string message);
    if (cut_errors == 0) cut_first_error = message;
    if (cut_errors < 10) $display("  CUT reset window: %s", message);
    cut_errors++;
  endtask

  // Hold the CUT in reset, unscanned, through the window
  always @(negedge clk) begin
    if (cut_check_on && release_edge <= 17) begin
      if (cut_rst_n !== 1'b0)
        cut_violation(
            $sformatf(
            "o_cut_rst_n high at %0.3f ns, edge %0d (-1: in reset)", $realtime, release_edge));
      if (scan_en !== 1'b0)
        cut_violation($sformatf(
                      "o_scan_en high at %0.3f ns, edge %0d (-1: in reset)", $realtime, release_edge
                      ));
    end
    if (release_edge >= 0 && cut_rst_n === 1'b1 && cut_release_seen < 0)
      cut_release_seen = release_edge;
    if (release_edge < 0) cut_release_seen = -1;
    if (cut_check_on && release_edge == 19) begin
      if (cut_rst_n !== 1'b1) cut_violation("o_cut_rst_n still low 19 edges after the reset");
      if (cut_errors > 0)
        $fatal(1, "CUT reset window: %0d violations, first: %s", cut_errors, cut_first_error);
    end
  end

  // Keep the CUT clock running through the window
  always begin
    @(posedge clk);
    #1;
    // The gate enable takes its reset value at the first edge in reset, so
    // the pulse of that edge is still the gated one
    if (cut_check_on && release_edge <= 17 && !(release_edge < 0 && reset_edges < 2) &&
        cut_clk !== 1'b1)
      cut_violation(
          $sformatf(
          "o_cut_clk stopped at %0.3f ns, edge %0d (-1: in reset)", $realtime, release_edge));
    @(negedge clk);
    #1;
    if (cut_check_on && release_edge <= 17 && cut_clk !== 1'b0)
      cut_violation($sformatf(
                    "o_cut_clk high in the low phase at %0.3f ns, edge %0d", $realtime, release_edge
                    ));
  end

  // Scan enable rises only with the quiesce acknowledge
  property p_scan_en_quiesced;
    @(posedge clk) disable iff (!rst_n) $rose(
        scan_en
    ) |-> quiesce_ack;
  endproperty
  a_scan_en_quiesced :
  assert property (p_scan_en_quiesced)
  else $fatal(1, "o_scan_en rose without i_quiesce_ack");

endinterface
