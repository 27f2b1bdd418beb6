/* Reference model self-test */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sc_model_internal.h"
#include "sc_tables.h"
#include "sc_test_check.h"

/* Push the built stream into the model and return the OR of its events */
static int push_stream(void) {
  int events = 0;
  for (int i = 0; i < sc_model_stream_length(); i++) {
    events |= sc_model_push_nibble(sc_model_stream_nibble(i));
  }
  sc_model_stream_clear();
  return events;
}

static int push_nibbles(const int *nibbles, int count) {
  int events = 0;
  for (int i = 0; i < count; i++) {
    events |= sc_model_push_nibble(nibbles[i]);
  }
  return events;
}

/* Small setup: every chain of length 2, L = 2, W = 1 */
static void small_setup(int warmup) {
  sc_model_reset();
  sc_model_cut_clear();
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    sc_model_set_chain_length(c, 2);
  }
  sc_model_config(2, warmup);
  sc_model_take_path();
  sc_model_stream_clear();
}

static int zero_linear(int mask_mode, int crc_flip) {
  sc_model_inject_clear();
  for (int i = 0; i < sc_model_status(SC_ST_WARMUP) + sc_model_status(SC_ST_CHAIN_LEN); i++) {
    sc_model_inject_push(0);
  }
  CHECK_EQ(sc_model_build_linear(mask_mode, crc_flip), 0);
  return push_stream();
}

static int resume_now(void) {
  sc_model_build_idle(SC_RESUME_PREAMBLE);
  sc_model_build_resume(sc_model_status(SC_ST_CAPTURE_COUNT),
                        sc_model_status(SC_ST_CONTROL_COMMIT_COUNT), 0);
  return push_stream();
}

static void test_arithmetic(void) {
  static const uint8_t check_string[] = "123456789";
  printf("arithmetic: CRC, ring, phase shifter, MISR, compactor\n");

  CHECK_EQ(sc_crc16_bytes(check_string, 9), 0x29b1);

  CHECK_EQ(sc_ring_step(1ULL << 27, 0), (1ULL << 28) | (1ULL << 17));
  CHECK_EQ(sc_ring_step(1ULL << 63, 0), 1ULL);
  CHECK_EQ(sc_ring_step(1ULL << 43, 0), (1ULL << 44) | (1ULL << 10) | (1ULL << 60));
  CHECK_EQ(sc_ring_step(0, 0xf), 0x8888888888888888ULL);
  CHECK_EQ(sc_ring_step(1ULL << 3, 0x1), (1ULL << 4) | 0x8888ULL);

  CHECK_EQ(sc_ps_output(1ULL << 13, 0), 1);
  CHECK_EQ(sc_ps_output((1ULL << 13) | (1ULL << 19), 0), 0);
  CHECK_EQ(sc_ps_output((1ULL << 13) | (1ULL << 19) | (1ULL << 53), 0), 1);
  CHECK_EQ(sc_ps_output(1ULL << 14, 0), 0);
  CHECK_EQ(sc_ps_output(1ULL << 38, 5), 1);

  CHECK_EQ(sc_misr_step(1ULL << 63, 0), 0x1b);
  CHECK_EQ(sc_misr_step(1, 0x01), 0x3);
  CHECK_EQ(sc_misr_step(0, 0x80), 1ULL << 56);
  CHECK_EQ(sc_misr_step(0x8000000000000001ULL, 0xff), 0x0101010101010101ULL ^ 0x2 ^ 0x1b);
  CHECK_EQ(sc_misr_step(0, 0x0b), 0x1000101);

  uint8_t unload[SC_NUM_CHAINS];
  memset(unload, 0, sizeof(unload));
  unload[3] = 1;
  CHECK_EQ(sc_compact(unload), 0x07);
  unload[0] = 1;
  unload[1] = 1;
  CHECK_EQ(sc_compact(unload), 0x07 ^ 0x01 ^ 0x02);
}

static void test_cut(void) {
  printf("CUT capture function, X cells and defects\n");
  small_setup(1);
  CHECK_EQ(sc_model_cut_capture(4, 0, 1, 1, 1), 0);
  CHECK_EQ(sc_model_cut_capture(4, 0, 1, 1, 0), 1);
  CHECK_EQ(sc_model_cut_capture(4, 0, 0, 1, 1), 1);
  /* Cell 1 is the last cell, so its right neighbour reads 0 */
  CHECK_EQ(sc_model_cut_capture(4, 1, 0, 1, 1), 0);
  sc_model_set_chain_length(41, 1);
  CHECK_EQ(sc_model_cut_capture(4, 1, 0, 1, 1), 0);
  CHECK_EQ(sc_model_cut_capture(4, 0, 0, 1, 1), 1);
  sc_model_set_chain_length(5, 1);
  CHECK_EQ(sc_model_cut_capture(4, 0, 0, 1, 1), 0);
  sc_model_cut_set_defect(4, 0, 1);
  CHECK_EQ(sc_model_cut_capture(4, 0, 0, 0, 0), 1);
  sc_model_cut_set_x(6, 1);
  CHECK_EQ(sc_model_cut_is_x(6, 1), 1);
  CHECK_EQ(sc_model_cut_capture(6, 1, 0, 0, 0), SC_CUT_UNKNOWN);
  sc_model_cut_clear();
  CHECK_EQ(sc_model_cut_capture(6, 1, 0, 0, 0), 0);
}

static void test_linear(void) {
  int events;
  uint8_t zeros[32];
  printf("LINEAR frame: hand-built stream, CRC, capture, loaded cells\n");

  /* Zero injection gives zero slices, so the CRC is that of 256 zero bits */
  small_setup(1);
  memset(zeros, 0, sizeof(zeros));
  uint16_t crc = sc_crc16_bytes(zeros, 32);
  int frame[8] = {0x3, 0, 0, 0, crc >> 12, (crc >> 8) & 0xf, (crc >> 4) & 0xf, crc & 0xf};
  events = push_nibbles(frame, 8);
  CHECK(events & SC_EV_HEADER, "no header event");
  CHECK(events & SC_EV_SHIFT, "no shift event");
  CHECK(events & SC_EV_LOAD_DONE, "no load done event");
  CHECK(events & SC_EV_CAPTURE, "no capture event");
  CHECK_EQ(sc_model_status(SC_ST_CAPTURE_COUNT), 1);

  /* The builder writes the same frame */
  zero_linear(SC_MASK_HOLD, 0);
  sc_model_inject_clear();
  for (int i = 0; i < 3; i++) {
    sc_model_inject_push(0);
  }
  sc_model_build_linear(SC_MASK_HOLD, 0);
  CHECK_EQ(sc_model_stream_length(), 8);
  for (int i = 0; i < 8; i++) {
    CHECK_EQ(sc_model_stream_nibble(i), frame[i]);
  }
  sc_model_stream_clear();
  CHECK_EQ(sc_model_inject_crc(), crc);
  sc_model_inject_push(0);
  CHECK_EQ(sc_model_inject_crc(), -1);

  /* W = 5 and nibble 1 first: slices 0 and 1 follow the ring steps */
  small_setup(5);
  sc_model_inject_clear();
  sc_model_inject_push(1);
  for (int i = 0; i < 6; i++) {
    sc_model_inject_push(0);
  }
  sc_model_build_linear(SC_MASK_HOLD, 0);
  events = push_stream();
  CHECK(events & SC_EV_CAPTURE, "pattern not captured");
  uint64_t ring = sc_ring_step(0, 1);
  for (int i = 0; i < 5; i++) {
    ring = sc_ring_step(ring, 0);
  }
  uint64_t next = sc_ring_step(ring, 0);
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    CHECK_EQ(sc_model_loaded(c, 1), sc_ps_output(ring, c));
    CHECK_EQ(sc_model_loaded(c, 0), sc_ps_output(next, c));
  }
}

