/* Stimulus and expected values of the gate-level tests */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sc_lbist_model.h"
#include "sc_model.h"
#include "sc_tap_model.h"

/* Test parameters shared with the testbench */
#define WARMUP 8
#define CAPTURE_CONFIG 0x144
#define CAPTURE_DOUBLE 0x100
#define IDCODE_DEFAULT 0x1a5cc54b
#define MAX_IMAGES 1024
#define MAX_CELLS 64
#define STATUS_WORDS 6

/* LBIST session */
#define LBIST_SEED 0x0123456789abcdefLL
#define LBIST_PATTERNS 264
#define LBIST_EXPECT_FLIP 0x0000000000010000LL
#define LBIST_TIMING 0x1022
#define LBIST_RESET_CYCLES 16
#define STATUS_DONE 0x2
#define STATUS_FAIL 0x4
#define RESULT_PASS 0x5
#define RESULT_FAIL 0x9
#define CAUSE_MISMATCH 1
#define DIAG_FOUND 1
#define MODE_ENABLE 0x80000000u

/* Words of lbist.hex, in the order the testbench reads them */
enum lbist_word {
  LV_SEED_LO,
  LV_SEED_HI,
  LV_PATTERNS,
  LV_MODE,
  LV_MASK,
  LV_EXPECT_LO,
  LV_EXPECT_HI,
  LV_WRONG_LO,
  LV_WRONG_HI,
  LV_TABLE_LO,
  LV_TABLE_HI,
  LV_RESULT_PASS,
  LV_RESULT_FAIL,
  LV_PROGRESS,
  LV_CAPTURES,
  LV_STATUS_PASS,
  LV_STATUS_FAIL,
  LV_TIMING,
  LV_RESET_CYCLES,
  LV_WORDS
};

static int chain_len;
static const char *out_dir;

/* Chain images at every capture, cell 0 at the scan-in end */
static uint8_t pending[SC_NUM_CHAINS][MAX_CELLS];
static int pending_valid;
static uint8_t (*images)[SC_NUM_CHAINS][MAX_CELLS];
static int image_count;

/* Nibbles of one stream part, count first */
static uint32_t part[1 << 16];

static void fail(const char *what) {
  fprintf(stderr, "gls_vectors: %s\n", what);
  exit(1);
}

static FILE *open_out(const char *name) {
  char path[1024];
  snprintf(path, sizeof(path), "%s/%s", out_dir, name);
  FILE *file = fopen(path, "w");
  if (!file) {
    fail("cannot write an output file");
  }
  return file;
}

static void write_words(const char *name, const uint32_t *words, int count) {
  FILE *file = open_out(name);
  for (int i = 0; i < count; i++) {
    fprintf(file, "%08x\n", words[i]);
  }
  fclose(file);
}

/* One line per image, chain 127 first, each chain cell L - 1 first */
static void write_images(const char *name) {
  FILE *file = open_out(name);
  for (int p = 0; p < image_count; p++) {
    int bits = SC_NUM_CHAINS * chain_len;
    int digit = 0;
    for (int b = bits - 1; b >= 0; b--) {
      int chain = b / chain_len;
      int cell = b % chain_len;
      digit = (digit << 1) | images[p][chain][cell];
      if (b % 4 == 0) {
        fputc("0123456789abcdef"[digit], file);
        digit = 0;
      }
    }
    fputc('\n', file);
  }
  fclose(file);
}

/* Tester-side tests */

static void tester_start(void) {
  sc_model_reset();
  sc_model_cut_clear();
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    sc_model_set_chain_length(c, chain_len);
  }
  sc_model_config(chain_len, WARMUP);
  sc_model_take_path();
  sc_model_stream_clear();
  pending_valid = 0;
  image_count = 0;
}

/* CHAIN_LEN, WARMUP and CAPTURE of the test, and the CUT pulses of a capture window */
static void write_config(void) {
  uint32_t words[4] = {(uint32_t)chain_len, WARMUP, CAPTURE_CONFIG,
                       (CAPTURE_CONFIG & CAPTURE_DOUBLE) ? 2 : 1};
  write_words("config.hex", words, 4);
}

