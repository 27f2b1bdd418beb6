// Instrument network unit testbench

module tb_ijtag;
  import sc_pkg::*;
  import sc_ijtag_pkg::*;
  import sc_mbist_regs_pkg::*;
  import sc_mbist_tdr_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned SEED_IJTAG = 32'd1687;
  localparam real CLK_HALF = 6.25;
  localparam real TCK_HALF = 25.0;
  localparam int SIBS = int'(IJTAG_SIB_COUNT);
  localparam int PORTS = int'(IJTAG_PORT_COUNT);
  localparam int MAX_LENGTH = 16;
  localparam int MAX_SCAN = 128;
  localparam int RANDOM_STEPS = 600;

  // Memory BIST TDR on the internal segment
  localparam int TOP_SIBS = 2;
  localparam int MBIST = int'(IJTAG_INT_MBIST);
  localparam int TDR_LENGTH = int'(IJTAG_INT_LENGTH[IJTAG_INT_MBIST]);
  localparam int SETTLE = int'(IJTAG_INT_SETTLE[IJTAG_INT_MBIST]);

  // The register file of the testbench refuses every word from 6'h30 up
  localparam logic [MB_WORD_WIDTH-1:0] REFUSED_FROM = 6'h30;

  // TCK cycles after a reset within which the TDR may still report the core
  // in reset; no scan captures or updates the TDR inside them
  localparam int READY_WAIT = 16;

  // Core cycles allowed from a corrupted cell to the fault detection input
  localparam int ALARM_WAIT = 40;

  // Instrument register lengths and the marks their captures add
  localparam int LENGTHS[PORTS] = '{3, 5, 1, 8, 2, 13, 4, 16};
  localparam logic [MAX_LENGTH-1:0] MASKS[PORTS] = '{
      16'h0005,
      16'h0011,
      16'h0001,
      16'h00a5,
      16'h0002,
      16'h1234,
      16'h0009,
      16'hc3a5
  };

  typedef logic [MAX_SCAN-1:0] bits_t;
  typedef logic [TDR_LENGTH-1:0] tdr_t;

  // One cell of the active path: a SIB shift cell, a bit of an instrument
  // register or a bit of the memory BIST TDR
  typedef struct packed {
    bit internal;
    bit instrument;
    int index;
    int position;
  } cell_t;

  logic clk = 1'b0;

  always #(CLK_HALF) clk = ~clk;

  // Pins of the TAP, the network ports and the core reset
  logic tck;
  logic tms;
  logic tdi;
  logic trst_n;
  logic por_n;
  logic tdo;
  logic tdo_en;
  logic rst_n;
  logic [PORTS-1:0] ijtag_sel;
  logic ijtag_capture;
  logic ijtag_shift;
  logic ijtag_update;
  logic [PORTS-1:0] ijtag_si;
  logic [PORTS-1:0] ijtag_so;
  logic ijtag_reset;
  logic [IJTAG_INT_COUNT-1:0] int_sel;
  logic [IJTAG_INT_COUNT-1:0] int_si;
  logic [IJTAG_INT_COUNT-1:0] int_so;

  // Wires between the units, named as in sc_top
  logic core_rst_n;
  logic tap_rst_n;
  logic tap_reset;
  logic ijtag_select;
  logic ijtag_tdo;
  logic ijtag_parity_error;
  logic ijtag_parity_error_core;
  logic unused_bsr_capture;
  logic unused_bsr_shift;
  logic unused_bsr_update;
  logic unused_bsr_extest;
  logic unused_nib_valid;
  nibble_t unused_nib_data;
  logic unused_req_valid;
  reg_req_t unused_req;

  // Core reset synchronizer of sc_top
  sc_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0),
      .ASYNC_RESET(1'b1)
  ) u_rst_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_d    (1'b1),
      .o_q    (core_rst_n)
  );

  // TAP-domain reset of sc_top
  assign tap_rst_n = trst_n & por_n;

  // TAP with its core side idle: no owner, no register traffic, no status
  sc_tap u_tap (
      .i_tck          (tck),
      .i_trst_n       (tap_rst_n),
      .i_tms          (tms),
      .i_tdi          (tdi),
      .o_tdo          (tdo),
      .o_tdo_en       (tdo_en),
      .o_bsr_capture  (unused_bsr_capture),
      .o_bsr_shift    (unused_bsr_shift),
      .o_bsr_update   (unused_bsr_update),
      .o_bsr_extest   (unused_bsr_extest),
      .i_bsr_tdo      (1'b0),
      .o_tap_reset    (tap_reset),
      .o_ijtag_select (ijtag_select),
      .o_ijtag_capture(ijtag_capture),
      .o_ijtag_shift  (ijtag_shift),
      .o_ijtag_update (ijtag_update),
      .i_ijtag_tdo    (ijtag_tdo),
      .i_core_reset   (1'b0),
      .i_owned        (1'b0),
      .o_nib_valid    (unused_nib_valid),
      .o_nib_data     (unused_nib_data),
      .i_nib_ready    (1'b0),
      .o_req_valid    (unused_req_valid),
      .o_req          (unused_req),
      .i_req_ready    (1'b0),
      .i_rsp_valid    (1'b0),
      .i_rsp          ('0),
      .i_snap_valid   (1'b0),
      .i_snap         ('0)
  );

  // Instrument network, wired to the TAP as in sc_top
  sc_ijtag u_ijtag (
      .i_tck         (tck),
      .i_trst_n      (tap_rst_n),
      .i_tap_reset   (tap_reset),
      .i_select      (ijtag_select),
      .i_capture     (ijtag_capture),
      .i_shift       (ijtag_shift),
      .i_update      (ijtag_update),
      .i_tdi         (tdi),
      .o_tdo         (ijtag_tdo),
      .o_port_sel    (ijtag_sel),
      .o_port_si     (ijtag_si),
      .i_port_so     (ijtag_so),
      .o_int_sel     (int_sel),
      .o_int_si      (int_si),
      .i_int_so      (int_so),
      .o_parity_error(ijtag_parity_error)
  );

  // Memory BIST TDR on the internal segment, wired as in sc_top
  logic           tdr_req_valid;
  mb_access_req_t tdr_req;
  logic           tdr_rsp_valid;
  mb_access_rsp_t tdr_rsp;

  sc_mbist_tdr u_mbist_tdr (
      .i_tck      (tck),
      .i_tap_reset(tap_reset),
      .i_select   (int_sel[MBIST]),
      .i_capture  (ijtag_capture),
      .i_shift    (ijtag_shift),
      .i_update   (ijtag_update),
      .i_si       (int_si[MBIST]),
      .o_so       (int_so[MBIST]),
      .i_clk      (clk),
      .i_rst_n    (core_rst_n),
      .o_req_valid(tdr_req_valid),
      .o_req      (tdr_req),
      .i_rsp_valid(tdr_rsp_valid),
      .i_rsp      (tdr_rsp)
  );

  // Register file on the core side: answers each request in the next cycle
  mb_data_t    core_regs         [64];
  int unsigned core_requests = 0;

  always_ff @(posedge clk) begin
    tdr_rsp_valid <= 1'b0;
    tdr_rsp       <= '0;
    if (!core_rst_n) begin
      tdr_rsp_valid <= 1'b0;
    end else if (tdr_req_valid) begin
      core_requests <= core_requests + 1;
      tdr_rsp_valid <= 1'b1;
      if (tdr_req.word >= REFUSED_FROM) begin
        tdr_rsp.error <= 1'b1;
      end else if (tdr_req.write) begin
        core_regs[tdr_req.word] <= tdr_req.wdata;
      end else begin
        tdr_rsp.rdata <= core_regs[tdr_req.word];
      end
    end
  end

  assign ijtag_reset = tap_reset;

  // Parity error into the core, as sc_top feeds it to the fault detection
  // unit. The path from there to o_fault is checked by jtag-ijtag_parity.
  sc_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0),
      .ASYNC_RESET(1'b0)
  ) u_ijtag_parity_sync (
      .i_clk  (clk),
      .i_rst_n(core_rst_n),
      .i_d    (ijtag_parity_error),
      .o_q    (ijtag_parity_error_core)
  );

  // External instruments, one per port
  logic [MAX_LENGTH-1:0] instr_shift [PORTS];
  logic [MAX_LENGTH-1:0] instr_update[PORTS];

  for (genvar k = 0; k < PORTS; k++) begin : g_instr
    logic [LENGTHS[k]-1:0] shift_bits;
    logic [LENGTHS[k]-1:0] update_bits;

    tb_ijtag_instrument #(
        .LENGTH      (LENGTHS[k]),
        .CAPTURE_MASK(MASKS[k])
    ) u_instr (
        .i_tck    (tck),
        .i_reset  (ijtag_reset),
        .i_sel    (ijtag_sel[k]),
        .i_capture(ijtag_capture),
        .i_shift  (ijtag_shift),
        .i_update (ijtag_update),
        .i_si     (ijtag_si[k]),
        .o_so     (ijtag_so[k]),
        .o_shift  (shift_bits),
        .o_update (update_bits)
    );

    assign instr_shift[k]  = MAX_LENGTH'(shift_bits);
    assign instr_update[k] = MAX_LENGTH'(update_bits);
  end

  // Reference TAP and network, written from the shared definitions
  tap_state_e ref_state = TAP_TEST_LOGIC_RESET;
  logic [IR_WIDTH-1:0] ref_ir = IR_IDCODE;
  logic [IR_WIDTH-1:0] ref_ir_shift = '0;
  bit ref_shift[SIBS];
  bit ref_update[SIBS];
  logic [MAX_LENGTH-1:0] ref_instr_shift[PORTS];
  logic [MAX_LENGTH-1:0] ref_instr_update[PORTS];

  // Reference of the memory BIST TDR from its format, and of the register
  // file behind it. Each access completes before the next capture, because
  // every scan that issues one is followed by SETTLE cycles in Run-Test/Idle.
  tdr_t ref_tdr_shift;
  tdr_t ref_tdr_last;
  int ref_tdr_shifts;
  bit ref_tdr_tag;
  bit ref_tdr_done;
  bit ref_tdr_refused;
  bit ref_tdr_rejected;
  mb_data_t ref_tdr_rdata;
  mb_data_t ref_regs[64];
  int unsigned ref_accesses = 0;
  int unsigned ref_rejections = 0;
  bit ref_access_issued = 1'b0;
  int ref_since_reset = 0;
  int unsigned settle_longest = 0;

  // Statistics
  int unsigned scans = 0;
  int unsigned path_seen[int];
  int unsigned open_seen[SIBS];
  bit fault_check_on = 1'b0;

  function automatic tap_state_e next_state(tap_state_e state, bit tms_bit);
    unique case (state)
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
      TAP_UPDATE_IR:        return tms_bit ? TAP_SELECT_DR : TAP_RUN_IDLE;
      default:              return TAP_TEST_LOGIC_RESET;
    endcase
  endfunction

  function automatic logic [MAX_LENGTH-1:0] length_mask(int port);
    return MAX_LENGTH'((32'd1 << LENGTHS[port]) - 1);
  endfunction

  function automatic int port_host(int port);
    int host = -1;
    for (int sib = 0; sib < SIBS; sib++) begin
      if (IJTAG_PORT[sib] == port) host = sib;
    end
    return host;
  endfunction

  // A SIB is on the active path under IJTAG when every enclosing SIB is open
  function automatic bit on_path(int sib);
    bit result = (ref_ir == IR_IJTAG);
    int parent = IJTAG_PARENT[sib];
    while (parent >= 0) begin
      result = result && ref_update[parent];
      parent = IJTAG_PARENT[parent];
    end
    return result;
  endfunction

  function automatic bit segment_selected(int sib);
    return on_path(sib) && ref_update[sib];
  endfunction

  function automatic cell_t sib_cell(int sib);
    return '{internal: 1'b0, instrument: 1'b0, index: sib, position: 0};
  endfunction

  function automatic cell_t instr_cell(int port, int position);
    return '{internal: 1'b0, instrument: 1'b1, index: port, position: position};
  endfunction

  function automatic cell_t tdr_cell(int position);
    return '{internal: 1'b1, instrument: 1'b0, index: MBIST, position: position};
  endfunction

  // List the path from TDI to TDO: each segment in table order, and an open
  // SIB's hosted segment on the TDI side of its own shift cell
  function automatic void build_path(ref cell_t path[$]);
    int frame_parent[$];
    int frame_next  [$];
    path.delete();
    frame_parent.push_back(-1);
    frame_next.push_back(0);
    while (frame_parent.size() != 0) begin
      int parent = frame_parent[$];
      int row = frame_next[$];
      while (row < SIBS && IJTAG_PARENT[row] != parent) row++;
      if (row >= SIBS) begin
        void'(frame_parent.pop_back());
        void'(frame_next.pop_back());
        if (parent >= 0) path.push_back(sib_cell(parent));
      end else begin
        frame_next[$] = row + 1;
        if (!ref_update[row]) begin
          path.push_back(sib_cell(row));
        end else if (IJTAG_PORT[row] >= 0) begin
          for (int b = LENGTHS[IJTAG_PORT[row]] - 1; b >= 0; b--) begin
            path.push_back(instr_cell(IJTAG_PORT[row], b));
          end
          path.push_back(sib_cell(row));
        end else if (IJTAG_INT[row] >= 0) begin
          for (int b = TDR_LENGTH - 1; b >= 0; b--) path.push_back(tdr_cell(b));
          path.push_back(sib_cell(row));
        end else begin
          frame_parent.push_back(row);
          frame_next.push_back(row + 1);
        end
      end
    end
  endfunction

  function automatic bit cell_value(cell_t target);
    if (target.internal) return ref_tdr_shift[target.position];
    if (target.instrument) return ref_instr_shift[target.index][target.position];
    return ref_shift[target.index];
  endfunction

  function automatic void set_cell(cell_t target, bit value);
    if (target.internal) ref_tdr_shift[target.position] = value;
    else if (target.instrument) ref_instr_shift[target.index][target.position] = value;
    else ref_shift[target.index] = value;
  endfunction

  function automatic tdr_t with_check(tdr_t word);
    word[TDR_CHECK+:TDR_CHECK_WIDTH] = tb_crc8_pkg::crc8(64'(word[TDR_CHECK-1:0]), TDR_CHECK / 8);
    return word;
  endfunction

  // Capture of the TDR: result of the last access, the rejected flag and the accepted tag
  function automatic tdr_t ref_tdr_captured();
    tdr_t captured = '0;
    captured[MB_DATA_WIDTH-1:0] = ref_tdr_rdata;
    captured[TDR_DONE]          = ref_tdr_done;
    captured[TDR_REFUSED]       = ref_tdr_refused;
    captured[TDR_READY]         = 1'b1;
    captured[TDR_REJECTED]      = ref_tdr_rejected;
    captured[TDR_TAG]           = ref_tdr_tag;
    return captured;
  endfunction

  // Update-DR with the TDR selected: an access only for a new tag, after a
  // full word of shifts and with a matching check field
  function automatic void ref_tdr_update();
    mb_word_t word = ref_tdr_shift[TDR_WORD+:MB_WORD_WIDTH];
    ref_tdr_last = ref_tdr_shift;
    if (ref_tdr_shift[TDR_TAG] == ref_tdr_tag) return;
    if (ref_tdr_shifts < TDR_LENGTH || with_check(ref_tdr_shift) !== ref_tdr_shift) begin
      ref_tdr_rejected = 1'b1;
      ref_rejections++;
      return;
    end
    ref_tdr_tag     = ref_tdr_shift[TDR_TAG];
    ref_tdr_done    = 1'b1;
    ref_tdr_refused = word >= REFUSED_FROM;
    ref_tdr_rdata   = '0;
    ref_accesses++;
    ref_access_issued = 1'b1;
    if (ref_tdr_refused) return;
    if (ref_tdr_shift[TDR_WRITE]) ref_regs[word] = ref_tdr_shift[MB_DATA_WIDTH-1:0];
    else ref_tdr_rdata = ref_regs[word];
  endfunction

  // Word a retargeter shifts back: the last one, with the accepted tag
  function automatic tdr_t tdr_keep();
    tdr_t word = ref_tdr_last;
    word[TDR_TAG] = ref_tdr_tag;
    return with_check(word);
  endfunction

  function automatic tdr_t access_word(bit tag, bit write, mb_word_t word, mb_data_t data);
    tdr_t value = '0;
    value[MB_DATA_WIDTH-1:0]       = data;
    value[TDR_WORD+:MB_WORD_WIDTH] = word;
    value[TDR_WRITE]               = write;
    value[TDR_TAG]                 = tag;
    return with_check(value);
  endfunction

  function automatic void ref_reset();
    for (int sib = 0; sib < SIBS; sib++) begin
      ref_shift[sib]  = 1'b0;
      ref_update[sib] = 1'b0;
    end
    for (int k = 0; k < PORTS; k++) begin
      ref_instr_shift[k]  = '0;
      ref_instr_update[k] = '0;
    end

    // The register file is on the core side and keeps its words
    ref_tdr_shift    = '0;
    ref_tdr_last     = '0;
    ref_tdr_shifts   = 0;
    ref_tdr_tag      = 1'b0;
    ref_tdr_done     = 1'b0;
    ref_tdr_refused  = 1'b0;
    ref_tdr_rejected = 1'b0;
    ref_tdr_rdata    = '0;
    ref_since_reset  = 0;
  endfunction

  // Step the reference at a rising TCK edge
  function automatic void ref_rise(bit tms_bit, bit tdi_bit);
    cell_t path[$];
    bit values[$];
    bit updating[SIBS];

    if (ref_state == TAP_TEST_LOGIC_RESET) begin
      ref_reset();
    end else if (ref_ir == IR_IJTAG) begin
      build_path(path);
      if ((ref_state == TAP_CAPTURE_DR || ref_state == TAP_UPDATE_DR) && segment_selected(
              SIB_MBIST
          ) && ref_since_reset < READY_WAIT) begin
        $fatal(1, "ijtag: the TDR is scanned %0d TCK cycles after a reset", ref_since_reset);
      end
      if (ref_state == TAP_CAPTURE_DR) begin
        if (segment_selected(SIB_MBIST)) begin
          ref_tdr_shift    = ref_tdr_captured();
          ref_tdr_shifts   = 0;
          ref_tdr_rejected = 1'b0;
        end
        for (int sib = 0; sib < SIBS; sib++) begin
          if (on_path(sib)) begin
            ref_shift[sib] = ref_update[sib];
            if (ref_update[sib] && IJTAG_PORT[sib] >= 0) begin
              ref_instr_shift[IJTAG_PORT[sib]] = (ref_instr_update[IJTAG_PORT[sib]] ^
                                                  MASKS[IJTAG_PORT[sib]]) &
                  length_mask(IJTAG_PORT[sib]);
            end
          end
        end
      end else if (ref_state == TAP_SHIFT_DR) begin
        foreach (path[j]) values.push_back(cell_value(path[j]));
        set_cell(path[0], tdi_bit);
        for (int j = 1; j < path.size(); j++) set_cell(path[j], values[j-1]);
        if (segment_selected(SIB_MBIST) && ref_tdr_shifts < TDR_LENGTH) ref_tdr_shifts++;
      end else if (ref_state == TAP_UPDATE_DR) begin
        // Decide the path from the cells before the update, then update it
        for (int sib = 0; sib < SIBS; sib++) updating[sib] = on_path(sib);
        for (int sib = 0; sib < SIBS; sib++) begin
          if (updating[sib] && ref_update[sib] && IJTAG_PORT[sib] >= 0) begin
            ref_instr_update[IJTAG_PORT[sib]] = ref_instr_shift[IJTAG_PORT[sib]];
          end
          if (updating[sib] && ref_update[sib] && IJTAG_INT[sib] >= 0) ref_tdr_update();
        end
        for (int sib = 0; sib < SIBS; sib++) begin
          if (updating[sib]) ref_update[sib] = ref_shift[sib];
        end
      end
    end

    if (ref_state != TAP_TEST_LOGIC_RESET && ref_since_reset < READY_WAIT) ref_since_reset++;
    if (ref_state == TAP_CAPTURE_IR) ref_ir_shift = IR_CAPTURE;
    else if (ref_state == TAP_SHIFT_IR) ref_ir_shift = {tdi_bit, ref_ir_shift[IR_WIDTH-1:1]};
    ref_state = next_state(ref_state, tms_bit);
  endfunction

  // Step the reference at a falling TCK edge
  function automatic void ref_fall();
    if (ref_state == TAP_UPDATE_IR) ref_ir = ref_ir_shift;
    else if (ref_state == TAP_TEST_LOGIC_RESET) ref_ir = IR_IDCODE;
  endfunction

  // Check the network's pins just before a rising edge
  function automatic void check_pins();
    cell_t path[$];
    bit ijtag = (ref_ir == IR_IJTAG);
    logic [PORTS-1:0] sel_expected;
    build_path(path);
    for (int k = 0; k < PORTS; k++) begin
      sel_expected[k] = segment_selected(port_host(k));
    end
    if (ijtag_sel !== sel_expected) begin
      $fatal(1, "ijtag: o_ijtag_sel %b, expected %b in %s", ijtag_sel, sel_expected,
             ref_state.name());
    end
    if (ijtag_capture !== (ijtag && ref_state == TAP_CAPTURE_DR) ||
        ijtag_shift !== (ijtag && ref_state == TAP_SHIFT_DR) ||
        ijtag_update !== (ijtag && ref_state == TAP_UPDATE_DR)) begin
      $fatal(1, "ijtag: enables %b%b%b in %s with IR %h", ijtag_capture, ijtag_shift, ijtag_update,
             ref_state.name(), ref_ir);
    end
    if (ijtag_reset !== (!tap_rst_n || ref_state == TAP_TEST_LOGIC_RESET)) begin
      $fatal(1, "ijtag: o_ijtag_reset %b in %s", ijtag_reset, ref_state.name());
    end

    if (int_sel[MBIST] !== segment_selected(SIB_MBIST)) begin
      $fatal(1, "ijtag: o_int_sel %b in %s", int_sel[MBIST], ref_state.name());
    end
    if (segment_selected(SIB_MBIST)) begin
      foreach (path[j]) begin
        if (path[j].internal && path[j].position == TDR_LENGTH - 1 &&
            int_si[MBIST] !== ((j == 0) ? tdi : cell_value(
                path[j-1]
            ))) begin
          $fatal(1, "ijtag: o_int_si %b wrong", int_si[MBIST]);
        end
      end
    end

    // Scan input of each selected instrument: the cell before it on the path, or TDI
    for (int k = 0; k < PORTS; k++) begin
      if (sel_expected[k]) begin
        foreach (path[j]) begin
          if (path[j].instrument && path[j].index == k && path[j].position == LENGTHS[k] - 1) begin
            if (ijtag_si[k] !== ((j == 0) ? tdi : cell_value(path[j-1]))) begin
              $fatal(1, "ijtag: o_ijtag_si[%0d] %b wrong", k, ijtag_si[k]);
            end
          end
        end
      end
    end
  endfunction

  // Compare the network and the instruments with the reference
  function automatic void compare_state(string where);
    for (int sib = 0; sib < SIBS; sib++) begin
      if (u_ijtag.update_r[sib] !== ref_update[sib] ||
          u_ijtag.shift_r[sib] !== ref_shift[sib]) begin
        $fatal(1, "ijtag: %s: SIB %0d update %b shift %b, expected %b %b", where, sib,
               u_ijtag.update_r[sib], u_ijtag.shift_r[sib], ref_update[sib], ref_shift[sib]);
      end
    end
    for (int k = 0; k < PORTS; k++) begin
      if (instr_update[k] !== ref_instr_update[k] || instr_shift[k] !== ref_instr_shift[k]) begin
        $fatal(1, "ijtag: %s: instrument %0d update %h shift %h, expected %h %h", where, k,
               instr_update[k], instr_shift[k], ref_instr_update[k], ref_instr_shift[k]);
      end
    end
    if (u_mbist_tdr.shift_r !== ref_tdr_shift || u_mbist_tdr.tag_r !== ref_tdr_tag ||
        u_mbist_tdr.rejected_r !== ref_tdr_rejected) begin
      $fatal(1, "ijtag: %s: TDR %h tag %b rejected %b, expected %h %b %b", where,
             u_mbist_tdr.shift_r, u_mbist_tdr.tag_r, u_mbist_tdr.rejected_r, ref_tdr_shift,
             ref_tdr_tag, ref_tdr_rejected);
    end
    if (core_requests != ref_accesses) begin
      $fatal(1, "ijtag: %s: %0d register accesses, expected %0d", where, core_requests,
             ref_accesses);
    end
    foreach (ref_regs[word]) begin
      if (core_regs[word] !== ref_regs[word]) begin
        $fatal(1, "ijtag: %s: register %02h holds %h, expected %h", where, word, core_regs[word],
               ref_regs[word]);
      end
    end
  endfunction

  // One TCK cycle: TMS and TDI after the falling edge, TDO taken before the rising edge
  task automatic tck_cycle(input bit tms_bit, input bit tdi_bit, output bit tdo_bit);
    cell_t path[$];
    tms = tms_bit;
    tdi = tdi_bit;
    #(TCK_HALF);
    check_pins();
    if (ref_state == TAP_SHIFT_DR && ref_ir == IR_IJTAG) begin
      build_path(path);
      if (tdo !== cell_value(path[$])) begin
        $fatal(1, "ijtag: TDO %b, expected %b on a path of %0d cells", tdo, cell_value(path[$]),
               path.size());
      end
    end
    tdo_bit = tdo;
    tck     = 1'b1;
    ref_rise(tms_bit, tdi_bit);
    #(TCK_HALF);
    tck = 1'b0;
    ref_fall();
  endtask

  // Run every TCK cycle in one process. The simulator inlines a task at each
  // call, so every scan task would otherwise carry its own copy of the checks.
  bit step_tms;
  bit step_tdi;
  bit step_tdo;
  int unsigned steps_requested = 0;
  int unsigned steps_done = 0;

  initial begin
    forever begin
      wait (steps_done != steps_requested);
      tck_cycle(step_tms, step_tdi, step_tdo);
      steps_done++;
    end
  end

  // Request one TCK cycle and wait for it
  task automatic clock(input bit tms_bit, input bit tdi_bit, output bit tdo_bit);
    step_tms = tms_bit;
    step_tdi = tdi_bit;
    steps_requested++;
    wait (steps_done == steps_requested);
    tdo_bit = step_tdo;
  endtask

  task automatic idle(int unsigned cycles);
    bit unused;
    repeat (cycles) clock(1'b0, 1'b0, unused);
  endtask

  // Wait in Run-Test/Idle until the TDR reports the core ready again
  task automatic wait_ready();
    if (ref_ir == IR_IJTAG && segment_selected(SIB_MBIST) && ref_since_reset < READY_WAIT) begin
      idle(READY_WAIT - ref_since_reset);
    end
  endtask

  // Wait in Run-Test/Idle for an access to complete, and check that SETTLE cycles are enough
  task automatic settle();
    int unsigned cycles = 0;
    if (!ref_access_issued) return;
    ref_access_issued = 1'b0;
    while ((u_mbist_tdr.awaiting_r || !u_mbist_tdr.req_ready) && cycles < SETTLE) begin
      idle(1);
      cycles++;
    end
    if (u_mbist_tdr.awaiting_r || !u_mbist_tdr.req_ready) begin
      $fatal(1, "ijtag: a register access took more than %0d TCK cycles", SETTLE);
    end
    if (cycles > settle_longest) settle_longest = cycles;
    idle(SETTLE - cycles);
  endtask

  // Scan the data register from Run-Test/Idle back to it, through Pause-DR after bit pause_at
  task automatic scan_dr(input int length, input bits_t data_in, output bits_t data_out,
                         input int pause_at);
    bit out_bit;
    wait_ready();
    data_out = '0;
    clock(1'b1, 1'b0, out_bit);
    clock(1'b0, 1'b0, out_bit);
    clock(length == 0, 1'b0, out_bit);
    for (int i = 0; i < length; i++) begin
      bit last = (i == length - 1);
      clock(last || i == pause_at, data_in[i], out_bit);
      data_out[i] = out_bit;
      if (!last && i == pause_at) begin
        clock(1'b0, 1'b0, out_bit);
        clock(1'b0, 1'b0, out_bit);
        clock(1'b1, 1'b0, out_bit);
        clock(1'b0, 1'b0, out_bit);
      end
    end
    clock(1'b1, 1'b0, out_bit);
    clock(1'b0, 1'b0, out_bit);
    scans++;
    settle();
  endtask

  task automatic scan_ir(input logic [IR_WIDTH-1:0] code);
    bit out_bit;
    clock(1'b1, 1'b0, out_bit);
    clock(1'b1, 1'b0, out_bit);
    clock(1'b0, 1'b0, out_bit);
    clock(1'b0, 1'b0, out_bit);
    for (int i = 0; i < IR_WIDTH; i++) clock(i == IR_WIDTH - 1, code[i], out_bit);
    clock(1'b1, 1'b0, out_bit);
    clock(1'b0, 1'b0, out_bit);
    if (ref_ir !== code) $fatal(1, "ijtag: reference IR %h after loading %h", ref_ir, code);
  endtask

  task automatic tms_reset();
    bit out_bit;
    repeat (5) clock(1'b1, 1'b0, out_bit);
    clock(1'b0, 1'b0, out_bit);
  endtask

  task automatic trst_pulse();
    trst_n = 1'b0;
    ref_state = TAP_TEST_LOGIC_RESET;
    ref_ir = IR_IDCODE;
    ref_reset();
    #(TCK_HALF);
    trst_n = 1'b1;
    #(TCK_HALF);
    idle(1);
  endtask

  function automatic bits_t random_bits();
    bits_t bits;
    for (int i = 0; i < MAX_SCAN; i += 32) bits[i+:32] = $urandom();
    return bits;
  endfunction

  function automatic int path_length();
    cell_t path[$];
    build_path(path);
    return path.size();
  endfunction

  // Scan the path once, loading the SIB shift cells with the given values,
  // the instrument cells with random bits and the TDR with the word it keeps
  task automatic write_path(input bit values[SIBS], input string where);
    cell_t path[$];
    bits_t data_in;
    bits_t data_out;
    tdr_t keep = tdr_keep();
    build_path(path);
    foreach (path[j]) begin
      if (path[j].internal) data_in[path.size()-1-j] = keep[path[j].position];
      else if (path[j].instrument) data_in[path.size()-1-j] = bit'($urandom_range(1));
      else data_in[path.size()-1-j] = values[path[j].index];
    end
    scan_dr(path.size(), data_in, data_out, -1);
    compare_state(where);
  endtask

  task automatic random_scan(input int extra, input string where);
    bits_t data_out;
    int length = path_length() + extra;
    if (length < 0) length = 0;
    path_seen[path_length()]++;
    scan_dr(length, random_bits(), data_out, ($urandom_range(3) == 0) ? int'($urandom_range(length
            )) : -1);
    compare_state(where);
  endtask

  function automatic void check_no_fault(string where);
    if (ijtag_parity_error_core !== 1'b0) begin
      $fatal(1, "ijtag: %s: parity error raised without a fault", where);
    end
  endfunction

  // Checks
  // Power up from random flops with TRST high and TCK stopped, and apply the
  // power-on reset with the core reset. The network must be closed and
  // reset, and the parity error must stay clear in the core.
  task automatic check_power_up();
    bit unused;
    #(1ns);
    por_n = 1'b0;
    repeat (10) @(posedge clk);
    por_n = 1'b1;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    fault_check_on = 1'b1;
    repeat (ALARM_WAIT) @(posedge clk);
    if (ijtag_reset !== 1'b1 || ijtag_sel !== '0 || int_sel !== '0 || tdo_en !== 1'b0) begin
      $fatal(1,
             "ijtag: power-up: o_ijtag_reset %b, o_ijtag_sel %b, segment select %b, TDO enable %b",
             ijtag_reset, ijtag_sel, int_sel, tdo_en);
    end
    if ({ijtag_capture, ijtag_shift, ijtag_update} !== 3'b000) begin
      $fatal(1, "ijtag: power-up: enables %b", {ijtag_capture, ijtag_shift, ijtag_update});
    end
    if (u_ijtag.update_r !== '0 || u_ijtag.shift_r !== '0 || ijtag_parity_error !== 1'b0) begin
      $fatal(1, "ijtag: power-up: update cells %b, shift cells %b, parity error %b",
             u_ijtag.update_r, u_ijtag.shift_r, ijtag_parity_error);
    end

    // Start TCK with TMS high and check the network against the reference
    repeat (4) clock(1'b1, 1'b0, unused);
    compare_state("after the power-on reset");
    fault_check_on = 1'b0;
    rst_n = 1'b0;
    $display("ijtag: power-on reset with TRST high and TCK stopped passed");
  endtask

  task automatic check_reset_path();
    bits_t data_out;
    trst_pulse();
    scan_ir(IR_IJTAG);
    if (path_length() != TOP_SIBS) $fatal(1, "ijtag: reference path %0d after TRST", path_length());
    scan_dr(20, random_bits(), data_out, -1);
    compare_state("after TRST");
    if (data_out[1:0] !== 2'b00)
      $fatal(1, "ijtag: top-level SIBs captured %b after TRST", data_out[1:0]);
    $display("ijtag: %0d-bit path after TRST passed", TOP_SIBS);
  endtask

  task automatic check_open_ext();
    bit values[SIBS] = '{default: 1'b0};
    bits_t data_out;
    values[SIB_EXT] = 1'b1;
    write_path(values, "open SIB_EXT");
    if (path_length() != TOP_SIBS + PORTS) begin
      $fatal(1, "ijtag: path %0d with SIB_EXT open", path_length());
    end
    scan_dr(TOP_SIBS + PORTS + 12, random_bits(), data_out, 4);
    compare_state("scan through SIB_EXT");
    if (data_out[PORTS+1:0] !== 10'h002) begin
      $fatal(1, "ijtag: capture %h through SIB_EXT", data_out[PORTS+1:0]);
    end
    $display("ijtag: SIB_EXT open, %0d-bit path passed", TOP_SIBS + PORTS);
  endtask

  task automatic check_several_open();
    bit values[SIBS] = '{default: 1'b0};
    logic [PORTS-1:0] expected_sel = 8'b1001_1010;
    int expected_length = TOP_SIBS + PORTS;
    values[SIB_EXT] = 1'b1;
    write_path(values, "open SIB_EXT alone");
    write_path(values, "close the instruments");
    for (int k = 0; k < PORTS; k++) begin
      values[port_host(k)] = expected_sel[k];
      if (expected_sel[k]) expected_length += LENGTHS[k];
    end
    write_path(values, "open four instruments");
    for (int sib = 0; sib < SIBS; sib++) begin
      if (u_ijtag.update_r[sib] !== values[sib]) begin
        $fatal(1, "ijtag: SIB %0d not updated with the others", sib);
      end
    end
    if (ijtag_sel !== expected_sel) $fatal(1, "ijtag: selects %b", ijtag_sel);
    if (path_length() != expected_length) $fatal(1, "ijtag: path %0d", path_length());
    for (int n = 0; n < 6; n++) random_scan(0, "instrument data");
    $display("ijtag: four SIBs opened at one Update-DR, %0d-bit path passed", expected_length);
  endtask

  task automatic check_closed_hold();
    bit values[SIBS];
    bit kept_update[SIBS];
    logic [MAX_LENGTH-1:0] kept_shift[PORTS];
    logic [MAX_LENGTH-1:0] kept_instr[PORTS];
    int open_length;
    bits_t data_out;

    // Open SIB_EXT with three instruments
    values = '{default: 1'b0};
    values[SIB_EXT] = 1'b1;
    open_length = TOP_SIBS + PORTS;
    foreach (values[sib]) begin
      if (IJTAG_PORT[sib] inside {2, 5, 6}) begin
        values[sib] = 1'b1;
        open_length += LENGTHS[IJTAG_PORT[sib]];
      end
    end
    write_path(values, "open SIB_EXT for the hold");
    write_path(values, "open three instruments");
    if (path_length() != open_length) $fatal(1, "ijtag: path %0d with three open", path_length());
    random_scan(0, "load three instruments");
    write_path(values, "keep three instruments open");

    // Close SIB_EXT and shift the nested SIBs' own values back
    values[SIB_EXT] = 1'b0;
    write_path(values, "close SIB_EXT");
    foreach (kept_update[sib]) kept_update[sib] = u_ijtag.update_r[sib];
    foreach (kept_instr[k]) begin
      kept_instr[k] = instr_update[k];
      kept_shift[k] = instr_shift[k];
    end
    if (ijtag_sel !== '0) $fatal(1, "ijtag: selects %b with SIB_EXT closed", ijtag_sel);

    // Scan zeros of several lengths, so SIB_EXT stays closed
    for (int n = 0; n < 8; n++) begin
      scan_dr(n % 5, '0, data_out, -1);
      compare_state("SIB_EXT closed");
    end
    for (int sib = 0; sib < SIBS; sib++) begin
      if (sib != SIB_EXT && u_ijtag.update_r[sib] !== kept_update[sib]) begin
        $fatal(1, "ijtag: SIB %0d changed inside the closed segment", sib);
      end
    end
    foreach (kept_instr[k]) begin
      if (instr_update[k] !== kept_instr[k] || instr_shift[k] !== kept_shift[k]) begin
        $fatal(1, "ijtag: instrument %0d changed behind a closed SIB", k);
      end
    end

    // Reopen it: the nested SIBs come back as they were left
    values[SIB_EXT] = 1'b1;
    write_path(values, "reopen SIB_EXT");
    if (path_length() != open_length) $fatal(1, "ijtag: path %0d after reopening", path_length());
    random_scan(0, "after reopening");
    $display("ijtag: closed segment held its SIBs and instruments passed");
  endtask

  task automatic check_instruction_change();
    bits_t data_in;
    bits_t data_out;
    logic [PORTS-1:0] kept_sel = ijtag_sel;
    int kept_length = path_length();

    scan_ir(IR_IDCODE);
    scan_dr(32, random_bits(), data_out, -1);
    if (data_out[31:0] !== IDCODE_DEFAULT) $fatal(1, "ijtag: IDCODE %h", data_out[31:0]);
    scan_ir(IR_BYPASS);
    data_in = random_bits();
    scan_dr(24, data_in, data_out, 7);
    if (data_out[0] !== 1'b0 || data_out[23:1] !== data_in[22:0]) $fatal(1, "ijtag: BYPASS broken");
    compare_state("other instructions");

    scan_ir(IR_IJTAG);
    if (ijtag_sel !== kept_sel || path_length() != kept_length) begin
      $fatal(1, "ijtag: path not as left after IDCODE and BYPASS");
    end
    random_scan(0, "back to IJTAG");
    $display("ijtag: IDCODE and BYPASS with SIBs open, path kept passed");
  endtask

  task automatic check_tms_reset();
    tms_reset();
    compare_state("five TMS high");
    foreach (ref_update[sib]) begin
      if (u_ijtag.update_r[sib] !== 1'b0) $fatal(1, "ijtag: SIB %0d open after reset", sib);
    end
    scan_ir(IR_IJTAG);
    random_scan(3, "after five TMS high");
    $display("ijtag: five TMS high closed every SIB passed");
  endtask

  // Scan with SIB_MBIST open, loading the TDR with a word, keeping every other
  // cell, and closing SIB_MBIST unless told to keep it open; returns the TDR's capture
  task automatic tdr_scan(input tdr_t word, input bit keep_open, output tdr_t captured,
                          input string where);
    cell_t path[$];
    bits_t data_in;
    bits_t data_out;
    if (!segment_selected(SIB_MBIST)) $fatal(1, "ijtag: %s: SIB_MBIST is not open", where);
    build_path(path);
    foreach (path[j]) begin
      int position = path.size() - 1 - j;
      if (path[j].internal) data_in[position] = word[path[j].position];
      else if (path[j].instrument)
        data_in[position] = ref_instr_update[path[j].index][path[j].position];
      else if (path[j].index == SIB_MBIST) data_in[position] = keep_open;
      else data_in[position] = ref_update[path[j].index];
    end
    scan_dr(path.size(), data_in, data_out, -1);
    foreach (path[j]) begin
      if (path[j].internal) captured[path[j].position] = data_out[path.size()-1-j];
    end
    compare_state(where);
  endtask

  // One register access through the TDR with the tag flipped
  task automatic tdr_access(input bit write, input mb_word_t word, input mb_data_t data,
                            output tdr_t captured, input string where);
    int unsigned requests_before = core_requests;
    tdr_scan(access_word(!ref_tdr_tag, write, word, data), 1'b1, captured, where);
    if (core_requests != requests_before + 1)
      $fatal(1, "ijtag: %s issued %0d accesses", where, core_requests - requests_before);
  endtask

  // Read a register: the data come back in the capture of the next scan
  task automatic tdr_read(input mb_word_t word, input mb_data_t expected, input bit refused,
                          input string where);
    tdr_t captured;
    int unsigned requests_before;
    tdr_access(1'b0, word, '0, captured, where);
    requests_before = core_requests;
    tdr_scan(tdr_keep(), 1'b1, captured, where);
    if (core_requests != requests_before)
      $fatal(1, "ijtag: %s: the scan after a read repeated it", where);
    if (captured[MB_DATA_WIDTH-1:0] !== expected || captured[TDR_DONE] !== 1'b1 ||
        captured[TDR_REFUSED] !== refused || captured[TDR_READY] !== 1'b1 ||
        captured[TDR_DROPPED] !== 1'b0 || captured[TDR_REJECTED] !== 1'b0) begin
      $fatal(1, "ijtag: %s: captured %h, expected data %h refused %b", where, captured, expected,
             refused);
    end
  endtask

  task automatic open_mbist_alone(input string where);
    bit values[SIBS] = '{default: 1'b0};
    values[SIB_MBIST] = 1'b1;
    write_path(values, where);
    if (path_length() != TOP_SIBS + TDR_LENGTH) begin
      $fatal(1, "ijtag: %s: path %0d with SIB_MBIST open", where, path_length());
    end
    if (int_sel !== 1'b1) $fatal(1, "ijtag: %s: o_int_sel %b", where, int_sel);
  endtask

  task automatic check_mbist_access();
    tdr_t captured;
    trst_pulse();
    scan_ir(IR_IJTAG);
    open_mbist_alone("open SIB_MBIST");

    // Write two registers, then read both back
    tdr_access(1'b1, 6'h05, 32'h1234_5678, captured, "write register 05");
    if (captured !== (tdr_t'(1) << TDR_READY)) begin
      $fatal(1, "ijtag: TDR captured %h before its first access", captured);
    end
    tdr_access(1'b1, 6'h06, 32'hcafe_f00d, captured, "write register 06");
    if (captured[TDR_DONE] !== 1'b1 || captured[TDR_TAG] !== 1'b1) begin
      $fatal(1, "ijtag: TDR captured %h after the first write", captured);
    end
    tdr_read(6'h05, 32'h1234_5678, 1'b0, "read register 05");
    tdr_read(6'h06, 32'hcafe_f00d, 1'b0, "read register 06");

    // A refused word changes nothing and reads 0
    tdr_access(1'b1, 6'h31, 32'h5555_5555, captured, "write refused word 31");
    tdr_read(6'h31, '0, 1'b1, "read refused word 31");
    $display("ijtag: register writes and reads through SIB_MBIST, tag flipped per access, passed");
  endtask

  // Scans that pass through or close SIB_MBIST issue nothing
  task automatic check_mbist_repeat();
    bit values[SIBS] = '{default: 1'b0};
    tdr_t captured;
    int unsigned requests_before = core_requests;

    // Open and close SIB_EXT and an instrument with the TDR on the path
    values[SIB_MBIST] = 1'b1;
    values[SIB_EXT]   = 1'b1;
    write_path(values, "open SIB_EXT through the TDR");
    values[SIB_INST5] = 1'b1;
    write_path(values, "open SIB_INST5 through the TDR");
    values[SIB_EXT] = 1'b0;
    write_path(values, "close SIB_EXT through the TDR");

    // Another word with the accepted tag is no access either
    tdr_scan(access_word(ref_tdr_tag, 1'b1, 6'h05, 32'hdead_beef), 1'b1, captured,
             "new word with the accepted tag");
    if (core_requests != requests_before) $fatal(1, "ijtag: a pass-through scan issued an access");
    $display("ijtag: %0d pass-through scans issued no access passed", 4);

    // Close SIB_MBIST while the TDR is on the path, with the old word and with another one
    tdr_scan(tdr_keep(), 1'b0, captured, "close SIB_MBIST keeping the TDR");
    if (path_length() != TOP_SIBS) $fatal(1, "ijtag: SIB_MBIST still open");
    open_mbist_alone("reopen SIB_MBIST");
    tdr_scan(access_word(ref_tdr_tag, 1'b1, 6'h06, 32'h0bad_0bad), 1'b0, captured,
             "close SIB_MBIST with another word");
    if (core_requests != requests_before) $fatal(1, "ijtag: closing SIB_MBIST issued an access");
    if (core_regs[5] !== 32'h1234_5678 || core_regs[6] !== 32'hcafe_f00d) begin
      $fatal(1, "ijtag: registers changed by closing scans");
    end
    open_mbist_alone("reopen SIB_MBIST for a read");
    tdr_read(6'h06, 32'hcafe_f00d, 1'b0, "read after the closing scans");
    $display("ijtag: closing SIB_MBIST with the TDR on the path issued no access passed");
  endtask

  // Enter Shift-DR with SIB_MBIST open, shift some bits, then reset the TAP
  task automatic abort_scan(input bit use_trst, input int bits, input bit tag_cell);
    cell_t path[$];
    bits_t data_in = random_bits();
    bits_t data_out;
    bit out_bit;
    int tag_position = -1;
    wait_ready();
    build_path(path);

    // Five TMS high pass Update-DR after one more shift with TDI low, so put
    // the chosen bit where that leaves the TDR's tag cell
    foreach (path[j]) begin
      if (path[j].internal && path[j].position == TDR_TAG) tag_position = j;
    end
    if (!use_trst && tag_position > 0 && bits - tag_position >= 1) begin
      data_in[bits-tag_position] = tag_cell;
    end
    clock(1'b1, 1'b0, out_bit);
    clock(1'b0, 1'b0, out_bit);
    clock(1'b0, 1'b0, out_bit);
    for (int i = 0; i < bits; i++) clock(1'b0, data_in[i], out_bit);
    if (use_trst) trst_pulse();
    else tms_reset();
    settle();
    compare_state(use_trst ? "TRST in Shift-DR" : "five TMS high in Shift-DR");
  endtask

  task automatic check_mbist_reset();
    tdr_t captured;
    int unsigned requests_before;
    int unsigned rejections_before;

    // TRST in Shift-DR: no Update-DR, so no access
    open_mbist_alone("open SIB_MBIST before TRST");
    requests_before = core_requests;
    abort_scan(1'b1, 23, 1'b0);
    if (core_requests != requests_before || ref_tdr_tag !== 1'b0)
      $fatal(1, "ijtag: TRST issued an access");
    scan_ir(IR_IJTAG);
    open_mbist_alone("open SIB_MBIST after TRST");
    tdr_access(1'b1, 6'h07, 32'h7777_0007, captured, "write after TRST");
    tdr_read(6'h07, 32'h7777_0007, 1'b0, "read after TRST");

    // Five TMS high in Shift-DR leave the tag cell as the accepted tag
    requests_before   = core_requests;
    rejections_before = ref_rejections;
    abort_scan(1'b0, 50, ref_tdr_tag);
    if (core_requests != requests_before || ref_rejections != rejections_before)
      $fatal(1, "ijtag: TMS reset with the accepted tag issued an access or a rejection");
    scan_ir(IR_IJTAG);
    open_mbist_alone("open SIB_MBIST after five TMS high");
    tdr_read(6'h05, 32'h1234_5678, 1'b0, "read after five TMS high");

    // With the tag cell flipped, the Update-DR on the way rejects the partial
    // word: a full word of shifts whose check field does not match, and a
    // scan short of a full word
    for (int n = 0; n < 2; n++) begin
      requests_before   = core_requests;
      rejections_before = ref_rejections;
      abort_scan(1'b0, (n == 0) ? 50 : 31, !ref_tdr_tag);
      if (core_requests != requests_before || ref_rejections != rejections_before + 1) begin
        $fatal(1, "ijtag: TMS reset with a flipped tag cell issued %0d accesses, %0d rejections",
               core_requests - requests_before, ref_rejections - rejections_before);
      end
      scan_ir(IR_IJTAG);
      open_mbist_alone("open SIB_MBIST after five TMS high");
    end
    $display("ijtag: five TMS high from Shift-DR passed Update-DR, and the TDR rejected the word");
    tdr_access(1'b1, 6'h08, 32'h8888_0008, captured, "write after the rejected word");
    tdr_read(6'h08, 32'h8888_0008, 1'b0, "read after the rejected word");
    $display("ijtag: TAP resets in Shift-DR with SIB_MBIST open, then clean accesses, passed");
  endtask

  task automatic check_random();
    bit values[SIBS];
    int unsigned choice;
    for (int step = 0; step < RANDOM_STEPS; step++) begin
      choice = $urandom_range(99);
      if (choice < 55) begin
        random_scan(int'($urandom_range(10)) - 4, "random scan");
      end else if (choice < 85) begin
        foreach (values[sib]) values[sib] = ($urandom_range(3) != 0);
        write_path(values, "random open");
      end else if (choice < 92) begin
        scan_ir(($urandom_range(1) != 0) ? IR_IDCODE : IR_BYPASS);
        random_scan(0, "other instruction");
        scan_ir(IR_IJTAG);
      end else if (choice < 97) begin
        tms_reset();
        scan_ir(IR_IJTAG);
      end else begin
        trst_pulse();
        scan_ir(IR_IJTAG);
      end
      foreach (open_seen[sib]) open_seen[sib] += ref_update[sib];
      check_no_fault("random");
    end
    foreach (path_seen[length])
      $display("ijtag: path of %0d cells in %0d scans", length, path_seen[length]);
    foreach (open_seen[sib]) begin
      if (open_seen[sib] == 0) $fatal(1, "ijtag: SIB %0d was never open", sib);
    end
    $display("ijtag: %0d random steps passed", RANDOM_STEPS);
  endtask

  // Corrupt one cell and wait for the parity error at the fault detection input
  task automatic expect_alarm(string what);
    int cycles = 0;
    fault_check_on = 1'b0;
    while (ijtag_parity_error_core !== 1'b1 && cycles < ALARM_WAIT) begin
      @(posedge clk);
      cycles++;
    end
    if (ijtag_parity_error_core !== 1'b1) begin
      $fatal(1, "ijtag: %s raised no parity error in %0d cycles", what, ALARM_WAIT);
    end
    $display("ijtag: %s raised the parity error after %0d core cycles", what, cycles);
  endtask

  // Run TCK for four cycles with one update cell forced to its inverse. The
  // whole vector is forced, because a force takes no variable bit select.
  logic [SIBS-1:0] forced_update;

  task automatic flip_update_cell(input int sib, input string what);
    $assertoff;
    forced_update = u_ijtag.update_r ^ (SIBS'(1) << sib);
    force u_ijtag.update_r = forced_update;
    fork
      expect_alarm(what);
      begin
        repeat (4) begin
          tck = 1'b1;
          #(TCK_HALF);
          tck = 1'b0;
          #(TCK_HALF);
        end
      end
    join
    release u_ijtag.update_r;
  endtask

  // Clear both sides after an alarm and open every SIB again
  task automatic clear_alarm(input bit values[SIBS]);
    tms_reset();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (8) @(posedge clk);
    $asserton;
    if (ijtag_parity_error_core !== 1'b0) $fatal(1, "ijtag: parity error stayed after the resets");
    fault_check_on = 1'b1;
    scan_ir(IR_IJTAG);
    write_path(values, "reopen SIB_EXT for parity");
    idle(4);
    check_no_fault("after core reset");
  endtask

  task automatic check_parity();
    bit values  [SIBS] = '{default: 1'b1};
    bit flipped;

    write_path(values, "open SIB_EXT for parity");
    write_path(values, "open every SIB for parity");
    check_no_fault("before parity");

    // Flip one update cell of each level while TCK runs
    flip_update_cell(SIB_INST3, "flipped SIB_INST3 update cell");
    clear_alarm(values);
    flip_update_cell(SIB_MBIST, "flipped SIB_MBIST update cell");
    clear_alarm(values);

    // Flip the parity flop itself
    $assertoff;
    flipped = u_ijtag.parity_r;
    force u_ijtag.parity_r = !flipped;
    fork
      expect_alarm("flipped parity flop");
      begin
        repeat (4) begin
          tck = 1'b1;
          #(TCK_HALF);
          tck = 1'b0;
          #(TCK_HALF);
        end
      end
    join
    release u_ijtag.parity_r;
    $display("ijtag: parity of the update cells into the core passed");
  endtask

  // A core reset makes the TDR report the core in reset for a while
  always @(negedge rst_n) ref_since_reset = 0;

  // A fault-free network never raises the parity error
  always @(posedge clk) begin
    if (fault_check_on && ijtag_parity_error_core === 1'b1) begin
      $fatal(1, "ijtag: parity error raised without a fault");
    end
  end

  initial begin
    #(20ms);
    $fatal(1, "ijtag: time-out");
  end

  initial begin
    process::self().srandom(SEED_IJTAG);
    if (!tb_crc8_pkg::crc8_reference_ok()) begin
      $fatal(1, "ijtag: testbench CRC differs from the CRC-8/AUTOSAR check values");
    end
    foreach (core_regs[word]) begin
      core_regs[word] = '0;
      ref_regs[word]  = '0;
    end
    tck    = 1'b0;
    tms    = 1'b1;
    tdi    = 1'b0;
    trst_n = 1'b1;
    por_n  = 1'b1;
    rst_n  = 1'b0;
    ref_reset();
    check_power_up();

    // Give TRST a falling edge, because a low level from the start does not
    // trigger the asynchronous reset of the TAP and the network
    #(1ns);
    trst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    repeat (8) @(posedge clk);
    fault_check_on = 1'b1;

    check_reset_path();
    check_open_ext();
    check_several_open();
    check_closed_hold();
    check_instruction_change();
    check_tms_reset();
    check_mbist_access();
    check_mbist_repeat();
    check_mbist_reset();
    check_random();
    check_parity();

    $display("ijtag: %0d scans, %0d register accesses, %0d words rejected by the TDR", scans,
             core_requests, ref_rejections);
    $display("ijtag: longest access %0d of %0d TCK cycles", settle_longest, SETTLE);
    $display("TEST PASSED");
    $finish;
  end

endmodule
