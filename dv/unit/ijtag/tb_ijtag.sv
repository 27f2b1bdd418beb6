// Instrument network unit testbench

module tb_ijtag;
  import sc_pkg::*;
  import sc_ijtag_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned SEED_IJTAG = 32'd1687;
  localparam real CLK_HALF = 6.25;
  localparam real TCK_HALF = 25.0;
  localparam int SIBS = int'(IJTAG_SIB_COUNT);
  localparam int PORTS = int'(IJTAG_PORT_COUNT);
  localparam int MAX_LENGTH = 16;
  localparam int MAX_SCAN = 128;
  localparam int RANDOM_STEPS = 600;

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

  // One cell of the active path: a SIB shift cell or a bit of an instrument register
  typedef struct packed {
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

  // Wires between the units, named as in sc_top
  logic core_rst_n;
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

  // TAP with its core side idle: no owner, no register traffic, no status
  sc_tap u_tap (
      .i_tck          (tck),
      .i_trst_n       (trst_n),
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
      .i_trst_n      (trst_n),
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
      .o_parity_error(ijtag_parity_error)
  );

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
  logic [MAX_LENGTH-1:0] instr_shift[PORTS];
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
    return '{instrument: 1'b0, index: sib, position: 0};
  endfunction

  function automatic cell_t instr_cell(int port, int position);
    return '{instrument: 1'b1, index: port, position: position};
  endfunction

  // List the path from TDI to TDO: each segment in table order, and an open
  // SIB's hosted segment on the TDI side of its own shift cell
  function automatic void build_path(ref cell_t path[$]);
    int frame_parent[$];
    int frame_next[$];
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
        end else begin
          frame_parent.push_back(row);
          frame_next.push_back(row + 1);
        end
      end
    end
  endfunction

  function automatic bit cell_value(cell_t target);
    if (target.instrument) return ref_instr_shift[target.index][target.position];
    return ref_shift[target.index];
  endfunction

  function automatic void set_cell(cell_t target, bit value);
    if (target.instrument) ref_instr_shift[target.index][target.position] = value;
    else ref_shift[target.index] = value;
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
      if (ref_state == TAP_CAPTURE_DR) begin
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
      end else if (ref_state == TAP_UPDATE_DR) begin
        // Decide the path from the cells before the update, then update it
        for (int sib = 0; sib < SIBS; sib++) updating[sib] = on_path(sib);
        for (int sib = 0; sib < SIBS; sib++) begin
          if (updating[sib] && ref_update[sib] && IJTAG_PORT[sib] >= 0) begin
            ref_instr_update[IJTAG_PORT[sib]] = ref_instr_shift[IJTAG_PORT[sib]];
          end
        end
        for (int sib = 0; sib < SIBS; sib++) begin
          if (updating[sib]) ref_update[sib] = ref_shift[sib];
        end
      end
    end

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
    if (ijtag_reset !== (!trst_n || ref_state == TAP_TEST_LOGIC_RESET)) begin
      $fatal(1, "ijtag: o_ijtag_reset %b in %s", ijtag_reset, ref_state.name());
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
  // call, so calling the cycle task from every scan task put 315 copies of its
  // checks into the build.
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

  // Scan the data register from Run-Test/Idle back to it, through Pause-DR after bit pause_at
  task automatic scan_dr(input int length, input bits_t data_in, output bits_t data_out,
                         input int pause_at);
    bit out_bit;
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

  // Scan the path once, loading the SIB shift cells with the given values
  // and the instrument cells with random bits
  task automatic write_path(input bit values[SIBS], input string where);
    cell_t path[$];
    bits_t data_in;
    bits_t data_out;
    build_path(path);
    foreach (path[j]) begin
      data_in[path.size()-1-j] = path[j].instrument ? bit'($urandom_range(1)) : values[path[j].index];
    end
    scan_dr(path.size(), data_in, data_out, -1);
    compare_state(where);
  endtask

  task automatic random_scan(input int extra, input string where);
    bits_t data_out;
    int length = path_length() + extra;
    if (length < 0) length = 0;
    path_seen[path_length()]++;
    scan_dr(length, random_bits(), data_out, ($urandom_range(3) == 0) ? int'($urandom_range(
            length)) : -1);
    compare_state(where);
  endtask

  function automatic void check_no_fault(string where);
    if (ijtag_parity_error_core !== 1'b0) begin
      $fatal(1, "ijtag: %s: parity error raised without a fault", where);
    end
  endfunction

  // Checks
  task automatic check_reset_path();
    bits_t data_out;
    trst_pulse();
    scan_ir(IR_IJTAG);
    if (path_length() != 1) $fatal(1, "ijtag: reference path %0d after TRST", path_length());
    scan_dr(20, random_bits(), data_out, -1);
    compare_state("after TRST");
    if (data_out[0] !== 1'b0) $fatal(1, "ijtag: SIB_EXT captured open after TRST");
    $display("ijtag: one-bit path after TRST passed");
  endtask

  task automatic check_open_ext();
    bit values[SIBS] = '{default: 1'b0};
    bits_t data_out;
    values[SIB_EXT] = 1'b1;
    write_path(values, "open SIB_EXT");
    if (path_length() != 1 + PORTS) $fatal(1, "ijtag: path %0d with SIB_EXT open", path_length());
    scan_dr(1 + PORTS + 12, random_bits(), data_out, 4);
    compare_state("scan through SIB_EXT");
    if (data_out[PORTS:0] !== 9'h001) $fatal(1, "ijtag: capture %h through SIB_EXT", data_out[PORTS:0]);
    $display("ijtag: SIB_EXT open, %0d-bit path passed", 1 + PORTS);
  endtask

  task automatic check_several_open();
    bit values[SIBS] = '{default: 1'b0};
    logic [PORTS-1:0] expected_sel = 8'b1001_1010;
    int expected_length = 1 + PORTS;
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
    open_length = 1 + PORTS;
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
    foreach (path_seen[length]) $display("ijtag: path of %0d cells in %0d scans", length,
                                         path_seen[length]);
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

  task automatic check_parity();
    bit values[SIBS] = '{default: 1'b1};
    bit flipped;

    write_path(values, "open SIB_EXT for parity");
    write_path(values, "open every SIB for parity");
    check_no_fault("before parity");

    // Flip one update cell while TCK runs
    $assertoff;
    flipped = u_ijtag.update_r[SIB_INST3];
    force u_ijtag.update_r[SIB_INST3] = !flipped;
    fork
      expect_alarm("flipped SIB_INST3 update cell");
      begin
        repeat (4) begin
          tck = 1'b1;
          #(TCK_HALF);
          tck = 1'b0;
          #(TCK_HALF);
        end
      end
    join
    release u_ijtag.update_r[SIB_INST3];

    // Clear both sides, then flip the parity flop itself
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
    tck    = 1'b0;
    tms    = 1'b1;
    tdi    = 1'b0;
    trst_n = 1'b1;
    rst_n  = 1'b0;
    ref_reset();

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
    check_random();
    check_parity();

    $display("ijtag: %0d scans", scans);
    $display("TEST PASSED");
    $finish;
  end

endmodule