static void test_errors(void) {
  int events;
  printf("error paths: load, frame and control errors, resume wait\n");

  small_setup(1);
  events = zero_linear(SC_MASK_HOLD, 0x0100);
  CHECK(events & SC_EV_LOAD_ERROR, "bad CRC not a load error");
  CHECK(!(events & SC_EV_CAPTURE), "bad CRC captured");
  CHECK_EQ(sc_model_status(SC_ST_LOAD_ERROR), 1);
  CHECK_EQ(sc_model_status(SC_ST_LOAD_ERROR_COUNT), 1);
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);
  CHECK_EQ(sc_model_status(SC_ST_CAPTURE_COUNT), 0);

  /* Frames in resume wait are dropped */
  events = zero_linear(SC_MASK_HOLD, 0);
  CHECK(events & SC_EV_DROPPED, "frame not dropped");
  CHECK(!(events & (SC_EV_SHIFT | SC_EV_CAPTURE)), "dropped frame shifted");

  /* A RESUME after a single IDLE is not recognized */
  sc_model_build_raw(0x7);
  sc_model_build_idle(1);
  sc_model_build_resume(0, 0, 0);
  events = push_stream();
  CHECK(!(events & SC_EV_RESUME), "resume after one IDLE accepted");
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);

  /* A RESUME with a wrong index is a frame error */
  sc_model_build_idle(2);
  sc_model_build_resume(1, 0, 0);
  events = push_stream();
  CHECK(events & SC_EV_FRAME_ERROR, "wrong index not a frame error");
  CHECK_EQ(sc_model_status(SC_ST_FRAME_ERROR_COUNT), 1);
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);

  /* A RESUME with any single CRC bit flipped is a frame error */
  for (int b = 0; b < 16; b++) {
    int frames_before = sc_model_status(SC_ST_FRAME_ERROR_COUNT);
    sc_model_build_idle(2);
    sc_model_build_resume(0, 0, 1 << b);
    events = push_stream();
    CHECK(events & SC_EV_FRAME_ERROR, "CRC bit %d flipped not a frame error", b);
    CHECK_EQ(sc_model_status(SC_ST_FRAME_ERROR_COUNT), frames_before + 1);
    CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);
  }

  /* CRC-16 of 24 zero bits, and counts cut to their field widths */
  CHECK_EQ(sc_model_resume_crc(0, 0), 0xcc9c);
  CHECK_EQ(sc_model_resume_crc(0x10000, 0x100), 0xcc9c);

  /* RESUME with a 4-bit check nibble in place of the CRC, and all-zero fields with a zero CRC */
  int nibble_check_resume[13] = {0, 0, 0xc, 0, 0, 0, 0, 0, 0, 0x5, 0, 0, 0};
  int zero_crc[13] = {0, 0, 0xc, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  events = push_nibbles(nibble_check_resume, 13);
  CHECK(events & SC_EV_FRAME_ERROR, "RESUME with a check nibble accepted");
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);
  events = push_nibbles(zero_crc, 13);
  CHECK(events & SC_EV_FRAME_ERROR, "RESUME with a zero CRC accepted");
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);

  /* The RESUME takes exactly ten nibbles after its header */
  events = push_nibbles(zero_crc, 12);
  CHECK(!(events & (SC_EV_FRAME_ERROR | SC_EV_RESUME)), "RESUME decided before its last nibble");
  CHECK_EQ(sc_model_status(SC_ST_IN_FRAME), 1);
  events = sc_model_push_nibble(0);
  CHECK(events & SC_EV_FRAME_ERROR, "RESUME not decided at its last nibble");
  CHECK_EQ(sc_model_status(SC_ST_IN_FRAME), 0);

  /* Hand-built RESUME for index 0, count 0: CRC 16'hcc9c */
  int resume[13] = {0, 0, 0xc, 0, 0, 0, 0, 0, 0, 0xc, 0xc, 0x9, 0xc};
  events = push_nibbles(resume, 13);
  CHECK(events & SC_EV_RESUME, "resume not accepted");
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 0);
  events = zero_linear(SC_MASK_HOLD, 0);
  CHECK(events & SC_EV_CAPTURE, "no capture after resume");

  /* Builder layout: header, counts most significant nibble first, CRC bits 15:12 first */
  sc_model_build_resume(0x1234, 0x56, 0);
  CHECK_EQ(sc_model_stream_length(), SC_RESUME_NIBBLES);
  int layout[7] = {0xc, 0x1, 0x2, 0x3, 0x4, 0x5, 0x6};
  for (int i = 0; i < 7; i++) {
    CHECK_EQ(sc_model_stream_nibble(i), layout[i]);
  }
  int crc_field = 0;
  for (int i = 7; i < SC_RESUME_NIBBLES; i++) {
    crc_field = (crc_field << 4) | sc_model_stream_nibble(i);
  }
  CHECK_EQ(crc_field, sc_model_resume_crc(0x1234, 0x56));
  sc_model_stream_clear();

  /* A matching RESUME outside resume wait is a no-op */
  events = resume_now();
  CHECK(events & SC_EV_RESUME, "resume outside wait refused");
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 0);
  sc_model_build_resume(7, 0, 0);
  events = push_stream();
  CHECK(events & SC_EV_FRAME_ERROR, "wrong resume outside wait accepted");
  resume_now();

  /* Unknown header nibble */
  events = sc_model_push_nibble(0x1);
  CHECK(events & SC_EV_FRAME_ERROR, "header 1 not a frame error");
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);
  resume_now();

  /* CODEWORD headers that fail their check */
  int bad_headers[4][7] = {
      {0x9, 0x0, 0, 0, 0, 1, 0x5},
      {0x9, 0x0, 0, 0, 0, 0, 0x5},
      {0x9, 0x2, 0, 0, 0, 1, 0x6},
      {0x9, 0xc, 0, 0, 0, 1, 0x8},
  };
  for (int h = 0; h < 4; h++) {
    int frames_before = sc_model_status(SC_ST_FRAME_ERROR_COUNT);
    events = push_nibbles(bad_headers[h], 7);
    CHECK(events & SC_EV_FRAME_ERROR, "codeword header %d not a frame error", h);
    CHECK_EQ(sc_model_status(SC_ST_FRAME_ERROR_COUNT), frames_before + 1);
    resume_now();
  }

  /* CONTROL frame with a zero length */
  int empty_control[5] = {0xa, 0, 0, 0, 0x5};
  events = push_nibbles(empty_control, 5);
  CHECK(events & SC_EV_FRAME_ERROR, "empty control frame accepted");
  resume_now();
}

