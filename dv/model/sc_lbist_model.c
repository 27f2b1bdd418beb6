/* LBIST session reference model */

#include <stdio.h>
#include <string.h>

#include "sc_lbist_model.h"
#include "sc_model_internal.h"
#include "sc_tables.h"

#define ROWS SC_MAX_CHAIN_LEN
#define ALL_GROUPS 0xffff
#define CHAINS_PER_GROUP 8
#define COMPACTOR_OUTPUTS 8
#define LEAK_MAX 0x7fffffff

/* One bit per chain, bit c for chain c */
typedef unsigned __int128 cells_t;

enum cell_kind { KIND_NORMAL, KIND_UNKNOWN, KIND_STUCK };

struct window_defect {
  int chain;
  int cell;
  int value;
  int first;
  int last;
  int runs;
};

struct length_group {
  int length;
  cells_t chains;
};

/* Scan cells of the 128 chains, one row per cell index */
struct cut_state {
  cells_t value[ROWS];
  cells_t unknown[ROWS];
  int base;
  int max_len;
  int len[SC_NUM_CHAINS];
  cells_t in_chain[ROWS];
  cells_t x_cell[ROWS];
  cells_t stuck[ROWS];
  cells_t stuck_value[ROWS];
  struct length_group groups[SC_NUM_CHAINS];
  int group_count;
};

struct run_result {
  int valid;
  long long seed;
  int patterns;
  int chain_len;
  int mask;
  int run;
  int windows;
  int len[SC_NUM_CHAINS];
  uint64_t signature;
  uint64_t checkpoint[SC_LBIST_MAX_WINDOWS];
  uint64_t ring_at_pattern[SC_LBIST_MAX_PATTERNS];
  int x_leak;
  int cached_pattern;
  cells_t cached_slice[ROWS];
};

static struct window_defect schedule[SC_LBIST_MAX_DEFECTS];
static int schedule_count;
static struct cut_state cut;
static struct run_result last;
static cells_t column_mask[COMPACTOR_OUTPUTS];
static int columns_built;

/* Bit arithmetic */

static cells_t chain_bit(int chain) { return (cells_t)1 << chain; }

static int cells_bit(cells_t cells, int chain) { return (int)((cells >> chain) & 1); }

/* Result bit c is bit (c + offset) mod 128 of the source */
static cells_t rotate_down(cells_t cells, int offset) {
  if (offset == 0) {
    return cells;
  }
  return (cells >> offset) | (cells << (SC_NUM_CHAINS - offset));
}

static int cells_parity(cells_t cells) {
  return __builtin_parityll((uint64_t)cells) ^ __builtin_parityll((uint64_t)(cells >> 64));
}

static int cells_count(cells_t cells) {
  return __builtin_popcountll((uint64_t)cells) + __builtin_popcountll((uint64_t)(cells >> 64));
}

static cells_t ring_slice(uint64_t ring) {
  uint64_t words[2];
  sc_ps_slice(ring, words);
  return ((cells_t)words[1] << 64) | words[0];
}

static cells_t group_cells(int mask) {
  cells_t cells = 0;
  for (int g = 0; g < SC_NUM_GROUPS; g++) {
    if ((mask >> g) & 1) {
      cells |= (cells_t)0xff << (CHAINS_PER_GROUP * g);
    }
  }
  return cells;
}

static void build_columns(void) {
  if (columns_built) {
    return;
  }
  for (int k = 0; k < COMPACTOR_OUTPUTS; k++) {
    column_mask[k] = 0;
    for (int c = 0; c < SC_NUM_CHAINS; c++) {
      if ((sc_cmp_column[c] >> k) & 1) {
        column_mask[k] |= chain_bit(c);
      }
    }
  }
  columns_built = 1;
}

static unsigned compact(cells_t unload) {
  unsigned outputs = 0;
  for (int k = 0; k < COMPACTOR_OUTPUTS; k++) {
    outputs |= (unsigned)cells_parity(unload & column_mask[k]) << k;
  }
  return outputs;
}

/* Cell kinds, read from the main model's capture function */

