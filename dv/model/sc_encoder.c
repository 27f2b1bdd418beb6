/* GF(2) encoder for LINEAR patterns */

#include <stdlib.h>
#include <string.h>

#include "sc_model_internal.h"
#include "sc_tables.h"

#define MAX_VARIABLES (4 * SC_MAX_NIBBLES)
#define MAX_WORDS ((MAX_VARIABLES + 63) / 64)
#define MAX_CARE (SC_NUM_CHAINS * SC_MAX_CHAIN_LEN)

struct care_bit {
  int slice;
  int chain;
  int value;
};

static struct care_bit care[MAX_CARE];
static int care_count;
static int mask_wanted;
static int mask_value;

/* Symbolic ring state, one variable mask per ring bit */
static uint64_t ring_rows[2][SC_RING_BITS][MAX_WORDS];

/* Echelon rows: the pivot of a row is its highest variable */
static uint64_t pivot_rows[MAX_VARIABLES][MAX_WORDS];
static uint8_t pivot_rhs[MAX_VARIABLES];
static uint8_t has_pivot[MAX_VARIABLES];

static uint64_t solution[MAX_WORDS];
static int slice_start[SC_MAX_CHAIN_LEN + 1];
static struct care_bit sorted[MAX_CARE];

void sc_model_care_clear(void) {
  care_count = 0;
  mask_wanted = 0;
}

int sc_model_care_add(int chain, int cell, int value) {
  int load = sc_model_load_length();
  if (chain < 0 || chain >= SC_NUM_CHAINS || cell < 0 || cell >= load ||
      cell >= sc_model_chain_length(chain) || care_count == MAX_CARE) {
    return -1;
  }
  care[care_count].slice = load - 1 - cell;
  care[care_count].chain = chain;
  care[care_count].value = value & 1;
  care_count++;
  return 0;
}

void sc_model_care_mask(int mask) {
  mask_wanted = 1;
  mask_value = mask & 0xffff;
}

int sc_model_care_count(void) { return care_count; }

/* Add one equation, returning 0 when it contradicts the earlier ones */
static int add_equation(uint64_t *row, int words, int rhs) {
  for (int w = words - 1; w >= 0; w--) {
    while (row[w]) {
      int variable = 64 * w + 63 - __builtin_clzll(row[w]);
      if (!has_pivot[variable]) {
        memcpy(pivot_rows[variable], row, (size_t)(w + 1) * sizeof(uint64_t));
        pivot_rhs[variable] = (uint8_t)rhs;
        has_pivot[variable] = 1;
        return 1;
      }
      const uint64_t *pivot = pivot_rows[variable];
      for (int i = 0; i <= w; i++) {
        row[i] ^= pivot[i];
      }
      rhs ^= pivot_rhs[variable];
    }
  }
  return rhs == 0;
}

/* Combine the ring rows of one phase-shifter output */
static int output_equation(uint64_t rows[SC_RING_BITS][MAX_WORDS], int output, int words,
                           uint64_t *equation) {
  memset(equation, 0, (size_t)words * sizeof(uint64_t));
  for (int bit = 0; bit < SC_RING_BITS; bit++) {
    if ((sc_ps_row[output] >> bit) & 1) {
      for (int w = 0; w < words; w++) {
        equation[w] ^= rows[bit][w];
      }
    }
  }
  return words;
}

/* Re-simulate the ring and phase shifter with the solution */
static int verify(int warmup, int load) {
  uint64_t ring = 0;
  int index = 0;
  for (int t = 0; t < warmup + load; t++) {
    ring = sc_ring_step(ring, sc_inject_buffer[t]);
    if (t < warmup) {
      continue;
    }
    int slice = t - warmup;
    for (; index < care_count && sorted[index].slice == slice; index++) {
      if (sc_ps_output(ring, sorted[index].chain) != sorted[index].value) {
        return 0;
      }
    }
  }
  return !mask_wanted || sc_ps_mask(ring) == mask_value;
}

