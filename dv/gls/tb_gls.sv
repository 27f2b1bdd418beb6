// Gate-level testbench of sc_top

`timescale 1ns / 10ps

module tb_gls #(
    parameter int CHAIN_LEN = 4
);

  localparam realtime CLK_HALF = 6.25;
  localparam realtime TCK_HALF = 25.7;
  localparam int CHAINS = 128;
  localparam int MAX_NIBBLES = 4096;
  localparam int MAX_TAP_CYCLES = 4096;

  // TAP instructions and register addresses
  localparam logic [7:0] IR_CONFIG = 8'h11;
  localparam logic [7:0] IR_STATUS = 8'h13;
  localparam int ACCESS_WIDTH = 40;
  localparam int STATUS_WIDTH = 192;
  localparam int POLL_LIMIT = 50;
  localparam int STATUS_REFRESH_TCK = 16;
  localparam int APB_WAIT_LIMIT = 4;
  localparam logic [5:0] CFG_CTRL = 6'h00;
  localparam logic [5:0] CFG_CHAIN_LEN = 6'h01;
  localparam logic [5:0] CFG_WARMUP = 6'h02;
  localparam logic [5:0] CFG_CAPTURE = 6'h03;
  localparam logic [31:0] CTRL_ATE_EN = 32'h1;
  localparam logic [31:0] CTRL_CHAN_EN = 32'h2;

  // LBIST register words
  localparam logic [5:0] LB_CTRL = 6'h00;
  localparam logic [5:0] LB_STATUS = 6'h01;
  localparam logic [5:0] LB_IRQ = 6'h02;
  localparam logic [5:0] LB_TIMING = 6'h03;
  localparam logic [5:0] LB_TABLE_TAG = 6'h06;
  localparam logic [5:0] LB_TABLE_INDEX = 6'h07;
  localparam logic [5:0] LB_TABLE_DATA_LO = 6'h08;
  localparam logic [5:0] LB_TABLE_DATA_HI = 6'h09;
  localparam logic [5:0] LB_CHECKPOINT_LO = 6'h0a;
  localparam logic [5:0] LB_CHECKPOINT_HI = 6'h0b;
  localparam logic [5:0] LB_SIGNATURE_LO = 6'h0c;
  localparam logic [5:0] LB_SIGNATURE_HI = 6'h0d;
  localparam logic [5:0] LB_PROGRESS = 6'h0e;
  localparam logic [5:0] LB_SEED_LO = 6'h10;
  localparam logic [5:0] LB_SEED_HI = 6'h11;
  localparam logic [5:0] LB_PATTERNS = 6'h12;
  localparam logic [5:0] LB_MODE = 6'h13;
  localparam logic [5:0] LB_MASK = 6'h14;
  localparam logic [5:0] LB_EXPECT_LO = 6'h15;
  localparam logic [5:0] LB_EXPECT_HI = 6'h16;
  localparam logic [5:0] LB_RESULT = 6'h17;
  localparam logic [31:0] LB_CTRL_START = 32'h01;
  localparam logic [31:0] LB_CTRL_IRQ_EN = 32'h04;
  localparam logic [31:0] LB_CTRL_DIAG_EN = 32'h08;
  localparam logic [31:0] LB_STATUS_FLAGS = 32'h3f;
  localparam logic [31:0] LB_TABLE_VALID = 32'h100;

  // Words of lbist.hex
  localparam int LV_SEED_LO = 0;
  localparam int LV_SEED_HI = 1;
  localparam int LV_PATTERNS = 2;
  localparam int LV_MODE = 3;
  localparam int LV_MASK = 4;
  localparam int LV_EXPECT_LO = 5;
  localparam int LV_EXPECT_HI = 6;
  localparam int LV_WRONG_LO = 7;
  localparam int LV_WRONG_HI = 8;
  localparam int LV_TABLE_LO = 9;
  localparam int LV_TABLE_HI = 10;
  localparam int LV_RESULT_PASS = 11;
  localparam int LV_RESULT_FAIL = 12;
  localparam int LV_PROGRESS = 13;
  localparam int LV_CAPTURES = 14;
  localparam int LV_STATUS_PASS = 15;
  localparam int LV_STATUS_FAIL = 16;
  localparam int LV_TIMING = 17;
  localparam int LV_RESET_CYCLES = 18;
  localparam int LV_WORDS = 19;

  // Words of config.hex
  localparam int CV_CHAIN_LEN = 0;
  localparam int CV_WARMUP = 1;
  localparam int CV_CAPTURE = 2;
  localparam int CV_PULSES = 3;
  localparam int CV_WORDS = 4;

  // Words of a status file
  localparam int SV_VALUE = 0;
  localparam int SV_CARE = 6;
  localparam int SV_RESP = 12;
  localparam int SV_CAPTURES = 13;
  localparam int SV_WORDS = 14;

  // Power-up without TRST, and the IDCODE of the interface specification
  localparam int POWER_ON_RESET_CYCLES = 10;
  localparam int POWER_UP_CYCLES = 200;
  localparam logic [31:0] IDCODE_SPEC = 32'h1a5c_c54b;
  localparam int IDCODE_LENGTH = 32;

  // Core reset: o_cut_rst_n rises at edge 18 after the release
  localparam int CUT_RESET_RISE_EDGE = 18;
  localparam int QUIESCE_ACK_DELAY = 3;
  localparam int DRAIN_CYCLES = 200;

  // Core clock
  logic          clk;

  // Testbench state
  string         test_name;
  string         vector_dir;
  int            core_edge;
  longint        cycle;
  longint        cycle_limit;
  bit            known_check_on;
  bit            cut_reset_check_on;
  int            cut_reset_low_cycles;
  logic   [31:0] nibbles              [MAX_NIBBLES];
  int            nibble_count;
  int            nibble_next;
  logic   [31:0] config_words         [   CV_WORDS];
  int            quiesce_ack_count;
  logic   [31:0] lbist_words          [   LV_WORDS];

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  sc_top_if tb_if (.clk(clk));

  // Memory BIST ports: no collars and no fuse box. Icarus Verilog does not
  // read sc_mbist_pkg, so the widths are written out and checked below.
  localparam int MEM_REQ_BITS = 78;
  localparam int NUM_MEMS = 4;
  localparam int MEM_DATA_BITS = 64;
  localparam int REPAIR_BITS = 34;
  localparam int FUSE_ADDR_BITS = 4;
  localparam int FUSE_WORD_BITS = 16;

  logic [          MEM_REQ_BITS-1:0] unused_mem_test_req;
  logic [              NUM_MEMS-1:0] unused_mem_test_select;
  logic [NUM_MEMS * REPAIR_BITS-1:0] unused_mem_repair;
  logic                              unused_fuse_req;
  logic [        FUSE_ADDR_BITS-1:0] unused_fuse_addr;

  sc_top u_dut (
      .i_clk            (clk),
      .i_por_n          (tb_if.rst_n),
      .i_mbist_start    (1'b0),
      .o_mem_test_req   (unused_mem_test_req),
      .o_mem_test_select(unused_mem_test_select),
      .i_mem_test_rdata ({(NUM_MEMS * MEM_DATA_BITS) {1'b0}}),
      .o_mem_repair     (unused_mem_repair),
      .o_fuse_req       (unused_fuse_req),
      .o_fuse_addr      (unused_fuse_addr),
      .i_fuse_valid     (1'b0),
      .i_fuse_rdata     ({FUSE_WORD_BITS{1'b0}}),
      `include "sc_top_ports.svh"
  );

  // Check the written-out widths against the netlist's ports
  function automatic void check_port_width(input string port, input int width, input int expected);
    if (width != expected)
      $fatal(1, "netlist port %s has %0d bits, the testbench expects %0d", port, width, expected);
  endfunction

  initial begin
    check_port_width("o_mem_test_req", $bits(u_dut.o_mem_test_req), MEM_REQ_BITS);
    check_port_width("o_mem_test_select", $bits(u_dut.o_mem_test_select), NUM_MEMS);
    check_port_width("i_mem_test_rdata", $bits(u_dut.i_mem_test_rdata), NUM_MEMS * MEM_DATA_BITS);
    check_port_width("o_mem_repair", $bits(u_dut.o_mem_repair), NUM_MEMS * REPAIR_BITS);
    check_port_width("o_fuse_addr", $bits(u_dut.o_fuse_addr), FUSE_ADDR_BITS);
    check_port_width("i_fuse_rdata", $bits(u_dut.i_fuse_rdata), FUSE_WORD_BITS);
  end

  // No boundary-scan register and no instruments
  assign tb_if.bsr_tdo = 1'b0;
  assign tb_if.ijtag_so = '0;

  tb_gls_cut #(
      .CHAIN_LEN(CHAIN_LEN)
  ) u_cut (
      .i_clk        (clk),
      .i_cut_clk    (tb_if.cut_clk),
      .i_scan_en    (tb_if.scan_en),
      .i_cut_rst_n  (tb_if.cut_rst_n),
      .i_quiesce_req(tb_if.quiesce_req),
      .i_chain_si   (tb_if.chain_si),
      .o_chain_so   (tb_if.chain_so)
  );

  // Every output, for the X check
  wire [CHAINS+47:0] all_outputs = {
    tb_if.tdo,
    tb_if.tdo_en,
    tb_if.bsr_capture,
    tb_if.bsr_shift,
    tb_if.bsr_update,
    tb_if.bsr_extest,
    tb_if.resp,
    tb_if.chain_si,
    tb_if.scan_en,
    tb_if.cut_clk,
    tb_if.cut_rst_n,
    tb_if.quiesce_req,
    tb_if.pready,
    tb_if.prdata,
    tb_if.pslverr,
    tb_if.fault,
    tb_if.irq
  };

  task automatic report_unknown_outputs(input string where);
    if (!$isunknown(all_outputs)) return;
    $display("%s: %s: unknown outputs: tdo %b tdo_en %b bsr %b%b%b%b resp %b scan_en %b",
             test_name, where, tb_if.tdo, tb_if.tdo_en, tb_if.bsr_capture, tb_if.bsr_shift,
             tb_if.bsr_update, tb_if.bsr_extest, tb_if.resp, tb_if.scan_en);
    $display("%s: %s: cut_clk %b cut_rst_n %b quiesce_req %b pready %b pslverr %b fault %b irq %b",
             test_name, where, tb_if.cut_clk, tb_if.cut_rst_n, tb_if.quiesce_req, tb_if.pready,
             tb_if.pslverr, tb_if.fault, tb_if.irq);
    $display("%s: %s: prdata %h chain_si %h", test_name, where, tb_if.prdata, tb_if.chain_si);
    $fatal(1, "%s: %s: an output is unknown", test_name, where);
  endtask

  // Core edge count, cycle watchdog, output checks and the channel driver
  always @(posedge clk) begin
    cycle++;
    if (cycle > cycle_limit) $fatal(1, "%s: watchdog, no end after %0d cycles", test_name, cycle);
    core_edge = tb_if.rst_n === 1'b1 ? core_edge + 1 : -1;
    #1;

    if (cut_reset_check_on && core_edge >= 0) begin
      if (core_edge < CUT_RESET_RISE_EDGE && tb_if.cut_rst_n !== 1'b0)
        $fatal(1, "%s: o_cut_rst_n is %b after edge %0d", test_name, tb_if.cut_rst_n, core_edge);
      if (core_edge >= CUT_RESET_RISE_EDGE && tb_if.cut_rst_n !== 1'b1)
        $fatal(1, "%s: o_cut_rst_n is %b after edge %0d", test_name, tb_if.cut_rst_n, core_edge);
      if (core_edge >= 2 && tb_if.cut_clk !== 1'b1)
        $fatal(1, "%s: no CUT clock pulse at edge %0d of the CUT reset", test_name, core_edge);
    end
    if (known_check_on && tb_if.cut_rst_n === 1'b0) cut_reset_low_cycles++;

    // Hold each nibble for two cycles and change it after the even edges
    if (core_edge >= 0 && core_edge % 2 == 0) begin
      if (nibble_next < nibble_count) begin
        tb_if.chan = nibbles[nibble_next][3:0];
        nibble_next++;
      end else begin
        tb_if.chan = 4'h0;
      end
    end

    // Acknowledge the quiesce request after a few cycles
    if (tb_if.quiesce_req !== 1'b1) quiesce_ack_count = 0;
    else if (quiesce_ack_count < QUIESCE_ACK_DELAY) quiesce_ack_count++;
    tb_if.quiesce_ack = quiesce_ack_count == QUIESCE_ACK_DELAY;
  end

  always @(negedge clk) begin
    if (known_check_on) begin
      report_unknown_outputs("after reset");
      if (tb_if.scan_en && !tb_if.quiesce_req)
        $fatal(1, "%s: o_scan_en high without o_quiesce_req", test_name);
    end
  end

  // TAP access
  task automatic tck_cycle(input logic tms_value, input logic tdi_value, output logic tdo_value);
    tb_if.tms = tms_value;
    tb_if.tdi = tdi_value;
    #(TCK_HALF);
    tdo_value = tb_if.tdo;
    tb_if.tck = 1'b1;
    #(TCK_HALF);
    tb_if.tck = 1'b0;
  endtask

  task automatic tck_idle(input int count);
    logic unused;
    repeat (count) tck_cycle(1'b0, 1'b0, unused);
  endtask

  task automatic tck_path(input logic [7:0] tms_bits, input int count);
    logic unused;
    for (int i = 0; i < count; i++) tck_cycle(tms_bits[i], 1'b0, unused);
  endtask

  // Shift an instruction from Run-Test/Idle and return there
  task automatic ir_scan(input logic [7:0] code);
    logic [7:0] captured;
    logic tdo_value;
    tck_path(8'b0011, 4);
    for (int i = 0; i < 8; i++) begin
      tck_cycle(i == 7, code[i], tdo_value);
      captured[i] = tdo_value;
    end
    tck_path(8'b01, 2);
    if (captured !== 8'h01)
      $fatal(1, "%s: Capture-IR shifted out %h, expected 01", test_name, captured);
  endtask

  // Shift a data register from Run-Test/Idle and return there
  task automatic dr_scan(input int length, input logic [STATUS_WIDTH-1:0] data_in,
                         output logic [STATUS_WIDTH-1:0] data_out);
    logic tdo_value;
    data_out = '0;
    tck_path(8'b001, 3);
    for (int i = 0; i < length; i++) begin
      tck_cycle(i == length - 1, data_in[i], tdo_value);
      data_out[i] = tdo_value;
    end
    tck_path(8'b01, 2);
  endtask

  // CONFIG access with done polling, the write must be accepted
  task automatic config_access(input bit write, input logic [5:0] address, input logic [31:0] data,
                               output logic [31:0] read_data);
    logic [STATUS_WIDTH-1:0] captured;
    logic [STATUS_WIDTH-1:0] request;
    request = '0;
    request[31:0] = data;
    request[37:32] = address;
    request[38] = write;
    dr_scan(ACCESS_WIDTH, request, captured);
    request = '0;
    request[39] = 1'b1;
    for (int poll = 0; poll < POLL_LIMIT; poll++) begin
      dr_scan(ACCESS_WIDTH, request, captured);
      if (captured[32] === 1'b1) begin
        if (captured[33] !== 1'b0 || captured[35] !== 1'b0)
          $fatal(
              1,
              "%s: CONFIG %s of %h refused or dropped, capture %h",
              test_name,
              write ? "write" : "read",
              address,
              captured[39:0]
          );
        read_data = captured[31:0];
        return;
      end
    end
    $fatal(1, "%s: CONFIG access to %h not done after %0d polls", test_name, address, POLL_LIMIT);
  endtask

  task automatic config_write(input logic [5:0] address, input logic [31:0] data);
    logic [31:0] unused;
    config_access(1'b1, address, data, unused);
    $display("%s: CONFIG %h <= %h", test_name, address, data);
  endtask

  task automatic status_read(output logic [STATUS_WIDTH-1:0] status);
    ir_scan(IR_STATUS);
    tck_idle(STATUS_REFRESH_TCK);
    dr_scan(STATUS_WIDTH, '0, status);
  endtask

  // APB4 transfers from 1 ns after the next rising edge
  task automatic apb_write(input logic [5:0] word, input logic [31:0] data);
    tb_if.apb_align();
    tb_if.apb_write({4'h0, word, 2'b00}, data);
  endtask

  task automatic apb_expect(input logic [5:0] word, input logic [31:0] mask,
                            input logic [31:0] expected, input string what);
    tb_if.apb_align();
    tb_if.apb_read_expect({4'h0, word, 2'b00}, mask, expected, what);
  endtask

  // Resets
  task automatic reset_sequence();
    logic unused;
    $display("%s: TRST and core reset from time 0", test_name);
    repeat (4) tck_cycle(1'b1, 1'b0, unused);
    tb_if.trst_n = 1'b1;
    $display("%s: five TCK with TMS high, then Run-Test/Idle", test_name);
    repeat (5) tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);

    @(posedge clk);
    #1;
    tb_if.rst_n = 1'b1;
    cut_reset_check_on = 1'b1;

    // Leave Test-Logic-Reset again, because i_por_n follows i_rst_n and has
    // held the TAP domain in reset through the TCK cycles above
    $display("%s: power-on reset released, Run-Test/Idle", test_name);
    tck_cycle(1'b0, 1'b0, unused);
    wait (core_edge == CUT_RESET_RISE_EDGE + 4);
    cut_reset_check_on = 1'b0;
    @(negedge clk);
    report_unknown_outputs("end of the reset sequence");
    known_check_on = 1'b1;
    u_cut.armed = 1'b1;
    if (tb_if.cut_rst_n !== 1'b1 || tb_if.scan_en !== 1'b0 || tb_if.quiesce_req !== 1'b0 ||
        tb_if.chain_si !== '0 || tb_if.fault !== 1'b0 || tb_if.irq !== 1'b0 ||
        tb_if.pready !== 1'b1 || tb_if.resp !== 2'b00)
      $fatal(1, "%s: pins after reset differ from functional mode", test_name);
    $display("%s: CUT reset released at edge %0d, every output known", test_name,
             CUT_RESET_RISE_EDGE);
  endtask

  // Power-on reset alone, with TRST high and TCK low from time 0
  task automatic power_up_sequence();
    int errors;
    $display("%s: core and power-on reset from time 0, TRST high and TCK low throughout",
             test_name);
    repeat (POWER_ON_RESET_CYCLES) @(posedge clk);
    #1;
    tb_if.rst_n = 1'b1;
    cut_reset_check_on = 1'b1;
    $display("%s: i_rst_n and i_por_n released after %0d cycles", test_name, POWER_ON_RESET_CYCLES);

    // Check the TAP pins and the fault line in every cycle with TCK stopped
    errors = 0;
    for (int cycle = 1; cycle <= POWER_UP_CYCLES; cycle++) begin
      @(negedge clk);
      if (core_edge >= CUT_RESET_RISE_EDGE + 4) cut_reset_check_on = 1'b0;
      if (tb_if.tdo_en !== 1'b0 || tb_if.bsr_capture !== 1'b0 || tb_if.bsr_shift !== 1'b0 ||
          tb_if.bsr_update !== 1'b0 || tb_if.bsr_extest !== 1'b0 || tb_if.ijtag_sel !== '0 ||
          tb_if.ijtag_reset !== 1'b1 || tb_if.fault !== 1'b0) begin
        errors++;
        if (errors <= 8)
          $display(
              "ERROR %s: cycle %0d: tdo_en %b bsr %b%b%b%b ijtag_sel %b ijtag_reset %b fault %b",
              test_name,
              cycle,
              tb_if.tdo_en,
              tb_if.bsr_capture,
              tb_if.bsr_shift,
              tb_if.bsr_update,
              tb_if.bsr_extest,
              tb_if.ijtag_sel,
              tb_if.ijtag_reset,
              tb_if.fault
          );
      end
    end
    if (errors != 0)
      $fatal(
          1,
          "%s: %0d of %0d cycles with a TAP pin or o_fault unknown or off its power-on value, expected tdo_en 0, bsr 0000, ijtag_sel 0, ijtag_reset 1, fault 0",
          test_name,
          errors,
          POWER_UP_CYCLES
      );
    $display("%s: TAP pins and o_fault at their power-on values for %0d cycles", test_name,
             POWER_UP_CYCLES);

    // o_tdo is left out until TCK runs, because it changes only on a falling edge of TCK
    if ($isunknown(all_outputs[CHAINS+46:0])) report_unknown_outputs("after the power-on reset");
    if (tb_if.cut_rst_n !== 1'b1 || tb_if.scan_en !== 1'b0 || tb_if.quiesce_req !== 1'b0 ||
        tb_if.chain_si !== '0 || tb_if.irq !== 1'b0 || tb_if.pready !== 1'b1 ||
        tb_if.resp !== 2'b00)
      $fatal(1, "%s: pins after the power-on reset differ from functional mode", test_name);
    apb_expect(LB_STATUS, '1, 32'h0, "LBIST STATUS after the power-on reset");
  endtask

  // First TCK cycles: a DR scan from Test-Logic-Reset shifts out the IDCODE
  // value, then the bits shifted in 32 cycles earlier
  task automatic idcode_after_power_up();
    logic [2*IDCODE_LENGTH-1:0] shifted_in;
    logic [2*IDCODE_LENGTH-1:0] shifted_out;
    logic [STATUS_WIDTH-1:0] status;
    logic tdo_value;
    shifted_in = {32'h3c5a_96e1, 32'h0f1e_2d4b};
    tck_path(8'b0010, 4);
    #5;
    if (tb_if.tdo_en !== 1'b1)
      $fatal(1, "%s: o_tdo_en %b in Shift-DR of the first DR scan", test_name, tb_if.tdo_en);
    for (int i = 0; i < 2 * IDCODE_LENGTH; i++) begin
      tck_cycle(i == 2 * IDCODE_LENGTH - 1, shifted_in[i], tdo_value);
      shifted_out[i] = tdo_value;
      #5;
      if (tb_if.tdo_en !== (i < 2 * IDCODE_LENGTH - 1))
        $fatal(
            1, "%s: o_tdo_en %b after shift %0d of the first DR scan", test_name, tb_if.tdo_en, i
        );
    end
    tck_path(8'b01, 2);
    $display("%s: first DR scan from Test-Logic-Reset: %h, then %h", test_name,
             shifted_out[IDCODE_LENGTH-1:0], shifted_out[2*IDCODE_LENGTH-1:IDCODE_LENGTH]);
    if (shifted_out[IDCODE_LENGTH-1:0] !== IDCODE_SPEC)
      $fatal(
          1,
          "%s: first DR scan shifted out %h, IDCODE %h",
          test_name,
          shifted_out[IDCODE_LENGTH-1:0],
          IDCODE_SPEC
      );
    if (shifted_out[2*IDCODE_LENGTH-1:IDCODE_LENGTH] !== shifted_in[IDCODE_LENGTH-1:0])
      $fatal(
          1,
          "%s: first DR scan is not 32 bits long, bits 63:32 %h",
          test_name,
          shifted_out[2*IDCODE_LENGTH-1:IDCODE_LENGTH]
      );

    // From here every output is known
    @(negedge clk);
    report_unknown_outputs("after the first DR scan");
    known_check_on = 1'b1;
    u_cut.armed = 1'b1;

    // Alarm and fail clear in the TAP STATUS
    status_read(status);
    if (status[9] !== 1'b0 || status[3] !== 1'b0)
      $fatal(
          1, "%s: TAP STATUS alarm %b fail %b after the power-up", test_name, status[9], status[3]
      );
    $display("%s: TAP STATUS alarm and fail clear", test_name);
  endtask

  // Tester-side tests
  task automatic take_path();
    logic [STATUS_WIDTH-1:0] status;
    $readmemh({vector_dir, "/config.hex"}, config_words);
    if (config_words[CV_CHAIN_LEN] != CHAIN_LEN)
      $fatal(
          1,
          "%s: vectors for L = %0d, testbench built for %0d",
          test_name,
          config_words[CV_CHAIN_LEN],
          CHAIN_LEN
      );
    u_cut.pulses_expected = config_words[CV_PULSES];
    ir_scan(IR_CONFIG);
    config_write(CFG_CHAIN_LEN, config_words[CV_CHAIN_LEN]);
    config_write(CFG_WARMUP, config_words[CV_WARMUP]);
    config_write(CFG_CAPTURE, config_words[CV_CAPTURE]);
    config_write(CFG_CTRL, CTRL_ATE_EN | CTRL_CHAN_EN);
    for (int poll = 0; poll < POLL_LIMIT; poll++) begin
      status_read(status);
      if (status[1] === 1'b1) begin
        $display("%s: path owned, L = %0d", test_name, CHAIN_LEN);
        return;
      end
    end
    $fatal(1, "%s: path not owned after %0d STATUS reads", test_name, POLL_LIMIT);
  endtask

  // Send one stream part through the channels and wait for its last capture
  task automatic send_part(input int part);
    string path;
    path = $sformatf("%s/stream_%0d.hex", vector_dir, part);
    for (int i = 0; i < MAX_NIBBLES; i++) nibbles[i] = 'x;
    $readmemh(path, nibbles);
    if ($isunknown(nibbles[0]) || nibbles[0] >= MAX_NIBBLES)
      $fatal(1, "%s: cannot read %s", test_name, path);
    nibble_count = nibbles[0] + 1;
    nibble_next  = 1;
    $display("%s: part %0d, %0d nibbles on the channels", test_name, part, nibble_count - 1);
    wait (nibble_next == nibble_count);
    repeat (DRAIN_CYCLES) @(posedge clk);
  endtask

  // Compare STATUS, the response pins and the CUT captures with the model
  task automatic check_status(input int part);
    logic [STATUS_WIDTH-1:0] status;
    logic [STATUS_WIDTH-1:0] expected;
    logic [STATUS_WIDTH-1:0] care;
    logic [31:0] words[SV_WORDS];
    string path;
    path = $sformatf("%s/status_%0d.hex", vector_dir, part);
    for (int i = 0; i < SV_WORDS; i++) words[i] = 'x;
    $readmemh(path, words);
    if ($isunknown(words[SV_CAPTURES])) $fatal(1, "%s: cannot read %s", test_name, path);
    for (int i = 0; i < STATUS_WIDTH / 32; i++) begin
      expected[32*i+:32] = words[SV_VALUE+i];
      care[32*i+:32] = words[SV_CARE+i];
    end
    status_read(status);
    $display("%s: part %0d: STATUS %h", test_name, part, status);
    $display("%s: part %0d: model  %h", test_name, part, expected & care);
    if ((status & care) !== (expected & care))
      $fatal(
          1,
          "%s: part %0d: STATUS differs from the model in bits %h",
          test_name,
          part,
          (status ^ expected) & care
      );
    if (tb_if.resp !== words[SV_RESP][1:0])
      $fatal(
          1,
          "%s: part %0d: o_resp %b, expected %b",
          test_name,
          part,
          tb_if.resp,
          words[SV_RESP][1:0]
      );
    if (u_cut.captures != words[SV_CAPTURES])
      $fatal(
          1,
          "%s: part %0d: %0d captures at the CUT, model %0d",
          test_name,
          part,
          u_cut.captures,
          words[SV_CAPTURES]
      );
    $display("%s: part %0d: STATUS, o_resp %b and %0d checked captures equal the model", test_name,
             part, tb_if.resp, u_cut.captures);
  endtask

  task automatic test_tester(input int parts);
    u_cut.load_images({vector_dir, "/loads.hex"});
    take_path();
    for (int part = 0; part < parts; part++) begin
      send_part(part);
      check_status(part);
    end
  endtask

  // TAP vectors against the model's TAP controller
  task automatic test_tap();
    logic [31:0] vectors[MAX_TAP_CYCLES];
    logic [31:0] count[1];
    logic [7:0] expected;
    logic [63:0] shifted;
    int shifted_bits;
    logic unused;
    $readmemh({vector_dir, "/tap_count.hex"}, count);
    $readmemh({vector_dir, "/tap.hex"}, vectors);
    if ($isunknown(count[0]) || count[0] > MAX_TAP_CYCLES)
      $fatal(1, "%s: cannot read the TAP vectors", test_name);
    shifted = '0;
    shifted_bits = 0;
    for (int i = 0; i < count[0]; i++) begin
      tb_if.trst_n = vectors[i][0];
      tck_cycle(vectors[i][1], vectors[i][2], unused);
      #5;
      expected = vectors[i][15:8];
      if (tb_if.tdo_en !== expected[1] ||
          (expected[1] && expected[2] && tb_if.tdo !== expected[0]) ||
          tb_if.bsr_capture !== expected[3] || tb_if.bsr_shift !== expected[4] ||
          tb_if.bsr_update !== expected[5] || tb_if.bsr_extest !== expected[6])
        $fatal(
            1,
            "%s: TCK cycle %0d: tdo %b tdo_en %b bsr %b%b%b%b, model tdo %b (known %b) tdo_en %b bsr %b",
            test_name,
            i,
            tb_if.tdo,
            tb_if.tdo_en,
            tb_if.bsr_capture,
            tb_if.bsr_shift,
            tb_if.bsr_update,
            tb_if.bsr_extest,
            expected[0],
            expected[2],
            expected[1],
            expected[6:3]
        );

      // Collect what TDO shifts out, for the log
      if (tb_if.tdo_en) begin
        shifted = {tb_if.tdo, shifted[63:1]};
        shifted_bits++;
      end else if (shifted_bits > 0) begin
        $display("%s: %0d bits shifted out: %0h", test_name, shifted_bits,
                 shifted >> (64 - shifted_bits));
        shifted_bits = 0;
      end
    end
    $display("%s: %0d TCK cycles equal the model", test_name, count[0]);
  endtask

  // LBIST session through APB, first with the right EXPECT, then with a wrong one
  task automatic lbist_run(input string what, input logic [31:0] status_expected,
                           input logic [31:0] result_expected, input bit fault_expected);
    longint start_cycle;
    u_cut.clear_counts();
    cut_reset_low_cycles = 0;
    start_cycle = cycle;
    apb_write(LB_CTRL, LB_CTRL_START | LB_CTRL_IRQ_EN | LB_CTRL_DIAG_EN);
    $display("%s: %s run started", test_name, what);
    wait (tb_if.irq === 1'b1);
    @(negedge clk);
    $display("%s: %s run done after %0d cycles, %0d shifts and %0d captures at the CUT", test_name,
             what, cycle - start_cycle, u_cut.shifts, u_cut.captures);
    apb_expect(LB_STATUS, LB_STATUS_FLAGS, status_expected, "STATUS");
    apb_expect(LB_RESULT, '1, result_expected, "RESULT of session 0");
    apb_expect(LB_SIGNATURE_LO, '1, lbist_words[LV_EXPECT_LO], "SIGNATURE_LO");
    apb_expect(LB_SIGNATURE_HI, '1, lbist_words[LV_EXPECT_HI], "SIGNATURE_HI");
    apb_expect(LB_CHECKPOINT_LO, '1, lbist_words[LV_TABLE_LO], "CHECKPOINT_LO");
    apb_expect(LB_CHECKPOINT_HI, '1, lbist_words[LV_TABLE_HI], "CHECKPOINT_HI");
    apb_expect(LB_PROGRESS, '1, lbist_words[LV_PROGRESS], "PROGRESS");
    if (tb_if.fault !== fault_expected)
      $fatal(
          1, "%s: %s run: o_fault %b, expected %b", test_name, what, tb_if.fault, fault_expected
      );
    if (cut_reset_low_cycles != lbist_words[LV_RESET_CYCLES])
      $fatal(
          1,
          "%s: %s run: o_cut_rst_n low for %0d cycles, expected %0d",
          test_name,
          what,
          cut_reset_low_cycles,
          lbist_words[LV_RESET_CYCLES]
      );
    $display("%s: %s run: o_fault %b, CUT reset of %0d cycles", test_name, what, tb_if.fault,
             cut_reset_low_cycles);
    apb_write(LB_IRQ, 32'h1);
    @(negedge clk);
    if (tb_if.irq !== 1'b0) $fatal(1, "%s: o_irq still high after the IRQ clear", test_name);
  endtask

  task automatic test_lbist(input bit with_failing_run);
    int patterns;
    for (int i = 0; i < LV_WORDS; i++) lbist_words[i] = 'x;
    $readmemh({vector_dir, "/lbist.hex"}, lbist_words);
    if ($isunknown(lbist_words[LV_WORDS-1])) $fatal(1, "%s: cannot read lbist.hex", test_name);
    if (lbist_words[LV_MODE][10:0] != CHAIN_LEN)
      $fatal(
          1,
          "%s: vectors for L = %0d, testbench built for %0d",
          test_name,
          lbist_words[LV_MODE][10:0],
          CHAIN_LEN
      );
    patterns = lbist_words[LV_CAPTURES];
    u_cut.load_images({vector_dir, "/loads.hex"});
    u_cut.image_modulo = patterns;
    u_cut.pulses_expected = 1;

    apb_write(LB_TIMING, lbist_words[LV_TIMING]);
    apb_write(LB_SEED_LO, lbist_words[LV_SEED_LO]);
    apb_write(LB_SEED_HI, lbist_words[LV_SEED_HI]);
    apb_write(LB_PATTERNS, lbist_words[LV_PATTERNS]);
    apb_write(LB_MODE, lbist_words[LV_MODE]);
    apb_write(LB_MASK, lbist_words[LV_MASK]);
    apb_write(LB_EXPECT_LO, lbist_words[LV_EXPECT_LO]);
    apb_write(LB_EXPECT_HI, lbist_words[LV_EXPECT_HI]);
    apb_write(LB_TABLE_TAG, LB_TABLE_VALID);
    apb_write(LB_TABLE_INDEX, 32'h0);
    apb_write(LB_TABLE_DATA_LO, lbist_words[LV_TABLE_LO]);
    apb_write(LB_TABLE_DATA_HI, lbist_words[LV_TABLE_HI]);
    apb_write(LB_TABLE_INDEX, 32'h0);
    apb_expect(LB_TABLE_DATA_LO, '1, lbist_words[LV_TABLE_LO],
               "checkpoint table entry 0, low word");
    apb_expect(LB_TABLE_DATA_HI, '1, lbist_words[LV_TABLE_HI],
               "checkpoint table entry 0, high word");
    $display("%s: session 0 of %0d patterns, L = %0d, table entry 0 written", test_name, patterns,
             CHAIN_LEN);

    lbist_run("passing", lbist_words[LV_STATUS_PASS], lbist_words[LV_RESULT_PASS], 1'b0);
    if (u_cut.captures != patterns)
      $fatal(1, "%s: %0d captures, expected %0d", test_name, u_cut.captures, patterns);
    if (!with_failing_run) return;

    apb_write(LB_EXPECT_LO, lbist_words[LV_WRONG_LO]);
    apb_write(LB_EXPECT_HI, lbist_words[LV_WRONG_HI]);
    lbist_run("failing", lbist_words[LV_STATUS_FAIL], lbist_words[LV_RESULT_FAIL], 1'b1);
    if (u_cut.captures != 2 * patterns)
      $fatal(
          1,
          "%s: %0d captures in the run and its re-run, expected %0d",
          test_name,
          u_cut.captures,
          2 * patterns
      );
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no test selected, give +test=<name>");
    tb_if.rst_n = 1'b0;
    tb_if.trst_n = test_name == "power_up";
    tb_if.tck = 1'b0;
    tb_if.tms = 1'b1;
    tb_if.tdi = 1'b0;
    tb_if.chan = 4'h0;
    tb_if.quiesce_ack = 1'b0;
    quiesce_ack_count = 0;
    tb_if.wake_req = 1'b0;
    tb_if.lbist_start = 1'b0;
    tb_if.apb_idle();
    core_edge = -1;
    cycle = 0;
    known_check_on = 1'b0;
    cut_reset_check_on = 1'b0;
    cut_reset_low_cycles = 0;
    nibble_count = 0;
    nibble_next = 0;
    tb_if.apb_name = test_name;
    tb_if.apb_wait_limit = APB_WAIT_LIMIT;
    tb_if.apb_log = 1'b1;
    if (!$value$plusargs("vectors=%s", vector_dir)) $fatal(1, "no vector folder, give +vectors=");
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 40000;

    if (test_name == "power_up") begin
      power_up_sequence();
      idcode_after_power_up();
      test_lbist(1'b0);
    end else begin
      reset_sequence();
      if (test_name == "tap") test_tap();
      else if (test_name == "linear" || test_name == "codeword") test_tester(1);
      else if (test_name == "crc_resume") test_tester(2);
      else if (test_name == "lbist") test_lbist(1'b1);
      else $fatal(1, "unknown test %s", test_name);
    end
    u_cut.close_window();
    $display("%s: %0d cycles", test_name, cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule
