/* LBIST session model self-test and command-line runner */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sc_lbist_model.h"
#include "sc_model_internal.h"
#include "sc_tables.h"
#include "sc_test_check.h"

#define SEED_A 0x5c1acca1b15700d1LL
#define SEED_B 0x0000000000000001LL
#define TABLE_SIZE SC_LBIST_MAX_WINDOWS

/* Good CUT with every chain of one length */
static void setup(int length) {
  sc_model_reset();
  sc_model_cut_clear();
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    sc_model_set_chain_length(c, length);
  }
  sc_lbist_model_reset();
}

/* Checkpoints and final signature of the last run as a table */
static void save_table(long long *table, long long *expected) {
  memset(table, 0, sizeof(long long) * TABLE_SIZE);
  for (int w = 0; w < sc_lbist_model_windows() - 1; w++) {
    table[w] = sc_lbist_model_checkpoint(w);
  }
  *expected = sc_lbist_model_signature();
}

static void test_builtin(void) {
  printf("built-in checks\n");
  setup(9);
  CHECK_EQ(sc_lbist_model_selftest(), 0);
  sc_model_set_chain_length(3, 4);
  sc_model_set_chain_length(77, 1200);
  CHECK_EQ(sc_lbist_model_selftest(), 0);
}

static void test_windows(void) {
  static const int one_window[] = {1, 2, 100, 255, 256};
  printf("windows and checkpoints\n");
  setup(6);
  for (unsigned i = 0; i < sizeof(one_window) / sizeof(one_window[0]); i++) {
    CHECK_EQ(sc_lbist_model_run(SEED_A, one_window[i], 6, 0, 0, 0), 1);
    CHECK_EQ(sc_lbist_model_windows(), 1);
    CHECK_EQ(sc_lbist_model_checkpoint(0), sc_lbist_model_signature());
  }
  CHECK_EQ(sc_lbist_model_run(SEED_A, 257, 6, 0, 0, 0), 2);

  /* N = 256k gives W = k and checkpoint W - 1 equals the final signature */
  for (int k = 1; k <= 4; k++) {
    long long checkpoints[4];
    CHECK_EQ(sc_lbist_model_run(SEED_A, 256 * k, 6, 0, 0, 0), k);
    CHECK_EQ(sc_lbist_model_checkpoint(k - 1), sc_lbist_model_signature());
    for (int w = 0; w < k; w++) {
      checkpoints[w] = sc_lbist_model_checkpoint(w);
    }
    /* Checkpoint w is the final signature of 256(w + 1) patterns */
    for (int w = 0; w < k - 1; w++) {
      long long longer = checkpoints[w];
      CHECK_EQ(sc_lbist_model_run(SEED_A, 256 * (w + 1), 6, 0, 0, 0), w + 1);
      CHECK_EQ(sc_lbist_model_signature(), longer);
    }
  }
  CHECK_EQ(sc_lbist_model_run(SEED_A, 65536, 1, 0, 0, 0), 256);
  CHECK_EQ(sc_lbist_model_checkpoint(255), sc_lbist_model_signature());
  CHECK_EQ(sc_lbist_model_checkpoint(256), 0);
  CHECK_EQ(sc_lbist_model_checkpoint(-1), 0);
}

/* Seed 0 keeps the ring at zero, so a good CUT captures zeros */
static void test_zero_seed(void) {
  const int length = 7;
  const int patterns = 40;
  printf("zero seed and one stuck-at cell, worked by hand\n");
  setup(length);
  CHECK_EQ(sc_lbist_model_run(0, patterns, length, 0, 0, 0), 1);
  CHECK_EQ(sc_lbist_model_signature(), 0);
  CHECK_EQ(sc_lbist_model_x_leak(), 0);

  /* One stuck-at-1 cell leaves a single one in each response */
  int chain = 45;
  int cell = 2;
  sc_model_cut_set_defect(chain, cell, 1);
  CHECK_EQ(sc_lbist_model_run(0, patterns, length, 0, 0, 0), 1);
  uint64_t misr = 0;
  for (int p = 0; p < patterns; p++) {
    for (int j = 0; j < length; j++) {
      misr = sc_misr_step(misr, j == length - 1 - cell ? sc_cmp_column[chain] : 0);
    }
  }
  CHECK_EQ(sc_lbist_model_signature(), misr);

  /* Its group masked, nothing reaches the MISR */
  CHECK_EQ(sc_lbist_model_run(0, patterns, length, 1 << (chain / 8), 0, 0), 1);
  CHECK_EQ(sc_lbist_model_signature(), 0);

  /* A chain shorter than the cell's distance from its end cuts the unload off */
  sc_model_cut_clear();
  sc_model_set_chain_length(chain, 3);
  sc_model_cut_set_defect(chain, 0, 1);
  CHECK_EQ(sc_lbist_model_run(0, 2, length, 0, 0, 0), 1);
  misr = 0;
  for (int p = 0; p < 2; p++) {
    for (int j = 0; j < length; j++) {
      misr = sc_misr_step(misr, j == 2 ? sc_cmp_column[chain] : 0);
    }
  }
  CHECK_EQ(sc_lbist_model_signature(), misr);
}

/* One pattern, captured cell by cell with the scalar capture function */
static void test_capture_cells(void) {
  const int length = 9;
  const int mask = 0x0210;
  int loaded[SC_NUM_CHAINS][16];
  int captured[SC_NUM_CHAINS][16];
  printf("one pattern against the scalar capture function\n");
  setup(length);
  for (int c = 0; c < SC_NUM_CHAINS; c += 3) {
    sc_model_set_chain_length(c, 1 + c % length);
  }
  sc_model_cut_set_defect(7, 0, 1);
  sc_model_cut_set_defect(60, 8, 0);
  sc_lbist_model_defect_window(61, 3, 1, 0, 0, 1);
  sc_lbist_model_defect_window(62, 3, 1, 1, 1, 1);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 1, length, mask, 0, 0), 1);
  CHECK_EQ(sc_lbist_model_x_leak(), 0);

  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    for (int i = 0; i < sc_model_chain_length(c); i++) {
      loaded[c][i] = sc_lbist_model_load_bit(0, c, i);
      CHECK(loaded[c][i] >= 0, "cell %d of chain %d not loaded", i, c);
    }
  }
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    int right = (c + SC_CUT_RIGHT_OFFSET) % SC_NUM_CHAINS;
    int other = (c + SC_CUT_OTHER_OFFSET) % SC_NUM_CHAINS;
    for (int i = 0; i < sc_model_chain_length(c); i++) {
      int right_value = i + 1 < sc_model_chain_length(right) ? loaded[right][i + 1] : 0;
      int other_value = i < sc_model_chain_length(other) ? loaded[other][i] : 0;
      captured[c][i] =
          sc_lbist_model_cut_capture(0, 0, c, i, loaded[c][i], right_value, other_value);
    }
  }

  uint64_t misr = 0;
  for (int j = 0; j < length; j++) {
    uint8_t bits[SC_NUM_CHAINS];
    for (int c = 0; c < SC_NUM_CHAINS; c++) {
      int chain_length = sc_model_chain_length(c);
      bits[c] = 0;
      if (j < chain_length && !((mask >> (c / 8)) & 1)) {
        bits[c] = (uint8_t)captured[c][chain_length - 1 - j];
      }
    }
    misr = sc_misr_step(misr, sc_compact(bits));
  }
  CHECK_EQ(sc_lbist_model_signature(), misr);
}

static void test_run_options(void) {
  printf("seeds, pulses and runs\n");
  setup(11);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 300, 11, 0, 0, 0), 2);
  long long single = sc_lbist_model_signature();
  CHECK(single != 0, "signature of a random session is zero");
  CHECK_EQ(sc_lbist_model_x_leak(), 0);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 300, 11, 0, 1, 0), 2);
  CHECK_EQ(sc_lbist_model_signature(), single);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 300, 11, 0, 0, 1), 2);
  CHECK_EQ(sc_lbist_model_signature(), single);
  CHECK_EQ(sc_lbist_model_run(SEED_B, 300, 11, 0, 0, 0), 2);
  CHECK(sc_lbist_model_signature() != single, "two seeds give one signature");
  CHECK_EQ(sc_lbist_model_run(SEED_A, 300, 11, 0x0001, 0, 0), 2);
  CHECK(sc_lbist_model_signature() != single, "a mask changes nothing");

  /* One pattern */
  CHECK_EQ(sc_lbist_model_run(SEED_A, 1, 11, 0, 0, 0), 1);
  CHECK(sc_lbist_model_signature() != 0, "one pattern gives a zero signature");
  CHECK_EQ(sc_lbist_model_load_bit(0, 0, 11), -1);
  CHECK_EQ(sc_lbist_model_load_bit(1, 0, 0), -1);

  /* Refused arguments keep the last run */
  CHECK_EQ(sc_lbist_model_run(SEED_A, 1, 11, -1, 0, 0), -1);
  CHECK_EQ(sc_lbist_model_windows(), 1);
}

/* The load of pattern p puts phase-shifter output c of R_(pL + L - 1 - i) into cell i */
static void test_load_bits(void) {
  const int length = 10;
  printf("load bits in unequal chains\n");
  setup(length);
  sc_model_set_chain_length(5, 4);
  sc_model_set_chain_length(6, 14);
  sc_model_set_chain_length(127, 1);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 20, length, 0, 0, 0), 1);
  for (int p = 0; p < 20; p += 7) {
    uint64_t ring = (uint64_t)SEED_A;
    uint64_t states[64];
    for (int s = 0; s < p * length; s++) {
      ring = sc_ring_step(ring, 0);
    }
    for (int j = 0; j < length; j++) {
      states[j] = ring;
      ring = sc_ring_step(ring, 0);
    }
    for (int c = 0; c < SC_NUM_CHAINS; c++) {
      int chain_length = sc_model_chain_length(c);
      for (int i = 0; i < 16; i++) {
        int expected = (i < length && i < chain_length) ? sc_ps_output(states[length - 1 - i], c)
                                                        : -1;
        CHECK_EQ(sc_lbist_model_load_bit(p, c, i), expected);
      }
    }
  }
}

static void test_x_cells(void) {
  const int length = 12;
  printf("unknown cells and chains longer than L\n");
  setup(length);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 50, length, 0, 0, 0), 1);
  long long clean = sc_lbist_model_signature();
  CHECK_EQ(sc_lbist_model_x_leak(), 0);

  /* An X cell in a masked group is harmless, unmasked it leaks once a pattern */
  sc_model_cut_set_x(20, 5);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 50, length, 1 << 2, 0, 0), 1);
  CHECK_EQ(sc_lbist_model_x_leak(), 0);
  long long masked = sc_lbist_model_signature();
  sc_model_cut_clear();
  CHECK_EQ(sc_lbist_model_run(SEED_A, 50, length, 1 << 2, 0, 0), 1);
  CHECK_EQ(sc_lbist_model_signature(), masked);
  CHECK(masked != clean, "masking group 2 changes nothing");
  sc_model_cut_set_x(20, 5);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 50, length, 0, 0, 0), 1);
  CHECK_EQ(sc_lbist_model_x_leak(), 50);

  /* Cells beyond L start unknown and reach the MISR unless masked */
  sc_model_cut_clear();
  sc_model_set_chain_length(90, length + 3);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 50, length, 0, 0, 0), 1);
  CHECK(sc_lbist_model_x_leak() > 0, "no leak from a chain longer than L");
  CHECK_EQ(sc_lbist_model_run(SEED_A, 50, length, 1 << (90 / 8), 0, 0), 1);
  CHECK_EQ(sc_lbist_model_x_leak(), 0);

  /* The first unload is masked, so the unknown start of equal chains never leaks */
  setup(length);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 3, length, 0, 0, 0), 1);
  CHECK_EQ(sc_lbist_model_x_leak(), 0);
}

static void test_masked_defect(void) {
  const int length = 8;
  printf("a masked group hides its defects\n");
  setup(length);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 100, length, 1 << 9, 0, 0), 1);
  long long good_masked = sc_lbist_model_signature();
  CHECK_EQ(sc_lbist_model_run(SEED_A, 100, length, 0, 0, 0), 1);
  long long good = sc_lbist_model_signature();

  sc_model_cut_set_defect(75, 3, 0);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 100, length, 1 << 9, 0, 0), 1);
  CHECK_EQ(sc_lbist_model_signature(), good_masked);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 100, length, 0, 0, 0), 1);
  CHECK(sc_lbist_model_signature() != good, "unmasked defect not seen");

  /* Scheduled defects the same way */
  sc_model_cut_clear();
  sc_lbist_model_defect_window(72, 0, 1, 0, 99, 3);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 100, length, 1 << 9, 0, 0), 1);
  CHECK_EQ(sc_lbist_model_signature(), good_masked);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 100, length, 0, 0, 0), 1);
  CHECK(sc_lbist_model_signature() != good, "unmasked scheduled defect not seen");
  sc_lbist_model_reset();
  CHECK_EQ(sc_lbist_model_run(SEED_A, 100, length, 0, 0, 0), 1);
  CHECK_EQ(sc_lbist_model_signature(), good);
}

/* Stuck-at 0 or 1 in one pattern: exactly one of them changes the capture */
static int defect_window_of(int patterns, int length, int pattern, const long long *table,
                            long long expected) {
  int windows[2];
  for (int value = 0; value < 2; value++) {
    sc_lbist_model_reset();
    sc_lbist_model_defect_window(33, 4, value, pattern, pattern, 3);
    CHECK(sc_lbist_model_run(SEED_A, patterns, length, 0, 0, 1) > 0, "run refused");
    windows[value] = sc_lbist_model_first_failing_window(table, TABLE_SIZE, expected);
  }
  CHECK((windows[0] < 0) != (windows[1] < 0), "pattern %d: windows %d and %d", pattern,
        windows[0], windows[1]);
  return windows[0] < 0 ? windows[1] : windows[0];
}

static void test_failing_window(void) {
  static const int patterns_at[] = {0, 1, 254, 255, 256, 257, 511, 512, 700, 767, 768, 990, 999};
  const int length = 6;
  const int patterns = 1000;
  long long table[TABLE_SIZE];
  long long expected;
  printf("first failing window after a scheduled defect\n");
  setup(length);
  CHECK_EQ(sc_lbist_model_run(SEED_A, patterns, length, 0, 0, 0), 4);
  save_table(table, &expected);
  CHECK_EQ(sc_lbist_model_first_failing_window(table, TABLE_SIZE, expected), -1);
  CHECK_EQ(sc_lbist_model_first_failing_window(table, 2, expected), -2);

  for (unsigned i = 0; i < sizeof(patterns_at) / sizeof(patterns_at[0]); i++) {
    int pattern = patterns_at[i];
    CHECK_EQ(defect_window_of(patterns, length, pattern, table, expected), pattern / 256);
  }

  /* A defect from pattern 600 on */
  sc_lbist_model_reset();
  sc_lbist_model_defect_window(10, 1, 0, 600, 999, 3);
  sc_lbist_model_defect_window(11, 2, 1, 600, 999, 3);
  CHECK_EQ(sc_lbist_model_run(SEED_A, patterns, length, 0, 0, 1), 4);
  CHECK_EQ(sc_lbist_model_first_failing_window(table, TABLE_SIZE, expected), 2);
  CHECK_EQ(sc_lbist_model_checkpoint(1), table[1]);

  /* A defect of the first run only is not reproduced */
  sc_lbist_model_reset();
  sc_lbist_model_defect_window(10, 1, 0, 600, 999, 1);
  sc_lbist_model_defect_window(11, 2, 1, 600, 999, 1);
  CHECK_EQ(sc_lbist_model_run(SEED_A, patterns, length, 0, 0, 0), 4);
  CHECK_EQ(sc_lbist_model_first_failing_window(table, TABLE_SIZE, expected), 2);
  CHECK_EQ(sc_lbist_model_run(SEED_A, patterns, length, 0, 0, 1), 4);
  CHECK_EQ(sc_lbist_model_first_failing_window(table, TABLE_SIZE, expected), -1);
  CHECK_EQ(sc_lbist_model_signature(), expected);

  /* Fewer than 256 patterns: the only window is 0 */
  setup(length);
  CHECK_EQ(sc_lbist_model_run(SEED_A, 200, length, 0, 0, 0), 1);
  save_table(table, &expected);
  CHECK_EQ(defect_window_of(200, length, 199, table, expected), 0);
  sc_lbist_model_reset();
  CHECK_EQ(sc_lbist_model_run(SEED_A, 200, length, 0, 0, 1), 1);
  CHECK_EQ(sc_lbist_model_first_failing_window(NULL, 0, expected), -1);
  CHECK_EQ(sc_lbist_model_first_failing_window(NULL, 0, expected ^ 1), 0);
}

static void test_cut_capture(void) {
  printf("capture function with scheduled defects\n");
  setup(8);
  sc_lbist_model_defect_window(4, 2, 1, 10, 12, 2);
  CHECK_EQ(sc_lbist_model_cut_capture(11, 1, 4, 2, 0, 0, 0), 1);
  CHECK_EQ(sc_lbist_model_cut_capture(11, 0, 4, 2, 0, 0, 0), 0);
  CHECK_EQ(sc_lbist_model_cut_capture(9, 1, 4, 2, 0, 0, 0), 0);
  CHECK_EQ(sc_lbist_model_cut_capture(13, 1, 4, 2, 0, 0, 0), 0);
  CHECK_EQ(sc_lbist_model_cut_capture(11, 1, 4, 1, 0, 1, 1), 1);
  CHECK_EQ(sc_lbist_model_cut_capture(11, 1, 4, 1, 1, 1, 1), 0);
  sc_lbist_model_defect_window(4, 9, 1, 0, 100, 3);
  CHECK_EQ(sc_lbist_model_cut_capture(11, 1, 4, 9, 0, 0, 0), 0);
  printf("three windows out of range, each refused with a message:\n");
  fflush(stdout);
  sc_lbist_model_defect_window(128, 0, 1, 0, 1, 3);
  sc_lbist_model_defect_window(0, 0, 2, 0, 1, 3);
  sc_lbist_model_defect_window(0, 0, 1, 5, 4, 3);
  CHECK_EQ(sc_lbist_model_cut_capture(0, 0, 0, 0, 0, 0, 0), 0);
  sc_lbist_model_reset();
  CHECK_EQ(sc_lbist_model_cut_capture(11, 1, 4, 2, 0, 0, 0), 0);
}

