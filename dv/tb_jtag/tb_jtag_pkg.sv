// TAP testbench package

package tb_jtag_pkg;

  import sc_pkg::*;

  // TAP reference model
  import "DPI-C" function void sc_tap_model_init(input int idcode);
  import "DPI-C" function void sc_tap_model_trst();
  import "DPI-C" function void sc_tap_model_rise(
    input int tms,
    input int tdi
  );
  import "DPI-C" function void sc_tap_model_fall(input int bsr_tdo);
  import "DPI-C" function int sc_tap_model_expect();
  import "DPI-C" function int sc_tap_model_state();
  import "DPI-C" function int sc_tap_model_ir();
  import "DPI-C" function int sc_tap_model_dr_select();
  import "DPI-C" function int sc_tap_model_dr_length();
  import "DPI-C" function void sc_tap_model_set_capture(
    input bit [STATUS_DR_WIDTH-1:0] value,
    input bit [STATUS_DR_WIDTH-1:0] care
  );
  import "DPI-C" function int sc_tap_model_next_state(
    input int state,
    input int tms
  );

  import "DPI-C" function int sc_tap_model_ijtag_expect();
  import "DPI-C" function int sc_tap_model_ijtag_si(input int tdi);

  // Network model and PDL retargeter
  import "DPI-C" function int sc_ijtag_model_load(input string cases_dir);
  import "DPI-C" function int sc_ijtag_model_tdr_length(input int port);
  import "DPI-C" function int sc_ijtag_model_tdr_update(
    input int port,
    input int word
  );
  import "DPI-C" function int sc_ijtag_model_tdr_count(input int port);
  import "DPI-C" function int sc_ijtag_model_sib_update(input int sib);
  import "DPI-C" function int sc_ijtag_rt_open(input string pdl_path);
  import "DPI-C" function int sc_ijtag_rt_open_random(
    input int seed,
    input int groups
  );
  import "DPI-C" function int sc_ijtag_rt_next();
  import "DPI-C" function int sc_ijtag_rt_value();
  import "DPI-C" function int sc_ijtag_rt_length();
  import "DPI-C" function int sc_ijtag_rt_abort_bit();
  import "DPI-C" function int sc_ijtag_rt_tdi(input int bit_index);
  import "DPI-C" function int sc_ijtag_rt_expect(input int bit_index);
  import "DPI-C" function int sc_ijtag_rt_care(input int bit_index);
  import "DPI-C" function string sc_ijtag_rt_message();
  import "DPI-C" function int sc_ijtag_rt_line();
  import "DPI-C" function int sc_ijtag_rt_scans();
  import "DPI-C" function int sc_ijtag_rt_reads();

  // Expectation word of the model
  localparam int EXP_TDO = 'h01;
  localparam int EXP_TDO_EN = 'h02;
  localparam int EXP_TDO_KNOWN = 'h04;
  localparam int EXP_BSR_CAPTURE = 'h08;
  localparam int EXP_BSR_SHIFT = 'h10;
  localparam int EXP_BSR_UPDATE = 'h20;
  localparam int EXP_BSR_EXTEST = 'h40;

  // Network pin expectation of the model, above one select bit per port
  localparam int EXP_IJTAG_CAPTURE = 'h100;
  localparam int EXP_IJTAG_SHIFT = 'h200;
  localparam int EXP_IJTAG_UPDATE = 'h400;
  localparam int EXP_IJTAG_RESET = 'h800;

  // Retargeter operations
  localparam int RT_END = 0;
  localparam int RT_IR = 1;
  localparam int RT_DR = 2;
  localparam int RT_TMS_RESET = 3;
  localparam int RT_TRST = 4;
  localparam int RT_DR_TRST = 5;
  localparam int RT_DR_TMS_RESET = 6;
  localparam int RT_OTHER_DR = 7;
  localparam int RT_FLIP_UPDATE = 8;
  localparam int RT_CHECK = 9;
  localparam int RT_MESSAGE = 10;

  // Instrument register lengths, as in dv/tests/cases/instruments.txt
  localparam int IJTAG_TDR_LENGTH[sc_ijtag_pkg::IJTAG_PORT_COUNT] = '{1, 3, 7, 12, 16, 24, 33, 40};
  localparam string IJTAG_CASES = "dv/tests/cases";
  localparam int IJTAG_RANDOM_SEED = 1687;
  localparam int IJTAG_RANDOM_GROUPS = 300;

  // Core clock cycles from a flipped update cell to o_fault
  localparam int PARITY_ALARM_LIMIT = 8;

  // Clocks, in ns: TCK just under 20 MHz, not a multiple of the core period
  localparam realtime CLK_PERIOD = 12.5;
  localparam realtime TCK_PERIOD = 51.7;

  // Test sizes and seeds
  localparam int BSR_CELLS = 24;
  localparam int BSR_INPUT_CELLS = 12;
  localparam int POLL_LIMIT = 8;
  localparam int RESUME_PREAMBLE = 12;
  localparam int WALK_CYCLES = 4000;
  localparam int unsigned WALK_SEED = 32'h0000_1149;
  localparam int unsigned DATA_SEED = 32'h5c1a_cca0;
  localparam logic [31:0] CAPTURE_RESET = 32'h0000_0144;

  // Access register fields
  localparam int ACC_DONE = 32;
  localparam int ACC_ERROR = 33;
  localparam int ACC_READY = 34;
  localparam int ACC_DROPPED = 35;
  localparam int ACC_WRITE = 38;
  localparam int ACC_NO_ACCESS = 39;
  localparam bit [REG_DR_WIDTH-1:0] NO_ACCESS = 40'h80_0000_0000;

  // CWDATA capture bits
  localparam int CW_READY = 0;
  localparam int CW_OWNED = 1;
  localparam int CW_OVERRUN = 2;
  localparam int CW_FULL = 3;

  // Wide enough for STATUS and a marker behind it
  typedef bit [255:0] dr_t;
  typedef bit [3:0] nibble_list_t[$];

  function automatic string state_name(int state);
    case (state)
      TAP_EXIT2_DR: return "Exit2-DR";
      TAP_EXIT1_DR: return "Exit1-DR";
      TAP_SHIFT_DR: return "Shift-DR";
      TAP_PAUSE_DR: return "Pause-DR";
      TAP_SELECT_IR: return "Select-IR-Scan";
      TAP_UPDATE_DR: return "Update-DR";
      TAP_CAPTURE_DR: return "Capture-DR";
      TAP_SELECT_DR: return "Select-DR-Scan";
      TAP_EXIT2_IR: return "Exit2-IR";
      TAP_EXIT1_IR: return "Exit1-IR";
      TAP_SHIFT_IR: return "Shift-IR";
      TAP_PAUSE_IR: return "Pause-IR";
      TAP_RUN_IDLE: return "Run-Test/Idle";
      TAP_UPDATE_IR: return "Update-IR";
      TAP_CAPTURE_IR: return "Capture-IR";
      default: return "Test-Logic-Reset";
    endcase
  endfunction

  // Step the CRC-16 by one bit, most significant first
  function automatic bit [15:0] crc16_step(bit [15:0] crc, bit data);
    bit feedback;
    feedback = crc[15] ^ data;
    crc = crc << 1;
    if (feedback) crc = crc ^ CRC_POLY;
    return crc;
  endfunction

  // Build a CONTROL frame carrying one MASK codeword
  function automatic nibble_list_t control_mask_frame(bit [15:0] mask);
    nibble_list_t frame;
    bit [23:0] payload;
    bit [15:0] crc;
    bit [3:0] check;
    payload = {CW_CONTROL, 4'(CTL_MASK), mask};

    // Compute the CRC over the payload in stream order
    crc = CRC_INIT;
    for (int i = 23; i >= 0; i--) crc = crc16_step(crc, payload[i]);

    // Header, length, check, payload, CRC
    check = HEADER_CHECK_SALT ^ 4'h0 ^ 4'h0 ^ 4'h6;
    frame = {NIB_CONTROL, 4'h0, 4'h0, 4'h6, check};
    for (int i = 5; i >= 0; i--) frame.push_back(payload[4*i+:4]);
    for (int i = 3; i >= 0; i--) frame.push_back(crc[4*i+:4]);
    return frame;
  endfunction

  // Build a RESUME frame with the expected capture and commit counts, protected by its CRC
  function automatic nibble_list_t resume_frame(bit [15:0] index, bit [7:0] commits);
    nibble_list_t frame;
    bit [23:0] fields;
    bit [15:0] crc;
    fields = {index, commits};
    crc = CRC_INIT;
    for (int i = 23; i >= 0; i--) crc = crc16_step(crc, fields[i]);
    frame = {NIB_RESUME};
    for (int i = 5; i >= 0; i--) frame.push_back(fields[4*i+:4]);
    for (int i = 3; i >= 0; i--) frame.push_back(crc[4*i+:4]);
    return frame;
  endfunction

  `include "tb_jtag_bfm.svh"
  `include "tb_jtag_env.svh"

endpackage
