/* Redundancy analysis, exhaustive search and random fail maps */

#include <stdlib.h>
#include <string.h>

#include "sc_mbist_internal.h"
#include "sc_mbist_model.h"

#define SPARES (SC_MBIST_SPARE_ROWS + SC_MBIST_SPARE_IOS)
#define KIND_ROW 0
#define KIND_IO 1
#define MAX_ROWS 512

/* Bit p is the kind of the p-th spare used */
static const int spare_order[SC_MBIST_ANALYZERS] = {0xc, 0xa, 0x6, 0x9, 0x5, 0x3};

static int order_kind(int analyzer, int position) { return (spare_order[analyzer] >> position) & 1; }

static int contains(const int *list, int count, int value) {
  for (int i = 0; i < count; i++)
    if (list[i] == value) return 1;
  return 0;
}

/* Mark the first unused position of a kind */
static void mark_first(struct sc_mbist_bira *bira, int analyzer, int kind) {
  for (int p = 0; p < SPARES; p++)
    if (!((bira->used[analyzer] >> p) & 1) && order_kind(analyzer, p) == kind) {
      bira->used[analyzer] |= 1 << p;
      return;
    }
}

void sc_mbist_bira_init(struct sc_mbist_bira *bira, int mem, uint64_t initial) {
  struct sc_mbist_repair r;
  memset(bira, 0, sizeof(*bira));
  bira->mem = mem;
  bira->initial = initial & ((1ull << SC_MBIST_REPAIR_WIDTH) - 1);
  sc_mbist_repair_unpack((long long)bira->initial, &r);
  for (int i = 0; i < SC_MBIST_SPARE_ROWS; i++)
    if (r.row_valid[i]) bira->initial_rows[bira->initial_row_count++] = r.row[i];
  for (int j = 0; j < SC_MBIST_SPARE_IOS; j++)
    if (r.io_valid[j]) bira->initial_ios[bira->initial_io_count++] = r.io[j];

  /* Initial spares are used and cover nothing */
  for (int k = 0; k < SC_MBIST_ANALYZERS; k++) {
    for (int i = 0; i < bira->initial_row_count; i++) mark_first(bira, k, KIND_ROW);
    for (int j = 0; j < bira->initial_io_count; j++) mark_first(bira, k, KIND_IO);
  }
}

static void analyzer_take(struct sc_mbist_bira *bira, int k, int row, uint64_t mask) {
  if (bira->overflow[k] || contains(bira->new_rows[k], bira->new_row_count[k], row)) return;
  uint64_t uncovered = mask;
  for (int j = 0; j < bira->new_io_count[k]; j++) uncovered &= ~(1ull << bira->new_ios[k][j]);
  while (uncovered) {
    int b = __builtin_ctzll(uncovered);
    uncovered &= uncovered - 1;

    /* Next unused position of the order */
    int position = 0;
    while (position < SPARES && ((bira->used[k] >> position) & 1)) position++;
    if (position == SPARES) {
      bira->overflow[k] = 1;
      return;
    }
    bira->used[k] |= 1 << position;

    if (order_kind(k, position) == KIND_ROW) {
      if (contains(bira->initial_rows, bira->initial_row_count, row)) {
        bira->overflow[k] = 1;
        return;
      }
      bira->new_rows[k][bira->new_row_count[k]++] = row;
      return;
    }
    if (contains(bira->initial_ios, bira->initial_io_count, b)) {
      bira->overflow[k] = 1;
      return;
    }
    bira->new_ios[k][bira->new_io_count[k]++] = b;
  }
}

void sc_mbist_bira_take(struct sc_mbist_bira *bira, int row, uint64_t mask) {
  mask &= (uint64_t)sc_mbist_data_mask(bira->mem);
  if (!mask) return;
  for (int k = 0; k < SC_MBIST_ANALYZERS; k++) analyzer_take(bira, k, row, mask);
}

