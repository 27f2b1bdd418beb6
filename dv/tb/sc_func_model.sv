// Functional-side model with the quiesce handshake

module sc_func_model (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_quiesce_req,
    output logic o_quiesce_ack,
    output logic o_wake_req,
    output logic o_lbist_start,
    input  logic i_fault,
    input  logic i_irq
);

  // Cycles a line may take to follow a new expectation
  localparam int unsigned LINE_LATENCY = 4;

  // Expected lines, set by a test from its own model: the fault line follows
  // the alarm or a failed LBIST session, the interrupt follows IRQ.DONE with
  // CTRL.IRQ_EN. A test that cannot predict them clears check_lines.
  bit          expect_alarm = 1'b0;
  bit          expect_lbist_fail = 1'b0;
  bit          expect_irq = 1'b0;
  bit          check_lines = 1'b1;

  int unsigned req_cycles;
  int unsigned settle_cycles;
  bit          fault_expected;
  bit          irq_expected;

  initial begin
    req_cycles     = 0;
    settle_cycles  = 0;
    fault_expected = 1'b0;
    irq_expected   = 1'b0;
    o_quiesce_ack  = 1'b0;
    o_wake_req     = 1'b0;
    o_lbist_start  = 1'b0;
  end

  // Acknowledge quiesce after a programmable delay, drop it with the request
  always @(posedge i_clk) begin
    if (!i_quiesce_req || sc_tb_pkg::quiesce_force_low) begin
      req_cycles = 0;
      o_quiesce_ack <= #1ns 1'b0;
    end else begin
      if (req_cycles >= sc_tb_pkg::quiesce_ack_delay) o_quiesce_ack <= #1ns 1'b1;
      req_cycles++;
    end
  end

  // Drive the wake request and the LBIST start pin for the test
  always @(posedge i_clk) begin
    o_wake_req    <= #1ns sc_tb_pkg::wake_request;
    o_lbist_start <= #1ns sc_tb_pkg::lbist_start_pin;
  end

  // Check the fault line and the interrupt against the expectations
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_alarm = 1'b0;
      expect_lbist_fail = 1'b0;
      expect_irq = 1'b0;
      fault_expected = 1'b0;
      irq_expected = 1'b0;
      settle_cycles = LINE_LATENCY;
    end else begin
      if (fault_expected != (expect_alarm | expect_lbist_fail) || irq_expected != expect_irq)
        settle_cycles = LINE_LATENCY;
      fault_expected = expect_alarm | expect_lbist_fail;
      irq_expected   = expect_irq;
      if (settle_cycles > 0) begin
        settle_cycles--;
      end else if (check_lines && sc_tb_pkg::func_check_lines &&
                   (i_fault !== fault_expected || i_irq !== irq_expected)) begin
        $fatal(1, "func: o_fault %b o_irq %b, expected %b %b", i_fault, i_irq, fault_expected,
               irq_expected);
      end
    end
  end

endmodule