static enum cell_kind cell_kind(int chain, int cell, int *stuck_value) {
  int from_zero = sc_model_cut_capture(chain, cell, 0, 0, 0);
  int from_one = sc_model_cut_capture(chain, cell, 1, 0, 0);
  if (from_zero == SC_CUT_UNKNOWN) {
    return KIND_UNKNOWN;
  }
  if (from_zero == from_one) {
    *stuck_value = from_zero;
    return KIND_STUCK;
  }
  return KIND_NORMAL;
}

static void add_length_group(int chain, int length) {
  for (int g = 0; g < cut.group_count; g++) {
    if (cut.groups[g].length == length) {
      cut.groups[g].chains |= chain_bit(chain);
      return;
    }
  }
  cut.groups[cut.group_count].length = length;
  cut.groups[cut.group_count].chains = chain_bit(chain);
  cut.group_count++;
}

/* Copy the main model's CUT, with every cell unknown */
static void setup_cut(void) {
  /* A capture call makes the main model set its default chain lengths first */
  sc_model_cut_capture(0, 0, 0, 0, 0);

  memset(&cut, 0, sizeof(cut));
  for (int i = 0; i < ROWS; i++) {
    cut.unknown[i] = ~(cells_t)0;
  }
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    cut.len[c] = sc_model_chain_length(c);
    if (cut.len[c] > cut.max_len) {
      cut.max_len = cut.len[c];
    }
    add_length_group(c, cut.len[c]);
    for (int i = 0; i < cut.len[c]; i++) {
      int stuck_value = 0;
      enum cell_kind kind = cell_kind(c, i, &stuck_value);
      cut.in_chain[i] |= chain_bit(c);
      if (kind == KIND_UNKNOWN) {
        cut.x_cell[i] |= chain_bit(c);
      } else if (kind == KIND_STUCK) {
        cut.stuck[i] |= chain_bit(c);
        if (stuck_value) {
          cut.stuck_value[i] |= chain_bit(c);
        }
      }
    }
  }
}

static int row_of(int cell) {
  int row = cut.base + cell;
  return row >= ROWS ? row - ROWS : row;
}

/* Scheduled defects */

static int scheduled_stuck(int chain, int cell, int pattern, int run) {
  int value = -1;
  for (int d = 0; d < schedule_count; d++) {
    const struct window_defect *defect = &schedule[d];
    if (defect->chain == chain && defect->cell == cell && pattern >= defect->first &&
        pattern <= defect->last && ((defect->runs >> run) & 1)) {
      value = defect->value;
    }
  }
  return value;
}

void sc_lbist_model_reset(void) {
  schedule_count = 0;
  last.valid = 0;
  last.windows = 0;
}

void sc_lbist_model_defect_window(int chain, int cell, int stuck_value, int first_pattern,
                                  int last_pattern, int runs) {
  if (chain < 0 || chain >= SC_NUM_CHAINS || cell < 0 || cell >= SC_MAX_CHAIN_LEN ||
      (stuck_value & ~1) || first_pattern < 0 || last_pattern < first_pattern || (runs & ~3)) {
    fprintf(stderr, "sc_lbist_model: defect window (%d, %d, %d, %d, %d, %d) out of range\n", chain,
            cell, stuck_value, first_pattern, last_pattern, runs);
    return;
  }
  if (schedule_count == SC_LBIST_MAX_DEFECTS) {
    fprintf(stderr, "sc_lbist_model: more than %d scheduled defects\n", SC_LBIST_MAX_DEFECTS);
    return;
  }
  schedule[schedule_count].chain = chain;
  schedule[schedule_count].cell = cell;
  schedule[schedule_count].value = stuck_value;
  schedule[schedule_count].first = first_pattern;
  schedule[schedule_count].last = last_pattern;
  schedule[schedule_count].runs = runs;
  schedule_count++;
}

int sc_lbist_model_cut_capture(int pattern, int run, int chain, int cell, int self, int right,
                               int other) {
  int stuck = scheduled_stuck(chain, cell, pattern, run);
  if (stuck >= 0 && chain >= 0 && chain < SC_NUM_CHAINS && cell >= 0 &&
      cell < sc_model_chain_length(chain)) {
    return stuck;
  }
  return sc_model_cut_capture(chain, cell, self, right, other);
}

/* Session steps */

static void shift_in(cells_t slice) {
  cut.base = cut.base == 0 ? ROWS - 1 : cut.base - 1;
  cut.value[cut.base] = slice;
  cut.unknown[cut.base] = 0;
}