/* Push the model's stream buffer into the model and append it to the part */
static void feed_stream(void) {
  int count = sc_model_stream_length();
  for (int i = 0; i < count; i++) {
    int nibble = sc_model_stream_nibble(i);
    int events = sc_model_push_nibble(nibble);
    if (part[0] + 1 >= sizeof(part) / sizeof(part[0])) {
      fail("stream part too long");
    }
    part[++part[0]] = (uint32_t)nibble;
    if (events & SC_EV_LOAD_DONE) {
      for (int c = 0; c < SC_NUM_CHAINS; c++) {
        for (int k = 0; k < chain_len; k++) {
          pending[c][k] = (uint8_t)sc_model_loaded(c, k);
        }
      }
      pending_valid = 1;
    }
    if (events & SC_EV_CAPTURE) {
      if (!pending_valid || image_count == MAX_IMAGES) {
        fail("capture without a completed load");
      }
      memcpy(images[image_count++], pending, sizeof(pending));
      pending_valid = 0;
    }
    if (events & SC_EV_LOAD_ERROR) {
      pending_valid = 0;
    }
    if (events & SC_EV_X_LEAK) {
      fail("an unknown bit reached the model MISR");
    }
  }
  sc_model_stream_clear();
}

static void add_linear(int seed, int crc_flip) {
  sc_model_inject_random(seed);
  if (sc_model_build_linear(SC_MASK_HOLD, crc_flip) != 0) {
    fail("LINEAR build failed");
  }
  feed_stream();
}

static void add_expect(void) {
  sc_model_ctl_clear();
  sc_model_ctl_expect(sc_model_good_signature());
  if (sc_model_build_control(0, 0) < 0) {
    fail("CONTROL build failed");
  }
  feed_stream();
}

static void add_resume(int index, int control_count) {
  sc_model_build_idle(SC_RESUME_PREAMBLE);
  sc_model_build_resume(index, control_count, 0);
  feed_stream();
}

static void write_part(const char *name) {
  write_words(name, part, (int)part[0] + 1);
  printf("gls_vectors: %s, %u nibbles\n", name, part[0]);
  part[0] = 0;
}

/* STATUS bits 191:0, the bits to compare, then o_resp and the CUT captures */
static void write_status(const char *name) {
  uint32_t words[2 * STATUS_WORDS + 2];
  uint64_t signature = (uint64_t)sc_model_signature();
  words[0] = ((uint32_t)sc_model_status_word(0) & 0xffff00fc) | 0x3;
  words[1] = (uint32_t)sc_model_status_word(1);
  words[2] = (uint32_t)sc_model_status_word(2);
  words[3] = (uint32_t)sc_model_status_word(3) & 0xffff;
  words[4] = (uint32_t)signature;
  words[5] = (uint32_t)(signature >> 32);
  words[6] = 0xffffffff;
  words[7] = 0xffffffff;
  words[8] = 0xffffffff;
  words[9] = 0x0000ffff;
  words[10] = 0xffffffff;
  words[11] = 0xffffffff;
  words[12] = (uint32_t)((sc_model_status(SC_ST_FAIL) << 1) | sc_model_status(SC_ST_RESUME_WAIT));
  words[13] = (uint32_t)image_count;
  write_words(name, words, 2 * STATUS_WORDS + 2);
  printf("gls_vectors: %s, %d captures, signature %016llx\n", name, image_count,
         (unsigned long long)signature);
}

static void require_pass(void) {
  if (sc_model_status(SC_ST_COMPARE_DONE) != 1 || sc_model_status(SC_ST_FAIL) != 0 ||
      sc_model_status(SC_ST_X_LEAK_COUNT) != 0 || sc_model_signature() == 0) {
    fail("the model does not predict a passing compare");
  }
}

/* Two LINEAR patterns, then a compare, a third pattern and a second compare */
static void test_linear(void) {
  tester_start();
  add_linear(101, 0);
  add_linear(102, 0);
  add_expect();
  add_linear(103, 0);
  add_expect();
  require_pass();
  write_part("stream_0.hex");
  write_status("status_0.hex");
  write_images("loads.hex");
  write_config();
}

/* One compressed chain load, then a LINEAR pattern that unloads its response */
static void test_codeword(void) {
  int nibbles;
  tester_start();
  sc_model_cw_dict_reset();
  sc_model_cw_clear();
  if (sc_model_cw_add_atpg(201, 60, 0) < 0) {
    fail("compressor refused the pattern");
  }
  nibbles = sc_model_build_cw_frames(0, SC_MASK_HOLD, 1, CAPTURE_CONFIG);
  if (nibbles < 0 || sc_model_rate_check(CAPTURE_CONFIG) != 0) {
    fail("CODEWORD build failed or breaks the rate rule");
  }
  printf("gls_vectors: CODEWORD frame of %d nibbles, %lld entries, %lld runs, %lld literals, "
         "%lld dictionary writes\n",
         nibbles, sc_model_cw_stat(SC_CW_STAT_ENTRIES), sc_model_cw_stat(SC_CW_STAT_RUNS),
         sc_model_cw_stat(SC_CW_STAT_LITERALS), sc_model_cw_stat(SC_CW_STAT_DICT_WRITES));
  if (sc_model_cw_stat(SC_CW_STAT_ENTRIES) == 0 || sc_model_cw_stat(SC_CW_STAT_DICT_WRITES) == 0) {
    fail("the CODEWORD frame neither reads nor writes the dictionary");
  }
  feed_stream();
  if (image_count != 1) {
    fail("the model did not capture the CODEWORD load");
  }
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    for (int k = 0; k < chain_len; k++) {
      int slice = chain_len - 1 - k;
      if (images[0][c][k] != sc_model_cw_bit(0, slice * SC_NUM_CHAINS + c)) {
        fail("the model decoded a bit that differs from the compressor input");
      }
    }
  }
  add_linear(202, 0);
  add_expect();
  require_pass();
  write_part("stream_0.hex");
  write_status("status_0.hex");
  write_images("loads.hex");
  write_config();
}