/* session key=value ...: print the results for an outside reference */
static int run_session(int argc, char **argv) {
  long long seed = 1;
  int patterns = 1;
  int length = 8;
  int mask = 0;
  int double_pulse = 0;
  int run = 0;
  int load_pattern = -1;

  sc_model_reset();
  sc_model_cut_clear();
  sc_lbist_model_reset();
  for (int a = 0; a < argc; a++) {
    char *value = strchr(argv[a], '=');
    if (!value) {
      fprintf(stderr, "bad argument %s\n", argv[a]);
      return 2;
    }
    *value++ = '\0';
    if (!strcmp(argv[a], "seed")) {
      seed = (long long)strtoull(value, NULL, 16);
    } else if (!strcmp(argv[a], "patterns")) {
      patterns = atoi(value);
    } else if (!strcmp(argv[a], "len")) {
      length = atoi(value);
    } else if (!strcmp(argv[a], "mask")) {
      mask = (int)strtol(value, NULL, 16);
    } else if (!strcmp(argv[a], "double")) {
      double_pulse = atoi(value);
    } else if (!strcmp(argv[a], "run")) {
      run = atoi(value);
    } else if (!strcmp(argv[a], "load")) {
      load_pattern = atoi(value);
    } else if (!strcmp(argv[a], "chains")) {
      char *item = strtok(value, ",");
      for (int c = 0; c < SC_NUM_CHAINS && item; c++, item = strtok(NULL, ",")) {
        sc_model_set_chain_length(c, atoi(item));
      }
    } else if (!strcmp(argv[a], "x")) {
      int chain;
      int cell;
      for (char *item = strtok(value, ","); item; item = strtok(NULL, ",")) {
        if (sscanf(item, "%d.%d", &chain, &cell) == 2) {
          sc_model_cut_set_x(chain, cell);
        }
      }
    } else if (!strcmp(argv[a], "defect")) {
      int chain;
      int cell;
      int stuck;
      for (char *item = strtok(value, ","); item; item = strtok(NULL, ",")) {
        if (sscanf(item, "%d.%d.%d", &chain, &cell, &stuck) == 3) {
          sc_model_cut_set_defect(chain, cell, stuck);
        }
      }
    } else if (!strcmp(argv[a], "window")) {
      int field[6];
      for (char *item = strtok(value, ","); item; item = strtok(NULL, ",")) {
        if (sscanf(item, "%d.%d.%d.%d.%d.%d", &field[0], &field[1], &field[2], &field[3],
                   &field[4], &field[5]) == 6) {
          sc_lbist_model_defect_window(field[0], field[1], field[2], field[3], field[4],
                                       field[5]);
        }
      }
    } else {
      fprintf(stderr, "unknown key %s\n", argv[a]);
      return 2;
    }
  }

  int windows = sc_lbist_model_run(seed, patterns, length, mask, double_pulse, run);
  printf("windows %d\n", windows);
  for (int w = 0; w < windows; w++) {
    printf("checkpoint %d %016llx\n", w, (unsigned long long)sc_lbist_model_checkpoint(w));
  }
  printf("signature %016llx\n", (unsigned long long)sc_lbist_model_signature());
  printf("xleak %d\n", sc_lbist_model_x_leak());
  if (load_pattern >= 0) {
    for (int c = 0; c < SC_NUM_CHAINS; c++) {
      printf("load %d %d ", load_pattern, c);
      for (int i = 0; i < sc_model_chain_length(c); i++) {
        int bit = sc_lbist_model_load_bit(load_pattern, c, i);
        putchar(bit < 0 ? '-' : '0' + bit);
      }
      putchar('\n');
    }
  }
  return 0;
}

int main(int argc, char **argv) {
  if (argc > 1 && !strcmp(argv[1], "session")) {
    return run_session(argc - 2, argv + 2);
  }
  test_builtin();
  test_windows();
  test_zero_seed();
  test_capture_cells();
  test_run_options();
  test_load_bits();
  test_x_cells();
  test_masked_defect();
  test_failing_window();
  test_cut_capture();
  printf("LBIST model self-test: %d checks\n", checks);
  printf("TEST PASSED\n");
  return 0;
}