/* Unload bit j of every chain, cut off at the chain length and masked */
static void unload_bit(int shift, cells_t keep, cells_t *value, cells_t *unknown) {
  *value = 0;
  *unknown = 0;
  for (int g = 0; g < cut.group_count; g++) {
    const struct length_group *group = &cut.groups[g];
    if (shift >= group->length) {
      continue;
    }
    int row = row_of(group->length - 1);
    *value |= cut.value[row] & group->chains;
    *unknown |= cut.unknown[row] & group->chains;
  }
  *value &= keep;
  *unknown &= keep;
}

/* Capture in place: row i needs old rows i and i + 1, so go up from cell 0 */
static void capture(int pattern, int run) {
  for (int i = 0; i < cut.max_len; i++) {
    int row = row_of(i);
    cells_t self_value = cut.value[row];
    cells_t self_unknown = cut.unknown[row];
    cells_t next_value = 0;
    cells_t next_unknown = 0;
    if (i + 1 < cut.max_len) {
      next_value = cut.value[row_of(i + 1)] & cut.in_chain[i + 1];
      next_unknown = cut.unknown[row_of(i + 1)] & cut.in_chain[i + 1];
    }
    cells_t right_value = rotate_down(next_value, SC_CUT_RIGHT_OFFSET);
    cells_t right_unknown = rotate_down(next_unknown, SC_CUT_RIGHT_OFFSET);
    cells_t other_value = rotate_down(self_value & cut.in_chain[i], SC_CUT_OTHER_OFFSET);
    cells_t other_unknown = rotate_down(self_unknown & cut.in_chain[i], SC_CUT_OTHER_OFFSET);

    /* An AND with a known zero input is known */
    cells_t right_zero = ~right_value & ~right_unknown;
    cells_t other_zero = ~other_value & ~other_unknown;
    cells_t and_unknown = ~(right_zero | other_zero) & (right_unknown | other_unknown);
    cells_t unknown = self_unknown | and_unknown | cut.x_cell[i];
    cells_t value = (self_value ^ (right_value & other_value)) & ~unknown;

    value = (value & ~cut.stuck[i]) | cut.stuck_value[i];
    unknown &= ~cut.stuck[i];
    cut.value[row] = value & cut.in_chain[i];
    cut.unknown[row] = unknown & cut.in_chain[i];
  }

  for (int d = 0; d < schedule_count; d++) {
    const struct window_defect *defect = &schedule[d];
    int stuck = scheduled_stuck(defect->chain, defect->cell, pattern, run);
    if (stuck < 0 || defect->cell >= cut.len[defect->chain]) {
      continue;
    }
    int row = row_of(defect->cell);
    cut.value[row] &= ~chain_bit(defect->chain);
    cut.unknown[row] &= ~chain_bit(defect->chain);
    if (stuck) {
      cut.value[row] |= chain_bit(defect->chain);
    }
  }
}

/* Run a session from its seed. With a shift limit of 0 or more the run stops
   before shift `limit` and only the MISR is returned; otherwise it fills `last`. */
static uint64_t run_session(long long seed, int patterns, int chain_len, int mask, int run,
                            long long limit) {
  int record = limit < 0;
  long long shifts = 0;

  build_columns();
  setup_cut();

  uint64_t ring = (uint64_t)seed;
  uint64_t misr = 0;
  cells_t keep = ~group_cells(mask);
  long long leak = 0;

  /* Loads 0 to N - 1, then the flush as load N */
  for (int p = 0; p <= patterns; p++) {
    int response = p > 0;
    if (record && p < patterns) {
      last.ring_at_pattern[p] = ring;
    }
    for (int j = 0; j < chain_len; j++) {
      cells_t value;
      cells_t unknown;
      if (shifts == limit) {
        return misr;
      }
      shifts++;
      unload_bit(j, keep, &value, &unknown);
      if (response) {
        misr = sc_misr_step(misr, compact(value));
        leak += cells_count(unknown);
      }
      shift_in(ring_slice(ring));
      ring = sc_ring_step(ring, 0);
    }

    /* Response p - 1 has entered the MISR */
    if (record && response && (p - 1) % SC_LBIST_WINDOW_PATTERNS == SC_LBIST_WINDOW_PATTERNS - 1) {
      last.checkpoint[(p - 1) / SC_LBIST_WINDOW_PATTERNS] = misr;
    }
    if (p < patterns) {
      capture(p, run);
    }
  }

  if (record) {
    last.x_leak = leak > LEAK_MAX ? LEAK_MAX : (int)leak;
  }
  return misr;
}