/* CRC error on the second pattern with a third in flight, RESUME and resend */
static void test_crc_resume(void) {
  uint64_t reference;

  /* Error-free run of the same patterns */
  tester_start();
  for (int seed = 301; seed <= 304; seed++) {
    add_linear(seed, 0);
  }
  reference = (uint64_t)sc_model_signature();
  part[0] = 0;

  tester_start();
  add_linear(301, 0);
  add_linear(302, 0x0400);
  add_linear(303, 0);
  if (sc_model_status(SC_ST_RESUME_WAIT) != 1 || sc_model_status(SC_ST_LOAD_ERROR_COUNT) != 1 ||
      sc_model_status(SC_ST_CAPTURE_COUNT) != 1) {
    fail("the model did not suppress the capture");
  }
  write_part("stream_0.hex");
  write_status("status_0.hex");

  add_resume(sc_model_status(SC_ST_CAPTURE_COUNT), sc_model_status(SC_ST_CONTROL_COMMIT_COUNT));
  add_linear(302, 0);
  add_linear(303, 0);
  add_linear(304, 0);
  if ((uint64_t)sc_model_signature() != reference) {
    fail("the resent run does not give the error-free signature");
  }
  add_expect();
  require_pass();
  write_part("stream_1.hex");
  write_status("status_1.hex");
  write_images("loads.hex");
  write_config();
}

/* LBIST session with one checkpoint, run with the right and a wrong EXPECT */
static void test_lbist(void) {
  uint32_t words[LV_WORDS];
  long long table[SC_LBIST_MAX_WINDOWS];
  long long signature;
  long long wrong;
  int windows;
  int window;

  sc_model_reset();
  sc_model_cut_clear();
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    sc_model_set_chain_length(c, chain_len);
  }
  sc_lbist_model_reset();
  windows = sc_lbist_model_run(LBIST_SEED, LBIST_PATTERNS, chain_len, 0, 0, 0);
  if (windows != 2 || sc_lbist_model_x_leak() != 0) {
    fail("the session must have two windows and no unknown bit in the MISR");
  }
  signature = sc_lbist_model_signature();
  for (int w = 0; w < windows - 1; w++) {
    table[w] = sc_lbist_model_checkpoint(w);
  }
  wrong = signature ^ LBIST_EXPECT_FLIP;
  window = sc_lbist_model_first_failing_window(table, windows - 1, wrong);
  if (window < 0 || sc_lbist_model_first_failing_window(table, windows - 1, signature) != -1) {
    fail("the re-run against the table does not find the wrong EXPECT");
  }

  words[LV_SEED_LO] = (uint32_t)LBIST_SEED;
  words[LV_SEED_HI] = (uint32_t)((uint64_t)LBIST_SEED >> 32);
  words[LV_PATTERNS] = LBIST_PATTERNS - 1;
  words[LV_MODE] = (uint32_t)chain_len | MODE_ENABLE;
  words[LV_MASK] = 0;
  words[LV_EXPECT_LO] = (uint32_t)signature;
  words[LV_EXPECT_HI] = (uint32_t)((uint64_t)signature >> 32);
  words[LV_WRONG_LO] = (uint32_t)wrong;
  words[LV_WRONG_HI] = (uint32_t)((uint64_t)wrong >> 32);
  words[LV_TABLE_LO] = (uint32_t)table[0];
  words[LV_TABLE_HI] = (uint32_t)((uint64_t)table[0] >> 32);
  words[LV_RESULT_PASS] = RESULT_PASS;
  words[LV_RESULT_FAIL] =
      RESULT_FAIL | (CAUSE_MISMATCH << 4) | (DIAG_FOUND << 8) | ((uint32_t)window << 16);
  words[LV_PROGRESS] = ((uint32_t)(windows - 1) << 16) | (LBIST_PATTERNS & 0xffff);
  words[LV_CAPTURES] = LBIST_PATTERNS;
  words[LV_STATUS_PASS] = STATUS_DONE;
  words[LV_STATUS_FAIL] = STATUS_DONE | STATUS_FAIL;
  words[LV_TIMING] = LBIST_TIMING;
  words[LV_RESET_CYCLES] = LBIST_RESET_CYCLES;
  write_words("lbist.hex", words, LV_WORDS);
  printf("gls_vectors: %d patterns, L = %d, signature %016llx, checkpoint 0 %016llx, wrong EXPECT "
         "fails in window %d\n",
         LBIST_PATTERNS, chain_len, (unsigned long long)signature, (unsigned long long)table[0],
         window);

  image_count = 0;
  for (int p = 0; p < LBIST_PATTERNS; p++) {
    for (int c = 0; c < SC_NUM_CHAINS; c++) {
      for (int k = 0; k < chain_len; k++) {
        int bit = sc_lbist_model_load_bit(p, c, k);
        if (bit < 0) {
          fail("the model has no load bit for a cell");
        }
        images[image_count][c][k] = (uint8_t)bit;
      }
    }
    image_count++;
  }
  write_images("loads.hex");
}

