// TAP and reset tests

class tb_jtag_env;

  virtual tb_jtag_if vif;
  tb_jtag_bfm bfm;
  int unsigned data_state;

  function new(virtual tb_jtag_if vif);
    this.vif = vif;
    bfm = new(vif);
    data_state = DATA_SEED;
  endfunction

  // Core reset
  task core_reset_assert();
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
  endtask

  task core_reset_release();
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
  endtask

  task clk_cycles(input int cycles);
    repeat (cycles) @(posedge vif.clk);
  endtask

  // Pseudo-random data for the tests
  function int unsigned next_random();
    data_state ^= data_state << 13;
    data_state ^= data_state >> 17;
    data_state ^= data_state << 5;
    return data_state;
  endfunction

  function dr_t random_dr();
    dr_t value;
    for (int i = 0; i < $bits(dr_t) / 32; i++) value[32*i+:32] = next_random();
    return value;
  endfunction

  // Register access tasks
  task access_scan(input bit [REG_DR_WIDTH-1:0] access, output bit [REG_DR_WIDTH-1:0] captured);
    dr_t data_out;
    bfm.scan_dr(REG_DR_WIDTH, dr_t'(access), data_out);
    captured = data_out[REG_DR_WIDTH-1:0];
    if (captured[39:36] !== 4'b0000)
      $fatal(1, "access capture bits 39:36 are %b, expected 0000", captured[39:36]);
  endtask

  task reg_access(input logic [IR_WIDTH-1:0] instruction, input bit write,
                  input bit [REG_ADDR_WIDTH-1:0] address, input bit [31:0] data,
                  output bit [REG_DR_WIDTH-1:0] result);
    bit [REG_DR_WIDTH-1:0] captured;
    bfm.select_ir(instruction);
    access_scan({1'b0, write, address, data}, captured);
    for (int poll = 0; poll < POLL_LIMIT; poll++) begin
      bfm.idle(4);
      access_scan(NO_ACCESS, captured);
      if (captured[ACC_DONE]) begin
        result = captured;
        return;
      end
    end
    $fatal(1, "access to %02h (write %0d) never completed, last capture %010h", address, write,
           captured);
  endtask

  task cfg_read(input bit [REG_ADDR_WIDTH-1:0] address, input bit [31:0] expected);
    bit [REG_DR_WIDTH-1:0] result;
    reg_access(IR_CONFIG, 1'b0, address, '0, result);
    if (result[ACC_ERROR] || !result[ACC_READY] || result[ACC_DROPPED])
      $fatal(
          1,
          "read of %02h: error %b ready %b dropped %b",
          address,
          result[ACC_ERROR],
          result[ACC_READY],
          result[ACC_DROPPED]
      );
    if (result[31:0] !== expected)
      $fatal(1, "read of %02h returned %08h, expected %08h", address, result[31:0], expected);
  endtask

  task cfg_write(input bit [REG_ADDR_WIDTH-1:0] address, input bit [31:0] data, input bit refused);
    bit [REG_DR_WIDTH-1:0] result;
    reg_access(IR_CONFIG, 1'b1, address, data, result);
    if (result[ACC_ERROR] !== refused)
      $fatal(
          1,
          "write of %08h to %02h: error %b, expected %b",
          data,
          address,
          result[ACC_ERROR],
          refused
      );
    if (!result[ACC_READY] || result[ACC_DROPPED])
      $fatal(
          1, "write to %02h: ready %b dropped %b", address, result[ACC_READY], result[ACC_DROPPED]
      );
  endtask

  // CWDATA capture with fewer than four bits, so no nibble is written
  task cwdata_flags(output bit [2:0] flags);
    dr_t data_out;
    bfm.select_ir(IR_CWDATA);
    bfm.scan_dr(3, '0, data_out);
    flags = data_out[2:0];
  endtask

  // Stream nibbles through CWDATA in one Shift-DR
  task cwdata_stream(input nibble_list_t nibbles, output bit [3:0] captured);
    bit out_bit;
    bfm.select_ir(IR_CWDATA);
    bfm.goto_state(TAP_SHIFT_DR);
    for (int n = 0; n < nibbles.size(); n++) begin
      for (int b = 0; b < 4; b++) begin
        bfm.cycle(n == nibbles.size() - 1 && b == 3, nibbles[n][b], out_bit);
        if (n == 0) captured[b] = out_bit;
      end
    end
    bfm.clock(1'b1);
    bfm.clock(1'b0);
  endtask

  task read_status(output status_t status);
    dr_t data_out;
    bfm.select_ir(IR_STATUS);
    bfm.scan_dr(STATUS_DR_WIDTH, random_dr(), data_out);
    status = status_t'(data_out[STATUS_DR_WIDTH-1:0]);
  endtask

  // Take or release the scan path and wait for STATUS to agree
  task set_ownership(input bit owned);
    status_t status;
    cfg_write(CFG_CTRL, 32'(owned), 1'b0);
    for (int poll = 0; poll < POLL_LIMIT; poll++) begin
      bfm.idle(20);
      read_status(status);
      if (status.owned == owned) return;
    end
    $fatal(1, "STATUS owned never became %0d", owned);
  endtask

  task check_idcode(input string label);
    dr_t data_out;
    if (sc_tap_model_ir() != IR_IDCODE) $fatal(1, "%s: model instruction is not IDCODE", label);
    bfm.scan_dr(32, random_dr(), data_out);
    if (data_out[31:0] !== IDCODE_DEFAULT)
      $fatal(1, "%s: IDCODE %08h, expected %08h", label, data_out[31:0], IDCODE_DEFAULT);
    $display("  %s: IDCODE %08h", label, data_out[31:0]);
  endtask

  task check_bypass(input logic [IR_WIDTH-1:0] code);
    logic [IR_WIDTH-1:0] captured;
    dr_t data_in;
    dr_t data_out;
    bfm.scan_ir(code, captured);
    data_in = random_dr();
    bfm.scan_dr(24, data_in, data_out);
    if (data_out[23:0] !== {data_in[22:0], 1'b0})
      $fatal(1, "code %02h: BYPASS returned %06h for %06h", code, data_out[23:0], data_in[23:0]);
  endtask

  // Shift a marker through a private register to measure its length
  task check_length(input logic [IR_WIDTH-1:0] code, input int length);
    logic [IR_WIDTH-1:0] captured;
    dr_t data_in;
    dr_t data_out;
    bfm.scan_ir(code, captured);
    data_in = random_dr();

    // Leave the access register holding "no access"
    data_in[24+ACC_NO_ACCESS] = 1'b1;
    bfm.scan_dr_paused(length + 24, data_in, data_out);
    if (data_out[length+:24] !== data_in[23:0])
      $fatal(1, "code %02h: register is not %0d bits long", code, length);
  endtask

  // Tests

  task test_idcode();
    logic [IR_WIDTH-1:0] unused_codes[10] = '{
        8'h03,
        8'h04,
        8'h0f,
        8'h1f,
        8'h20,
        8'h55,
        8'h7f,
        8'h80,
        8'ha5,
        8'hfe
    };
    logic [IR_WIDTH-1:0] captured;
    $display("idcode: after power-up");
    check_idcode("power-up");

    $display("idcode: BYPASS, then TRST");
    check_bypass(IR_BYPASS);
    bfm.trst_pulse(TCK_PERIOD);
    check_idcode("after TRST");

    $display("idcode: BYPASS, then five TMS-high clocks");
    check_bypass(IR_BYPASS);
    bfm.tms_reset();
    check_idcode("after TMS reset");

    $display("idcode: unused codes select BYPASS");
    foreach (unused_codes[i]) check_bypass(unused_codes[i]);

    $display("idcode: register lengths");
    check_length(IR_IDCODE, 32);
    check_length(IR_CWDATA, CWDATA_DR_WIDTH);
    check_length(IR_CONFIG, REG_DR_WIDTH);
    check_length(IR_LBIST, REG_DR_WIDTH);
    check_length(IR_STATUS, STATUS_DR_WIDTH);
    check_length(IR_BYPASS, 1);
    bfm.scan_ir(IR_IDCODE, captured);
    check_idcode("reloaded");
  endtask

  // Walk to each state, then five TMS-high clocks must reach Test-Logic-Reset
  task test_tlr_walk();
    logic [IR_WIDTH-1:0] captured;
    bit unused;
    for (int target = 0; target < 16; target++) begin
      bfm.tms_reset();
      bfm.clock(1'b0);
      bfm.scan_ir(IR_BYPASS, captured);
      bfm.goto_state(target);
      $display("tlr_walk: from %s", state_name(target));
      for (int i = 0; i < 5; i++) bfm.cycle(1'b1, next_random() & 1, unused);
      if (sc_tap_model_state() != TAP_TEST_LOGIC_RESET)
        $fatal(1, "model is not in Test-Logic-Reset");
      bfm.clock(1'b0);
      check_idcode("after five TMS-high clocks");
    end
  endtask

  // Random TMS and TDI, every cycle checked against the model
  task test_random_walk();
    logic [IR_WIDTH-1:0] codes[9] = '{
        IR_EXTEST,
        IR_SAMPLE_PRELOAD,
        IR_IDCODE,
        IR_CWDATA,
        IR_CONFIG,
        IR_LBIST,
        IR_STATUS,
        IR_BYPASS,
        8'h3c
    };
    int unsigned walk_state = WALK_SEED;
    int unsigned draw;
    int dr_seen[7];
    logic [IR_WIDTH-1:0] code;
    int ir_bit;
    int state;
    bit tms;
    bit tdi;
    bit tdo;
    vif.pin_in   = BSR_CELLS'(next_random());
    vif.core_out = BSR_CELLS'(next_random());
    for (int step = 0; step < WALK_CYCLES; step++) begin
      walk_state ^= walk_state << 13;
      walk_state ^= walk_state >> 17;
      walk_state ^= walk_state << 5;
      draw  = walk_state;
      state = sc_tap_model_state();

      // Occasional asynchronous TAP reset
      if (draw % 701 == 0) begin
        $display("random_walk: TRST at step %0d in %s", step, state_name(state));
        bfm.trst_pulse(TCK_PERIOD / 3);
        state = sc_tap_model_state();
      end
      if (draw % 997 == 1) begin
        $display("random_walk: TRST with TCK high at step %0d in %s", step, state_name(state));
        bfm.trst_in_high_phase = 1'b1;
      end

      // Choose the next instruction at Capture-IR
      if (state == TAP_CAPTURE_IR) begin
        code   = codes[(draw>>8)%9];
        ir_bit = 0;
      end
      if (state == TAP_CAPTURE_DR) dr_seen[sc_tap_model_dr_select()]++;

      // Shift whole instructions, linger in the shift and pause states
      if (state == TAP_SHIFT_IR) tms = ir_bit % IR_WIDTH == IR_WIDTH - 1;
      else if (state == TAP_SHIFT_DR || state == TAP_PAUSE_DR || state == TAP_PAUSE_IR ||
               state == TAP_RUN_IDLE)
        tms = (draw >> 4) % 6 == 0;
      else tms = draw[4];
      if (state == TAP_SHIFT_IR) begin
        tdi = code[ir_bit%IR_WIDTH];
        ir_bit++;
      end else begin
        tdi = draw[20];
      end
      bfm.cycle(tms, tdi, tdo);
      if (step % 1000 == 999) $display("random_walk: %0d steps", step + 1);
    end

    // Every state and register must have been reached
    for (int s = 0; s < 16; s++) begin
      $display("  %-17s visited %0d times", state_name(s), bfm.state_visits[s]);
      if (bfm.state_visits[s] == 0) $fatal(1, "random walk never reached %s", state_name(s));
    end
    foreach (dr_seen[i]) begin
      $display("  data register %0d captured %0d times", i, dr_seen[i]);
      if (dr_seen[i] == 0) $fatal(1, "random walk never captured data register %0d", i);
    end
  endtask

  task test_bsr();
    logic [IR_WIDTH-1:0] captured;
    dr_t data_out;
    dr_t preload;
    dr_t drive;
    logic [BSR_CELLS-1:0] expected;
    vif.pin_in   = BSR_CELLS'(next_random());
    vif.core_out = BSR_CELLS'(next_random());

    $display("bsr: SAMPLE/PRELOAD captures the pins and preloads the cells");
    bfm.scan_ir(IR_SAMPLE_PRELOAD, captured);
    preload = random_dr();
    bfm.scan_dr(BSR_CELLS, preload, data_out);
    expected = {vif.core_out[BSR_CELLS-1:BSR_INPUT_CELLS], vif.pin_in[BSR_INPUT_CELLS-1:0]};
    if (data_out[BSR_CELLS-1:0] !== expected)
      $fatal(1, "SAMPLE returned %06h, pins %06h", data_out[BSR_CELLS-1:0], expected);
    if (vif.bsr_latch !== preload[BSR_CELLS-1:0])
      $fatal(1, "preload latched %06h, shifted %06h", vif.bsr_latch, preload[BSR_CELLS-1:0]);
    if (vif.pin_out[BSR_CELLS-1:BSR_INPUT_CELLS] !== vif.core_out[BSR_CELLS-1:BSR_INPUT_CELLS])
      $fatal(1, "output pins driven by the cells without EXTEST");

    $display("bsr: sample again with a pause in Shift-DR");
    vif.pin_in   = BSR_CELLS'(next_random());
    vif.core_out = BSR_CELLS'(next_random());
    bfm.scan_dr_paused(BSR_CELLS, preload, data_out);
    expected = {vif.core_out[BSR_CELLS-1:BSR_INPUT_CELLS], vif.pin_in[BSR_INPUT_CELLS-1:0]};
    if (data_out[BSR_CELLS-1:0] !== expected)
      $fatal(1, "SAMPLE returned %06h, pins %06h", data_out[BSR_CELLS-1:0], expected);

    $display("bsr: EXTEST drives the preloaded values");
    bfm.scan_ir(IR_EXTEST, captured);
    if (!vif.bsr_extest) $fatal(1, "o_bsr_extest low under EXTEST");
    if (vif.pin_out[BSR_CELLS-1:BSR_INPUT_CELLS] !== preload[BSR_CELLS-1:BSR_INPUT_CELLS])
      $fatal(
          1,
          "EXTEST drives %03h, preloaded %03h",
          vif.pin_out[BSR_CELLS-1:BSR_INPUT_CELLS],
          preload[BSR_CELLS-1:BSR_INPUT_CELLS]
      );

    $display("bsr: EXTEST captures the pins and drives new values");
    vif.pin_in = BSR_CELLS'(next_random());
    drive = random_dr();
    bfm.scan_dr(BSR_CELLS, drive, data_out);
    expected = {preload[BSR_CELLS-1:BSR_INPUT_CELLS], vif.pin_in[BSR_INPUT_CELLS-1:0]};
    if (data_out[BSR_CELLS-1:0] !== expected)
      $fatal(1, "EXTEST captured %06h, pins %06h", data_out[BSR_CELLS-1:0], expected);
    if (vif.pin_out[BSR_CELLS-1:BSR_INPUT_CELLS] !== drive[BSR_CELLS-1:BSR_INPUT_CELLS])
      $fatal(
          1,
          "EXTEST drives %03h, shifted %03h",
          vif.pin_out[BSR_CELLS-1:BSR_INPUT_CELLS],
          drive[BSR_CELLS-1:BSR_INPUT_CELLS]
      );

    $display("bsr: other registers leave the cells alone");
    bfm.scan_ir(IR_IDCODE, captured);
    if (vif.bsr_extest) $fatal(1, "o_bsr_extest high under IDCODE");
    bfm.scan_dr(32, random_dr(), data_out);
    if (vif.bsr_latch !== drive[BSR_CELLS-1:0]) $fatal(1, "update latches changed under IDCODE");
    if (vif.pin_out[BSR_CELLS-1:BSR_INPUT_CELLS] !== vif.core_out[BSR_CELLS-1:BSR_INPUT_CELLS])
      $fatal(1, "output pins still driven by the cells after EXTEST");

    $display("bsr: TRST leaves EXTEST");
    bfm.scan_ir(IR_EXTEST, captured);
    bfm.trst_pulse(TCK_PERIOD);
    if (vif.bsr_extest) $fatal(1, "o_bsr_extest high after TRST");
    check_idcode("after TRST");
  endtask

  task test_config();
    bit [  REG_DR_WIDTH-1:0] captured;
    bit [  REG_DR_WIDTH-1:0] result;
    bit [REG_ADDR_WIDTH-1:0] unmapped [5] = '{6'h06, 6'h07, 6'h10, 6'h20, 6'h3e};

    $display("config: VERSION and reset values");
    cfg_read(CFG_VERSION, VERSION_VALUE);
    cfg_read(CFG_CTRL, 32'h0);
    cfg_read(CFG_CHAIN_LEN, 32'(CHAIN_LEN_RESET));
    cfg_read(CFG_WARMUP, 32'(WARMUP_RESET));
    cfg_read(CFG_CAPTURE, CAPTURE_RESET);
    cfg_read(CFG_DIAG, 32'h0);
    cfg_read(CFG_MASK, 32'h0);

    $display("config: write and read back");
    cfg_write(CFG_CHAIN_LEN, 32'd777, 1'b0);
    cfg_read(CFG_CHAIN_LEN, 32'd777);
    cfg_write(CFG_CHAIN_LEN, 32'd1, 1'b0);
    cfg_read(CFG_CHAIN_LEN, 32'd1);
    cfg_write(CFG_CHAIN_LEN, 32'd1200, 1'b0);
    cfg_read(CFG_CHAIN_LEN, 32'd1200);
    cfg_write(CFG_WARMUP, 32'd15, 1'b0);
    cfg_read(CFG_WARMUP, 32'd15);
    cfg_write(CFG_WARMUP, 32'd1, 1'b0);
    cfg_read(CFG_WARMUP, 32'd1);
    cfg_write(CFG_CAPTURE, 32'h0000_00ff, 1'b0);
    cfg_read(CFG_CAPTURE, 32'h0000_00ff);
    cfg_write(CFG_CAPTURE, 32'h0000_0137, 1'b0);
    cfg_read(CFG_CAPTURE, 32'h0000_0137);
    cfg_write(CFG_DIAG, 32'hffff_ffff, 1'b0);
    cfg_read(CFG_DIAG, 32'h0000_0077);
    cfg_write(CFG_DIAG, 32'h0000_0053, 1'b0);
    cfg_read(CFG_DIAG, 32'h0000_0053);
    cfg_write(CFG_MASK, 32'hffff_a5c3, 1'b0);
    cfg_read(CFG_MASK, 32'h0000_a5c3);
    cfg_write(CFG_CTRL, 32'h0000_000e, 1'b0);
    cfg_read(CFG_CTRL, 32'h0000_0006);
    cfg_write(CFG_CTRL, 32'h0000_0000, 1'b0);
    cfg_read(CFG_CTRL, 32'h0000_0000);
    reg_access(IR_CONFIG, 1'b1, CFG_VERSION, 32'h1234_5678, result);
    $display("  write to VERSION: error %b", result[ACC_ERROR]);
    cfg_read(CFG_VERSION, VERSION_VALUE);

    $display("config: unmapped addresses are refused");
    foreach (unmapped[i]) begin
      reg_access(IR_CONFIG, 1'b0, unmapped[i], '0, result);
      if (!result[ACC_ERROR]) $fatal(1, "read of unmapped %02h not refused", unmapped[i]);
      cfg_write(unmapped[i], 32'hffff_ffff, 1'b1);
    end
    cfg_read(CFG_MASK, 32'h0000_a5c3);

    $display("config: out-of-range values are refused");
    cfg_write(CFG_CHAIN_LEN, 32'd0, 1'b1);
    cfg_write(CFG_CHAIN_LEN, 32'd1201, 1'b1);
    cfg_write(CFG_CHAIN_LEN, 32'd2047, 1'b1);
    cfg_read(CFG_CHAIN_LEN, 32'd1200);
    cfg_write(CFG_WARMUP, 32'd0, 1'b1);
    cfg_read(CFG_WARMUP, 32'd1);
    cfg_write(CFG_CAPTURE, 32'h0000_0140, 1'b1);
    cfg_write(CFG_CAPTURE, 32'h0000_0104, 1'b1);
    cfg_read(CFG_CAPTURE, 32'h0000_0137);

    $display("config: test parameters are locked while ATE_EN is set");
    cfg_write(CFG_CTRL, 32'h0000_0001, 1'b0);
    cfg_read(CFG_CTRL, 32'h0000_0001);
    bfm.idle(20);
    if (!vif.quiesce_req) $fatal(1, "vif.quiesce_req low with ATE_EN set");
    cfg_write(CFG_CHAIN_LEN, 32'd600, 1'b1);
    cfg_write(CFG_WARMUP, 32'd4, 1'b1);
    cfg_write(CFG_CAPTURE, 32'h0000_0144, 1'b1);
    cfg_write(CFG_MASK, 32'h0000_0f0f, 1'b0);
    cfg_write(CFG_DIAG, 32'h0000_0021, 1'b0);
    cfg_read(CFG_CHAIN_LEN, 32'd1200);
    cfg_read(CFG_WARMUP, 32'd1);
    cfg_read(CFG_CAPTURE, 32'h0000_0137);
    cfg_read(CFG_MASK, 32'h0000_0f0f);
    cfg_read(CFG_DIAG, 32'h0000_0021);
    cfg_write(CFG_CTRL, 32'h0000_0000, 1'b0);
    cfg_write(CFG_CHAIN_LEN, 32'd600, 1'b0);
    cfg_read(CFG_CHAIN_LEN, 32'd600);

    $display("config: an access during another one is dropped");
    vif.clk_run = 1'b0;
    access_scan({2'b01, CFG_MASK, 32'h0000_1111}, captured);
    access_scan({2'b01, CFG_MASK, 32'h0000_2222}, captured);
    if (captured[ACC_DONE]) $fatal(1, "done set while the access is in flight");
    vif.clk_run = 1'b1;
    bfm.idle(16);
    access_scan(NO_ACCESS, captured);
    if (!captured[ACC_DONE] || captured[ACC_ERROR] || !captured[ACC_DROPPED])
      $fatal(
          1,
          "after the dropped access: done %b error %b dropped %b",
          captured[ACC_DONE],
          captured[ACC_ERROR],
          captured[ACC_DROPPED]
      );
    access_scan(NO_ACCESS, captured);
    if (captured[ACC_DROPPED]) $fatal(1, "dropped flag not cleared by the capture");
    cfg_read(CFG_MASK, 32'h0000_1111);

    $display("config: LBIST accesses reach the LBIST register file");
    reg_access(IR_LBIST, 1'b0, sc_lbist_pkg::LB_VERSION, '0, result);
    if (result[ACC_ERROR] || !result[ACC_READY] || result[31:0] !== sc_lbist_pkg::LB_VERSION_VALUE)
      $fatal(
          1,
          "LBIST VERSION read: error %b ready %b data %08h",
          result[ACC_ERROR],
          result[ACC_READY],
          result[31:0]
      );
    reg_access(IR_LBIST, 1'b1, sc_lbist_pkg::LB_STATUS, 32'h0000_0001, result);
    if (!result[ACC_ERROR]) $fatal(1, "LBIST write of the read-only STATUS not refused");
  endtask

  task test_status();
    status_t first;
    status_t second;
    bit [15:0] advance;
    $display("status: reset snapshot");
    read_status(first);
    if (!first.core_ready || first.owned)
      $fatal(1, "STATUS ready %b owned %b", first.core_ready, first.owned);
    if (first[15:2] !== '0) $fatal(1, "STATUS flags %04h after reset", first[15:0]);
    if (first[111:16] !== '0 || first.signature !== '0)
      $fatal(1, "STATUS counters or signature not zero after reset");

    $display("status: the snapshot sequence number advances");
    bfm.idle(30);
    read_status(second);
    advance = second.snapshot_seq - first.snapshot_seq;
    $display("  sequence %0d then %0d", first.snapshot_seq, second.snapshot_seq);
    if (advance == 0 || advance > 16'd1000) $fatal(1, "snapshot sequence moved by %0d", advance);

    $display("status: ownership is reported");
    set_ownership(1'b1);
    if (!vif.quiesce_req || !vif.scan_en)
      $fatal(1, "owned with vif.quiesce_req %b vif.scan_en %b", vif.quiesce_req, vif.scan_en);
    set_ownership(1'b0);

    $display("status: all zeros while the core is in reset");
    core_reset_assert();
    bfm.idle(10);
    bfm.select_ir(IR_STATUS);
    bfm.expect_capture('0, '1);
    read_status(first);
    if (first !== '0) $fatal(1, "STATUS %048h while the core is in reset", first);
    core_reset_release();
    bfm.idle(10);
    read_status(first);
    if (!first.core_ready) $fatal(1, "STATUS not ready after the core reset");
  endtask

  task test_cwdata();
    bit [2:0] flags;
    bit [3:0] captured;
    nibble_list_t idles;
    nibble_list_t one_idle;
    nibble_list_t three_idles;
    one_idle = {NIB_IDLE};
    three_idles = {NIB_IDLE, NIB_IDLE, NIB_IDLE};
    $display("cwdata: capture bits without ownership");
    cwdata_flags(flags);
    if (flags !== 3'b001) $fatal(1, "CWDATA capture %03b, expected 001", flags);

    $display("cwdata: a nibble without ownership sets overrun");
    cwdata_stream(one_idle, captured);
    if (captured !== 4'b0001) $fatal(1, "CWDATA capture %04b, expected 0001", captured);
    cwdata_flags(flags);
    if (flags !== 3'b101) $fatal(1, "CWDATA capture %03b after a dropped nibble", flags);
    cwdata_flags(flags);
    if (flags !== 3'b001) $fatal(1, "CWDATA overrun not cleared by the capture (%03b)", flags);
    cwdata_stream(three_idles, captured);
    cwdata_flags(flags);
    if (flags !== 3'b101) $fatal(1, "CWDATA capture %03b after three dropped nibbles", flags);

    $display("cwdata: a partial nibble is not written");
    bfm.select_ir(IR_CWDATA);
    cwdata_flags(flags);
    cwdata_flags(flags);
    if (flags[CW_OVERRUN]) $fatal(1, "partial nibbles counted as overrun");

    $display("cwdata: idle nibbles with ownership");
    set_ownership(1'b1);
    cwdata_flags(flags);
    if (flags !== 3'b011) $fatal(1, "CWDATA capture %03b with ownership", flags);
    repeat (16) idles.push_back(NIB_IDLE);
    cwdata_stream(idles, captured);
    bfm.idle(10);
    cwdata_stream(one_idle, captured);
    if (captured !== 4'b0011) $fatal(1, "CWDATA capture %04b after idle nibbles", captured);
    set_ownership(1'b0);

    $display("cwdata: not ready while the core is in reset");
    core_reset_assert();
    bfm.idle(10);
    cwdata_flags(flags);
    if (flags[CW_READY]) $fatal(1, "CWDATA reports ready during the core reset");
    core_reset_release();
  endtask

  // TRST in the middle of a CONFIG access
  task test_trst_config();
    bit [REG_DR_WIDTH-1:0] captured;
    bit [REG_DR_WIDTH-1:0] result;
    dr_t data_out;
    bit [31:0] mask_value;
    cfg_write(CFG_MASK, 32'h0000_00a5, 1'b0);

    $display("trst_config: TRST in Shift-DR of a write");
    bfm.select_ir(IR_CONFIG);
    bfm.goto_state(TAP_SHIFT_DR);
    bfm.shift_bits(20, dr_t'({2'b01, CFG_MASK, 32'h0000_5a00}), data_out, 1'b0);
    bfm.trst_pulse(TCK_PERIOD / 2);
    cfg_read(CFG_MASK, 32'h0000_00a5);

    // The core sees the request toggle only after TRST, with both parities
    for (int parity = 0; parity < 2; parity++) begin
      $display("trst_config: TRST after Update-DR, core clock stopped (pass %0d)", parity);
      bfm.select_ir(IR_CONFIG);
      vif.clk_run = 1'b0;
      access_scan({2'b01, CFG_MASK, 32'h0000_0f0f}, captured);
      bfm.trst_pulse(TCK_PERIOD / 2);
      #(CLK_PERIOD * 2);
      vif.clk_run = 1'b1;
      clk_cycles(12);
      cfg_read(CFG_MASK, 32'h0000_00a5);
      if (parity == 0) cfg_read(CFG_CTRL, 32'h0);
    end

    $display("trst_config: TRST just after Update-DR, core clock running");
    bfm.select_ir(IR_CONFIG);
    access_scan({2'b01, CFG_MASK, 32'h0000_3c3c}, captured);
    bfm.trst_pulse(TCK_PERIOD / 2);
    reg_access(IR_CONFIG, 1'b0, CFG_MASK, '0, result);
    mask_value = result[31:0];
    if (result[ACC_ERROR] || result[ACC_DROPPED] || !result[ACC_READY])
      $fatal(
          1,
          "first access after TRST: error %b dropped %b ready %b",
          result[ACC_ERROR],
          result[ACC_DROPPED],
          result[ACC_READY]
      );
    if (mask_value !== 32'h0000_00a5 && mask_value !== 32'h0000_3c3c)
      $fatal(1, "MASK %08h after TRST, expected the old or the new value", mask_value);
    $display("  MASK %08h", mask_value);
    cfg_write(CFG_MASK, 32'h0000_7777, 1'b0);
    cfg_read(CFG_MASK, 32'h0000_7777);
  endtask

  // TRST while a TAP-sourced LINEAR frame streams in
  task test_trst_cwdata();
    nibble_list_t frame;
    status_t status;
    bit [2:0] flags;
    bit [3:0] captured;
    bit out_bit;
    cfg_write(CFG_CHAIN_LEN, 32'd16, 1'b0);
    set_ownership(1'b1);

    $display("trst_cwdata: TRST in the load of a LINEAR frame");
    frame = {NIB_IDLE, NIB_IDLE, NIB_LINEAR_HOLD};
    repeat (int'(WARMUP_RESET) + 5) frame.push_back(4'(next_random()));
    bfm.select_ir(IR_CWDATA);
    bfm.goto_state(TAP_SHIFT_DR);
    foreach (frame[n]) for (int b = 0; b < 4; b++) bfm.cycle(1'b0, frame[n][b], out_bit);
    bfm.cycle(1'b0, 1'b1, out_bit);
    bfm.cycle(1'b0, 1'b0, out_bit);
    bfm.trst_pulse(TCK_PERIOD / 2);

    // First access after TRST
    cwdata_flags(flags);
    if (flags !== 3'b011) $fatal(1, "CWDATA capture %03b after TRST, expected 011", flags);
    bfm.idle(40);
    read_status(status);
    $display("  load errors %0d, resume wait %b", status.load_error_count, status.resume_wait);
    if (!status.load_error || status.load_error_count != 1 || !status.resume_wait)
      $fatal(
          1,
          "aborted frame: load error %b count %0d resume wait %b",
          status.load_error,
          status.load_error_count,
          status.resume_wait
      );
    if (status.frame_error || status.capture_count != 0)
      $fatal(
          1, "aborted frame: frame error %b captures %0d", status.frame_error, status.capture_count
      );
    if (vif.resp[0] !== 1'b1) $fatal(1, "vif.resp[0] low in resume wait");

    $display("trst_cwdata: RESUME, then a CONTROL frame");
    frame.delete();
    repeat (RESUME_PREAMBLE) frame.push_back(NIB_IDLE);
    frame = {frame, resume_frame(16'd0, 8'd0), NIB_IDLE, NIB_IDLE};
    frame = {frame, control_mask_frame(16'hbeef), NIB_IDLE, NIB_IDLE};
    cwdata_stream(frame, captured);
    bfm.idle(40);
    read_status(status);
    $display("  resume wait %b, frame errors %0d, control errors %0d, commits %0d",
             status.resume_wait, status.frame_error_count, status.control_error_count,
             status.control_commit_count);
    if (status.resume_wait || status.frame_error || status.control_error)
      $fatal(
          1,
          "after RESUME: resume wait %b frame error %b control error %b",
          status.resume_wait,
          status.frame_error,
          status.control_error
      );
    if (status.control_commit_count != 1)
      $fatal(1, "control commit count %0d, expected 1", status.control_commit_count);
    cfg_read(CFG_MASK, 32'h0000_beef);
    cwdata_flags(flags);
    if (flags[CW_OVERRUN]) $fatal(1, "overrun while streaming with ownership");
    set_ownership(1'b0);
  endtask

  // Core reset in the middle of a CONFIG access
  task test_rst_config();
    bit [REG_DR_WIDTH-1:0] captured;
    dr_t data_out;
    bit [2:0] flags;
    status_t status;
    cfg_write(CFG_MASK, 32'h0000_1234, 1'b0);
    cfg_read(CFG_MASK, 32'h0000_1234);

    $display("rst_config: core reset in Shift-DR, Update-DR during the reset");
    bfm.goto_state(TAP_SHIFT_DR);
    bfm.shift_bits(20, dr_t'({2'b01, CFG_MASK, 32'h0000_5678}), data_out, 1'b0);
    core_reset_assert();
    bfm.shift_bits(20, dr_t'({2'b01, CFG_MASK, 32'h0000_5678}) >> 20, data_out);
    bfm.clock(1'b1);
    bfm.clock(1'b0);

    $display("rst_config: capture bits while the core is in reset");
    access_scan(NO_ACCESS, captured);
    if (captured[ACC_READY] || !captured[ACC_DROPPED])
      $fatal(1, "in reset: ready %b dropped %b", captured[ACC_READY], captured[ACC_DROPPED]);
    access_scan(NO_ACCESS, captured);
    if (captured[ACC_READY] || captured[ACC_DROPPED])
      $fatal(
          1,
          "in reset, second capture: ready %b dropped %b",
          captured[ACC_READY],
          captured[ACC_DROPPED]
      );
    cwdata_flags(flags);
    if (flags[CW_READY]) $fatal(1, "CWDATA reports ready during the core reset");
    read_status(status);
    if (status !== '0) $fatal(1, "STATUS not zero during the core reset");
    bfm.select_ir(IR_LBIST);
    access_scan(NO_ACCESS, captured);
    if (captured[ACC_READY]) $fatal(1, "LBIST reports ready during the core reset");
    bfm.select_ir(IR_CONFIG);

    $display("rst_config: first access after the reset");
    core_reset_release();
    cfg_read(CFG_MASK, 32'h0);
    cfg_write(CFG_MASK, 32'h0000_4321, 1'b0);
    cfg_read(CFG_MASK, 32'h0000_4321);

    $display("rst_config: core reset right after Update-DR");
    access_scan({2'b01, CFG_MASK, 32'h0000_5678}, captured);
    core_reset_assert();
    clk_cycles(20);
    core_reset_release();
    bfm.idle(1);
    access_scan(NO_ACCESS, captured);
    cfg_read(CFG_MASK, 32'h0);
  endtask

  // Core reset while CWDATA streams
  task test_rst_cwdata();
    nibble_list_t frame;
    status_t status;
    bit [2:0] flags;
    bit [3:0] captured;
    int start;
    set_ownership(1'b1);

    $display("rst_cwdata: core reset while idle nibbles stream");
    repeat (32) frame.push_back(NIB_IDLE);
    start = vif.cycle_count;
    fork
      begin
        wait (vif.cycle_count == start + 60);
        core_reset_assert();
      end
      cwdata_stream(frame, captured);
    join
    if (vif.rst_n !== 1'b0) $fatal(1, "core reset did not start during the stream");
    core_reset_release();

    // First access after the reset
    cwdata_flags(flags);
    if (flags[CW_OWNED] || !flags[CW_OVERRUN])
      $fatal(1, "after the core reset: owned %b overrun %b", flags[CW_OWNED], flags[CW_OVERRUN]);
    cfg_read(CFG_CTRL, 32'h0);
    read_status(status);
    if (status[15:1] !== '0 || status[111:16] !== '0)
      $fatal(1, "STATUS not cleared by the core reset");

    $display("rst_cwdata: a CONTROL frame after taking the path again");
    set_ownership(1'b1);
    frame = {NIB_IDLE, NIB_IDLE};
    frame = {frame, control_mask_frame(16'h5a5a), NIB_IDLE, NIB_IDLE};
    cwdata_stream(frame, captured);
    bfm.idle(40);
    read_status(status);
    if (status.frame_error || status.load_error || status.control_error || status.overrun)
      $fatal(
          1,
          "CONTROL frame after the reset: frame %b load %b control %b overrun %b",
          status.frame_error,
          status.load_error,
          status.control_error,
          status.overrun
      );
    if (status.control_commit_count != 1)
      $fatal(1, "control commit count %0d, expected 1", status.control_commit_count);
    cfg_read(CFG_MASK, 32'h0000_5a5a);
    set_ownership(1'b0);
  endtask

  // A core reset must not repeat the last TAP write
  task test_rst_no_repeat();
    int requests;
    $display("rst_no_repeat: take the path with CTRL.ATE_EN");
    cfg_write(CFG_CTRL, 32'h0000_0001, 1'b0);
    for (int wait_cycles = 0; !vif.scan_en; wait_cycles++) begin
      if (wait_cycles > 400) $fatal(1, "vif.scan_en never rose after ATE_EN");
      clk_cycles(1);
    end
    requests = vif.request_count;

    $display("rst_no_repeat: TCK stopped, core reset pulse");
    core_reset_assert();
    clk_cycles(8);
    core_reset_release();
    for (int cycles = 0; cycles < 400; cycles++) begin
      clk_cycles(1);
      if (vif.quiesce_req)
        $fatal(1, "vif.quiesce_req rose again %0d cycles after the core reset", cycles);
    end
    if (vif.request_count != requests) $fatal(1, "quiesce requested again after the core reset");

    $display("rst_no_repeat: TCK restarts");
    cfg_read(CFG_CTRL, 32'h0);
    bfm.idle(20);
    if (vif.quiesce_req) $fatal(1, "vif.quiesce_req high after the core reset");
  endtask

  // CUT reset, scan enable and CUT clock around a core reset
  task test_rst_cut();
    for (int owned = 1; owned >= 0; owned--) begin
      $display("rst_cut: core reset with the path %s", owned ? "owned" : "free");
      if (owned) begin
        set_ownership(1'b1);
        if (!vif.scan_en) $fatal(1, "o_scan_en low with the path owned");
      end
      vif.cut_check_on = 1'b1;
      core_reset_assert();
      clk_cycles(8);
      core_reset_release();
      clk_cycles(24);
      $display("  o_cut_rst_n released %0d edges after the core reset", vif.cut_release_seen);
      if (vif.cut_release_seen < 18)
        $fatal(1, "o_cut_rst_n released at edge %0d", vif.cut_release_seen);
      vif.cut_check_on = 1'b0;
      bfm.idle(10);
      cfg_read(CFG_CTRL, 32'h0);
    end
  endtask

  // TRST and core reset together while CWDATA streams
  task test_both_resets();
    nibble_list_t frame;
    status_t status;
    bit [2:0] flags;
    bit [3:0] captured;
    bit out_bit;
    cfg_write(CFG_MASK, 32'h0000_00ff, 1'b0);
    set_ownership(1'b1);

    $display("both_resets: TRST and core reset in the middle of a nibble");
    frame = {NIB_IDLE, NIB_IDLE, NIB_LINEAR_HOLD};
    repeat (4) frame.push_back(4'(next_random()));
    bfm.select_ir(IR_CWDATA);
    bfm.goto_state(TAP_SHIFT_DR);
    foreach (frame[n]) for (int b = 0; b < 4; b++) bfm.cycle(1'b0, frame[n][b], out_bit);
    bfm.cycle(1'b0, 1'b1, out_bit);
    core_reset_assert();
    bfm.trst_pulse(CLK_PERIOD * 6);
    core_reset_release();

    // First access after both resets
    cfg_read(CFG_MASK, 32'h0);
    cwdata_flags(flags);
    if (flags !== 3'b001) $fatal(1, "CWDATA capture %03b after both resets, expected 001", flags);
    read_status(status);
    if (status[15:1] !== '0 || status[111:16] !== '0)
      $fatal(1, "STATUS not cleared by the core reset");

    $display("both_resets: a CONTROL frame after taking the path again");
    set_ownership(1'b1);
    frame = {NIB_IDLE, NIB_IDLE};
    frame = {frame, control_mask_frame(16'hc3a5), NIB_IDLE, NIB_IDLE};
    cwdata_stream(frame, captured);
    bfm.idle(40);
    read_status(status);
    if (status.frame_error || status.load_error || status.control_error || status.overrun)
      $fatal(
          1,
          "CONTROL frame after both resets: frame %b load %b control %b overrun %b",
          status.frame_error,
          status.load_error,
          status.control_error,
          status.overrun
      );
    if (status.control_commit_count != 1)
      $fatal(1, "control commit count %0d, expected 1", status.control_commit_count);
    cfg_read(CFG_MASK, 32'h0000_c3a5);
    set_ownership(1'b0);
  endtask

  // Read the LBIST STATUS and every RESULT; the alarm must show FAIL with cause ALARM
  task lbist_alarm_check(input bit alarm);
    bit [REG_DR_WIDTH-1:0] result;
    bit [31:0] expected;
    reg_access(IR_LBIST, 1'b0, sc_lbist_pkg::LB_STATUS, '0, result);
    if (result[ACC_ERROR] || result[sc_lbist_pkg::LB_STATUS_ALARM] !== alarm ||
        result[sc_lbist_pkg::LB_STATUS_FAIL] !== alarm ||
        result[sc_lbist_pkg::LB_STATUS_BUSY] !== 1'b0)
      $fatal(
          1,
          "LBIST STATUS %08h with error %b, expected alarm and fail %b",
          result[31:0],
          result[ACC_ERROR],
          alarm
      );
    expected = alarm ? {25'h0, sc_lbist_pkg::CAUSE_ALARM, sc_lbist_pkg::RES_FAIL} : 32'h0;
    for (int s = 0; s < sc_lbist_pkg::NUM_SESSIONS; s++) begin
      reg_access(IR_LBIST, 1'b0,
                 sc_lbist_pkg::LB_SESSION_BASE + REG_ADDR_WIDTH'(s * sc_lbist_pkg::SESSION_STRIDE) +
                     REG_ADDR_WIDTH'(sc_lbist_pkg::LB_RESULT),
                 '0, result);
      if (result[ACC_ERROR] || result[6:0] !== expected[6:0])
        $fatal(
            1,
            "LBIST RESULT of session %0d is %08h, expected result and cause %02h",
            s,
            result[31:0],
            expected[6:0]
        );
    end
  endtask

  // Corrupt one partition and check the alarm, o_fault and STATUS until a core reset
  task test_fdm(input int part);
    status_t status;
    lbist_alarm_check(1'b0);
    read_status(status);
    if (status.alarm || status.fail || vif.fault !== 1'b0)
      $fatal(
          1, "alarm %b fail %b o_fault %b before the fault", status.alarm, status.fail, vif.fault
      );

    $display("fdm: force an unlisted value into partition %0d", part);
    // Withdraw the previous request first, so that its done flag has dropped
    @(negedge vif.clk);
    vif.fdm_request = -1;
    @(negedge vif.clk);
    vif.fdm_request = part;
    wait (vif.fdm_done);
    if (!vif.fdm_found) $fatal(1, "no unlisted value found for partition %0d", part);
    if (vif.fault !== 1'b0) $fatal(1, "o_fault high one edge after the corrupted value");
    @(posedge vif.clk);
    #1;
    if (vif.fault !== 1'b1) $fatal(1, "o_fault low two edges after the corrupted value");

    $display("fdm: alarm latched, STATUS alarm and fail set, o_resp[1] high");
    clk_cycles(200);
    if (vif.fault !== 1'b1 || vif.resp[1] !== 1'b1)
      $fatal(1, "o_fault %b o_resp[1] %b 200 cycles later", vif.fault, vif.resp[1]);

    // Let the snapshot cross on a running TCK before the capture
    bfm.idle(20);
    read_status(status);
    if (!status.alarm || !status.fail || !status.core_ready)
      $fatal(1, "STATUS alarm %b fail %b ready %b", status.alarm, status.fail, status.core_ready);
    lbist_alarm_check(1'b1);
    cfg_write(CFG_CTRL, 32'h0000_0008, 1'b0);
    bfm.idle(20);
    read_status(status);
    if (!status.alarm || !status.fail || vif.fault !== 1'b1)
      $fatal(1, "CTRL.CLEAR released the alarm");

    $display("fdm: core reset releases the alarm");
    core_reset_assert();
    clk_cycles(4);
    core_reset_release();
    clk_cycles(40);
    if (vif.fault !== 1'b0) $fatal(1, "o_fault high after the core reset");
    bfm.idle(20);
    read_status(status);
    if (status.alarm || status.fail || !status.core_ready)
      $fatal(
          1,
          "STATUS alarm %b fail %b ready %b after the core reset",
          status.alarm,
          status.fail,
          status.core_ready
      );
    lbist_alarm_check(1'b0);
  endtask

  // Network tests: PDL cases retargeted by the model

  int ijtag_checks;
  int ijtag_failures;

  function void ijtag_check(input bit ok, input string message);
    ijtag_checks++;
    if (!ok) begin
      if (ijtag_failures < 20) $display("  FAIL %s", message);
      ijtag_failures++;
    end
  endfunction

  // Compare the scanned-out bits that the retargeter cares about
  function void ijtag_compare_scan(input int length, input dr_t data_out);
    int wrong;
    int first;
    wrong = 0;
    first = -1;
    for (int i = 0; i < length; i++) begin
      if (sc_ijtag_rt_care(i) != 0 && data_out[i] !== 1'(sc_ijtag_rt_expect(i))) begin
        wrong++;
        if (first < 0) first = i;
      end
    end
    ijtag_check(wrong == 0, $sformatf(
                "PDL line %0d: %0d of %0d scanned bits differ from the model, first at bit %0d",
                sc_ijtag_rt_line(),
                wrong,
                length,
                first
                ));
  endfunction

  // Compare the instruments' update registers and counts and the SIB update cells
  function void ijtag_compare_state();
    logic [63:0] expected;
    for (int k = 0; k < sc_ijtag_pkg::IJTAG_PORT_COUNT; k++) begin
      expected = {32'(sc_ijtag_model_tdr_update(k, 1)), 32'(sc_ijtag_model_tdr_update(k, 0))};
      ijtag_check(vif.instr_value[k] === expected, $sformatf(
                  "PDL line %0d: instrument %0d holds %0h, model %0h",
                  sc_ijtag_rt_line(),
                  k,
                  vif.instr_value[k],
                  expected
                  ));
      ijtag_check(int'(vif.instr_count[k]) == sc_ijtag_model_tdr_count(k), $sformatf(
                  "PDL line %0d: instrument %0d took %0d updates, model %0d",
                  sc_ijtag_rt_line(),
                  k,
                  vif.instr_count[k],
                  sc_ijtag_model_tdr_count(
                      k
                  )
                  ));
    end
    for (int i = 0; i < sc_ijtag_pkg::IJTAG_SIB_COUNT; i++)
    ijtag_check(vif.sib_update[i] === 1'(sc_ijtag_model_sib_update(i)), $sformatf(
                "PDL line %0d: update cell of SIB %0d is %b, model %0d",
                sc_ijtag_rt_line(),
                i,
                vif.sib_update[i],
                sc_ijtag_model_sib_update(
                    i
                )
                ));
  endfunction

  // Flip one SIB update cell: the alarm must rise, latch, and reach o_fault and STATUS
  task ijtag_parity_alarm(input int sib);
    status_t status;
    int cycles;
    ijtag_check(vif.fault === 1'b0, "o_fault high before the flip");
    $display("ijtag_parity: flip the update cell of SIB %0d with TCK stopped", sib);
    bfm.ijtag_pins_off = 1'b1;
    @(negedge vif.clk);
    vif.flip_sib = sib;
    wait (vif.flip_done);
    clk_cycles(20);

    // The check registers its error on TCK, so count from the next rising edge
    $display("ijtag_parity: one TCK cycle in Run-Test/Idle");
    cycles = -1;
    fork
      bfm.idle(1);
      begin
        @(posedge vif.tck);
        cycles = 0;
        while (vif.fault !== 1'b1 && cycles < 4 * PARITY_ALARM_LIMIT) begin
          @(posedge vif.clk);
          #1;
          cycles++;
        end
      end
    join
    $display("ijtag_parity: o_fault %b %0d core cycles after the TCK edge", vif.fault, cycles);
    ijtag_check(vif.fault === 1'b1 && cycles <= PARITY_ALARM_LIMIT, $sformatf(
                "o_fault %b after %0d core cycles, limit %0d", vif.fault, cycles, PARITY_ALARM_LIMIT
                ));

    $display("ijtag_parity: release the cell, reset the TAP; the alarm stays latched");
    @(negedge vif.clk);
    vif.flip_sib = -1;
    wait (!vif.flip_done);
    bfm.trst_pulse(TCK_PERIOD);
    bfm.ijtag_pins_off = 1'b0;
    bfm.idle(10);
    clk_cycles(200);
    ijtag_check(vif.fault === 1'b1 && vif.resp[1] === 1'b1, $sformatf(
                "o_fault %b o_resp[1] %b after the TAP reset", vif.fault, vif.resp[1]));
    bfm.idle(20);
    read_status(status);
    ijtag_check(status.alarm && status.fail, $sformatf(
                "STATUS alarm %b fail %b with the parity alarm latched", status.alarm, status.fail
                ));
    lbist_alarm_check(1'b1);

    $display("ijtag_parity: a core reset clears the alarm");
    core_reset_assert();
    clk_cycles(4);
    core_reset_release();
    clk_cycles(40);
    ijtag_check(vif.fault === 1'b0, "o_fault high after the core reset");
    bfm.idle(20);
    read_status(status);
    ijtag_check(!status.alarm && !status.fail, $sformatf(
                "STATUS alarm %b fail %b after the core reset", status.alarm, status.fail));
    lbist_alarm_check(1'b0);
    vif.alarm_expected = 1'b0;
  endtask

  // Execute the operations that the retargeter plans for one PDL file
  task ijtag_run_pdl(input string name);
    string path;
    int op;
    int length;
    dr_t data_in;
    dr_t data_out;
    logic [IR_WIDTH-1:0] captured;
    if (name == "ijtag_random") begin
      path =
          $sformatf("random stream, seed %0d, %0d groups", IJTAG_RANDOM_SEED, IJTAG_RANDOM_GROUPS);
      if (sc_ijtag_rt_open_random(IJTAG_RANDOM_SEED, IJTAG_RANDOM_GROUPS) != 0)
        $fatal(1, "%s", sc_ijtag_rt_message());
    end else begin
      path = {IJTAG_CASES, "/", name, ".pdl"};
      if (sc_ijtag_rt_open(path) != 0) $fatal(1, "%s", sc_ijtag_rt_message());
    end
    $display("%s: retargeting %s", name, path);
    forever begin
      op = sc_ijtag_rt_next();
      if (op == RT_END) break;
      length   = sc_ijtag_rt_length();
      data_in  = '0;
      data_out = '0;
      if (op == RT_DR || op == RT_DR_TRST || op == RT_DR_TMS_RESET) begin
        if (length > $bits(dr_t)) $fatal(1, "%0d-bit path is longer than the BFM's scans", length);
        for (int i = 0; i < length; i++) data_in[i] = 1'(sc_ijtag_rt_tdi(i));
      end
      case (op)
        RT_MESSAGE: $display("%s: %s", name, sc_ijtag_rt_message());
        RT_IR: bfm.scan_ir(IR_WIDTH'(sc_ijtag_rt_value()), captured);
        RT_DR: begin
          if (name != "ijtag_random")
            $display("%s: line %0d, %s", name, sc_ijtag_rt_line(), sc_ijtag_rt_message());
          // The paused scan leaves Shift-DR after its first half, so it needs two bits
          if (name == "ijtag_random" && sc_ijtag_rt_scans() % 3 == 0 && length > 1)
            bfm.scan_dr_paused(length, data_in, data_out);
          else bfm.scan_dr(length, data_in, data_out);
          ijtag_compare_scan(length, data_out);
        end
        RT_DR_TRST, RT_DR_TMS_RESET: begin
          $display("%s: %s after %0d of %0d bits", name,
                   op == RT_DR_TRST ? "TRST" : "five TMS high", sc_ijtag_rt_abort_bit(), length);
          bfm.goto_state(TAP_SHIFT_DR);
          bfm.shift_bits(sc_ijtag_rt_abort_bit(), data_in, data_out, 1'b0);
          ijtag_compare_scan(sc_ijtag_rt_abort_bit(), data_out);
          if (op == RT_DR_TRST) bfm.trst_pulse(TCK_PERIOD);
          else begin
            bfm.tms_reset();
            bfm.clock(1'b0);
          end
        end
        RT_TMS_RESET: begin
          bfm.tms_reset();
          bfm.clock(1'b0);
        end
        RT_TRST: bfm.trst_pulse(TCK_PERIOD);
        RT_OTHER_DR: bfm.scan_dr(length, random_dr(), data_out);
        RT_CHECK: ijtag_compare_state();
        RT_FLIP_UPDATE: ijtag_parity_alarm(sc_ijtag_rt_value());
        default: $fatal(1, "%s", sc_ijtag_rt_message());
      endcase
    end
    $display("%s: %0d scans, %0d reads", name, sc_ijtag_rt_scans(), sc_ijtag_rt_reads());
  endtask

  // Random TMS and TDI with IJTAG as the main instruction, every pin checked against the model
  task test_ijtag_walk();
    logic [IR_WIDTH-1:0] codes[6] = '{IR_IJTAG, IR_IJTAG, IR_IJTAG, IR_IJTAG, IR_BYPASS, IR_IDCODE};
    int unsigned walk_state = WALK_SEED ^ 32'h0000_1687;
    int unsigned draw;
    int captures;
    int longest;
    logic [IR_WIDTH-1:0] code;
    int ir_bit;
    int state;
    bit tms;
    bit tdi;
    bit tdo;
    status_t status;
    bfm.count_mismatches = 1'b1;
    vif.detach_mbist_tdr = 1'b1;
    captures = 0;
    longest = 0;
    code = IR_IJTAG;
    ir_bit = 0;
    for (int step = 0; step < 4 * WALK_CYCLES; step++) begin
      walk_state ^= walk_state << 13;
      walk_state ^= walk_state >> 17;
      walk_state ^= walk_state << 5;
      draw  = walk_state;
      state = sc_tap_model_state();

      // Rare TAP resets, so that segments stay open for long stretches
      if (draw % 2903 == 0) begin
        $display("ijtag_walk: TRST at step %0d in %s", step, state_name(state));
        bfm.trst_pulse(TCK_PERIOD / 3);
        state = sc_tap_model_state();
      end
      if (state == TAP_CAPTURE_IR) begin
        code   = codes[(draw>>8)%6];
        ir_bit = 0;
      end
      if (state == TAP_CAPTURE_DR && sc_tap_model_ir() == int'(IR_IJTAG)) begin
        captures++;
        if (sc_tap_model_dr_length() > longest) longest = sc_tap_model_dr_length();
      end

      // Whole instructions, long stays in Shift-DR, no path to Test-Logic-Reset by TMS
      if (state == TAP_SHIFT_IR) tms = ir_bit % IR_WIDTH == IR_WIDTH - 1;
      else if (state == TAP_SHIFT_DR) tms = (draw >> 4) % 40 == 0;
      else if (state == TAP_PAUSE_DR || state == TAP_PAUSE_IR || state == TAP_RUN_IDLE)
        tms = (draw >> 4) % 4 == 0;
      else if (state == TAP_SELECT_IR) tms = 1'b0;
      else tms = draw[4];
      if (state == TAP_SHIFT_IR) begin
        tdi = code[ir_bit%IR_WIDTH];
        ir_bit++;
      end else begin
        tdi = draw[20];
      end
      bfm.cycle(tms, tdi, tdo);
      if (step % 4000 == 3999)
        $display(
            "ijtag_walk: %0d steps, %0d network captures, longest path %0d bits",
            step + 1,
            captures,
            longest
        );
    end

    // The walk must have scanned the network with instruments on the path
    ijtag_check(captures >= 50, $sformatf("only %0d captures under IJTAG", captures));
    ijtag_check(longest > sc_ijtag_pkg::IJTAG_SIB_COUNT, $sformatf(
                "longest path %0d bits, no instrument reached", longest));
    bfm.goto_state(TAP_RUN_IDLE);
    ijtag_compare_state();
    bfm.idle(20);
    read_status(status);
    ijtag_check(vif.fault === 1'b0 && !status.alarm, $sformatf(
                "o_fault %b, STATUS alarm %b at the end", vif.fault, status.alarm));
    vif.detach_mbist_tdr = 1'b0;
    $display("ijtag_walk: %0d checks, %0d failed, %0d pin mismatches with the model", ijtag_checks,
             ijtag_failures, bfm.mismatch_count);
    if (ijtag_failures > 0 || bfm.mismatch_count > 0)
      $fatal(
          1, "ijtag_walk: %0d failed checks, %0d pin mismatches", ijtag_failures, bfm.mismatch_count
      );
  endtask

  // Run one PDL case, then a clean access after a parity test; no alarm at the end
  task test_ijtag(input string name);
    status_t status;
    bfm.count_mismatches = 1'b1;
    ijtag_run_pdl(name);
    if (name == "ijtag_parity") ijtag_run_pdl("ijtag_access");
    bfm.idle(20);
    read_status(status);
    ijtag_check(vif.fault === 1'b0 && !status.alarm, $sformatf(
                "o_fault %b, STATUS alarm %b at the end", vif.fault, status.alarm));
    $display("%s: %0d checks, %0d failed, %0d pin mismatches with the model", name, ijtag_checks,
             ijtag_failures, bfm.mismatch_count);
    if (ijtag_failures > 0 || bfm.mismatch_count > 0)
      $fatal(
          1, "%s: %0d failed checks, %0d pin mismatches", name, ijtag_failures, bfm.mismatch_count
      );
  endtask

  // Power up with both resets asserted, then run one test
  task run(input string test);
    vif.ack_enable = 1'b1;
    vif.cut_check_on = 1'b0;
    vif.pin_in = '0;
    vif.core_out = '0;
    // Give the reset synchronizers a falling edge before the first clock edge
    vif.rst_n = 1'b1;
    vif.por_n = 1'b1;
    #0.5;
    vif.rst_n = 1'b0;
    vif.por_n = 1'b0;
    bfm.init(IDCODE_DEFAULT);
    if (sc_ijtag_model_load(IJTAG_CASES) != 0) $fatal(1, "instrument descriptions not loaded");
    foreach (IJTAG_TDR_LENGTH[k])
      if (sc_ijtag_model_tdr_length(k) != IJTAG_TDR_LENGTH[k])
        $fatal(
            1,
            "instrument %0d: %0d bits in the descriptions, %0d in the testbench",
            k,
            sc_ijtag_model_tdr_length(
                k
            ),
            IJTAG_TDR_LENGTH[k]
        );
    clk_cycles(10);
    core_reset_release();
    vif.por_n = 1'b1;
    bfm.release_trst();
    clk_cycles(40);
    $display("test %s", test);

    case (test)
      "idcode": test_idcode();
      "tlr_walk": test_tlr_walk();
      "random_walk": test_random_walk();
      "bsr": test_bsr();
      "config": test_config();
      "status": test_status();
      "cwdata": test_cwdata();
      "trst_config": test_trst_config();
      "trst_cwdata": test_trst_cwdata();
      "rst_config": test_rst_config();
      "rst_cwdata": test_rst_cwdata();
      "rst_no_repeat": test_rst_no_repeat();
      "rst_cut": test_rst_cut();
      "both_resets": test_both_resets();
      "fdm_rx_frame": test_fdm(sc_fdm_table_pkg::PART_RX_FRAME);
      "fdm_rx_decode": test_fdm(sc_fdm_table_pkg::PART_RX_DECODE);
      "fdm_seq_load": test_fdm(sc_fdm_table_pkg::PART_SEQ_LOAD);
      "fdm_seq_capture": test_fdm(sc_fdm_table_pkg::PART_SEQ_CAPTURE);
      "fdm_ctl": test_fdm(sc_fdm_table_pkg::PART_CTL);
      "fdm_regs": test_fdm(sc_fdm_table_pkg::PART_REGS);
      "fdm_src": test_fdm(sc_fdm_table_pkg::PART_SRC);
      "fdm_occ_owner": test_fdm(sc_fdm_table_pkg::PART_OCC_OWNER);
      "fdm_occ_pulse": test_fdm(sc_fdm_table_pkg::PART_OCC_PULSE);
      "fdm_cwdec": test_fdm(sc_fdm_table_pkg::PART_CWDEC);
      "fdm_slice": test_fdm(sc_fdm_table_pkg::PART_SLICE);
      "fdm_lb_run": test_fdm(sc_fdm_table_pkg::PART_LB_RUN);
      "fdm_lb_session": test_fdm(sc_fdm_table_pkg::PART_LB_SESSION);
      "fdm_lb_capture": test_fdm(sc_fdm_table_pkg::PART_LB_CAPTURE);
      "fdm_lb_load": test_fdm(sc_fdm_table_pkg::PART_LB_LOAD);
      "fdm_lb_compare": test_fdm(sc_fdm_table_pkg::PART_LB_COMPARE);
      "fdm_lb_control": test_fdm(sc_fdm_table_pkg::PART_LB_CONTROL);
      "fdm_lb_tap": test_fdm(sc_fdm_table_pkg::PART_LB_TAP);
      "fdm_lb_prefetch": test_fdm(sc_fdm_table_pkg::PART_LB_PREFETCH);
      "fdm_lb_result_hi": test_fdm(sc_fdm_table_pkg::PART_LB_RESULT_HI);
      "fdm_lb_result_lo": test_fdm(sc_fdm_table_pkg::PART_LB_RESULT_LO);
      "fdm_lbist_parity": begin
        for (int bit_index = 0; bit_index < sc_lbist_pkg::LB_PARITY_BITS; bit_index++)
        test_fdm(sc_fdm_table_pkg::NUM_PARTITIONS + bit_index);
      end
      "ijtag_access", "ijtag_nested", "ijtag_close", "ijtag_sib_capture", "ijtag_reset",
          "ijtag_ir_change", "ijtag_parity", "ijtag_random":
      test_ijtag(test);
      "ijtag_walk": test_ijtag_walk();
      default: $fatal(1, "unknown test %s", test);
    endcase
    $display("%0d TCK cycles", vif.cycle_count);
  endtask

endclass
