// TAP controller unit testbench

module tb_tap;
  import sc_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam logic [31:0] TEST_IDCODE = 32'h2b0f_a5c3;
  localparam int unsigned SEED_TAP = 32'd1149;
  localparam real TCK_HALF = 25.0;
  localparam int unsigned BSR_LENGTH = 12;
  localparam int unsigned MAX_SCAN = STATUS_DR_WIDTH;

  // TCK cycles allowed between the core leaving reset and the ready bit
  localparam int unsigned READY_WAIT = 12;

  typedef logic [MAX_SCAN-1:0] bits_t;

  // DUT ports. TRST stays high from power-up and TCK stopped until the
  // power-on reset has been checked.
  logic tck = 1'b0;
  bit tck_run = 1'b0;
  logic trst_n = 1'b1;
  logic por_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_en;
  logic bsr_capture;
  logic bsr_shift;
  logic bsr_update;
  logic bsr_extest;
  logic bsr_tdo;
  logic tap_reset;
  logic core_reset = 1'b0;
  logic owned = 1'b1;
  logic nib_valid;
  nibble_t nib_data;
  logic nib_ready = 1'b1;
  logic req_valid;
  reg_req_t req;
  logic req_ready;
  logic rsp_valid = 1'b0;
  reg_rsp_t rsp = '0;
  logic snap_valid = 1'b0;
  status_t snap = '0;

  // Reference controller state
  tap_state_e ref_state = TAP_TEST_LOGIC_RESET;

  // Fake FIFO, responder and boundary-scan register
  nibble_t nibbles[$];
  reg_req_t requests[$];
  bit responder_pending = 1'b0;
  int unsigned responder_delay = 4;
  int unsigned responder_count = 0;
  bit req_block = 1'b0;
  int unsigned req_busy = 0;
  reg_req_t responder_req;
  logic [BSR_LENGTH-1:0] bsr_shift_r = '0;
  logic [BSR_LENGTH-1:0] bsr_update_r = '0;
  logic [BSR_LENGTH-1:0] bsr_pins = 12'ha5c;
  int unsigned bsr_updates = 0;

  // Stop TCK low while tck_run is clear
  initial
    forever begin
      #(TCK_HALF * 1ns);
      if (tck_run || tck) tck = ~tck;
    end

  // TAP-domain reset of sc_top
  logic tap_rst_n;

  assign tap_rst_n = trst_n & por_n;

  sc_tap #(
      .IDCODE_VALUE(TEST_IDCODE)
  ) u_dut (
      .i_tck        (tck),
      .i_trst_n     (tap_rst_n),
      .i_tms        (tms),
      .i_tdi        (tdi),
      .o_tdo        (tdo),
      .o_tdo_en     (tdo_en),
      .o_bsr_capture(bsr_capture),
      .o_bsr_shift  (bsr_shift),
      .o_bsr_update (bsr_update),
      .o_bsr_extest (bsr_extest),
      .i_bsr_tdo    (bsr_tdo),
      .o_tap_reset  (tap_reset),
      .i_core_reset (core_reset),
      .i_owned      (owned),
      .o_nib_valid  (nib_valid),
      .o_nib_data   (nib_data),
      .i_nib_ready  (nib_ready),
      .o_req_valid  (req_valid),
      .o_req        (req),
      .i_req_ready  (req_ready),
      .i_rsp_valid  (rsp_valid),
      .i_rsp        (rsp),
      .i_snap_valid (snap_valid),
      .i_snap       (snap)
  );

  // IEEE 1149.1 state transitions
  function automatic tap_state_e next_state(tap_state_e state, bit tms_bit);
    case (state)
      TAP_TEST_LOGIC_RESET: return tms_bit ? TAP_TEST_LOGIC_RESET : TAP_RUN_IDLE;
      TAP_RUN_IDLE:         return tms_bit ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_DR:        return tms_bit ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       return tms_bit ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         return tms_bit ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         return tms_bit ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         return tms_bit ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         return tms_bit ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        return tms_bit ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_IR:        return tms_bit ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       return tms_bit ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         return tms_bit ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         return tms_bit ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         return tms_bit ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         return tms_bit ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      default:              return tms_bit ? TAP_SELECT_DR : TAP_RUN_IDLE;
    endcase
  endfunction

  // Check the controller against the reference after every rising edge
  always @(posedge tck) begin
    #1ns;
    if (trst_n && u_dut.state_r !== ref_state) begin
      $fatal(1, "tap: state %s, reference %s at %0t", u_dut.state_r.name(), ref_state.name(),
             $realtime);
    end
    if (trst_n && tap_reset !== (ref_state == TAP_TEST_LOGIC_RESET)) begin
      $fatal(1, "tap: o_tap_reset %0b in state %s", tap_reset, ref_state.name());
    end
  end

  // TDO and its enable may change only on a falling edge or at TRST
  always @(tdo or tdo_en) begin
    if (trst_n && tck !== 1'b0) begin
      $fatal(1, "tap: TDO changed while TCK is high at %0t", $realtime);
    end
  end

  // Fake FIFO
  always @(posedge tck) begin
    if (nib_valid && nib_ready) nibbles.push_back(nib_data);
  end

  // Fake register responder: ready again a few cycles after a request
  assign req_ready = !req_block && (req_busy == 0);

  always @(posedge tck) begin
    rsp_valid <= 1'b0;
    if (req_busy != 0) req_busy--;
    if (req_valid && req_ready) begin
      requests.push_back(req);
      responder_req = req;
      responder_pending = 1'b1;
      responder_count = responder_delay;
      req_busy = 3;
    end else if (responder_pending) begin
      if (responder_count == 0) begin
        rsp_valid <= 1'b1;
        rsp <= expected_rsp(responder_req);
        responder_pending = 1'b0;
      end else begin
        responder_count--;
      end
    end
  end

  function automatic reg_rsp_t expected_rsp(reg_req_t request);
    reg_rsp_t response;
    response.error = request.write && request.addr[0];
    response.rdata = {
      request.wdata[15:0] ^ 16'hc3a5,
      4'h0,
      request.target,
      request.write,
      request.addr,
      request.addr[3:0]
    };
    return response;
  endfunction

  // Boundary-scan register model
  always @(posedge tck) begin
    if (bsr_capture) bsr_shift_r <= bsr_pins;
    else if (bsr_shift) bsr_shift_r <= {tdi, bsr_shift_r[BSR_LENGTH-1:1]};
  end

  always @(negedge tck) begin
    if (bsr_update) begin
      bsr_update_r <= bsr_shift_r;
      bsr_updates++;
    end
  end

  assign bsr_tdo = bsr_shift_r[0];

  // Drive one TCK cycle: inputs after the falling edge, TDO at the rising edge
  task automatic clock_tap(input bit tms_bit, input bit tdi_bit, output bit tdo_bit);
    @(negedge tck);
    tms = tms_bit;
    tdi = tdi_bit;
    @(posedge tck);
    tdo_bit = tdo;
    if (tdo_en !== (ref_state == TAP_SHIFT_DR || ref_state == TAP_SHIFT_IR)) begin
      $fatal(1, "tap: o_tdo_en %0b in state %s", tdo_en, ref_state.name());
    end
    ref_state = next_state(ref_state, tms_bit);
  endtask

  task automatic step(input bit tms_bit);
    bit unused;
    clock_tap(tms_bit, 1'b0, unused);
  endtask

  task automatic apply_trst();
    @(negedge tck);
    #5ns;
    trst_n = 1'b0;
    ref_state = TAP_TEST_LOGIC_RESET;
    #1ns;
    if (u_dut.state_r !== TAP_TEST_LOGIC_RESET || tap_reset !== 1'b1) begin
      $fatal(1, "tap: TRST did not force Test-Logic-Reset at once");
    end
    #(3 * TCK_HALF * 1ns);
    trst_n = 1'b1;
  endtask

  // Reach Run-Test/Idle from anywhere
  task automatic goto_idle();
    repeat (5) step(1'b1);
    if (ref_state != TAP_TEST_LOGIC_RESET) $fatal(1, "tap: reference not in reset");
    step(1'b0);
  endtask

  // Shift an instruction from Run-Test/Idle, return the captured value
  task automatic scan_ir(input logic [IR_WIDTH-1:0] code, output logic [IR_WIDTH-1:0] captured);
    bit out_bit;
    step(1'b1);
    step(1'b1);
    step(1'b0);
    step(1'b0);
    for (int i = 0; i < IR_WIDTH; i++) begin
      clock_tap(i == IR_WIDTH - 1, code[i], out_bit);
      captured[i] = out_bit;
    end
    step(1'b1);
    step(1'b0);
    #1ns;
  endtask

  task automatic load_ir(input logic [IR_WIDTH-1:0] code);
    logic [IR_WIDTH-1:0] captured;
    scan_ir(code, captured);
    if (captured !== IR_CAPTURE) $fatal(1, "tap: Capture-IR gave %h", captured);
  endtask

  // Shift a data register from Run-Test/Idle through Update-DR
  task automatic scan_dr(input int unsigned length, input bits_t data_in, output bits_t data_out);
    bit out_bit;
    data_out = '0;
    step(1'b1);
    step(1'b0);
    step(1'b0);
    for (int i = 0; i < int'(length); i++) begin
      clock_tap(i == int'(length) - 1, data_in[i], out_bit);
      data_out[i] = out_bit;
    end
    step(1'b1);
    step(1'b0);
    #1ns;
  endtask

  function automatic bits_t random_bits();
    bits_t value;
    for (int i = 0; i < MAX_SCAN; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  // Find a TMS path from Test-Logic-Reset to a state
  function automatic void path_to(tap_state_e target, ref bit path[$]);
    tap_state_e queue[$];
    bit seen[16];
    tap_state_e parent[16];
    bit parent_tms[16];
    tap_state_e state;
    queue.push_back(TAP_TEST_LOGIC_RESET);
    seen[TAP_TEST_LOGIC_RESET] = 1'b1;
    while (queue.size() != 0) begin
      state = queue.pop_front();
      for (int t = 0; t < 2; t++) begin
        tap_state_e next;
        next = next_state(state, t[0]);
        if (!seen[next]) begin
          seen[next] = 1'b1;
          parent[next] = state;
          parent_tms[next] = t[0];
          queue.push_back(next);
        end
      end
    end
    path.delete();
    state = target;
    while (state != TAP_TEST_LOGIC_RESET) begin
      path.push_front(parent_tms[state]);
      state = parent[state];
    end
  endfunction

  // Checks
  // Check the TAP side with TCK stopped after a power-on reset
  function automatic void check_reset_pins(string where);
    if (u_dut.state_r !== TAP_TEST_LOGIC_RESET || tap_reset !== 1'b1) begin
      $fatal(1, "tap: %s: state %s, o_tap_reset %b", where, u_dut.state_r.name(), tap_reset);
    end
    if (u_dut.ir_r !== IR_IDCODE) $fatal(1, "tap: %s: instruction %h", where, u_dut.ir_r);
    if (tdo_en !== 1'b0 || nib_valid !== 1'b0 || req_valid !== 1'b0) begin
      $fatal(1, "tap: %s: o_tdo_en %b, o_nib_valid %b, o_req_valid %b", where, tdo_en, nib_valid,
             req_valid);
    end
    if ({bsr_capture, bsr_shift, bsr_update, bsr_extest} !== 4'b0000) begin
      $fatal(1, "tap: %s: boundary-scan controls %b", where, {bsr_capture, bsr_shift, bsr_update,
                                                              bsr_extest});
    end
  endfunction

  // Power up from random flops with TRST high and TCK stopped, pulse the
  // power-on reset, then start TCK with TMS low
  task automatic check_power_up();
    bits_t out_bits;
    #(2 * TCK_HALF * 1ns);
    por_n = 1'b0;
    #(1ns);
    check_reset_pins("power-on reset asserted");
    #(4 * TCK_HALF * 1ns);
    por_n = 1'b1;
    #(10 * TCK_HALF * 1ns);
    check_reset_pins("power-on reset released, TCK stopped");

    // The first rising edge follows TMS, and IDCODE is selected
    tms = 1'b0;
    ref_state = TAP_RUN_IDLE;
    tck_run = 1'b1;
    @(posedge tck);
    #(1ns);
    if (u_dut.state_r !== TAP_RUN_IDLE || tap_reset !== 1'b0) begin
      $fatal(1, "tap: first edge after the power-on reset: state %s, o_tap_reset %b",
             u_dut.state_r.name(), tap_reset);
    end
    scan_dr(32, '0, out_bits);
    if (out_bits[31:0] !== TEST_IDCODE) begin
      $fatal(1, "tap: IDCODE after the power-on reset %h", out_bits[31:0]);
    end
    if (bsr_updates != 0) $fatal(1, "tap: boundary update after the power-on reset");
    $display("tap: power-on reset with TRST high and TCK stopped passed");
  endtask

  task automatic check_idcode_and_ir();
    bits_t out_bits;
    logic [IR_WIDTH-1:0] captured;

    scan_dr(32, random_bits(), out_bits);
    if (out_bits[31:0] !== TEST_IDCODE) $fatal(1, "tap: IDCODE after reset %h", out_bits[31:0]);

    scan_ir(IR_BYPASS, captured);
    if (captured !== 8'h01) $fatal(1, "tap: Capture-IR gave %h, expected 01", captured);
    $display("tap: IDCODE %h after reset and IR capture %h passed", out_bits[31:0], captured);
  endtask

  task automatic check_bypass();
    logic [IR_WIDTH-1:0] codes[8] = '{8'hff, 8'h03, 8'h0f, 8'h1f, 8'h20, 8'h55, 8'h80, 8'hfe};
    bits_t in_bits;
    bits_t out_bits;
    foreach (codes[k]) begin
      load_ir(codes[k]);
      in_bits = random_bits();
      scan_dr(40, in_bits, out_bits);
      if (out_bits[0] !== 1'b0 || out_bits[39:1] !== in_bits[38:0]) begin
        $fatal(1, "tap: code %h is not BYPASS: in %h out %h", codes[k], in_bits[39:0],
               out_bits[39:0]);
      end
    end
    $display("tap: BYPASS on %0d unlisted codes passed", $size(codes));
  endtask

  task automatic check_idcode_after_resets();
    bits_t out_bits;
    load_ir(IR_BYPASS);
    goto_idle();
    scan_dr(32, '0, out_bits);
    if (out_bits[31:0] !== TEST_IDCODE) $fatal(1, "tap: IDCODE after five TMS %h", out_bits[31:0]);

    load_ir(IR_STATUS);
    apply_trst();
    step(1'b0);
    scan_dr(32, '0, out_bits);
    if (out_bits[31:0] !== TEST_IDCODE) $fatal(1, "tap: IDCODE after TRST %h", out_bits[31:0]);
    $display("tap: IDCODE after Test-Logic-Reset and after TRST passed");
  endtask

  task automatic check_five_tms();
    bit path[$];
    for (int s = 0; s < 16; s++) begin
      tap_state_e target;
      target = tap_state_e'(s);
      apply_trst();
      path_to(target, path);
      foreach (path[i]) step(path[i]);
      #1ns;
      if (u_dut.state_r !== target) begin
        $fatal(1, "tap: walk of %0d steps did not reach %s", path.size(), target.name());
      end
      repeat (5) step(1'b1);
      #1ns;
      if (u_dut.state_r !== TAP_TEST_LOGIC_RESET || tap_reset !== 1'b1) begin
        $fatal(1, "tap: five TMS high from %s left %s", target.name(), u_dut.state_r.name());
      end
      @(negedge tck);
      #1ns;
      if (u_dut.ir_r !== IR_IDCODE) $fatal(1, "tap: instruction not IDCODE in reset");
    end
    $display("tap: five TMS high reach Test-Logic-Reset from all 16 states");
  endtask

  // CWDATA nibbles: expected nibbles of a bit stream, first bit as bit 0
  task automatic expect_nibbles(input bits_t stream, input int unsigned length, input bit taken);
    int unsigned count = taken ? length / 4 : 0;
    if (nibbles.size() != count) begin
      $fatal(1, "tap: %0d nibbles written, expected %0d", nibbles.size(), count);
    end
    for (int unsigned n = 0; n < count; n++) begin
      if (nibbles[n] !== stream[4*n+:4]) begin
        $fatal(1, "tap: nibble %0d is %h, expected %h", n, nibbles[n], stream[4*n+:4]);
      end
    end
    nibbles.delete();
  endtask

  function automatic logic [3:0] cwdata_flags(bit full, bit overrun, bit owned_bit, bit ready);
    return {full, overrun, owned_bit, ready};
  endfunction

  // Read the CWDATA capture bits without completing a nibble
  task automatic capture_cwdata(output logic [3:0] flags);
    bit out_bit;
    step(1'b1);
    step(1'b0);
    step(1'b0);
    for (int i = 0; i < 3; i++) begin
      clock_tap(i == 2, 1'b0, out_bit);
      flags[i] = out_bit;
    end
    step(1'b0);
    step(1'b1);
    step(1'b0);
    clock_tap(1'b1, 1'b0, out_bit);
    flags[3] = out_bit;
    step(1'b1);
    step(1'b0);
  endtask

  task automatic check_cwdata();
    logic [3:0] flags;
    bits_t stream;
    bits_t out_bits;
    int unsigned length;

    goto_idle();
    load_ir(IR_CWDATA);
    nibbles.delete();

    // Pack random streams, partial nibbles dropped
    for (int k = 0; k < 20; k++) begin
      length = 1 + $urandom_range(60);
      stream = random_bits();
      scan_dr(length, stream, out_bits);
      if (k > 0 && out_bits[3:0] !== cwdata_flags(0, 0, 1, 1)) begin
        $fatal(1, "tap: CWDATA capture %b, expected 0011", out_bits[3:0]);
      end
      expect_nibbles(stream, length, 1'b1);
    end

    // Pause mid-nibble: the partial nibble is dropped and counting restarts
    begin
      bit out_bit;
      bits_t second = random_bits();
      stream = random_bits();
      step(1'b1);
      step(1'b0);
      step(1'b0);
      for (int i = 0; i < 6; i++) clock_tap(i == 5, stream[i], out_bit);
      step(1'b0);
      step(1'b0);
      step(1'b1);
      step(1'b0);
      for (int i = 0; i < 9; i++) clock_tap(i == 8, second[i], out_bit);
      step(1'b1);
      step(1'b0);
      if (nibbles.size() != 3 || nibbles[0] !== stream[3:0] || nibbles[1] !== second[3:0] ||
          nibbles[2] !== second[7:4]) begin
        $fatal(1, "tap: Pause-DR did not drop the partial nibble (%0d nibbles)", nibbles.size());
      end
      nibbles.delete();
    end

    // Drop rules: not owned, core in reset, FIFO full
    for (int rule = 0; rule < 3; rule++) begin
      owned      = (rule != 0);
      core_reset = (rule == 1);
      nib_ready  = (rule != 2);
      stream     = random_bits();
      scan_dr(16, stream, out_bits);
      expect_nibbles(stream, 16, 1'b0);
      capture_cwdata(flags);
      if (flags !== cwdata_flags(rule == 2, 1, owned, !core_reset)) begin
        $fatal(1, "tap: drop rule %0d capture %b", rule, flags);
      end
      owned = 1'b1;
      core_reset = 1'b0;
      nib_ready = 1'b1;
      repeat (READY_WAIT) step(1'b0);
      capture_cwdata(flags);
      if (flags !== cwdata_flags(0, 0, 1, 1)) begin
        $fatal(1, "tap: overrun not cleared by capture, %b", flags);
      end
      expect_nibbles('0, 0, 1'b1);
    end

    // TRST in the middle of Shift-DR: no nibble, partial dropped
    begin
      bit out_bit;
      stream = random_bits();
      step(1'b1);
      step(1'b0);
      step(1'b0);
      for (int i = 0; i < 6; i++) clock_tap(1'b0, stream[i], out_bit);
      apply_trst();
      repeat (4) step(1'b0);
      if (nibbles.size() != 1 || nibbles[0] !== stream[3:0]) begin
        $fatal(1, "tap: TRST in Shift-DR wrote %0d nibbles", nibbles.size());
      end
      if (u_dut.ir_r !== IR_IDCODE) $fatal(1, "tap: TRST left instruction %h", u_dut.ir_r);
      nibbles.delete();
    end
    $display("tap: CWDATA packing, pause, drop rules, overrun and TRST passed");
  endtask

  // Access register helpers
  function automatic bits_t access_bits(bit skip, bit write, logic [5:0] addr, logic [31:0] wdata);
    bits_t value = '0;
    value[31:0] = wdata;
    value[37:32] = addr;
    value[38] = write;
    value[39] = skip;
    return value;
  endfunction

  task automatic check_access_capture(input bits_t captured, input bit done, input bit error,
                                      input bit ready, input bit dropped, input logic [31:0] rdata,
                                      input string label);
    logic [39:0] expected = {2'b00, 2'b00, dropped, ready, error, done, rdata};
    if (captured[39:0] !== expected) begin
      $fatal(1, "tap: %s: access capture %h, expected %h", label, captured[39:0], expected);
    end
  endtask

  task automatic check_access(input logic [IR_WIDTH-1:0] instruction);
    bits_t out_bits;
    reg_req_t sent;
    reg_rsp_t answer;
    reg_target_e target = (instruction == IR_LBIST) ? TARGET_LBIST : TARGET_CONFIG;

    goto_idle();
    load_ir(instruction);
    requests.delete();

    // Issue random accesses and poll each result
    for (int k = 0; k < 12; k++) begin
      bit write = $urandom_range(1);
      logic [5:0] addr = 6'($urandom());
      logic [31:0] wdata = $urandom();
      scan_dr(40, access_bits(0, write, addr, wdata), out_bits);
      if (requests.size() != 1) $fatal(1, "tap: %0d requests issued, expected 1", requests.size());
      sent = requests.pop_front();
      if (sent.target != target || sent.write != write || sent.addr != addr ||
          sent.wdata != wdata) begin
        $fatal(1, "tap: request %p does not match the scan", sent);
      end
      repeat (responder_delay + 4) step(1'b0);
      scan_dr(40, access_bits(1, 0, 0, 0), out_bits);
      answer = expected_rsp(sent);
      check_access_capture(out_bits, 1, answer.error, 1, 0, answer.rdata, "result");
      if (requests.size() != 0) $fatal(1, "tap: a scan with bit 39 set issued a request");
    end

    // A new access clears done until its response arrives
    responder_delay = 150;
    scan_dr(40, access_bits(0, 0, 6'h05, 32'h0), out_bits);
    sent = requests.pop_front();
    scan_dr(40, access_bits(0, 1, 6'h01, 32'h1234_5678), out_bits);
    check_access_capture(out_bits, 0, answer.error, 1, 0, answer.rdata, "in flight");
    if (requests.size() != 0) $fatal(1, "tap: an access in flight did not drop the next one");
    scan_dr(40, access_bits(1, 0, 0, 0), out_bits);
    check_access_capture(out_bits, 0, answer.error, 1, 1, answer.rdata, "dropped");
    repeat (100) step(1'b0);
    answer = expected_rsp(sent);
    scan_dr(40, access_bits(1, 0, 0, 0), out_bits);
    check_access_capture(out_bits, 1, answer.error, 1, 0, answer.rdata, "after drop");
    responder_delay = 4;

    // Core in reset: not ready, access dropped
    core_reset = 1'b1;
    scan_dr(40, access_bits(0, 1, 6'h02, 32'h8), out_bits);
    scan_dr(40, access_bits(1, 0, 0, 0), out_bits);
    check_access_capture(out_bits, 1, answer.error, 0, 1, answer.rdata, "core reset");
    core_reset = 1'b0;

    // Crossing not ready: access dropped
    req_block  = 1'b1;
    scan_dr(40, access_bits(0, 0, 6'h03, 32'h0), out_bits);
    req_block = 1'b0;
    scan_dr(40, access_bits(1, 0, 0, 0), out_bits);
    check_access_capture(out_bits, 1, answer.error, 1, 1, answer.rdata, "not ready");
    if (requests.size() != 0) $fatal(1, "tap: dropped accesses reached the crossing");

    // Test-Logic-Reset drops the access in flight; its late response is ignored
    responder_delay = 60;
    scan_dr(40, access_bits(0, 0, 6'h04, 32'h0), out_bits);
    void'(requests.pop_front());
    goto_idle();
    repeat (80) step(1'b0);
    if (responder_pending) $fatal(1, "tap: responder still pending");
    load_ir(instruction);
    scan_dr(40, access_bits(1, 0, 0, 0), out_bits);
    check_access_capture(out_bits, 0, 0, 1, 0, 32'h0, "after reset");

    // A core reset loses the access in flight, and the next access is issued
    scan_dr(40, access_bits(0, 0, 6'h06, 32'h0), out_bits);
    void'(requests.pop_front());
    core_reset = 1'b1;
    responder_pending = 1'b0;
    repeat (10) step(1'b0);
    core_reset = 1'b0;
    responder_delay = 4;
    scan_dr(40, access_bits(0, 1, 6'h07, 32'hcafe_f00d), out_bits);
    if (requests.size() != 1) $fatal(1, "tap: access after a core reset was not issued");
    sent = requests.pop_front();
    repeat (10) step(1'b0);
    answer = expected_rsp(sent);
    scan_dr(40, access_bits(1, 0, 0, 0), out_bits);
    check_access_capture(out_bits, 1, answer.error, 1, 0, answer.rdata, "after core reset");
    if (instruction == IR_LBIST)
      $display("tap: LBIST access issue, poll, done, error and dropped passed");
    else $display("tap: CONFIG access issue, poll, done, error and dropped passed");
  endtask

  task automatic check_status();
    bits_t   out_bits;
    status_t sample;
    goto_idle();
    load_ir(IR_STATUS);
    for (int k = 0; k < 6; k++) begin
      sample = status_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      @(negedge tck);
      snap = sample;
      snap_valid = 1'b1;
      @(negedge tck);
      snap_valid = 1'b0;
      snap = ~sample;
      scan_dr(STATUS_DR_WIDTH, random_bits(), out_bits);
      if (out_bits[STATUS_DR_WIDTH-1:0] !== sample) begin
        $fatal(1, "tap: STATUS capture %h, expected %h", out_bits[STATUS_DR_WIDTH-1:0], sample);
      end
      if (out_bits[0] !== sample.core_ready) $fatal(1, "tap: STATUS bit 0 is not core_ready");
    end
    core_reset = 1'b1;
    scan_dr(STATUS_DR_WIDTH, random_bits(), out_bits);
    if (out_bits[STATUS_DR_WIDTH-1:0] !== '0) $fatal(1, "tap: STATUS not zero in core reset");
    core_reset = 1'b0;
    $display("tap: STATUS capture passed");
  endtask

  task automatic check_boundary_scan();
    bits_t in_bits;
    bits_t out_bits;
    bit saw_capture;
    goto_idle();
    for (int k = 0; k < 2; k++) begin
      logic [IR_WIDTH-1:0] code = k ? IR_EXTEST : IR_SAMPLE_PRELOAD;
      int unsigned updates = bsr_updates;
      load_ir(code);
      if (bsr_extest !== (code == IR_EXTEST)) $fatal(1, "tap: o_bsr_extest wrong for %h", code);
      in_bits = random_bits();
      scan_dr(BSR_LENGTH, in_bits, out_bits);
      if (out_bits[BSR_LENGTH-1:0] !== bsr_pins) begin
        $fatal(1, "tap: boundary register read %h, expected %h", out_bits[BSR_LENGTH-1:0],
               bsr_pins);
      end
      if (bsr_update_r !== in_bits[BSR_LENGTH-1:0] || bsr_updates != updates + 1) begin
        $fatal(1, "tap: boundary register update %h, expected %h", bsr_update_r,
               in_bits[BSR_LENGTH-1:0]);
      end
      bsr_pins = ~bsr_pins;
    end
    load_ir(IR_IDCODE);
    if (bsr_extest !== 1'b0) $fatal(1, "tap: o_bsr_extest high outside EXTEST");
    scan_dr(32, '0, out_bits);
    if (bsr_updates != 2) $fatal(1, "tap: boundary update outside its instructions");
    $display("tap: boundary-scan control passed");
  endtask

  initial begin
    void'($urandom(SEED_TAP));
    check_power_up();
    apply_trst();
    step(1'b0);

    check_idcode_and_ir();
    check_bypass();
    check_idcode_after_resets();
    check_five_tms();
    check_cwdata();
    check_access(IR_CONFIG);
    check_access(IR_LBIST);
    check_status();
    check_boundary_scan();
    $display("TEST PASSED");
    $finish;
  end

endmodule