int sc_lbist_model_run(long long seed, int patterns, int chain_len, int mask, int double_pulse,
                       int run) {
  if (patterns < 1 || patterns > SC_LBIST_MAX_PATTERNS || chain_len < 1 ||
      chain_len > SC_MAX_CHAIN_LEN || (mask & ~ALL_GROUPS) || (double_pulse & ~1) || (run & ~1)) {
    return -1;
  }
  (void)double_pulse; /* the launch pulse of a double pulse is not modelled */

  memset(&last, 0, sizeof(last));
  last.seed = seed;
  last.patterns = patterns;
  last.chain_len = chain_len;
  last.mask = mask;
  last.run = run;
  last.windows = (patterns + SC_LBIST_WINDOW_PATTERNS - 1) / SC_LBIST_WINDOW_PATTERNS;
  last.cached_pattern = -1;

  last.signature = run_session(seed, patterns, chain_len, mask, run, -1);
  memcpy(last.len, cut.len, sizeof(last.len));
  last.checkpoint[last.windows - 1] = last.signature;
  last.valid = 1;
  return last.windows;
}

long long sc_lbist_model_signature_after(long long shifts) {
  long long total;
  if (!last.valid || shifts < 0) {
    return 0;
  }
  total = (long long)(last.patterns + 1) * last.chain_len;
  if (shifts >= total) {
    return (long long)last.signature;
  }
  return (long long)run_session(last.seed, last.patterns, last.chain_len, last.mask, last.run,
                                shifts);
}

/* Results of the last run */

long long sc_lbist_model_signature(void) { return (long long)last.signature; }

long long sc_lbist_model_checkpoint(int window) {
  if (window < 0 || window >= last.windows) {
    return 0;
  }
  return (long long)last.checkpoint[window];
}

int sc_lbist_model_windows(void) { return last.windows; }

int sc_lbist_model_x_leak(void) { return last.x_leak; }

int sc_lbist_model_load_bit(int pattern, int chain, int cell) {
  if (!last.valid || pattern < 0 || pattern >= last.patterns || chain < 0 ||
      chain >= SC_NUM_CHAINS || cell < 0 || cell >= last.chain_len || cell >= last.len[chain]) {
    return -1;
  }
  if (last.cached_pattern != pattern) {
    uint64_t ring = last.ring_at_pattern[pattern];
    for (int j = 0; j < last.chain_len; j++) {
      last.cached_slice[j] = ring_slice(ring);
      ring = sc_ring_step(ring, 0);
    }
    last.cached_pattern = pattern;
  }
  return cells_bit(last.cached_slice[last.chain_len - 1 - cell], chain);
}

int sc_lbist_model_first_failing_window(const long long *table, int table_entries,
                                        long long expected) {
  if (!last.valid) {
    return -1;
  }
  if (last.windows > 1 && (table == NULL || table_entries < last.windows - 1)) {
    return -2;
  }
  for (int w = 0; w < last.windows - 1; w++) {
    if (last.checkpoint[w] != (uint64_t)table[w]) {
      return w;
    }
  }
  return last.signature != (uint64_t)expected ? last.windows - 1 : -1;
}

/* Built-in checks */

static int selftest_failures;

static void selftest_check(int condition, const char *what) {
  if (!condition) {
    printf("sc_lbist_model selftest: FAIL %s\n", what);
    selftest_failures++;
  }
}

