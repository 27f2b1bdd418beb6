// IEEE 1149.1 TAP controller and data registers

module sc_tap
  import sc_pkg::*;
#(
    parameter logic [31:0] IDCODE_VALUE = IDCODE_DEFAULT
) (
    input  logic i_tck,
    input  logic i_trst_n,
    input  logic i_tms,
    input  logic i_tdi,
    output logic o_tdo,
    output logic o_tdo_en,

    // Boundary-scan register control
    output logic o_bsr_capture,
    output logic o_bsr_shift,
    output logic o_bsr_update,
    output logic o_bsr_extest,
    input  logic i_bsr_tdo,

    // High in Test-Logic-Reset and during TRST or the power-on reset, registered
    output logic o_tap_reset,

    // Instrument network as the IJTAG data register
    output logic o_ijtag_select,
    output logic o_ijtag_capture,
    output logic o_ijtag_shift,
    output logic o_ijtag_update,
    input  logic i_ijtag_tdo,

    // Core state, synchronized into TCK
    input logic i_core_reset,
    input logic i_owned,

    // Nibbles to the TCK-to-core FIFO
    output logic    o_nib_valid,
    output nibble_t o_nib_data,
    input  logic    i_nib_ready,

    // Register access request and response
    output logic     o_req_valid,
    output reg_req_t o_req,
    input  logic     i_req_ready,
    input  logic     i_rsp_valid,
    input  reg_rsp_t i_rsp,

    // Status snapshot
    input logic    i_snap_valid,
    input status_t i_snap
);

  localparam int unsigned DR_WIDTH = STATUS_DR_WIDTH;

  // The crossings resume a few TCK cycles after the core reset indication
  // falls, once the core has realigned. Report the core as ready only after
  // the indication has been low for READY_DELAY cycles, so a tester that
  // waits for the ready bit never meets a crossing that is still realigning.
  localparam int unsigned READY_DELAY = 8;
  localparam int unsigned READY_COUNT_WIDTH = $clog2(READY_DELAY + 1);
  localparam logic [READY_COUNT_WIDTH-1:0] READY_LAST = READY_COUNT_WIDTH'(READY_DELAY);
  localparam int unsigned IDCODE_DR_WIDTH = 32;
  localparam int unsigned DATA_WIDTH = 32;
  localparam int unsigned NIBBLE_COUNT_WIDTH = $clog2(CWDATA_DR_WIDTH);
  localparam logic [NIBBLE_COUNT_WIDTH-1:0] NIBBLE_LAST = NIBBLE_COUNT_WIDTH'(CWDATA_DR_WIDTH - 1);

  // Access register fields
  localparam int unsigned ACCESS_ADDR_LSB = DATA_WIDTH;
  localparam int unsigned ACCESS_WRITE_BIT = ACCESS_ADDR_LSB + REG_ADDR_WIDTH;
  localparam int unsigned ACCESS_SKIP_BIT = ACCESS_WRITE_BIT + 1;

  // Selected data register
  typedef enum logic [2:0] {
    DR_BYPASS = 3'd0,
    DR_BSR    = 3'd1,
    DR_IDCODE = 3'd2,
    DR_CWDATA = 3'd3,
    DR_ACCESS = 3'd4,
    DR_STATUS = 3'd5,
    DR_IJTAG  = 3'd6
  } dr_select_e;

  typedef struct packed {
    logic [1:0] zero;
    logic       dropped;
    logic       core_ready;
    logic       error;
    logic       done;
  } access_flags_t;

  typedef struct packed {
    logic fifo_full;
    logic overrun;
    logic owned;
    logic core_ready;
  } cwdata_flags_t;

  // Every flop here is reset asynchronously by TRST or the power-on reset,
  // the exception that IEEE 1149.1 makes to the synchronous reset rule of the
  // house style.

  // Controller
  tap_state_e                             state_r;
  tap_state_e                             state_nxt;
  logic                                   tap_reset_r;
  logic                                   in_reset;
  logic                                   reset_next;
  logic                                   in_capture_dr;
  logic                                   in_shift_dr;
  logic                                   in_update_dr;

  // Core readiness
  logic          [ READY_COUNT_WIDTH-1:0] ready_count_r;
  logic          [ READY_COUNT_WIDTH-1:0] ready_count_nxt;
  logic                                   core_ready;

  // Instruction
  logic          [          IR_WIDTH-1:0] ir_r;
  logic          [          IR_WIDTH-1:0] ir_nxt;
  logic          [          IR_WIDTH-1:0] ir_shift_r;
  logic          [          IR_WIDTH-1:0] ir_shift_nxt;
  dr_select_e                             dr_select;

  // Data registers
  logic          [          DR_WIDTH-1:0] dr_r;
  logic          [          DR_WIDTH-1:0] dr_nxt;
  logic          [          DR_WIDTH-1:0] dr_shifted;
  logic                                   bypass_r;
  logic                                   bypass_nxt;

  // Compressed data
  logic          [NIBBLE_COUNT_WIDTH-1:0] nibble_count_r;
  logic          [NIBBLE_COUNT_WIDTH-1:0] nibble_count_nxt;
  logic                                   nibble_valid_r;
  logic                                   nibble_valid_nxt;
  nibble_t                                nibble_data_r;
  nibble_t                                nibble_data_nxt;
  logic                                   overrun_r;
  logic                                   overrun_nxt;
  logic                                   nibble_open;
  logic                                   nibble_drop;
  cwdata_flags_t                          cwdata_flags;

  // Register access
  logic                                   awaiting_r;
  logic                                   awaiting_nxt;
  logic                                   done_r;
  logic                                   done_nxt;
  logic                                   error_r;
  logic                                   error_nxt;
  logic                                   dropped_r;
  logic                                   dropped_nxt;
  logic          [        DATA_WIDTH-1:0] rdata_r;
  logic          [        DATA_WIDTH-1:0] rdata_nxt;
  logic                                   access_wanted;
  logic                                   access_issue;
  logic                                   access_drop;
  logic                                   rsp_take;
  access_flags_t                          access_flags;

  // Status snapshot
  status_t                                snap_r;
  status_t                                snap_nxt;

  // Test data out
  logic                                   tdo_r;
  logic                                   tdo_nxt;
  logic                                   tdo_en_r;
  logic                                   tdo_en_nxt;

  // Step the controller
  always_comb begin
    unique case (state_r)
      TAP_TEST_LOGIC_RESET: state_nxt = i_tms ? TAP_TEST_LOGIC_RESET : TAP_RUN_IDLE;
      TAP_RUN_IDLE:         state_nxt = i_tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_DR:        state_nxt = i_tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       state_nxt = i_tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         state_nxt = i_tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         state_nxt = i_tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         state_nxt = i_tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         state_nxt = i_tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        state_nxt = i_tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
      TAP_SELECT_IR:        state_nxt = i_tms ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       state_nxt = i_tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         state_nxt = i_tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         state_nxt = i_tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         state_nxt = i_tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         state_nxt = i_tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        state_nxt = i_tms ? TAP_SELECT_DR : TAP_RUN_IDLE;
    endcase
  end

  assign in_reset      = (state_r == TAP_TEST_LOGIC_RESET);
  assign reset_next    = (state_nxt == TAP_TEST_LOGIC_RESET);
  assign in_capture_dr = (state_r == TAP_CAPTURE_DR);
  assign in_shift_dr   = (state_r == TAP_SHIFT_DR);
  assign in_update_dr  = (state_r == TAP_UPDATE_DR);

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      state_r     <= TAP_TEST_LOGIC_RESET;
      tap_reset_r <= 1'b1;
    end else begin
      state_r     <= state_nxt;
      tap_reset_r <= reset_next;
    end
  end

  assign o_tap_reset = tap_reset_r;

  // Count TCK cycles since the core left reset
  always_comb begin
    ready_count_nxt = ready_count_r;
    if (i_core_reset) begin
      ready_count_nxt = '0;
    end else if (ready_count_r != READY_LAST) begin
      ready_count_nxt = ready_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      ready_count_r <= '0;
    end else begin
      ready_count_r <= ready_count_nxt;
    end
  end

  // Drop readiness in the same cycle the indication rises
  assign core_ready = (ready_count_r == READY_LAST) && !i_core_reset;

  // Shift the instruction
  always_comb begin
    ir_shift_nxt = ir_shift_r;
    if (state_r == TAP_CAPTURE_IR) begin
      ir_shift_nxt = IR_CAPTURE;
    end else if (state_r == TAP_SHIFT_IR) begin
      ir_shift_nxt = {i_tdi, ir_shift_r[IR_WIDTH-1:1]};
    end
  end

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      ir_shift_r <= '0;
    end else begin
      ir_shift_r <= ir_shift_nxt;
    end
  end

  // Update the instruction on the falling edge in Update-IR, as IEEE 1149.1
  // requires; Test-Logic-Reset loads IDCODE on its falling edge
  always_comb begin
    ir_nxt = ir_r;
    if (state_r == TAP_UPDATE_IR) begin
      ir_nxt = ir_shift_r;
    end else if (state_r == TAP_TEST_LOGIC_RESET) begin
      ir_nxt = IR_IDCODE;
    end
  end

  always_ff @(negedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      ir_r <= IR_IDCODE;
    end else begin
      ir_r <= ir_nxt;
    end
  end

  // Decode the instruction; unknown codes select BYPASS
  always_comb begin
    case (ir_r)
      IR_EXTEST, IR_SAMPLE_PRELOAD: dr_select = DR_BSR;
      IR_IDCODE:                    dr_select = DR_IDCODE;
      IR_CWDATA:                    dr_select = DR_CWDATA;
      IR_CONFIG, IR_LBIST:          dr_select = DR_ACCESS;
      IR_STATUS:                    dr_select = DR_STATUS;
      IR_IJTAG:                     dr_select = DR_IJTAG;
      default:                      dr_select = DR_BYPASS;
    endcase
  end

  // Drive the boundary-scan register
  assign o_bsr_capture = (dr_select == DR_BSR) && in_capture_dr;
  assign o_bsr_shift   = (dr_select == DR_BSR) && in_shift_dr;
  assign o_bsr_update  = (dr_select == DR_BSR) && in_update_dr;
  assign o_bsr_extest  = (ir_r == IR_EXTEST);

  // Insert TDI at the top bit of the selected length
  always_comb begin
    dr_shifted = {i_tdi, dr_r[DR_WIDTH-1:1]};
    unique case (dr_select)
      DR_IDCODE: dr_shifted[IDCODE_DR_WIDTH-1] = i_tdi;
      DR_CWDATA: dr_shifted[CWDATA_DR_WIDTH-1] = i_tdi;
      DR_ACCESS: dr_shifted[REG_DR_WIDTH-1] = i_tdi;
      DR_BYPASS, DR_BSR, DR_STATUS, DR_IJTAG: ;
    endcase
  end

  // Drive the instrument network. The instruction changes on the falling edge
  // in Test-Logic-Reset, so the select is also cut by the reset flag to keep
  // every SIB off the path while the network is reset.
  assign o_ijtag_select = (dr_select == DR_IJTAG) && !tap_reset_r;
  assign o_ijtag_capture = o_ijtag_select && in_capture_dr;
  assign o_ijtag_shift = o_ijtag_select && in_shift_dr;
  assign o_ijtag_update = o_ijtag_select && in_update_dr;

  // Collect the capture values
  assign cwdata_flags = '{
          fifo_full: !i_nib_ready,
          overrun: overrun_r,
          owned: i_owned,
          core_ready: core_ready
      };

  assign access_flags = '{
          zero: 2'b00,
          dropped: dropped_r,
          core_ready: core_ready,
          error: error_r,
          done: done_r
      };

  // Capture and shift the data registers
  always_comb begin
    dr_nxt     = dr_r;
    bypass_nxt = bypass_r;
    if (in_capture_dr) begin
      unique case (dr_select)
        DR_BYPASS: bypass_nxt = 1'b0;
        DR_IDCODE: dr_nxt[IDCODE_DR_WIDTH-1:0] = IDCODE_VALUE;
        DR_CWDATA: dr_nxt[CWDATA_DR_WIDTH-1:0] = cwdata_flags;
        DR_ACCESS: dr_nxt[REG_DR_WIDTH-1:0] = {2'b00, access_flags, rdata_r};
        DR_STATUS: dr_nxt = core_ready ? snap_r : '0;
        DR_BSR, DR_IJTAG: ;
      endcase
    end else if (in_shift_dr) begin
      dr_nxt     = dr_shifted;
      bypass_nxt = i_tdi;
    end
  end

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      dr_r     <= '0;
      bypass_r <= 1'b0;
    end else begin
      dr_r     <= dr_nxt;
      bypass_r <= bypass_nxt;
    end
  end

  // Pack CWDATA nibbles; the count restarts whenever Shift-DR is left
  assign nibble_open = in_shift_dr && (dr_select == DR_CWDATA);
  assign o_nib_valid = nibble_valid_r && i_owned && core_ready;
  assign o_nib_data  = nibble_data_r;
  assign nibble_drop = nibble_valid_r && !(o_nib_valid && i_nib_ready);

  always_comb begin
    nibble_count_nxt = '0;
    nibble_valid_nxt = 1'b0;
    nibble_data_nxt  = nibble_data_r;
    overrun_nxt      = overrun_r;
    if (nibble_open) begin
      nibble_count_nxt = nibble_count_r + 1'b1;
      if (nibble_count_r == NIBBLE_LAST) begin
        nibble_valid_nxt = 1'b1;
        nibble_data_nxt  = dr_shifted[CWDATA_DR_WIDTH-1:0];
      end
    end
    if (nibble_drop) begin
      overrun_nxt = 1'b1;
    end else if (in_capture_dr && (dr_select == DR_CWDATA)) begin
      overrun_nxt = 1'b0;
    end
    if (reset_next) begin
      overrun_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      nibble_count_r <= '0;
      nibble_valid_r <= 1'b0;
      nibble_data_r  <= '0;
      overrun_r      <= 1'b0;
    end else begin
      nibble_count_r <= nibble_count_nxt;
      nibble_valid_r <= nibble_valid_nxt;
      nibble_data_r  <= nibble_data_nxt;
      overrun_r      <= overrun_nxt;
    end
  end

  // Issue a register access at Update-DR unless bit 39 is set
  assign access_wanted = in_update_dr && (dr_select == DR_ACCESS) && !dr_r[ACCESS_SKIP_BIT];
  assign o_req_valid = access_wanted && !awaiting_r && core_ready;
  assign access_issue = o_req_valid && i_req_ready;
  assign access_drop = access_wanted && !access_issue;
  assign rsp_take = i_rsp_valid && awaiting_r;

  assign o_req = '{
          target: (ir_r == IR_LBIST) ? TARGET_LBIST : TARGET_CONFIG,
          write: dr_r[ACCESS_WRITE_BIT],
          addr: dr_r[ACCESS_WRITE_BIT-1:ACCESS_ADDR_LSB],
          wdata: dr_r[DATA_WIDTH-1:0]
      };

  // Track the access in flight and its result
  always_comb begin
    awaiting_nxt = awaiting_r;
    done_nxt     = done_r;
    error_nxt    = error_r;
    dropped_nxt  = dropped_r;
    rdata_nxt    = rdata_r;
    if (access_issue) begin
      awaiting_nxt = 1'b1;
      done_nxt     = 1'b0;
    end
    if (rsp_take) begin
      awaiting_nxt = 1'b0;
      done_nxt     = 1'b1;
      error_nxt    = i_rsp.error;
      rdata_nxt    = i_rsp.rdata;
    end
    if (access_drop) begin
      dropped_nxt = 1'b1;
    end else if (in_capture_dr && (dr_select == DR_ACCESS)) begin
      dropped_nxt = 1'b0;
    end

    // A core reset loses the access in flight, so stop waiting for it
    if (i_core_reset) begin
      awaiting_nxt = 1'b0;
    end

    if (reset_next) begin
      awaiting_nxt = 1'b0;
      done_nxt     = 1'b0;
      error_nxt    = 1'b0;
      dropped_nxt  = 1'b0;
      rdata_nxt    = '0;
    end
  end

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      awaiting_r <= 1'b0;
      done_r     <= 1'b0;
      error_r    <= 1'b0;
      dropped_r  <= 1'b0;
      rdata_r    <= '0;
    end else begin
      awaiting_r <= awaiting_nxt;
      done_r     <= done_nxt;
      error_r    <= error_nxt;
      dropped_r  <= dropped_nxt;
      rdata_r    <= rdata_nxt;
    end
  end

  // Keep the latest snapshot; a core in reset shows zeros
  always_comb begin
    snap_nxt = snap_r;
    if (i_core_reset) begin
      snap_nxt = '0;
    end else if (i_snap_valid) begin
      snap_nxt = i_snap;
    end
  end

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      snap_r <= '0;
    end else begin
      snap_r <= snap_nxt;
    end
  end

  // Select TDO for the falling edge
  always_comb begin
    tdo_nxt    = 1'b0;
    tdo_en_nxt = 1'b0;
    if (state_r == TAP_SHIFT_IR) begin
      tdo_nxt    = ir_shift_r[0];
      tdo_en_nxt = 1'b1;
    end else if (in_shift_dr) begin
      tdo_en_nxt = 1'b1;
      unique case (dr_select)
        DR_BYPASS: tdo_nxt = bypass_r;
        DR_BSR:    tdo_nxt = i_bsr_tdo;
        DR_IJTAG:  tdo_nxt = i_ijtag_tdo;
        DR_IDCODE, DR_CWDATA, DR_ACCESS, DR_STATUS: tdo_nxt = dr_r[0];
      endcase
    end
  end

  always_ff @(negedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      tdo_r    <= 1'b0;
      tdo_en_r <= 1'b0;
    end else begin
      tdo_r    <= tdo_nxt;
      tdo_en_r <= tdo_en_nxt;
    end
  end

  assign o_tdo    = tdo_r;
  assign o_tdo_en = tdo_en_r;

  // Assertions
`ifndef SYNTHESIS
  bit checked_r;

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      checked_r <= 1'b0;
    end else begin
      checked_r <= 1'b1;
    end
  end

  property p_reset_flag;
    @(posedge i_tck) disable iff (!checked_r) o_tap_reset == in_reset;
  endproperty
  a_reset_flag :
  assert property (p_reset_flag);

  property p_five_tms_high;
    @(posedge i_tck) disable iff (!checked_r) i_tms && $past(
        i_tms, 1
    ) && $past(
        i_tms, 2
    ) && $past(
        i_tms, 3
    ) && $past(
        i_tms, 4
    ) |=> in_reset;
  endproperty
  a_five_tms_high :
  assert property (p_five_tms_high);

  property p_idcode_in_reset;
    @(posedge i_tck) disable iff (!checked_r) in_reset |-> (ir_r == IR_IDCODE);
  endproperty
  a_idcode_in_reset :
  assert property (p_idcode_in_reset);

  property p_req_only_in_update;
    @(posedge i_tck) disable iff (!checked_r) o_req_valid |-> in_update_dr && !awaiting_r;
  endproperty
  a_req_only_in_update :
  assert property (p_req_only_in_update);

  property p_nibble_pulse;
    @(posedge i_tck) disable iff (!checked_r) nibble_valid_r |=> !nibble_valid_r;
  endproperty
  a_nibble_pulse :
  assert property (p_nibble_pulse);

  property p_no_nibble_in_core_reset;
    @(posedge i_tck) disable iff (!checked_r) i_core_reset |-> !o_nib_valid && !o_req_valid;
  endproperty
  a_no_nibble_in_core_reset :
  assert property (p_no_nibble_in_core_reset);

  property p_bsr_exclusive;
    @(posedge i_tck) disable iff (!checked_r) $onehot0(
        {o_bsr_capture, o_bsr_shift, o_bsr_update}
    );
  endproperty
  a_bsr_exclusive :
  assert property (p_bsr_exclusive);

  property p_ijtag_exclusive;
    @(posedge i_tck) disable iff (!checked_r) $onehot0(
        {o_ijtag_capture, o_ijtag_shift, o_ijtag_update}
    );
  endproperty
  a_ijtag_exclusive :
  assert property (p_ijtag_exclusive);

  property p_ijtag_only_with_instruction;
    @(posedge i_tck) disable iff (!checked_r) o_ijtag_select |-> (ir_r == IR_IJTAG) && !in_reset;
  endproperty
  a_ijtag_only_with_instruction :
  assert property (p_ijtag_only_with_instruction);
`endif

endmodule
