/* Encoder target driver */

#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "sc_model_internal.h"

#define CELLS (SC_NUM_CHAINS * SC_MAX_CHAIN_LEN)
#define WARMUP 8

static int cell_order[CELLS];
static uint8_t care_value[CELLS];

/* Hash a readable seed name into a number */
static uint64_t seed_from_name(const char *name) {
  uint64_t hash = 0xcbf29ce484222325ULL;
  for (const char *p = name; *p; p++) {
    hash = (hash ^ (uint8_t)*p) * 0x100000001b3ULL;
  }
  return hash;
}

/* Draw distinct care cells uniformly, with random values */
static void draw_pattern(uint64_t *state, int care_bits) {
  for (int i = 0; i < CELLS; i++) {
    cell_order[i] = i;
  }
  for (int i = 0; i < care_bits; i++) {
    int j = i + (int)(sc_random_next(state) % (uint64_t)(CELLS - i));
    int swap = cell_order[i];
    cell_order[i] = cell_order[j];
    cell_order[j] = swap;
    care_value[i] = (uint8_t)(sc_random_next(state) & 1);
  }
}

/* Push the encoded frame through the model and read the loaded cells back */
static int check_through_model(int care_bits) {
  int events = 0;
  sc_model_reset();
  sc_model_config(SC_MAX_CHAIN_LEN, WARMUP);
  sc_model_take_path();
  sc_model_stream_clear();
  if (sc_model_build_linear(SC_MASK_HOLD, 0) != 0) {
    return 0;
  }
  for (int i = 0; i < sc_model_stream_length(); i++) {
    events |= sc_model_push_nibble(sc_model_stream_nibble(i));
  }
  if (!(events & SC_EV_CAPTURE) || (events & SC_EV_LOAD_ERROR)) {
    return 0;
  }
  for (int i = 0; i < care_bits; i++) {
    int chain = cell_order[i] / SC_MAX_CHAIN_LEN;
    int cell = cell_order[i] % SC_MAX_CHAIN_LEN;
    if (sc_model_loaded(chain, cell) != care_value[i]) {
      return 0;
    }
  }
  return 1;
}

int main(int argc, char **argv) {
  if (argc != 5) {
    fprintf(stderr, "usage: %s CARE_PERCENT PATTERNS SEED_NAME TARGET_PERCENT\n", argv[0]);
    return 2;
  }
  double care_percent = atof(argv[1]);
  int patterns = atoi(argv[2]);
  const char *seed_name = argv[3];
  double target = atof(argv[4]);
  int care_bits = (int)(care_percent * CELLS / 100.0 + 0.5);
  uint64_t state = seed_from_name(seed_name);
  int encoded = 0;
  clock_t start = clock();

  printf("encoder: %.1f%% care bits (%d of %d cells), L = %d, W = %d, %d patterns, seed \"%s\"\n",
         care_percent, care_bits, CELLS, SC_MAX_CHAIN_LEN, WARMUP, patterns, seed_name);
  fflush(stdout);

  sc_model_reset();
  sc_model_config(SC_MAX_CHAIN_LEN, WARMUP);
  for (int p = 0; p < patterns; p++) {
    draw_pattern(&state, care_bits);
    sc_model_reset();
    sc_model_config(SC_MAX_CHAIN_LEN, WARMUP);
    sc_model_care_clear();
    for (int i = 0; i < care_bits; i++) {
      int chain = cell_order[i] / SC_MAX_CHAIN_LEN;
      int cell = cell_order[i] % SC_MAX_CHAIN_LEN;
      if (sc_model_care_add(chain, cell, care_value[i]) != 0) {
        printf("FAIL: care bit (%d, %d) refused\n", chain, cell);
        return 1;
      }
    }
    int result = sc_model_encode(p);
    if (result < 0) {
      printf("FAIL: pattern %d solved but did not re-simulate\n", p);
      return 1;
    }
    if (result == 1) {
      if (!check_through_model(care_bits)) {
        printf("FAIL: pattern %d encoded but the model loaded other values\n", p);
        return 1;
      }
      encoded++;
    }
    if ((p + 1) % 10 == 0 || p + 1 == patterns) {
      printf("  %4d patterns, %4d encoded\n", p + 1, encoded);
      fflush(stdout);
    }
  }

  double seconds = (double)(clock() - start) / CLOCKS_PER_SEC;
  double fraction = 100.0 * encoded / patterns;
  int met = fraction >= target;
  printf("encoder target %.0f%% at %.1f%% care bits: %d of %d encoded (%.1f%%), %s, %.1f s\n",
         target, care_percent, encoded, patterns, fraction, met ? "met" : "MISSED", seconds);
  return met ? 0 : 1;
}