int sc_model_encode(int seed) {
  int warmup = sc_model_warmup_length();
  int load = sc_model_load_length();
  int nibbles = warmup + load;
  int variables = 4 * nibbles;
  int all_words = (variables + 63) / 64;
  int current = 0;
  uint64_t equation[MAX_WORDS];
  uint64_t state;

  /* Sort the care bits by slice */
  memset(slice_start, 0, sizeof(slice_start));
  for (int i = 0; i < care_count; i++) {
    slice_start[care[i].slice + 1]++;
  }
  for (int j = 0; j < load; j++) {
    slice_start[j + 1] += slice_start[j];
  }
  {
    int fill[SC_MAX_CHAIN_LEN];
    memcpy(fill, slice_start, sizeof(int) * (size_t)load);
    for (int i = 0; i < care_count; i++) {
      sorted[fill[care[i].slice]++] = care[i];
    }
  }

  /* Clear the ring and the echelon rows */
  memset(has_pivot, 0, (size_t)variables);
  for (int bit = 0; bit < SC_RING_BITS; bit++) {
    memset(ring_rows[0][bit], 0, (size_t)all_words * sizeof(uint64_t));
    memset(ring_rows[1][bit], 0, (size_t)all_words * sizeof(uint64_t));
  }

  /* Step the symbolic ring and add each slice's equations */
  for (int t = 0; t < nibbles; t++) {
    int words = (4 * (t + 1) + 63) / 64;
    uint64_t(*old_rows)[MAX_WORDS] = ring_rows[current];
    uint64_t(*new_rows)[MAX_WORDS] = ring_rows[current ^ 1];
    for (int bit = 0; bit < SC_RING_BITS; bit++) {
      memcpy(new_rows[bit], old_rows[(bit + SC_RING_BITS - 1) % SC_RING_BITS],
             (size_t)words * sizeof(uint64_t));
    }
    for (int tap = 0; tap < SC_RING_FEEDBACK_COUNT; tap++) {
      uint64_t *dst = new_rows[sc_ring_feedback_dst[tap]];
      const uint64_t *src = old_rows[sc_ring_feedback_src[tap]];
      for (int w = 0; w < words; w++) {
        dst[w] ^= src[w];
      }
    }
    for (int k = 0; k < 4; k++) {
      int variable = 4 * t + k;
      for (int bit = 0; bit < SC_RING_BITS; bit++) {
        if ((sc_ring_injector_mask[k] >> bit) & 1) {
          new_rows[bit][variable >> 6] ^= 1ULL << (variable & 63);
        }
      }
    }
    current ^= 1;

    if (t < warmup) {
      continue;
    }
    int slice = t - warmup;
    for (int i = slice_start[slice]; i < slice_start[slice + 1]; i++) {
      output_equation(ring_rows[current], sorted[i].chain, words, equation);
      if (!add_equation(equation, words, sorted[i].value)) {
        return 0;
      }
    }
    if (slice == load - 1 && mask_wanted) {
      for (int g = 0; g < SC_NUM_GROUPS; g++) {
        output_equation(ring_rows[current], SC_MASK_OUTPUT_BASE + g, words, equation);
        if (!add_equation(equation, words, (mask_value >> g) & 1)) {
          return 0;
        }
      }
    }
  }

  /* Back-substitute, filling free variables from the seed */
  state = sc_random_seed((uint64_t)(uint32_t)seed);
  memset(solution, 0, (size_t)all_words * sizeof(uint64_t));
  for (int variable = 0; variable < variables; variable++) {
    int value;
    if (has_pivot[variable]) {
      const uint64_t *row = pivot_rows[variable];
      value = pivot_rhs[variable];
      for (int w = 0; w <= (variable >> 6); w++) {
        value ^= __builtin_parityll(row[w] & solution[w]);
      }
    } else {
      value = (int)(sc_random_next(&state) & 1);
    }
    solution[variable >> 6] |= (uint64_t)value << (variable & 63);
  }

  /* Write the nibbles and check them */
  sc_inject_count = nibbles;
  for (int t = 0; t < nibbles; t++) {
    sc_inject_buffer[t] = (uint8_t)((solution[(4 * t) >> 6] >> ((4 * t) & 63)) & 0xf);
  }
  return verify(warmup, load) ? 1 : -1;
}
