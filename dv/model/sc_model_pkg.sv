// Reference model imports

package sc_model_pkg;

  // Events of sc_model_push_nibble
  localparam int EV_SHIFT = 'h0001;
  localparam int EV_LOAD_DONE = 'h0002;
  localparam int EV_CAPTURE = 'h0004;
  localparam int EV_LOAD_ERROR = 'h0008;
  localparam int EV_FRAME_ERROR = 'h0010;
  localparam int EV_CONTROL_COMMIT = 'h0020;
  localparam int EV_CONTROL_ERROR = 'h0040;
  localparam int EV_RESUME = 'h0080;
  localparam int EV_COMPARE = 'h0100;
  localparam int EV_MISMATCH = 'h0200;
  localparam int EV_X_LEAK = 'h0400;
  localparam int EV_DROPPED = 'h0800;
  localparam int EV_HEADER = 'h1000;

  // Fields of sc_model_status
  localparam int ST_COMPARE_DONE = 0;
  localparam int ST_FAIL = 1;
  localparam int ST_LOAD_ERROR = 2;
  localparam int ST_FRAME_ERROR = 3;
  localparam int ST_CONTROL_ERROR = 4;
  localparam int ST_RESUME_WAIT = 5;
  localparam int ST_CAPTURE_COUNT = 6;
  localparam int ST_FIRST_FAIL_INDEX = 7;
  localparam int ST_MISMATCH_COUNT = 8;
  localparam int ST_LOAD_ERROR_COUNT = 9;
  localparam int ST_FRAME_ERROR_COUNT = 10;
  localparam int ST_CONTROL_COMMIT_COUNT = 11;
  localparam int ST_CONTROL_ERROR_COUNT = 12;
  localparam int ST_MASK = 13;
  localparam int ST_X_LEAK_COUNT = 14;
  localparam int ST_COMPACTED_COUNT = 15;
  localparam int ST_CHAIN_LEN = 16;
  localparam int ST_WARMUP = 17;
  localparam int ST_IN_FRAME = 18;

  // RESUME frame length and the IDLE nibbles the tester sends before it
  localparam int RESUME_NIBBLES = 11;
  localparam int RESUME_PREAMBLE = 12;

  // Mask modes and capture results
  localparam int MODEL_MASK_HOLD = 0;
  localparam int MODEL_MASK_NEW = 1;
  localparam int MODEL_MASK_FULL = 2;
  localparam int CUT_UNKNOWN = 2;
  localparam int CUT_RIGHT_OFFSET = 1;
  localparam int CUT_OTHER_OFFSET = 37;

  // Configuration and commands
  import "DPI-C" function void sc_model_reset();
  import "DPI-C" function void sc_model_config(
    input int chain_len,
    input int warmup
  );
  import "DPI-C" function void sc_model_set_chain_length(
    input int chain,
    input int len
  );
  import "DPI-C" function void sc_model_take_path();
  import "DPI-C" function void sc_model_set_mask(input int mask);
  import "DPI-C" function void sc_model_clear();
  import "DPI-C" function void sc_model_tap_abort();
  import "DPI-C" function void sc_model_overflow();

  // Circuit under test
  import "DPI-C" function void sc_model_cut_clear();
  import "DPI-C" function void sc_model_cut_set_x(
    input int chain,
    input int cell_index
  );
  import "DPI-C" function void sc_model_cut_set_defect(
    input int chain,
    input int cell_index,
    input int stuck_value
  );
  import "DPI-C" function int sc_model_cut_is_x(
    input int chain,
    input int cell_index
  );
  import "DPI-C" function int sc_model_cut_capture(
    input int chain,
    input int cell_index,
    input int self,
    input int right,
    input int other
  );

  // Stream input
  import "DPI-C" function int sc_model_push_nibble(input int nibble);

  // Queries
  import "DPI-C" function int sc_model_status(input int field);
  import "DPI-C" function int sc_model_status_word(input int word);
  import "DPI-C" function longint sc_model_signature();
  import "DPI-C" function longint sc_model_good_signature();
  import "DPI-C" function longint sc_model_expect();
  import "DPI-C" function int sc_model_loaded(
    input int chain,
    input int cell_index
  );
  import "DPI-C" function int sc_model_dict_length(input int entry);
  import "DPI-C" function int sc_model_dict_data(input int entry);
  import "DPI-C" function int sc_model_last_outputs();

  // Stream builders
  import "DPI-C" function void sc_model_stream_clear();
  import "DPI-C" function int sc_model_stream_length();
  import "DPI-C" function int sc_model_stream_nibble(input int index);
  import "DPI-C" function void sc_model_build_idle(input int count);
  import "DPI-C" function void sc_model_build_raw(input int nibble);
  import "DPI-C" function int sc_model_build_linear(
    input int mask_mode,
    input int crc_flip
  );
  import "DPI-C" function void sc_model_build_codeword(
    input int mode,
    input int length,
    input int check_flip
  );
  import "DPI-C" function void sc_model_build_resume(
    input int index,
    input int control_count,
    input int crc_flip
  );
  import "DPI-C" function int sc_model_resume_crc(
    input int index,
    input int control_count
  );
  import "DPI-C" function int sc_model_build_control(
    input int crc_flip,
    input int check_flip
  );

  // Injection buffer
  import "DPI-C" function void sc_model_inject_clear();
  import "DPI-C" function void sc_model_inject_push(input int nibble);
  import "DPI-C" function void sc_model_inject_random(input int seed);
  import "DPI-C" function int sc_model_inject_length();
  import "DPI-C" function int sc_model_inject_nibble(input int index);
  import "DPI-C" function int sc_model_inject_crc();

  // Control codewords
  import "DPI-C" function void sc_model_ctl_clear();
  import "DPI-C" function void sc_model_ctl_mask(input int mask);
  import "DPI-C" function void sc_model_ctl_expect_lo(input int value);
  import "DPI-C" function void sc_model_ctl_expect_hi(input int value);
  import "DPI-C" function void sc_model_ctl_expect(input longint value);
  import "DPI-C" function void sc_model_ctl_misr_reset();
  import "DPI-C" function void sc_model_ctl_dict_write(
    input int entry,
    input int length,
    input int data
  );
  import "DPI-C" function void sc_model_ctl_pad();
  import "DPI-C" function void sc_model_ctl_bits(
    input int value,
    input int count
  );

  // Compressor and CODEWORD frames
  localparam int CW_STAT_DECODED_BITS = 0;
  localparam int CW_STAT_PAYLOAD_NIBBLES = 1;
  localparam int CW_STAT_STREAM_NIBBLES = 2;
  localparam int CW_STAT_FRAMES = 3;
  localparam int CW_STAT_ENTRIES = 4;
  localparam int CW_STAT_RUNS = 5;
  localparam int CW_STAT_LITERALS = 6;
  localparam int CW_STAT_PADS = 7;
  localparam int CW_STAT_DICT_WRITES = 8;
  localparam int CW_STAT_MIDLOAD_WRITES = 9;
  localparam int CW_STAT_SPANNING_RUNS = 10;
  localparam int CW_STAT_IDLES = 11;
  import "DPI-C" function void sc_model_cw_clear();
  import "DPI-C" function int sc_model_cw_add_atpg(
    input int seed,
    input int care_per_mille,
    input int fill
  );
  import "DPI-C" function int sc_model_cw_add_random(input int seed);
  import "DPI-C" function int sc_model_cw_add_injection();
  import "DPI-C" function int sc_model_cw_set_bit(
    input int index,
    input int value
  );
  import "DPI-C" function int sc_model_cw_set_mask(input int mask);
  import "DPI-C" function int sc_model_cw_bit(
    input int pattern,
    input int index
  );
  import "DPI-C" function int sc_model_cw_pattern_count();
  import "DPI-C" function void sc_model_cw_dict_reset();
  import "DPI-C" function void sc_model_cw_dict_sync();
  import "DPI-C" function int sc_model_build_cw_frames(
    input int ring_destination,
    input int mask_mode,
    input int per_frame,
    input int capture_config
  );
  import "DPI-C" function longint sc_model_cw_stat(input int field);
  import "DPI-C" function int sc_model_cw_mark(
    input int pattern,
    input int kind
  );
  import "DPI-C" function void sc_model_cw_dict_unknown();
  import "DPI-C" function int sc_model_rate_check(input int capture_config);

  // GF(2) encoder
  import "DPI-C" function void sc_model_care_clear();
  import "DPI-C" function int sc_model_care_add(
    input int chain,
    input int cell_index,
    input int value
  );
  import "DPI-C" function void sc_model_care_mask(input int mask);
  import "DPI-C" function int sc_model_care_count();
  import "DPI-C" function int sc_model_encode(input int seed);

endpackage