static void test_control(void) {
  int events;
  printf("CONTROL frame: hand-built MASK, CRC errors, codeword rules\n");
  small_setup(1);

  /* MASK 16'h1234: payload a 1 1 2 3 4, P = 6, check 5 ^ 6 = 3 */
  static const uint8_t payload[3] = {0xa1, 0x12, 0x34};
  uint16_t crc = sc_crc16_bytes(payload, 3);
  int frame[15] = {0xa, 0, 0, 6, 3, 0xa, 1, 1, 2, 3, 4,
                   crc >> 12, (crc >> 8) & 0xf, (crc >> 4) & 0xf, crc & 0xf};
  sc_model_ctl_clear();
  sc_model_ctl_mask(0x1234);
  CHECK_EQ(sc_model_build_control(0, 0), 6);
  for (int i = 0; i < 15; i++) {
    CHECK_EQ(sc_model_stream_nibble(i), frame[i]);
  }
  sc_model_stream_clear();
  events = push_nibbles(frame, 15);
  CHECK(events & SC_EV_CONTROL_COMMIT, "mask frame not committed");
  CHECK_EQ(sc_model_status(SC_ST_MASK), 0x1234);
  CHECK_EQ(sc_model_status(SC_ST_CONTROL_COMMIT_COUNT), 1);

  /* A bad CRC drops the staged effects */
  sc_model_ctl_mask(0x00ff);
  sc_model_build_control(0x8000, 0);
  events = push_stream();
  CHECK(events & SC_EV_CONTROL_ERROR, "bad CRC committed");
  CHECK_EQ(sc_model_status(SC_ST_MASK), 0x1234);
  CHECK_EQ(sc_model_status(SC_ST_CONTROL_ERROR_COUNT), 1);
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);
  resume_now();

  /* Bad header check is a frame error */
  sc_model_ctl_pad();
  sc_model_build_control(0, 0x2);
  events = push_stream();
  CHECK(events & SC_EV_FRAME_ERROR, "bad control check accepted");
  resume_now();

  /* A dictionary codeword is illegal in a CONTROL frame */
  sc_model_ctl_bits(0x3, 4);
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(events & SC_EV_CONTROL_ERROR, "data codeword committed");
  resume_now();

  /* The CRC opcode is illegal in a CONTROL frame */
  sc_model_ctl_bits(0xa6, 8);
  sc_model_ctl_bits(0, 16);
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(events & SC_EV_CONTROL_ERROR, "CRC codeword committed");
  resume_now();

  /* Trailing bits: up to three zeros pass, a one fails */
  sc_model_ctl_dict_write(3, 1, 1);
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(events & SC_EV_CONTROL_COMMIT, "zero trailing bits refused");
  CHECK_EQ(sc_model_dict_length(3), 1);
  CHECK_EQ(sc_model_dict_data(3), 1);
  sc_model_ctl_dict_write(3, 1, 0);
  sc_model_ctl_bits(0x1, 2);
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(events & SC_EV_CONTROL_ERROR, "nonzero trailing bits accepted");
  CHECK_EQ(sc_model_dict_data(3), 1);
  resume_now();

  /* An incomplete codeword fails */
  sc_model_ctl_bits(0xa1, 8);
  sc_model_ctl_bits(0xff, 8);
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(events & SC_EV_CONTROL_ERROR, "incomplete MASK accepted");
  resume_now();

  /* Four dictionary writes commit, a fifth fails the frame */
  for (int i = 0; i < 4; i++) {
    sc_model_ctl_dict_write(i, 32, (int)(0x11111111u * (unsigned)(i + 1)));
  }
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(events & SC_EV_CONTROL_COMMIT, "four dictionary writes refused");
  CHECK_EQ((unsigned)sc_model_dict_data(2), 0x33333333u);
  CHECK_EQ(sc_model_dict_length(11), 32);
  CHECK_EQ((unsigned)sc_model_dict_data(11), 0xffffffffu);
  for (int i = 0; i < 5; i++) {
    sc_model_ctl_dict_write(i, 4, 0x5);
  }
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(events & SC_EV_CONTROL_ERROR, "fifth dictionary write accepted");
  CHECK_EQ(sc_model_dict_length(0), 32);
  resume_now();

  /* Eight effects commit, a ninth fails the frame */
  for (int i = 0; i < 8; i++) {
    sc_model_ctl_mask(0x0100 + i);
  }
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(events & SC_EV_CONTROL_COMMIT, "eight effects refused");
  CHECK_EQ(sc_model_status(SC_ST_MASK), 0x0107);
  for (int i = 0; i < 9; i++) {
    sc_model_ctl_mask(0x0200 + i);
  }
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(events & SC_EV_CONTROL_ERROR, "ninth effect accepted");
  CHECK_EQ(sc_model_status(SC_ST_MASK), 0x0107);
  resume_now();

  /* Entry 12 does not exist */
  sc_model_ctl_dict_write(12, 2, 1);
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(events & SC_EV_CONTROL_ERROR, "dictionary entry 12 accepted");
  resume_now();

  /* A control error leaves the next unload alone */
  CHECK_EQ(sc_model_status(SC_ST_LOAD_ERROR_COUNT), 0);
}