int sc_lbist_model_selftest(void) {
  const long long seed = 0x0123456789abcdefLL;
  const int chain_len = 9;
  long long final_256;
  long long final_512;
  uint64_t random_state = 0x1b15;

  selftest_failures = 0;
  build_columns();

  /* Compactor against the main model's */
  for (int trial = 0; trial < 64; trial++) {
    uint8_t bits[SC_NUM_CHAINS];
    cells_t cells = 0;
    uint64_t word = sc_random_next(&random_state);
    uint64_t word_high = sc_random_next(&random_state);
    for (int c = 0; c < SC_NUM_CHAINS; c++) {
      bits[c] = (uint8_t)((c < 64 ? word >> c : word_high >> (c - 64)) & 1);
      if (bits[c]) {
        cells |= chain_bit(c);
      }
    }
    selftest_check(compact(cells) == sc_compact(bits), "compactor");
  }

  /* Window count */
  selftest_check(sc_lbist_model_run(seed, 1, chain_len, 0, 0, 0) == 1, "W for N = 1");
  selftest_check(sc_lbist_model_run(seed, 255, chain_len, 0, 0, 0) == 1, "W for N = 255");
  selftest_check(sc_lbist_model_run(seed, 256, chain_len, 0, 0, 0) == 1, "W for N = 256");
  final_256 = sc_lbist_model_signature();
  selftest_check(sc_lbist_model_checkpoint(0) == final_256, "checkpoint 0 of N = 256");
  selftest_check(sc_lbist_model_run(seed, 512, chain_len, 0, 0, 0) == 2, "W for N = 512");
  final_512 = sc_lbist_model_signature();
  selftest_check(sc_lbist_model_checkpoint(1) == final_512, "checkpoint 1 of N = 512");

  /* A checkpoint is the final signature of the shorter session */
  selftest_check(sc_lbist_model_run(seed, 600, chain_len, 0, 0, 0) == 3, "W for N = 600");
  selftest_check(sc_lbist_model_checkpoint(0) == final_256, "checkpoint 0 of N = 600");
  selftest_check(sc_lbist_model_checkpoint(1) == final_512, "checkpoint 1 of N = 600");
  selftest_check(sc_lbist_model_checkpoint(2) == sc_lbist_model_signature(),
                 "checkpoint 2 of N = 600");
  selftest_check(final_256 != final_512, "checkpoints differ");

  /* A run cut short after the flush of pattern 255 ends at checkpoint 0 */
  selftest_check(sc_lbist_model_signature_after(257LL * chain_len) == final_256,
                 "signature after 257 loads");
  selftest_check(sc_lbist_model_signature_after(257LL * chain_len - 1) != final_256,
                 "signature one shift short of checkpoint 0");
  selftest_check(sc_lbist_model_signature_after(chain_len) == 0, "first unload masked");
  selftest_check(sc_lbist_model_signature_after(601LL * chain_len) == sc_lbist_model_signature(),
                 "signature after the flush");

  /* Load bits against the ring stepped from the seed */
  for (int p = 0; p < 3; p++) {
    for (int cell = 0; cell < chain_len; cell++) {
      uint64_t ring = (uint64_t)seed;
      for (int s = 0; s < p * chain_len + chain_len - 1 - cell; s++) {
        ring = sc_ring_step(ring, 0);
      }
      for (int c = 0; c < SC_NUM_CHAINS; c += 13) {
        int expected = cell < sc_model_chain_length(c) ? sc_ps_output(ring, c) : -1;
        selftest_check(sc_lbist_model_load_bit(p, c, cell) == expected, "load bit");
      }
    }
  }
  selftest_check(sc_lbist_model_load_bit(0, 0, chain_len) == -1, "load bit beyond L");
  selftest_check(sc_lbist_model_load_bit(600, 0, 0) == -1, "load bit beyond N");

  /* Argument ranges */
  selftest_check(sc_lbist_model_run(seed, 0, chain_len, 0, 0, 0) == -1, "N = 0 refused");
  selftest_check(sc_lbist_model_run(seed, 65537, chain_len, 0, 0, 0) == -1, "N = 65,537 refused");
  selftest_check(sc_lbist_model_run(seed, 1, 0, 0, 0, 0) == -1, "L = 0 refused");
  selftest_check(sc_lbist_model_run(seed, 1, 1201, 0, 0, 0) == -1, "L = 1,201 refused");
  selftest_check(sc_lbist_model_run(seed, 1, chain_len, 0x10000, 0, 0) == -1, "mask refused");
  selftest_check(sc_lbist_model_run(seed, 1, chain_len, 0, 2, 0) == -1, "pulse refused");
  selftest_check(sc_lbist_model_run(seed, 1, chain_len, 0, 0, 2) == -1, "run refused");

  return selftest_failures;
}
