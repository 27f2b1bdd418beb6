// Instrument network assertions under random TAP traffic

module tb_ijtag_sva;
  import sc_pkg::*;
  import sc_ijtag_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned OPERATIONS = 6000;
  localparam int unsigned MAX_SCAN = 48;

  logic tck = 1'b0;
  logic trst_n = 1'b0;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic [IJTAG_PORT_COUNT-1:0] port_so = '0;
  logic [IJTAG_INT_COUNT-1:0] int_so = '0;
  logic done = 1'b0;

  // TAP and network, wired as in sc_top
  logic tdo;
  logic tdo_en;
  logic bsr_capture;
  logic bsr_shift;
  logic bsr_update;
  logic bsr_extest;
  logic tap_reset;
  logic ijtag_select;
  logic ijtag_capture;
  logic ijtag_shift;
  logic ijtag_update;
  logic ijtag_tdo;
  logic nib_valid;
  nibble_t nib_data;
  logic req_valid;
  reg_req_t req;
  logic [IJTAG_PORT_COUNT-1:0] port_sel;
  logic [IJTAG_PORT_COUNT-1:0] port_si;
  logic [IJTAG_INT_COUNT-1:0] int_sel;
  logic [IJTAG_INT_COUNT-1:0] int_si;
  logic [IJTAG_INT_COUNT-1:0] ints_seen = '0;
  logic parity_error;
  logic [IJTAG_SIB_COUNT-1:0] capture_en;
  logic [IJTAG_SIB_COUNT-1:0] shift_en;
  logic [IJTAG_SIB_COUNT-1:0] update_en;
  logic [IJTAG_PORT_COUNT-1:0] ports_seen = '0;
  int unsigned trst_in_shift = 0;

  initial forever #25 tck = ~tck;

  // The power-on reset enters the TAP domain as TRST does, so TRST alone
  // stands for both here
  sc_tap u_tap (
      .i_tck          (tck),
      .i_trst_n       (trst_n),
      .i_tms          (tms),
      .i_tdi          (tdi),
      .o_tdo          (tdo),
      .o_tdo_en       (tdo_en),
      .o_bsr_capture  (bsr_capture),
      .o_bsr_shift    (bsr_shift),
      .o_bsr_update   (bsr_update),
      .o_bsr_extest   (bsr_extest),
      .i_bsr_tdo      (1'b0),
      .o_tap_reset    (tap_reset),
      .o_ijtag_select (ijtag_select),
      .o_ijtag_capture(ijtag_capture),
      .o_ijtag_shift  (ijtag_shift),
      .o_ijtag_update (ijtag_update),
      .i_ijtag_tdo    (ijtag_tdo),
      .i_core_reset   (1'b0),
      .i_owned        (1'b0),
      .o_nib_valid    (nib_valid),
      .o_nib_data     (nib_data),
      .i_nib_ready    (1'b1),
      .o_req_valid    (req_valid),
      .o_req          (req),
      .i_req_ready    (1'b0),
      .i_rsp_valid    (1'b0),
      .i_rsp          ('0),
      .i_snap_valid   (1'b0),
      .i_snap         ('0)
  );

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
      .o_port_sel    (port_sel),
      .o_port_si     (port_si),
      .i_port_so     (port_so),
      .o_int_sel     (int_sel),
      .o_int_si      (int_si),
      .i_int_so      (int_so),
      .o_parity_error(parity_error)
  );

  // Collect the enables inside the SIBs
  for (genvar sib = 0; sib < IJTAG_SIB_COUNT; sib++) begin : g_sib
    assign capture_en[sib] = u_ijtag.g_sib[sib].u_sib.capture_en;
    assign shift_en[sib]   = u_ijtag.g_sib[sib].u_sib.shift_en;
    assign update_en[sib]  = u_ijtag.g_sib[sib].u_sib.update_en;
  end

  sc_ijtag_sva u_sva (
      .i_tck         (tck),
      .i_trst_n      (trst_n),
      .i_tms         (tms),
      .i_tdi         (tdi),
      .i_tap_reset   (tap_reset),
      .i_capture     (ijtag_capture),
      .i_shift       (ijtag_shift),
      .i_update      (ijtag_update),
      .i_port_sel    (port_sel),
      .i_int_sel     (int_sel),
      .i_shift_cells (u_ijtag.shift_r),
      .i_update_cells(u_ijtag.update_r),
      .i_capture_en  (capture_en),
      .i_shift_en    (shift_en),
      .i_update_en   (update_en),
      .i_parity_error(parity_error)
  );

  // Drive one TCK cycle
  task automatic step(input logic tms_value, input logic tdi_value);
    @(negedge tck);
    tms = tms_value;
    tdi = tdi_value;
    port_so = IJTAG_PORT_COUNT'($urandom);
    int_so = IJTAG_INT_COUNT'($urandom);
  endtask

  // Load an instruction from Run-Test/Idle
  task automatic ir_scan(input logic [IR_WIDTH-1:0] code);
    step(1'b1, 1'b0);
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);
    step(1'b0, 1'b0);
    for (int bit_index = 0; bit_index < IR_WIDTH; bit_index++) begin
      step(bit_index == IR_WIDTH - 1, code[bit_index]);
    end
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);
  endtask

  // Scan the data register from Run-Test/Idle, with pauses now and then
  task automatic dr_scan(input int unsigned bits, input int unsigned ones_percent);
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);
    step(1'b0, 1'b0);
    for (int unsigned bit_index = 0; bit_index < bits; bit_index++) begin
      step(bit_index == bits - 1, $urandom_range(99) < ones_percent);
      if ((bit_index != bits - 1) && ($urandom_range(19) == 0)) begin
        step(1'b1, 1'b0);
        step(1'b0, 1'b0);
        step(1'b1, 1'b0);
        step(1'b0, 1'b0);
      end
    end
    step(1'b1, 1'b0);
    step(1'b0, 1'b0);
  endtask

  // Pulse TRST at a time unrelated to TCK
  task automatic trst_pulse();
    #($urandom_range(49, 1));
    trst_n = 1'b0;
    #($urandom_range(120, 5));
    trst_n = 1'b1;
  endtask

  // Count the cases that the properties must meet
  always @(posedge tck) begin
    if (trst_n) begin
      ports_seen <= ports_seen | port_sel;
      ints_seen  <= ints_seen | int_sel;
    end
  end

  always @(negedge trst_n) begin
    if (u_sva.state == TAP_SHIFT_DR && u_ijtag.update_r != '0) begin
      trst_in_shift <= trst_in_shift + 1;
    end
  end

  initial begin
    #60 trst_n = 1'b1;
    step(1'b0, 1'b0);
    for (int unsigned operation = 0; operation < OPERATIONS; operation++) begin
      unique case ($urandom_range(
          15
      ))
        0, 1, 2: ir_scan(($urandom_range(3) == 0) ? IR_WIDTH'($urandom) : IR_IJTAG);
        3: begin
          // Leave Shift-DR for Test-Logic-Reset by TMS, through Update-DR
          step(1'b1, 1'b0);
          step(1'b0, 1'b0);
          step(1'b0, 1'b0);
          repeat ($urandom_range(6)) step(1'b0, 1'($urandom));
          repeat (5) step(1'b1, 1'b0);
          step(1'b0, 1'b0);
        end
        4: begin
          // TRST in Shift-DR
          step(1'b1, 1'b0);
          step(1'b0, 1'b0);
          step(1'b0, 1'b0);
          fork
            repeat ($urandom_range(8, 2)) step(1'b0, 1'($urandom));
            trst_pulse();
          join
          step(1'b0, 1'b0);
        end
        5: begin
          // Wander the controller, then return to Run-Test/Idle
          repeat ($urandom_range(12, 1)) step(1'($urandom), 1'($urandom));
          repeat (5) step(1'b1, 1'b0);
          step(1'b0, 1'b0);
        end
        6, 7: dr_scan(1, 80);
        8, 9: dr_scan(IJTAG_SIB_COUNT, 30);
        default: dr_scan($urandom_range(MAX_SCAN, 1), 40);
      endcase
    end
    repeat (4) step(1'b0, 1'b0);
    done = 1'b1;

    // Every property must have been exercised
    $display(
        "tb_ijtag_sva: %0d port updates, %0d internal segment updates, %0d path changes, %0d enables with SIBs off the path, %0d enables with an internal segment closed, %0d IJTAG-less scans with SIBs open, %0d TRST in Shift-DR, ports selected %b, internal segments %b",
        u_sva.hits_port_update, u_sva.hits_int_update, u_sva.hits_length_change,
        u_sva.hits_held_off_path, u_sva.hits_int_closed, u_sva.hits_other_instruction,
        trst_in_shift, ports_seen, ints_seen);
    if ((u_sva.hits_port_update == 0) || (u_sva.hits_length_change == 0) ||
        (u_sva.hits_held_off_path == 0) || (u_sva.hits_other_instruction == 0) ||
        (u_sva.hits_int_update == 0) || (u_sva.hits_int_closed == 0) ||
        (trst_in_shift == 0) || (ports_seen != '1) || (ints_seen != '1)) begin
      $error("tb_ijtag_sva: a property was never exercised");
      $finish;
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