static void test_misr(void) {
  int events;
  printf("MISR hold rule, mask modes, chain length cut-off, compare\n");

  /* A stuck-at-1 at the scan-out cell of chain 5 is the only response */
  small_setup(1);
  sc_model_cut_set_defect(5, 1, 1);
  zero_linear(SC_MASK_HOLD, 0);
  CHECK_EQ(sc_model_signature(), 0);
  zero_linear(SC_MASK_HOLD, 0);
  CHECK_EQ(sc_model_signature(), 0x2000202);
  CHECK_EQ(sc_model_good_signature(), 0);
  CHECK_EQ(sc_model_status(SC_ST_COMPACTED_COUNT), 1);

  /* A failing load still unloads the previous response */
  uint64_t expected = sc_misr_step(sc_misr_step(0x2000202ULL, 0x0b), 0);
  events = zero_linear(SC_MASK_HOLD, 0x1);
  CHECK(events & SC_EV_LOAD_ERROR, "bad CRC not flagged");
  CHECK_EQ(sc_model_signature(), expected);
  CHECK_EQ(sc_model_signature(), 0xa000a0a);
  resume_now();

  /* The unload after a suppressed capture holds the MISR */
  zero_linear(SC_MASK_HOLD, 0);
  CHECK_EQ(sc_model_signature(), expected);
  CHECK_EQ(sc_model_status(SC_ST_COMPACTED_COUNT), 2);

  /* Full mask applies from the next unload, which steps with zero inputs */
  zero_linear(SC_MASK_FULL, 0);
  expected = sc_misr_step(sc_misr_step(expected, 0x0b), 0);
  CHECK_EQ(sc_model_signature(), expected);
  CHECK_EQ(sc_model_status(SC_ST_MASK), 0xffff);
  zero_linear(SC_MASK_HOLD, 0);
  expected = sc_misr_step(sc_misr_step(expected, 0), 0);
  CHECK_EQ(sc_model_signature(), expected);
  sc_model_set_mask(0xfffe);
  zero_linear(SC_MASK_HOLD, 0);
  expected = sc_misr_step(sc_misr_step(expected, 0x0b), 0);
  CHECK_EQ(sc_model_signature(), expected);
  sc_model_set_mask(0x0001);
  zero_linear(SC_MASK_HOLD, 0);
  expected = sc_misr_step(sc_misr_step(expected, 0), 0);
  CHECK_EQ(sc_model_signature(), expected);

  /* Mask mode new latches outputs 128 to 143 after the last load step */
  small_setup(1);
  sc_model_inject_clear();
  sc_model_inject_push(1);
  sc_model_inject_push(0);
  sc_model_inject_push(0);
  sc_model_build_linear(SC_MASK_NEW, 0);
  events = push_stream();
  CHECK(events & SC_EV_CAPTURE, "mask pattern not captured");
  uint64_t mask_ring = sc_ring_step(sc_ring_step(sc_ring_step(0, 1), 0), 0);
  int expected_mask = 0;
  for (int g = 0; g < SC_NUM_GROUPS; g++) {
    expected_mask |= sc_ps_output(mask_ring, 128 + g) << g;
  }
  CHECK_EQ(sc_model_status(SC_ST_MASK), expected_mask);
  zero_linear(SC_MASK_HOLD, 0);
  CHECK_EQ(sc_model_status(SC_ST_MASK), expected_mask);
  sc_model_inject_clear();
  sc_model_inject_push(1);
  sc_model_inject_push(0);
  sc_model_inject_push(0);
  sc_model_build_linear(SC_MASK_NEW, 0x10);
  push_stream();
  sc_model_set_mask(0x5a5a);
  resume_now();
  CHECK_EQ(sc_model_status(SC_ST_MASK), 0x5a5a);

  /* Chain 5 of length 1: its second unload bit is forced to zero */
  small_setup(5);
  sc_model_set_chain_length(5, 1);
  sc_model_cut_set_defect(5, 0, 1);
  zero_linear(SC_MASK_HOLD, 0);
  sc_model_inject_clear();
  sc_model_inject_push(1);
  for (int i = 0; i < 6; i++) {
    sc_model_inject_push(0);
  }
  sc_model_build_linear(SC_MASK_HOLD, 0);
  push_stream();
  uint64_t last_ring = sc_ring_step(0, 1);
  for (int i = 0; i < 6; i++) {
    last_ring = sc_ring_step(last_ring, 0);
  }
  CHECK_EQ(sc_model_loaded(5, 0), sc_ps_output(last_ring, 5));
  CHECK_EQ(sc_model_loaded(5, 1), -1);
  CHECK_EQ(sc_model_signature(), 0x2000202);
}

static void test_compare(void) {
  int events;
  printf("compare: fail, first failing index, mismatch count, CLEAR\n");
  small_setup(1);
  sc_model_cut_set_defect(5, 1, 1);
  for (int p = 0; p < 3; p++) {
    zero_linear(SC_MASK_HOLD, 0);
  }
  CHECK_EQ(sc_model_status(SC_ST_COMPACTED_COUNT), 2);

  /* Good-machine expect against a defective CUT */
  sc_model_ctl_expect(sc_model_good_signature());
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(events & SC_EV_COMPARE, "no compare");
  CHECK(events & SC_EV_MISMATCH, "defect not seen");
  CHECK_EQ(sc_model_status(SC_ST_FAIL), 1);
  CHECK_EQ(sc_model_status(SC_ST_COMPARE_DONE), 1);
  CHECK_EQ(sc_model_status(SC_ST_FIRST_FAIL_INDEX), 2);
  CHECK_EQ(sc_model_status(SC_ST_MISMATCH_COUNT), 1);
  CHECK_EQ((unsigned long long)sc_model_expect(), 0);

  /* Later mismatches count but keep the first index */
  zero_linear(SC_MASK_HOLD, 0);
  sc_model_ctl_expect(0x123456789abcdef0LL);
  sc_model_build_control(0, 0);
  push_stream();
  CHECK_EQ(sc_model_status(SC_ST_FIRST_FAIL_INDEX), 2);
  CHECK_EQ(sc_model_status(SC_ST_MISMATCH_COUNT), 2);

  /* Check that a match leaves fail set and EXPECT_HI reuses the low half */
  sc_model_ctl_expect(sc_model_signature());
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(!(events & SC_EV_MISMATCH), "matching expect mismatched");
  CHECK_EQ(sc_model_status(SC_ST_MISMATCH_COUNT), 2);
  sc_model_ctl_expect_hi((int)((unsigned long long)sc_model_signature() >> 32));
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(!(events & SC_EV_MISMATCH), "EXPECT_HI alone mismatched");

  /* Effects apply in payload order: compare, then reset */
  sc_model_ctl_expect(sc_model_signature());
  sc_model_ctl_misr_reset();
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(!(events & SC_EV_MISMATCH), "compare after reset");
  CHECK_EQ(sc_model_signature(), 0);
  CHECK_EQ(sc_model_good_signature(), 0);

  /* A passing stream on a good CUT */
  sc_model_clear();
  CHECK_EQ(sc_model_status(SC_ST_FAIL), 0);
  CHECK_EQ(sc_model_status(SC_ST_MISMATCH_COUNT), 0);
  CHECK_EQ(sc_model_status(SC_ST_CAPTURE_COUNT), 0);
  small_setup(1);
  sc_model_inject_random(11);
  sc_model_build_linear(SC_MASK_HOLD, 0);
  sc_model_inject_random(12);
  sc_model_build_linear(SC_MASK_HOLD, 0);
  push_stream();
  CHECK(sc_model_signature() != 0, "random patterns left the MISR at zero");
  sc_model_ctl_expect(sc_model_good_signature());
  sc_model_build_control(0, 0);
  events = push_stream();
  CHECK(!(events & SC_EV_MISMATCH), "good CUT failed");
  CHECK_EQ(sc_model_status(SC_ST_FAIL), 0);
  CHECK_EQ(sc_model_status_word(0) & 0xff, 0x04);
  CHECK_EQ((unsigned)sc_model_status_word(0) >> 16, 2);
  CHECK_EQ((unsigned)sc_model_status_word(4), (unsigned)(uint32_t)sc_model_signature());
}