int sc_mbist_bira_all_overflow(const struct sc_mbist_bira *bira) {
  for (int k = 0; k < SC_MBIST_ANALYZERS; k++)
    if (!bira->overflow[k]) return 0;
  return 1;
}

static int chosen_analyzer(const struct sc_mbist_bira *bira) {
  for (int k = 0; k < SC_MBIST_ANALYZERS; k++)
    if (!bira->overflow[k]) return k;
  return -1;
}

/* Put new rows and IOs into the free slots of a repair word, ascending */
static uint64_t add_spares(uint64_t initial, const int *rows, int row_count, const int *ios,
                           int io_count) {
  struct sc_mbist_repair r;
  sc_mbist_repair_unpack((long long)initial, &r);
  int next = 0;
  for (int i = 0; i < SC_MBIST_SPARE_ROWS && next < row_count; i++)
    if (!r.row_valid[i]) {
      r.row_valid[i] = 1;
      r.row[i] = rows[next++];
    }
  next = 0;
  for (int j = 0; j < SC_MBIST_SPARE_IOS && next < io_count; j++)
    if (!r.io_valid[j]) {
      r.io_valid[j] = 1;
      r.io[j] = ios[next++];
    }
  return (uint64_t)sc_mbist_repair_pack(&r);
}

uint64_t sc_mbist_bira_result(const struct sc_mbist_bira *bira) {
  int k = chosen_analyzer(bira);
  if (k < 0) return bira->initial;
  return add_spares(bira->initial, bira->new_rows[k], bira->new_row_count[k], bira->new_ios[k],
                    bira->new_io_count[k]);
}

int sc_mbist_bira_adds_spares(const struct sc_mbist_bira *bira) {
  int k = chosen_analyzer(bira);
  return k >= 0 && bira->new_row_count[k] + bira->new_io_count[k] > 0;
}

/* One analysis per memory for testbenches */
static struct sc_mbist_bira dpi_bira[SC_MBIST_NUM_MEMS];

static int mem_ok(int mem) { return mem >= 0 && mem < SC_MBIST_NUM_MEMS; }

void sc_mbist_bira_clear(int mem, long long initial) {
  if (mem_ok(mem)) sc_mbist_bira_init(&dpi_bira[mem], mem, (uint64_t)initial);
}

void sc_mbist_bira_fail(int mem, int row, long long mask) {
  if (mem_ok(mem)) sc_mbist_bira_take(&dpi_bira[mem], row, (uint64_t)mask);
}

int sc_mbist_bira_overflow(int mem) { return mem_ok(mem) && sc_mbist_bira_all_overflow(&dpi_bira[mem]); }

int sc_mbist_bira_analyzer_overflow(int mem, int analyzer) {
  if (!mem_ok(mem) || analyzer < 0 || analyzer >= SC_MBIST_ANALYZERS) return -1;
  return dpi_bira[mem].overflow[analyzer];
}

long long sc_mbist_bira_repair(int mem) {
  return mem_ok(mem) ? (long long)sc_mbist_bira_result(&dpi_bira[mem]) : 0;
}

int sc_mbist_bira_new_spares(int mem) { return mem_ok(mem) && sc_mbist_bira_adds_spares(&dpi_bira[mem]); }

/*
 * Exhaustive search: every set of new IOs within the budget, then the rows
 * left with a failing bit outside it must all take new rows.
 */