/* TAP vectors: trst_n, tms and tdi of each TCK cycle, and the model's outputs after it */
static uint32_t tap_vectors[4096];
static int tap_count;
static uint32_t tap_random = 0x2545f491;

static int next_random_bit(void) {
  tap_random ^= tap_random << 13;
  tap_random ^= tap_random >> 17;
  tap_random ^= tap_random << 5;
  return (int)(tap_random & 1);
}

static void tap_cycle(int trst_n, int tms, int tdi) {
  if (!trst_n) {
    sc_tap_model_trst();
  }
  sc_tap_model_rise(tms, tdi);
  if (!trst_n) {
    sc_tap_model_trst();
  }
  sc_tap_model_fall(0);
  tap_vectors[tap_count++] = (uint32_t)(trst_n | (tms << 1) | (tdi << 2)) |
                             ((uint32_t)sc_tap_model_expect() << 8);
}

static void tap_shift(int length, int ir) {
  tap_cycle(1, 1, 0);
  if (ir) {
    tap_cycle(1, 1, 0);
  }
  tap_cycle(1, 0, 0);
  tap_cycle(1, 0, 0);
  for (int i = 0; i < length; i++) {
    tap_cycle(1, i == length - 1, ir ? 1 : next_random_bit());
  }
  tap_cycle(1, 1, 0);
  tap_cycle(1, 0, 0);
}

static void test_tap(void) {
  sc_tap_model_init(IDCODE_DEFAULT);
  tap_count = 0;

  /* TRST, then IDCODE */
  tap_cycle(0, 1, 0);
  tap_cycle(0, 1, 0);
  tap_cycle(1, 0, 0);
  tap_shift(32, 0);

  /* BYPASS, then five TMS-high clocks back to IDCODE */
  tap_shift(8, 1);
  tap_shift(24, 0);
  for (int i = 0; i < 5; i++) {
    tap_cycle(1, 1, 0);
  }
  tap_cycle(1, 0, 0);
  tap_shift(32, 0);

  /* BYPASS again, TRST in Shift-DR, then IDCODE */
  tap_shift(8, 1);
  tap_cycle(1, 1, 0);
  tap_cycle(1, 0, 0);
  tap_cycle(1, 0, 0);
  for (int i = 0; i < 6; i++) {
    tap_cycle(1, 0, next_random_bit());
  }
  tap_cycle(0, 1, 0);
  tap_cycle(1, 0, 0);
  tap_shift(32, 0);

  write_words("tap.hex", tap_vectors, tap_count);
  {
    uint32_t count = (uint32_t)tap_count;
    write_words("tap_count.hex", &count, 1);
  }
  printf("gls_vectors: %d TCK cycles, IDCODE %08x\n", tap_count, IDCODE_DEFAULT);
}

int main(int argc, char **argv) {
  if (argc != 4) {
    fprintf(stderr, "usage: %s TEST CHAIN_LEN OUT_DIR\n", argv[0]);
    return 2;
  }
  chain_len = atoi(argv[2]);
  out_dir = argv[3];
  if (chain_len < 1 || chain_len > MAX_CELLS) {
    fail("chain length out of range");
  }
  images = calloc(MAX_IMAGES, sizeof(*images));
  if (!images) {
    fail("out of memory");
  }

  if (!strcmp(argv[1], "tap")) {
    test_tap();
  } else if (!strcmp(argv[1], "linear")) {
    test_linear();
  } else if (!strcmp(argv[1], "codeword")) {
    test_codeword();
  } else if (!strcmp(argv[1], "crc_resume")) {
    test_crc_resume();
  } else if (!strcmp(argv[1], "lbist") || !strcmp(argv[1], "power_up")) {
    test_lbist();
  } else {
    fail("unknown test");
  }
  return 0;
}