static void test_x_and_abort(void) {
  int events;
  printf("X sources and TAP abort\n");
  small_setup(1);
  sc_model_cut_set_x(9, 1);
  zero_linear(SC_MASK_HOLD, 0);
  zero_linear(SC_MASK_HOLD, 0);
  events = zero_linear(SC_MASK_HOLD, 0);
  CHECK(events & SC_EV_X_LEAK, "unmasked X not reported");
  CHECK_EQ(sc_model_status(SC_ST_X_LEAK_COUNT), 2);
  sc_model_set_mask(0x0002);
  events = zero_linear(SC_MASK_HOLD, 0);
  CHECK(!(events & SC_EV_X_LEAK), "masked X reported");

  /* A TAP abort in mid-load runs the rest with zero slices */
  small_setup(1);
  sc_model_cut_set_defect(5, 1, 1);
  zero_linear(SC_MASK_HOLD, 0);
  zero_linear(SC_MASK_HOLD, 0);
  sc_model_push_nibble(0x3);
  sc_model_push_nibble(0);
  sc_model_push_nibble(0);
  sc_model_tap_abort();
  CHECK_EQ(sc_model_signature(), 0xa000a0a);
  CHECK_EQ(sc_model_status(SC_ST_LOAD_ERROR_COUNT), 1);
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);
  CHECK_EQ(sc_model_status(SC_ST_IN_FRAME), 0);
  resume_now();
  zero_linear(SC_MASK_HOLD, 0);
  CHECK_EQ(sc_model_signature(), 0xa000a0a);

  /* A TAP abort of a CONTROL frame is a control error, of a RESUME a frame error */
  int loads_before = sc_model_status(SC_ST_LOAD_ERROR_COUNT);
  sc_model_push_nibble(0xa);
  sc_model_push_nibble(0x0);
  sc_model_tap_abort();
  CHECK_EQ(sc_model_status(SC_ST_CONTROL_ERROR_COUNT), 1);
  CHECK_EQ(sc_model_status(SC_ST_LOAD_ERROR_COUNT), loads_before);
  resume_now();
  int frames_before = sc_model_status(SC_ST_FRAME_ERROR_COUNT);
  sc_model_push_nibble(0xc);
  sc_model_push_nibble(0x0);
  sc_model_tap_abort();
  CHECK_EQ(sc_model_status(SC_ST_FRAME_ERROR_COUNT), frames_before + 1);
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);
  resume_now();
  zero_linear(SC_MASK_HOLD, 0);
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 0);
}

/*
 * An input FIFO overflow: in a LINEAR load as a TAP abort, in a CONTROL or
 * RESUME frame a load error that leaves the next unload as it was, between
 * frames nothing the model keeps.
 */
static void test_overflow(void) {
  /* The first seven nibbles of the MASK 16'h1234 frame of test_control */
  static const int control_start[7] = {0xa, 0, 0, 6, 3, 0xa, 1};
  long long reference;
  printf("input FIFO overflow in every frame type\n");

  /* Reference: three patterns with a visible defect, no error */
  small_setup(1);
  sc_model_cut_set_defect(5, 1, 1);
  zero_linear(SC_MASK_HOLD, 0);
  zero_linear(SC_MASK_HOLD, 0);
  zero_linear(SC_MASK_HOLD, 0);
  reference = sc_model_signature();
  CHECK(reference != 0, "the defect does not reach the MISR");

  /* Overflow in a CONTROL payload: nothing committed, P1's response kept */
  small_setup(1);
  sc_model_cut_set_defect(5, 1, 1);
  zero_linear(SC_MASK_HOLD, 0);
  zero_linear(SC_MASK_HOLD, 0);
  push_nibbles(control_start, 7);
  sc_model_overflow();
  CHECK_EQ(sc_model_status(SC_ST_LOAD_ERROR_COUNT), 1);
  CHECK_EQ(sc_model_status(SC_ST_CONTROL_ERROR_COUNT), 0);
  CHECK_EQ(sc_model_status(SC_ST_FRAME_ERROR_COUNT), 0);
  CHECK_EQ(sc_model_status(SC_ST_CONTROL_COMMIT_COUNT), 0);
  CHECK_EQ(sc_model_status(SC_ST_CAPTURE_COUNT), 2);
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);
  CHECK_EQ(sc_model_status(SC_ST_IN_FRAME), 0);
  CHECK_EQ(sc_model_status(SC_ST_MASK), 0);
  resume_now();
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 0);
  zero_linear(SC_MASK_HOLD, 0);
  CHECK_EQ(sc_model_signature(), reference);

  /* Overflow in a RESUME frame, then in its resend between frames */
  sc_model_push_nibble(0xc);
  sc_model_push_nibble(0x0);
  sc_model_overflow();
  CHECK_EQ(sc_model_status(SC_ST_LOAD_ERROR_COUNT), 2);
  CHECK_EQ(sc_model_status(SC_ST_FRAME_ERROR_COUNT), 0);
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);
  resume_now();
  sc_model_overflow();
  CHECK_EQ(sc_model_status(SC_ST_LOAD_ERROR_COUNT), 2);
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 0);

  /* Overflow in a LINEAR load: zero slices, as the TAP abort of the same load */
  small_setup(1);
  sc_model_cut_set_defect(5, 1, 1);
  zero_linear(SC_MASK_HOLD, 0);
  zero_linear(SC_MASK_HOLD, 0);
  sc_model_push_nibble(0x3);
  sc_model_push_nibble(0);
  sc_model_push_nibble(0);
  sc_model_overflow();
  CHECK_EQ(sc_model_signature(), 0xa000a0a);
  CHECK_EQ(sc_model_status(SC_ST_LOAD_ERROR_COUNT), 1);
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);
}

static void test_outputs(void) {
  uint8_t unload[SC_NUM_CHAINS];
  int loaded[SC_NUM_CHAINS][2];
  printf("compactor outputs of each unload shift\n");
  small_setup(1);

  /* The first unload carries no response, so every output is zero */
  sc_model_inject_random(11);
  CHECK_EQ(sc_model_build_linear(SC_MASK_HOLD, 0), 0);
  for (int i = 0; i < sc_model_stream_length(); i++) {
    if (sc_model_push_nibble(sc_model_stream_nibble(i)) & SC_EV_SHIFT) {
      CHECK_EQ(sc_model_last_outputs(), 0);
    }
  }
  sc_model_stream_clear();
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    loaded[c][0] = sc_model_loaded(c, 0);
    loaded[c][1] = sc_model_loaded(c, 1);
  }

  /* The next unload shifts out the captured cells, cell 1 first, group 3 masked */
  sc_model_set_mask(0x0008);
  sc_model_inject_random(12);
  CHECK_EQ(sc_model_build_linear(SC_MASK_HOLD, 0), 0);
  int shift = 0;
  int seen = 0;
  for (int i = 0; i < sc_model_stream_length(); i++) {
    if (!(sc_model_push_nibble(sc_model_stream_nibble(i)) & SC_EV_SHIFT)) {
      continue;
    }
    int cell = 1 - shift;
    for (int c = 0; c < SC_NUM_CHAINS; c++) {
      int right = cell + 1 < 2 ? loaded[(c + 1) % SC_NUM_CHAINS][cell + 1] : 0;
      int other = loaded[(c + 37) % SC_NUM_CHAINS][cell];
      int value = sc_model_cut_capture(c, cell, loaded[c][cell], right, other);
      unload[c] = (uint8_t)(c / 8 == 3 ? 0 : value);
    }
    CHECK_EQ(sc_model_last_outputs(), sc_compact(unload));
    seen |= sc_model_last_outputs();
    shift++;
  }
  sc_model_stream_clear();
  CHECK_EQ(shift, 2);
  CHECK(seen != 0, "every output zero, the check saw nothing");
}