int sc_mbist_exhaustive(int mem, uint64_t initial, long long count, const int *rows,
                        const uint64_t *masks, uint64_t *repair) {
  static uint64_t row_mask[MAX_ROWS];
  int failing_rows[MAX_ROWS];
  int failing_count = 0;
  uint64_t data_mask = (uint64_t)sc_mbist_data_mask(mem);
  uint64_t all_bits = 0;
  struct sc_mbist_repair r;

  /* Gather the failing cells by row */
  memset(row_mask, 0, sizeof(row_mask));
  for (long long i = 0; i < count; i++) {
    uint64_t mask = masks[i] & data_mask;
    int row = rows[i] & (MAX_ROWS - 1);
    if (!mask) continue;
    if (!row_mask[row]) failing_rows[failing_count++] = row;
    row_mask[row] |= mask;
    all_bits |= mask;
  }

  /* Budget and the spares of the initial repair */
  sc_mbist_repair_unpack((long long)initial, &r);
  int row_budget = SC_MBIST_SPARE_ROWS;
  int io_budget = SC_MBIST_SPARE_IOS;
  uint64_t initial_io_bits = 0;
  for (int i = 0; i < SC_MBIST_SPARE_ROWS; i++) row_budget -= r.row_valid[i];
  for (int j = 0; j < SC_MBIST_SPARE_IOS; j++)
    if (r.io_valid[j]) {
      io_budget--;
      initial_io_bits |= 1ull << r.io[j];
    }
  uint64_t candidates = all_bits & ~initial_io_bits;

  /* Every IO set within the budget: empty, single bits, pairs */
  int bits[64];
  int bit_count = 0;
  for (int b = 0; b < 64; b++)
    if ((candidates >> b) & 1) bits[bit_count++] = b;
  for (int first = -1; first < bit_count; first++) {
    for (int second = first; second < bit_count; second++) {
      int ios[SC_MBIST_SPARE_IOS];
      int io_count = 0;
      uint64_t io_bits = 0;
      if (first < 0 && second >= 0) continue;
      if (first >= 0) ios[io_count++] = bits[first];
      if (second > first) ios[io_count++] = bits[second];
      if (io_count > io_budget) continue;
      for (int i = 0; i < io_count; i++) io_bits |= 1ull << ios[i];

      /* Rows left uncovered must take new rows */
      int new_rows[SC_MBIST_SPARE_ROWS];
      int row_count = 0;
      int ok = 1;
      for (int i = 0; i < failing_count && ok; i++) {
        int row = failing_rows[i];
        if (!(row_mask[row] & ~io_bits)) continue;
        int initial_row = (r.row_valid[0] && r.row[0] == row) || (r.row_valid[1] && r.row[1] == row);
        if (initial_row || row_count == row_budget)
          ok = 0;
        else
          new_rows[row_count++] = row;
      }
      if (!ok) continue;
      if (repair) *repair = add_spares(initial, new_rows, row_count, ios, io_count);
      return 1;
    }
  }
  return 0;
}

int sc_mbist_exhaustive_last(int mem, long long initial) {
  const struct sc_mbist_result *result = sc_mbist_last_result();
  long long count = 0;
  int *rows = (int *)malloc(((size_t)result->stored + 1) * sizeof(int));
  uint64_t *masks = (uint64_t *)malloc(((size_t)result->stored + 1) * sizeof(uint64_t));
  if (!rows || !masks) {
    free(rows);
    free(masks);
    return -1;
  }
  for (long long i = 0; i < result->stored; i++)
    if (result->fails[i].mem == mem) {
      rows[count] = result->fails[i].row;
      masks[count++] = result->fails[i].mask;
    }
  int repairable = sc_mbist_exhaustive(mem, (uint64_t)initial, count, rows, masks, NULL);
  free(rows);
  free(masks);
  return repairable;
}

