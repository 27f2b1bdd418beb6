// Pin checks of the LBIST testbench: quiesce handshake, CUT clock and CUT reset

module tb_lbist_checks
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
  localparam int unsigned CUT_RESET_HIGH_FIRST = 19;
  localparam int unsigned CLOCK_RUN_FIRST = 2;
  localparam int unsigned SUSPEND_EDGES = 21;
  localparam int unsigned RELEASE_GRACE = 2;
  localparam int unsigned REPORT_LIMIT = 4;

  longint      cycle;
  bit          reset_applied;
  int unsigned reset_low_count;
  int unsigned edge_since_release;
  bit          pulse;

  // Values held in the cycle that the last edge closed
  logic        req;
  logic        ack;
  logic        scan_en;
  logic        cut_rst_n;
  slice_t      chain_si;
  logic        req_before;
  logic        ack_before;
  logic        scan_en_before;

  // Ownership interval, from the rise of o_quiesce_req to its fall
  bit          in_interval;
  bit          interval_broken;
  bit          interval_tester;
  bit          ack_seen;
  bit          reset_low;
  bit          reset_edge_due;
  int          reset_count;
  longint      release_cycle;

  initial begin
    cycle              = 0;
    reset_applied      = 1'b0;
    reset_low_count    = 0;
    edge_since_release = 0;
    pulse              = 1'b0;
    req_before         = 1'b0;
    ack_before         = 1'b0;
    scan_en_before     = 1'b0;
    in_interval        = 1'b0;
    interval_broken    = 1'b0;
    interval_tester    = 1'b0;
    ack_seen           = 1'b0;
    reset_low          = 1'b0;
    reset_edge_due     = 1'b0;
    reset_count        = 0;
    release_cycle      = -100;
  end

  function automatic void report(string message);
    tb_lbist_pkg::pins.functional_errors++;
    if (tb_lbist_pkg::pins.functional_errors <= REPORT_LIMIT)
      $display("checks: cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge i_clk) begin
    bit suspended;
    cycle++;
    tb_lbist_pkg::pins.cycle = cycle;
    req                      = i_quiesce_req;
    ack                      = i_quiesce_ack;
    scan_en                  = i_scan_en;
    cut_rst_n                = i_cut_rst_n;
    chain_si                 = i_chain_si;

    // Track the core reset, edge 0 is the first edge with i_rst_n high
    if (!i_rst_n) begin
      reset_low_count++;
      if (reset_low_count >= RESET_SETTLE) reset_applied = 1'b1;
      edge_since_release = 0;
    end else begin
      if (reset_low_count > 0) edge_since_release = 0;
      else edge_since_release++;
      reset_low_count = 0;
    end
    suspended = !reset_applied || !i_rst_n || edge_since_release < SUSPEND_EDGES;
    if (suspended && in_interval) interval_broken = 1'b1;

    // CUT reset and clock after a core reset
    if (reset_applied && i_rst_n) begin
      if (edge_since_release <= CUT_RESET_LOW_LAST && cut_rst_n !== 1'b0)
        $fatal(
            1,
            "checks: o_cut_rst_n high at edge %0d after the core reset, expected low to edge %0d",
            edge_since_release,
            CUT_RESET_LOW_LAST
        );
      if (edge_since_release >= CUT_RESET_HIGH_FIRST && edge_since_release < SUSPEND_EDGES &&
          cut_rst_n !== 1'b1)
        $fatal(1, "checks: o_cut_rst_n low at edge %0d after the core reset", edge_since_release);
      if (edge_since_release >= 1 && edge_since_release < CUT_RESET_LOW_LAST && !pulse)
        $fatal(1, "checks: o_cut_clk stopped at edge %0d after the core reset", edge_since_release);
      if (edge_since_release < CUT_RESET_LOW_LAST && scan_en !== 1'b0)
        $fatal(1, "checks: o_scan_en high at edge %0d after the core reset", edge_since_release);
    end
    if (reset_applied && !i_rst_n && reset_low_count > CLOCK_RUN_FIRST) begin
      if (!pulse) $fatal(1, "checks: o_cut_clk stopped during the core reset");
      if (cut_rst_n !== 1'b0) $fatal(1, "checks: o_cut_rst_n high during the core reset");
    end

    if (!suspended) begin
      // Interval start
      if (req && !req_before) begin
        in_interval = 1'b1;
        interval_broken = 1'b0;
        interval_tester = tb_lbist_pkg::tester_path;
        ack_seen = 1'b0;
        reset_count = 0;
        reset_low = 1'b0;
        tb_lbist_pkg::pins.in_interval = 1'b1;
        tb_lbist_pkg::pins.intervals++;
        tb_lbist_pkg::pins.interval_scan_en_rose = 1'b0;
        tb_lbist_pkg::pins.req_rise_cycle = cycle;
        tb_lbist_pkg::pins.cut_resets = 0;
      end

      // The CUT clock runs until the functional side acknowledges
      if (in_interval && req && !ack_seen && !pulse) begin
        tb_lbist_pkg::pins.clock_stopped_before_ack++;
        if (tb_lbist_pkg::pins.clock_stopped_before_ack <= REPORT_LIMIT)
          $display("checks: cycle %0d: o_cut_clk stopped before i_quiesce_ack", cycle);
      end
      if (in_interval && ack) ack_seen = 1'b1;

      // Scan enable
      if (scan_en === 1'b1 && req !== 1'b1)
        $fatal(1, "checks: o_scan_en high without o_quiesce_req at cycle %0d", cycle);
      if (scan_en && !scan_en_before) begin
        if (!ack || !ack_before)
          $fatal(1, "checks: o_scan_en rose at cycle %0d without i_quiesce_ack", cycle);
        if (in_interval) tb_lbist_pkg::pins.interval_scan_en_rose = 1'b1;
        tb_lbist_pkg::pins.scan_en_rise_cycle = cycle;
      end
      if (!scan_en && scan_en_before) tb_lbist_pkg::pins.scan_en_fall_cycle = cycle;

      // Controlled CUT reset. A CUT flop takes the registered reset at the next
      // CUT edge, so every cycle with the reset low must be followed by a pulse.
      if (reset_edge_due && !pulse)
        $fatal(
            1,
            "checks: no CUT edge after cycle %0d of the CUT reset of RESET_CYCLES = %0d",
            tb_lbist_pkg::pins.cut_reset_cycles,
            tb_lbist_pkg::expected_reset_cycles
        );
      reset_edge_due = 1'b0;
      if (cut_rst_n !== 1'b1) begin
        if (!in_interval || interval_tester || !tb_lbist_pkg::pins.interval_scan_en_rose)
          $fatal(
              1,
              "checks: o_cut_rst_n low at cycle %0d %s",
              cycle,
              !in_interval ? "outside a run" : interval_tester ? "while the tester owns the path" :
                  "in a run in which o_scan_en never rose"
          );
        if (!reset_low) begin
          reset_low = 1'b1;
          reset_count++;
          tb_lbist_pkg::pins.cut_resets = reset_count;
          tb_lbist_pkg::pins.cut_reset_fall_cycle = cycle;
          tb_lbist_pkg::pins.cut_reset_cycles = 0;
          if (reset_count > 1) $fatal(1, "checks: second CUT reset in one run at cycle %0d", cycle);

          // The first CUT edge that samples the reset low is this edge
          if (cycle - tb_lbist_pkg::pins.scan_en_fall_cycle + 1 < tb_lbist_pkg::expected_fall_settle)
            $fatal(
                1,
                "checks: first CUT edge under o_cut_rst_n %0d cycles after o_scan_en fell, expected at least %0d",
                cycle - tb_lbist_pkg::pins.scan_en_fall_cycle + 1,
                tb_lbist_pkg::expected_fall_settle
            );
        end
        tb_lbist_pkg::pins.cut_reset_cycles++;
        reset_edge_due = 1'b1;
        if (scan_en !== 1'b0) $fatal(1, "checks: o_scan_en high during the CUT reset");
      end else if (reset_low) begin
        reset_low = 1'b0;
        tb_lbist_pkg::pins.cut_reset_rise_cycle = cycle;
        $display("checks: CUT reset low for %0d cycles", tb_lbist_pkg::pins.cut_reset_cycles);
        if (tb_lbist_pkg::pins.cut_reset_cycles != tb_lbist_pkg::expected_reset_cycles)
          $fatal(
              1,
              "checks: o_cut_rst_n low for %0d cycles, expected RESET_CYCLES = %0d",
              tb_lbist_pkg::pins.cut_reset_cycles,
              tb_lbist_pkg::expected_reset_cycles
          );
      end

      // Interval end
      if (!req && req_before && in_interval) begin
        in_interval = 1'b0;
        tb_lbist_pkg::pins.in_interval = 1'b0;
        tb_lbist_pkg::pins.req_fall_cycle = cycle;
        release_cycle = cycle;
        if (!interval_broken) begin
          if (reset_low)
            $fatal(1, "checks: o_quiesce_req fell at cycle %0d while o_cut_rst_n was low", cycle);
          if (!interval_tester && tb_lbist_pkg::pins.interval_scan_en_rose && reset_count != 1)
            $fatal(
                1, "checks: o_quiesce_req fell at cycle %0d without the controlled CUT reset", cycle
            );
        end
      end

      // Functional mode
      if (!req && !in_interval && cycle - release_cycle > RELEASE_GRACE) begin
        if (scan_en !== 1'b0) report("o_scan_en high in functional mode");
        if (chain_si !== '0) report("o_chain_si not zero in functional mode");
        if (!pulse) report("o_cut_clk stopped in functional mode");
      end
    end else if (!req && in_interval) begin
      in_interval = 1'b0;
      tb_lbist_pkg::pins.in_interval = 1'b0;
      release_cycle = cycle;
    end

    req_before     = req;
    ack_before     = ack;
    scan_en_before = scan_en;

    // The CUT pulse of the cycle that this edge opens
    #3ns;
    pulse = i_cut_clk;
  end

  // Scan enable rises only with the quiesce acknowledge
  property p_scan_en_needs_ack;
    @(posedge i_clk) disable iff (!i_rst_n) $rose(
        i_scan_en
    ) |-> $past(
        i_quiesce_ack
    ) && i_quiesce_req;
  endproperty
  a_scan_en_needs_ack :
  assert property (p_scan_en_needs_ack)
  else $fatal(1, "checks: o_scan_en rose without i_quiesce_ack");

  // Scan enable is high only under the quiesce request
  a_scan_en_needs_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_scan_en |-> i_quiesce_req)
  else $fatal(1, "checks: o_scan_en high without o_quiesce_req");

endmodule