static void test_saturation(void) {
  printf("counter saturation, capture count and commit count wrap\n");
  small_setup(1);
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    sc_model_set_chain_length(c, 1);
  }
  sc_model_config(1, 1);

  for (int i = 0; i < 257; i++) {
    sc_model_ctl_pad();
    sc_model_build_control(0, 0);
    push_stream();
  }
  CHECK_EQ(sc_model_status(SC_ST_CONTROL_COMMIT_COUNT), 1);

  for (int i = 0; i < 300; i++) {
    sc_model_ctl_pad();
    sc_model_build_control(1, 0);
    push_stream();
    resume_now();
  }
  CHECK_EQ(sc_model_status(SC_ST_CONTROL_ERROR_COUNT), 255);

  /* The capture count wraps, and a retry across the wrap carries the wrapped count */
  for (int i = 0; i < 65535; i++) {
    zero_linear(SC_MASK_HOLD, 0);
  }
  CHECK_EQ(sc_model_status(SC_ST_CAPTURE_COUNT), 65535);
  CHECK(zero_linear(SC_MASK_HOLD, 1) & SC_EV_LOAD_ERROR, "load error at the wrap not flagged");
  sc_model_build_idle(SC_RESUME_PREAMBLE);
  sc_model_build_resume(65535, sc_model_status(SC_ST_CONTROL_COMMIT_COUNT), 0);
  CHECK(push_stream() & SC_EV_RESUME, "RESUME at 65,535 refused");
  CHECK(zero_linear(SC_MASK_HOLD, 0) & SC_EV_CAPTURE, "resent pattern not captured");
  CHECK_EQ(sc_model_status(SC_ST_CAPTURE_COUNT), 0);
  CHECK_EQ((unsigned)sc_model_status_word(0) >> 16, 0);
  zero_linear(SC_MASK_HOLD, 0);
  CHECK(zero_linear(SC_MASK_HOLD, 1) & SC_EV_LOAD_ERROR, "load error after the wrap not flagged");
  sc_model_build_idle(SC_RESUME_PREAMBLE);
  sc_model_build_resume(65535, sc_model_status(SC_ST_CONTROL_COMMIT_COUNT), 0);
  CHECK(push_stream() & SC_EV_FRAME_ERROR, "RESUME with the saturated count accepted");
  sc_model_build_idle(SC_RESUME_PREAMBLE);
  sc_model_build_resume(65537, sc_model_status(SC_ST_CONTROL_COMMIT_COUNT), 0);
  CHECK(push_stream() & SC_EV_RESUME, "RESUME with the wrapped count refused");
  for (int i = 0; i < 4; i++) {
    zero_linear(SC_MASK_HOLD, 0);
  }
  CHECK_EQ(sc_model_status(SC_ST_CAPTURE_COUNT), 5);
  CHECK_EQ((unsigned)sc_model_status_word(0) >> 16, 5);

  /* The count of compacted responses, behind the first failing index, saturates */
  CHECK_EQ(sc_model_status(SC_ST_COMPACTED_COUNT), 65535);

  for (int i = 0; i < 65540; i++) {
    sc_model_push_nibble(0x1);
    resume_now();
  }
  CHECK_EQ(sc_model_status(SC_ST_FRAME_ERROR_COUNT), 65535);

  for (int i = 0; i < 65540; i++) {
    zero_linear(SC_MASK_HOLD, 1);
    resume_now();
  }
  CHECK_EQ(sc_model_status(SC_ST_LOAD_ERROR_COUNT), 65535);
}

static void test_encoder(void) {
  printf("encoder: care bits, mask bits, a structural conflict\n");
  sc_model_reset();
  sc_model_cut_clear();
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    sc_model_set_chain_length(c, 60);
  }
  sc_model_set_chain_length(7, 20);
  sc_model_config(50, 8);

  sc_model_care_clear();
  CHECK_EQ(sc_model_care_add(7, 20, 1), -1);
  CHECK_EQ(sc_model_care_add(8, 50, 1), -1);
  int cells[6][3] = {{0, 0, 1}, {7, 19, 1}, {64, 25, 0}, {127, 49, 1}, {3, 10, 1}, {99, 33, 1}};
  for (int i = 0; i < 6; i++) {
    CHECK_EQ(sc_model_care_add(cells[i][0], cells[i][1], cells[i][2]), 0);
  }
  sc_model_care_mask(0xa5c3);
  CHECK_EQ(sc_model_encode(1), 1);
  CHECK_EQ(sc_model_inject_length(), 58);
  sc_model_take_path();
  sc_model_build_linear(SC_MASK_NEW, 0);
  CHECK(push_stream() & SC_EV_CAPTURE, "encoded pattern not captured");
  for (int i = 0; i < 6; i++) {
    CHECK_EQ(sc_model_loaded(cells[i][0], cells[i][1]), cells[i][2]);
  }
  CHECK_EQ(sc_model_status(SC_ST_MASK), 0xa5c3);

  /* 120 chains at slice 0 against 36 variables: random values conflict */
  uint32_t lcg = 0x5eedc0deu;
  sc_model_care_clear();
  for (int c = 8; c < SC_NUM_CHAINS; c++) {
    lcg = lcg * 1664525u + 1013904223u;
    CHECK_EQ(sc_model_care_add(c, 49, (int)(lcg >> 31)), 0);
  }
  CHECK_EQ(sc_model_encode(0), 0);

  /* The same cells with values that a real injection produced are solvable */
  sc_model_inject_clear();
  for (int i = 0; i < 58; i++) {
    lcg = lcg * 1664525u + 1013904223u;
    sc_model_inject_push((int)(lcg >> 28));
  }
  sc_model_build_linear(SC_MASK_HOLD, 0);
  CHECK(push_stream() & SC_EV_CAPTURE, "random pattern not captured");
  sc_model_care_clear();
  for (int c = 8; c < SC_NUM_CHAINS; c++) {
    CHECK_EQ(sc_model_care_add(c, 49, sc_model_loaded(c, 49)), 0);
  }
  CHECK_EQ(sc_model_encode(0), 1);
}

/* CODEWORD payload written bit by bit */
static uint8_t cw_bits[8192];
static int cw_count;

static void cw_put(uint32_t value, int width) {
  for (int b = width - 1; b >= 0; b--) {
    cw_bits[cw_count++] = (uint8_t)((value >> b) & 1);
  }
}