/* Random fail maps */
static uint64_t next_random(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static int below(uint64_t *state, int n) { return (int)(next_random(state) % (uint64_t)n); }

static void pick_distinct(uint64_t *state, int n, int count, int *out) {
  for (int i = 0; i < count; i++) {
    int value;
    do value = below(state, n);
    while (contains(out, i, value));
    out[i] = value;
  }
}

static void add_fault(struct sc_mbist_failmap *map, int row, int col, int bit, int value) {
  if (map->fault_count == SC_MBIST_MAP_MAX_FAULTS) return;
  struct sc_mbist_fault *f = &map->faults[map->fault_count++];
  memset(f, 0, sizeof(*f));
  f->kind = SC_MBIST_FAULT_STUCK_AT;
  f->row = row;
  f->col = col;
  f->bit = bit;
  f->value = value;
}

static uint64_t random_initial(uint64_t *state, int mem) {
  struct sc_mbist_repair r;
  int rows[2], ios[2];
  memset(&r, 0, sizeof(r));
  int row_count, io_count;
  do {
    row_count = below(state, 3);
    io_count = below(state, 3);
  } while (row_count + io_count == 0);
  pick_distinct(state, sc_mbist_rows(mem), row_count, rows);
  pick_distinct(state, sc_mbist_width(mem), io_count, ios);

  /* A single spare sits in slot 1 in one map out of eight */
  int row_slot = row_count == 1 && below(state, 8) == 0;
  for (int i = 0; i < row_count; i++) {
    r.row_valid[i + row_slot] = 1;
    r.row[i + row_slot] = rows[i];
  }
  int io_slot = io_count == 1 && below(state, 8) == 0;
  for (int j = 0; j < io_count; j++) {
    r.io_valid[j + io_slot] = 1;
    r.io[j + io_slot] = ios[j];
  }
  return (uint64_t)sc_mbist_repair_pack(&r);
}

static void add_cells(struct sc_mbist_failmap *map, uint64_t *state, int count) {
  int mem = map->mem;
  int row_pool[4], bit_pool[4];
  int rows = 1 + below(state, 4);
  int bits = 1 + below(state, 4);
  pick_distinct(state, sc_mbist_rows(mem), rows, row_pool);
  pick_distinct(state, sc_mbist_width(mem), bits, bit_pool);
  for (int i = 0; i < count; i++)
    add_fault(map, row_pool[below(state, rows)], below(state, 1 << sc_mbist_col_bits(mem)),
              bit_pool[below(state, bits)], below(state, 2));
}

/*
 * Defects in spare cells go where run 1 reads them: in a spare row or IO of
 * the initial repair. A defect in an unused spare would let a repairable
 * memory fail its verify run.
 */
static void add_spare_faults(struct sc_mbist_failmap *map, uint64_t *state) {
  struct sc_mbist_repair r;
  int mem = map->mem;
  int rows = sc_mbist_rows(mem);
  int width = sc_mbist_width(mem);
  int wpr = 1 << sc_mbist_col_bits(mem);
  uint64_t substituted = 0;
  int used_rows[2], used_row_count = 0, used_ios[2], used_io_count = 0;

  sc_mbist_repair_unpack((long long)map->initial, &r);
  for (int i = 0; i < SC_MBIST_SPARE_ROWS; i++)
    if (r.row_valid[i] && !(i == 1 && r.row_valid[0] && r.row[0] == r.row[1]))
      used_rows[used_row_count++] = i;
  for (int j = 0; j < SC_MBIST_SPARE_IOS; j++)
    if (r.io_valid[j] && !(j == 1 && r.io_valid[0] && r.io[0] == r.io[1])) {
      used_ios[used_io_count++] = j;
      substituted |= 1ull << r.io[j];
    }

  int count = 1 + below(state, 2);
  for (int n = 0; n < count; n++) {
    int in_row = used_row_count && (!used_io_count || below(state, 2));
    if (in_row) {
      /* A visible bit of a used spare row */
      int bit;
      do bit = below(state, width + SC_MBIST_SPARE_IOS);
      while (bit < width ? (int)((substituted >> bit) & 1)
                         : !contains(used_ios, used_io_count, bit - width));
      add_fault(map, rows + used_rows[below(state, used_row_count)], below(state, wpr), bit,
                below(state, 2));
    } else {
      /* A used spare IO at a row that is not remapped */
      int row;
      do row = below(state, rows);
      while ((r.row_valid[0] && r.row[0] == row) || (r.row_valid[1] && r.row[1] == row));
      add_fault(map, row, below(state, wpr), width + used_ios[below(state, used_io_count)],
                below(state, 2));
    }
  }
}

void sc_mbist_failmap_random(struct sc_mbist_failmap *map, int mem, int kind, int fuse,
                             int faulty_spares, uint64_t *state) {
  int rows = sc_mbist_rows(mem);
  int width = sc_mbist_width(mem);
  int picked[4];

  memset(map, 0, sizeof(*map));
  map->mem = mem;
  map->kind = kind;
  if (fuse || faulty_spares) map->initial = random_initial(state, mem);

  switch (kind) {
    case SC_MBIST_MAP_CELLS: add_cells(map, state, 1 + below(state, 6)); break;
    case SC_MBIST_MAP_ROWS: {
      int count = 1 + below(state, 3);
      pick_distinct(state, rows, count, picked);
      for (int i = 0; i < count; i++) add_fault(map, picked[i], -1, -1, below(state, 2));
      break;
    }
    case SC_MBIST_MAP_IOS: {
      int count = 1 + below(state, 3);
      pick_distinct(state, width, count, picked);
      for (int i = 0; i < count; i++) add_fault(map, -1, -1, picked[i], below(state, 2));
      break;
    }
    default: {
      int row_count = below(state, 3);
      int io_count = below(state, 3);
      int cell_count = below(state, 5);
      if (row_count + io_count + cell_count == 0) cell_count = 1;
      pick_distinct(state, rows, row_count, picked);
      for (int i = 0; i < row_count; i++) add_fault(map, picked[i], -1, -1, below(state, 2));
      pick_distinct(state, width, io_count, picked);
      for (int i = 0; i < io_count; i++) add_fault(map, -1, -1, picked[i], below(state, 2));
      if (cell_count) add_cells(map, state, cell_count);
      break;
    }
  }
  if (faulty_spares) add_spare_faults(map, state);
}

int sc_mbist_failmap_apply(const struct sc_mbist_failmap *map, int handle) {
  sc_mbist_mem_reset(handle);
  for (int i = 0; i < map->fault_count; i++)
    if (sc_mbist_mem_inject(handle, &map->faults[i]) < 0) return -1;
  sc_mbist_mem_set_repair(handle, (long long)map->initial);
  return 0;
}

/* Fail maps for testbenches: one model per memory, run on the solid background */
static int map_handles[SC_MBIST_NUM_MEMS] = {-1, -1, -1, -1};
static struct sc_mbist_failmap dpi_map;
static int dpi_map_valid;

static long long map_run(int algorithm) {
  struct sc_mbist_config config;
  int handles[SC_MBIST_NUM_MEMS] = {-1, -1, -1, -1};
  memset(&config, 0, sizeof(config));
  config.mem_select = 1 << dpi_map.mem;
  config.algorithm = algorithm;
  config.retention = 1;
  handles[dpi_map.mem] = map_handles[dpi_map.mem];
  if (sc_mbist_run_config(handles, &config) < 0) return -1;
  return sc_mbist_last_result()->fail_words;
}

long long sc_mbist_failmap_generate(int mem, int kind, int fuse, int faulty_spares, long long seed,
                                    int algorithm) {
  uint64_t state = (uint64_t)seed;
  if (!mem_ok(mem) || kind < 0 || kind >= SC_MBIST_MAP_KINDS) return -1;
  if (map_handles[mem] < 0) map_handles[mem] = sc_mbist_mem_create(mem);
  if (map_handles[mem] < 0) return -1;
  sc_mbist_failmap_random(&dpi_map, mem, kind, fuse, faulty_spares, &state);
  if (sc_mbist_failmap_apply(&dpi_map, map_handles[mem]) < 0) return -1;
  dpi_map_valid = 1;
  return map_run(algorithm);
}

long long sc_mbist_failmap_initial(void) { return dpi_map_valid ? (long long)dpi_map.initial : 0; }

long long sc_mbist_failmap_verify(long long repair, int algorithm) {
  if (!dpi_map_valid) return -1;
  sc_mbist_mem_set_repair(map_handles[dpi_map.mem], repair);
  return map_run(algorithm);
}