static void cw_run(int length, int value) {
  cw_put(0x9, 4);
  cw_put((uint32_t)(length - 1), 11);
  cw_put((uint32_t)value, 1);
}

static void cw_literal(uint32_t value, int length) {
  cw_put(0x8, 4);
  cw_put((uint32_t)(length - 1), 5);
  cw_put(value, length);
}

static void cw_control(int opcode, uint32_t value, int width) {
  cw_put(0xa, 4);
  cw_put((uint32_t)opcode, 4);
  cw_put(value, width);
}

static uint16_t crc_of(const uint8_t *bits, int count) {
  uint16_t crc = 0xffff;
  for (int i = 0; i < count; i++) {
    crc = sc_crc16_bit(crc, bits[i]);
  }
  return crc;
}

/* Frame the payload with a header into the stream buffer */
static void cw_build_only(int mode) {
  int nibbles = (cw_count + 3) / 4;
  sc_model_build_codeword(mode, nibbles, 0);
  for (int i = 0; i < nibbles; i++) {
    int nibble = 0;
    for (int b = 0; b < 4; b++) {
      nibble = (nibble << 1) | (4 * i + b < cw_count ? cw_bits[4 * i + b] : 0);
    }
    sc_model_build_raw(nibble);
  }
  cw_count = 0;
}

/* Frame the payload with a header and push it, returning the events */
static int cw_frame(int mode) {
  int nibbles = (cw_count + 3) / 4;
  sc_model_build_codeword(mode, nibbles, 0);
  for (int i = 0; i < nibbles; i++) {
    int nibble = 0;
    for (int b = 0; b < 4; b++) {
      nibble = (nibble << 1) | (4 * i + b < cw_count ? cw_bits[4 * i + b] : 0);
    }
    sc_model_build_raw(nibble);
  }
  cw_count = 0;
  return push_stream();
}

/* Loaded cells against decoded bits in shift order, L = 2 */
static int load_equals(const uint8_t *load) {
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    for (int cell = 0; cell < 2; cell++) {
      if (sc_model_loaded(c, cell) != load[(1 - cell) * SC_NUM_CHAINS + c]) {
        return 0;
      }
    }
  }
  return 1;
}

static void test_codeword(void) {
  uint8_t load[256];
  uint8_t next[256];
  int events;
  printf("CODEWORD frame: runs across loads, dictionary writes, MASK, CRC and load errors\n");

  /* One load from a run, then a CRC codeword */
  small_setup(1);
  memset(load, 1, sizeof(load));
  cw_run(256, 1);
  cw_control(0x6, crc_of(load, 256), 16);
  events = cw_frame(0x0);
  CHECK(events & SC_EV_CAPTURE, "run load not captured");
  CHECK(!(events & (SC_EV_LOAD_ERROR | SC_EV_FRAME_ERROR)), "run load failed");
  CHECK(load_equals(load), "run load differs");
  CHECK_EQ(sc_model_status(SC_ST_CAPTURE_COUNT), 1);

  /* A run held across the boundary, then six zero entries and a literal */
  memset(next, 0, sizeof(next));
  memset(next, 1, 44);
  for (int i = 0; i < 20; i++) {
    next[236 + i] = (uint8_t)((0xa5a5au >> (19 - i)) & 1);
  }
  cw_run(300, 1);
  cw_control(0x6, crc_of(load, 256), 16);
  for (int i = 0; i < 6; i++) {
    cw_put(0x0, 4);
  }
  cw_literal(0xa5a5a, 20);
  cw_control(0x6, crc_of(next, 256), 16);
  events = cw_frame(0x0);
  CHECK_EQ(sc_model_status(SC_ST_CAPTURE_COUNT), 3);
  CHECK_EQ(sc_model_status(SC_ST_LOAD_ERROR_COUNT), 0);
  CHECK(load_equals(next), "load after a held run differs");

  /* A dictionary write takes effect at the next codeword, in mid-load */
  memset(next, 0, sizeof(next));
  cw_run(100, 0);
  cw_control(0x5, (0x2u << 13) | (7u << 8) | 0xc3, 17);
  for (int i = 0; i < 19; i++) {
    cw_put(0x2, 4);
    for (int b = 0; b < 8; b++) {
      next[100 + 8 * i + b] = (uint8_t)((0xc3 >> (7 - b)) & 1);
    }
  }
  cw_run(4, 0);
  cw_control(0x6, crc_of(next, 256), 16);
  events = cw_frame(0x0);
  CHECK(events & SC_EV_CAPTURE, "dictionary load not captured");
  CHECK(load_equals(next), "load after a dictionary write differs");
  CHECK_EQ(sc_model_dict_length(2), 8);
  CHECK_EQ(sc_model_dict_data(2), 0xc3);

  /* MASK applies at the capture of its own load, header mode full otherwise */
  cw_control(0x1, 0x1234, 16);
  cw_run(256, 1);
  cw_control(0x6, crc_of(load, 256), 16);
  events = cw_frame(0x8);
  CHECK(events & SC_EV_CAPTURE, "masked load not captured");
  CHECK_EQ(sc_model_status(SC_ST_MASK), 0x1234);
  cw_run(256, 1);
  cw_control(0x6, crc_of(load, 256), 16);
  cw_frame(0x8);
  CHECK_EQ(sc_model_status(SC_ST_MASK), 0xffff);
  sc_model_set_mask(0);

  /* CRC mismatch: capture suppressed, next unload masked */
  int captures = sc_model_status(SC_ST_CAPTURE_COUNT);
  int compacted = sc_model_status(SC_ST_COMPACTED_COUNT);
  cw_control(0x1, 0x00ff, 16);
  cw_run(256, 1);
  cw_control(0x6, crc_of(load, 256) ^ 0x10, 16);
  events = cw_frame(0x0);
  CHECK(events & SC_EV_LOAD_ERROR, "bad CRC not a load error");
  CHECK(!(events & SC_EV_CAPTURE), "bad CRC captured");
  CHECK_EQ(sc_model_status(SC_ST_MASK), 0);
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);
  resume_now();
  cw_run(256, 0);
  memset(next, 0, sizeof(next));
  cw_control(0x6, crc_of(next, 256), 16);
  cw_frame(0x0);
  CHECK_EQ(sc_model_status(SC_ST_CAPTURE_COUNT), captures + 1);
  CHECK_EQ(sc_model_status(SC_ST_COMPACTED_COUNT), compacted + 1);

  /* Errors inside a load: the load is finished with zero slices */
  struct {
    const char *name;
    int shifted;
  } cases[6] = {{"PAD after a completed load", 2}, {"CRC codeword in mid-load", 1},
                {"literal past the load", 2},      {"payload ending in mid-load", 1},
                {"EXPECT_HI codeword", 1},         {"nonzero bits after the last codeword", 2}};
  for (int k = 0; k < 6; k++) {
    int loads = sc_model_status(SC_ST_LOAD_ERROR_COUNT);
    cw_run(k == 2 ? 250 : (cases[k].shifted == 2 ? 256 : 140), 1);
    switch (k) {
      case 0:
        cw_put(0xb, 4);
        break;
      case 1:
        cw_control(0x6, 0, 16);
        break;
      case 2:
        cw_literal(0, 8);
        break;
      case 3:
        break;
      case 4:
        cw_control(0x3, 0, 32);
        break;
      default:
        cw_control(0x6, crc_of(load, 256), 16);
        cw_put(0x1, 3);
        break;
    }
    events = cw_frame(0x0);
    CHECK(events & SC_EV_LOAD_ERROR, "%s not a load error", cases[k].name);
    CHECK(!(events & SC_EV_CAPTURE) || k == 5, "%s captured", cases[k].name);
    CHECK_EQ(sc_model_status(SC_ST_LOAD_ERROR_COUNT), loads + 1);
    CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);
    resume_now();
  }

  /* An error before the first slice leaves the next unload alone */
  cw_run(256, 0);
  cw_control(0x6, crc_of(next, 256), 16);
  cw_frame(0x0);
  compacted = sc_model_status(SC_ST_COMPACTED_COUNT);
  cw_run(100, 0);
  cw_control(0x7, 0, 0);
  events = cw_frame(0x0);
  CHECK(events & SC_EV_LOAD_ERROR, "unknown opcode not a load error");
  CHECK(!(events & SC_EV_SHIFT), "error before the first slice shifted");
  resume_now();
  cw_run(256, 0);
  cw_control(0x6, crc_of(next, 256), 16);
  cw_frame(0x0);
  CHECK_EQ(sc_model_status(SC_ST_COMPACTED_COUNT), compacted + 1);

  /* A TAP abort in mid-load runs zero slices */
  cw_run(128, 1);
  cw_run(128, 1);
  cw_control(0x6, crc_of(load, 256), 16);
  int nibbles = (cw_count + 3) / 4;
  sc_model_build_codeword(0x0, nibbles, 0);
  for (int i = 0; i < 7 + 4; i++) {
    int nibble = 0;
    for (int b = 0; b < 4 && i >= 7; b++) {
      nibble = (nibble << 1) | cw_bits[4 * (i - 7) + b];
    }
    events = sc_model_push_nibble(i < 7 ? sc_model_stream_nibble(i) : nibble);
  }
  CHECK(events & SC_EV_SHIFT, "first slice not shifted");
  sc_model_stream_clear();
  cw_count = 0;
  sc_model_tap_abort();
  CHECK_EQ(sc_model_status(SC_ST_RESUME_WAIT), 1);
  CHECK_EQ(sc_model_loaded(5, 0), 0);
  CHECK_EQ(sc_model_loaded(5, 1), 1);
  resume_now();

  /* Ring destination: the same loads as a LINEAR frame with the same nibbles */
  small_setup(2);
  sc_model_inject_random(77);
  sc_model_build_linear(SC_MASK_NEW, 0);
  events = push_stream();
  CHECK(events & SC_EV_CAPTURE, "reference LINEAR not captured");
  int mask = sc_model_status(SC_ST_MASK);
  uint8_t linear_load[256];
  uint16_t linear_crc = 0;
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    linear_load[c] = (uint8_t)sc_model_loaded(c, 1);
    linear_load[SC_NUM_CHAINS + c] = (uint8_t)sc_model_loaded(c, 0);
  }
  linear_crc = crc_of(linear_load, 256);
  sc_model_set_mask(0);
  uint32_t injected = 0;
  for (int i = 0; i < 4; i++) {
    for (int b = 0; b < 4; b++) {
      injected = (injected << 1) | ((uint32_t)(sc_model_inject_nibble(i) >> b) & 1);
    }
  }
  cw_literal(injected, 16);
  cw_control(0x6, linear_crc, 16);
  events = cw_frame(0x5);
  CHECK(events & SC_EV_CAPTURE, "ring load not captured");
  CHECK(load_equals(linear_load), "ring load differs from the LINEAR load");
  CHECK_EQ(sc_model_status(SC_ST_MASK), mask);

  /* Compressor round trip at L = 2, chains and ring */
  small_setup(2);
  sc_model_cw_clear();
  sc_model_cw_dict_reset();
  for (int p = 0; p < 6; p++) {
    sc_model_cw_add_atpg(p, 50, p % 3);
  }
  CHECK(sc_model_build_cw_frames(0, SC_MASK_HOLD, 3, 0x144) > 0, "chain frames not built");
  CHECK_EQ(sc_model_rate_check(0x144), 0);
  events = push_stream();
  CHECK_EQ(sc_model_status(SC_ST_CAPTURE_COUNT), 6);
  CHECK(!(events & (SC_EV_LOAD_ERROR | SC_EV_FRAME_ERROR)), "compressed chain frames failed");
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    CHECK_EQ(sc_model_loaded(c, 0), sc_model_cw_bit(5, SC_NUM_CHAINS + c));
  }
  sc_model_cw_clear();
  for (int p = 0; p < 3; p++) {
    sc_model_inject_random(p);
    sc_model_cw_add_injection();
  }
  CHECK(sc_model_build_cw_frames(1, SC_MASK_HOLD, 2, 0x144) > 0, "ring frames not built");
  CHECK_EQ(sc_model_rate_check(0x144), 0);
  events = push_stream();
  CHECK_EQ(sc_model_status(SC_ST_CAPTURE_COUNT), 9);
  CHECK(!(events & (SC_EV_LOAD_ERROR | SC_EV_FRAME_ERROR)), "compressed ring frames failed");
  sc_model_cw_clear();

  /* The rate check finds a header too close to a frame and an overfull bucket */
  small_setup(2);
  for (int copy = 0; copy < 2; copy++) {
    for (int i = 0; i < 4; i++) {
      cw_run(64, 0);
    }
    cw_control(0x6, 0, 16);
    cw_build_only(0x0);
    sc_model_build_idle(3);
  }
  CHECK_EQ(sc_model_rate_check(0x144), 1);
  sc_model_stream_clear();
  cw_run(256, 0);
  cw_run(256, 0);
  cw_build_only(0x0);
  CHECK_EQ(sc_model_rate_check(0x144), 2);
  sc_model_stream_clear();

  /* A dictionary codeword may not end while a run is still counted */
  for (int i = 0; i < 16; i++) {
    cw_put(0xb, 4);
  }
  cw_run(200, 0);
  cw_put(0x0, 4);
  cw_build_only(0x0);
  CHECK_EQ(sc_model_rate_check(0x144), 1);
  sc_model_stream_clear();
}

int main(void) {
  test_arithmetic();
  test_cut();
  test_linear();
  test_errors();
  test_control();
  test_codeword();
  test_misr();
  test_compare();
  test_x_and_abort();
  test_overflow();
  test_outputs();
  test_saturation();
  test_encoder();
  printf("model self-test: %d checks\n", checks);
  printf("TEST PASSED\n");
  return 0;
}
