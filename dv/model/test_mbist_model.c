/* Memory BIST model self-test */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "sc_mbist_model.h"
#include "sc_test_check.h"

#define MAPS_PER_MEMORY 10000
#define DETECT_INSTANCES 24
#define HOLD_CYCLES 100000
#define ALGORITHMS 4

static const char *algorithm_names[ALGORITHMS] = {"MATS+", "March C-", "March SS", "Checkerboard"};
static const char *background_names[4] = {"solid", "checkerboard", "row stripe", "column stripe"};

static uint64_t rng_state = 0x5eed0f3b15c0ffeeull;

static uint64_t next_random(void) {
  uint64_t z = (rng_state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static int below(int n) { return (int)(next_random() % (uint64_t)n); }

static void config_for(struct sc_mbist_config *config, int mem_select, int algorithm,
                       int background, int row_fast, int addr_down, long long retention) {
  memset(config, 0, sizeof(*config));
  config->mem_select = mem_select;
  config->algorithm = algorithm;
  config->background = background;
  config->row_fast = row_fast;
  config->addr_down = addr_down;
  config->retention = retention;
}

/* Geometry, repair word and element layout */
static void test_layouts(void) {
  static const int rows[SC_MBIST_NUM_MEMS] = {512, 512, 512, 128};
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) {
    CHECK_EQ(sc_mbist_rows(m), rows[m]);
    CHECK_EQ(sc_mbist_words(m), sc_mbist_rows(m) << sc_mbist_col_bits(m));
  }
  CHECK_EQ(sc_mbist_data_mask(2), 0xffffff);
  CHECK_EQ(sc_mbist_data_mask(3), -1);

  /* Field positions of repair_t */
  CHECK_EQ(sc_mbist_repair_make(1, 37, 0, 0, 0, 0, 0, 0), 37 | (1 << 18));
  CHECK_EQ(sc_mbist_repair_make(0, 0, 1, 0x1ff, 0, 0, 0, 0), (0x1ffll << 9) | (1ll << 19));
  CHECK_EQ(sc_mbist_repair_make(0, 0, 0, 0, 1, 5, 0, 0), (5ll << 20) | (1ll << 32));
  CHECK_EQ(sc_mbist_repair_make(0, 0, 0, 0, 0, 0, 1, 63), (63ll << 26) | (1ll << 33));
  for (int i = 0; i < 1000; i++) {
    long long word = (long long)(next_random() & ((1ull << SC_MBIST_REPAIR_WIDTH) - 1));
    struct sc_mbist_repair r;
    sc_mbist_repair_unpack(word, &r);
    CHECK_EQ(sc_mbist_repair_pack(&r), word);
    CHECK_EQ(sc_mbist_repair_field(word, 3), r.row[1]);
    CHECK_EQ(sc_mbist_repair_field(word, 6), r.io_valid[1]);
  }

  /* Element words of the built-in table */
  CHECK_EQ(sc_mbist_algorithm_element(SC_MBIST_ALG_MARCH_SS, 1), 0x5320);
  CHECK_EQ(sc_mbist_algorithm_element(SC_MBIST_ALG_MATS_PLUS, 2), 0x12009);
  CHECK_EQ(sc_mbist_algorithm_element(SC_MBIST_ALG_CHECKERBOARD, 1), 0x21000);
  CHECK_EQ(sc_mbist_algorithm_element(SC_MBIST_ALG_MARCH_C, 0), 0x1002);
  CHECK_EQ(sc_mbist_algorithm_checkerboard(SC_MBIST_ALG_CHECKERBOARD), 1);
  for (int i = 0; i < 1000; i++) {
    int word = (int)(next_random() & 0x3ffff) & ~(1 << 15);
    struct sc_mbist_element e;
    sc_mbist_element_decode(word, &e);
    CHECK_EQ(sc_mbist_element_encode(&e), word);
  }
  printf("layouts: geometry, repair word and element words checked\n");
}

/* Operation stream: lengths, order, data and flags */
static void test_streams(void) {
  static const int per_word[ALGORITHMS] = {5, 10, 22, 4};
  static const int pauses[ALGORITHMS] = {0, 0, 0, 2};
  long long total_ops = 0;

  for (int a = 0; a < ALGORITHMS; a++) {
    CHECK_EQ(sc_mbist_algorithm_ops_per_word(a), per_word[a]);
    CHECK_EQ(sc_mbist_algorithm_pauses(a), pauses[a]);
  }

  for (int a = 0; a < ALGORITHMS; a++)
    for (int order = 0; order < 4; order++) {
      struct sc_mbist_config config;
      struct sc_mbist_stream stream;
      struct sc_mbist_op op;
      int row_fast = order & 1;
      int addr_down = order >> 1;
      int background = (a + order) & 3;
      config_for(&config, 0xf, a, background, row_fast, addr_down, 1);
      sc_mbist_stream_init(&stream, &config);
      long long count = 0, pause_count = 0, firsts = 0, lasts = 0;
      int last_mem = -1, last_element = -1, position = 0;
      static unsigned char seen[4096];
      int expect_background = a == SC_MBIST_ALG_CHECKERBOARD ? SC_MBIST_BG_CHECKERBOARD : background;

      while (sc_mbist_stream_next(&stream, &op)) {
        struct sc_mbist_element e;
        int words = sc_mbist_words(op.mem);
        int rows = sc_mbist_rows(op.mem);
        sc_mbist_element_decode(sc_mbist_algorithm_element(a, op.element), &e);

        /* Element start: clear the visit map */
        if (op.mem != last_mem || op.element != last_element) {
          if (last_mem >= 0) CHECK_EQ(position, sc_mbist_words(last_mem));
          CHECK(op.mem > last_mem || op.element > last_element, "element order");
          memset(seen, 0, sizeof(seen));
          position = 0;
          last_mem = op.mem;
          last_element = op.element;
        }
        if (op.op == 0) {
          int down = e.down ^ addr_down;
          int index = down ? words - 1 - position : position;
          int row = row_fast ? index % rows : index >> sc_mbist_col_bits(op.mem);
          int col = row_fast ? index / rows : index & ((1 << sc_mbist_col_bits(op.mem)) - 1);
          CHECK_EQ(op.row, row);
          CHECK_EQ(op.col, col);
          CHECK(!seen[op.addr], "address %d visited twice", op.addr);
          seen[op.addr] = 1;
          position++;
        }
        CHECK_EQ(op.addr, (op.row << sc_mbist_col_bits(op.mem)) | op.col);
        CHECK_EQ(op.write, e.write[op.op]);
        CHECK_EQ(op.data, (uint64_t)sc_mbist_op_data(op.mem, expect_background, op.row, op.col,
                                                      e.value[op.op]));
        CHECK_EQ(op.pause_before, e.pause && op.op == 0 && position == 1);
        pause_count += op.pause_before;
        firsts += op.mem_first;
        lasts += op.mem_last;
        count++;
      }
      CHECK_EQ(position, sc_mbist_words(3));
      CHECK_EQ(count, (long long)per_word[a] * (4096 + 4096 + 2048 + 256));
      CHECK_EQ(count, sc_mbist_stream_length(&config));
      CHECK_EQ(pause_count, pauses[a] * 4);
      CHECK_EQ(firsts, 4);
      CHECK_EQ(lasts, 4);
      total_ops += count;
    }

  /* Background bits by position */
  CHECK_EQ(sc_mbist_background_word(0, SC_MBIST_BG_CHECKERBOARD, 3, 2), 0xffffffff);
  CHECK_EQ(sc_mbist_background_word(0, SC_MBIST_BG_CHECKERBOARD, 3, 3), 0);
  CHECK_EQ(sc_mbist_background_word(2, SC_MBIST_BG_ROW_STRIPE, 5, 0), 0xffffff);
  CHECK_EQ(sc_mbist_background_word(2, SC_MBIST_BG_COLUMN_STRIPE, 5, 2), 0);
  CHECK_EQ(sc_mbist_op_data(2, SC_MBIST_BG_SOLID, 0, 0, 1), 0xffffff);

  /* Flat stream equals the struct stream; a user copy of March C- equals the built-in */
  int user_words[SC_MBIST_MAX_ELEMENTS] = {0};
  for (int e = 0; e < 6; e++) user_words[e] = sc_mbist_algorithm_element(SC_MBIST_ALG_MARCH_C, e);
  sc_mbist_user_set(6, user_words);
  struct sc_mbist_config config;
  struct sc_mbist_stream stream;
  struct sc_mbist_op op;
  config_for(&config, 0x9, SC_MBIST_ALG_MARCH_C, SC_MBIST_BG_ROW_STRIPE, 1, 1, 1);
  sc_mbist_stream_init(&stream, &config);
  sc_mbist_stream_begin(0x9, SC_MBIST_ALG_USER, SC_MBIST_BG_ROW_STRIPE, 1, 1);
  long long flat = 0;
  while (sc_mbist_stream_next(&stream, &op)) {
    int mem, addr, row, col, write, element, index, pause, first, last;
    long long data;
    CHECK(sc_mbist_stream_step(&mem, &addr, &row, &col, &write, &data, &element, &index, &pause,
                               &first, &last),
          "flat stream ended early");
    CHECK(mem == op.mem && addr == op.addr && write == op.write && (uint64_t)data == op.data &&
              element == op.element && index == op.op && first == op.mem_first &&
              last == op.mem_last,
          "flat stream differs at op %lld", flat);
    flat++;
  }
  CHECK_EQ(sc_mbist_stream_ops(0x9, SC_MBIST_ALG_USER, 0, 0, 0), flat);
  printf("streams: %lld operations checked over 16 orders and backgrounds, %lld flat\n",
         total_ops, flat);
}

/* Memory model: one behaviour check per fault kind */
static void test_memory_faults(void) {
  int h = sc_mbist_mem_create(0);
  CHECK(h >= 0, "no memory handle");

  /* Stuck-at and transition */
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_STUCK_AT, 1, 2, 4, 1, 0, 0, 0, 0, 0);
  sc_mbist_mem_write(h, (1 << 3) | 2, 0);
  CHECK_EQ(sc_mbist_mem_read(h, (1 << 3) | 2), 0x10);
  sc_mbist_mem_reset(h);
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_TRANSITION, 0, 0, 0, 1, 0, 0, 0, 0, 0);
  sc_mbist_mem_write(h, 0, 0);
  sc_mbist_mem_write(h, 0, 3);
  CHECK_EQ(sc_mbist_mem_read(h, 0), 2);

  /* Address decoder forms */
  sc_mbist_mem_reset(h);
  CHECK_EQ(sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_ADDRESS_ALIAS, 0, 1, 0, 0, 0, 2, 0, 0, 0), 0);
  sc_mbist_mem_write(h, 1, 0x55);
  CHECK_EQ(sc_mbist_mem_read(h, 2), 0x55);
  sc_mbist_mem_reset(h);
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_ADDRESS_MULTI, 0, 1, 0, 0, 0, 2, 0, 0, 0);
  sc_mbist_mem_write(h, 2, 0x0f);
  sc_mbist_mem_write(h, 1, 0x3c);
  CHECK_EQ(sc_mbist_mem_read(h, 2), 0x3c);
  sc_mbist_mem_write(h, 2, 0x30);
  CHECK_EQ(sc_mbist_mem_read(h, 1), 0x30);
  sc_mbist_mem_reset(h);
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_ADDRESS_NONE, 0, 1, 0, 0, 0, 0, 0, 0, 0);
  sc_mbist_mem_write(h, 1, 0x7);
  CHECK_EQ(sc_mbist_mem_read(h, 1), 0);

  /* Couplings: victim (row 0, col 1, bit 0), aggressor east at col 2 */
  CHECK_EQ(sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_INVERSION, 0, 1, 0, 0, 0, 4, 0, 1, 0), -1);
  sc_mbist_mem_reset(h);
  CHECK_EQ(sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_INVERSION, 0, 1, 0, 0, 0, 2, 0, 1, 0), 0);
  sc_mbist_mem_write(h, 2, 1);
  CHECK_EQ(sc_mbist_mem_read(h, 1), 1);
  sc_mbist_mem_write(h, 2, 1);
  CHECK_EQ(sc_mbist_mem_read(h, 1), 1);
  sc_mbist_mem_write(h, 2, 0);
  sc_mbist_mem_write(h, 2, 1);
  CHECK_EQ(sc_mbist_mem_read(h, 1), 0);
  sc_mbist_mem_reset(h);
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_IDEMPOTENT, 1, 0, 0, 1, 0, 0, 0, 0, 0);
  sc_mbist_mem_write(h, 0, 1);
  sc_mbist_mem_write(h, 0, 0);
  CHECK_EQ(sc_mbist_mem_read(h, 8), 1);
  sc_mbist_mem_reset(h);
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_STATE, 0, 7, 3, 0, 0, 0, 4, 1, 0);
  sc_mbist_mem_write(h, 0, 0x10);
  sc_mbist_mem_write(h, 7, 0x8);
  CHECK_EQ(sc_mbist_mem_read(h, 7), 0);
  sc_mbist_mem_write(h, 0, 0);
  sc_mbist_mem_write(h, 7, 0x8);
  CHECK_EQ(sc_mbist_mem_read(h, 7), 0x8);

  /* Read faults and retention */
  sc_mbist_mem_reset(h);
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_READ_DESTRUCTIVE, 0, 0, 0, 1, 0, 0, 0, 0, 0);
  sc_mbist_mem_write(h, 0, 1);
  CHECK_EQ(sc_mbist_mem_read(h, 0), 0);
  CHECK_EQ(sc_mbist_mem_read(h, 0), 0);
  sc_mbist_mem_reset(h);
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_DECEPTIVE_READ, 0, 0, 0, 0, 0, 0, 0, 0, 0);
  sc_mbist_mem_write(h, 0, 0);
  CHECK_EQ(sc_mbist_mem_read(h, 0), 0);
  CHECK_EQ(sc_mbist_mem_read(h, 0), 1);
  sc_mbist_mem_reset(h);
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_RETENTION, 0, 0, 2, 0, 0, 0, 0, 0, 1000);
  sc_mbist_mem_write(h, 0, 4);
  sc_mbist_mem_idle(h, 998);
  CHECK_EQ(sc_mbist_mem_read(h, 0), 4);
  CHECK_EQ(sc_mbist_mem_read(h, 0), 0);

  /* Repair: spare row and spare IO carry the data */
  sc_mbist_mem_reset(h);
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_STUCK_AT, 9, -1, -1, 1, 0, 0, 0, 0, 0);
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_STUCK_AT, -1, -1, 6, 1, 0, 0, 0, 0, 0);
  sc_mbist_mem_write(h, 9 << 3, 0);
  CHECK_EQ(sc_mbist_mem_read(h, 9 << 3), 0xffffffff);
  sc_mbist_mem_set_repair(h, sc_mbist_repair_make(1, 9, 1, 9, 1, 6, 0, 0));
  sc_mbist_mem_write(h, 9 << 3, 0x12305);
  CHECK_EQ(sc_mbist_mem_read(h, 9 << 3), 0x12305);
  CHECK_EQ(sc_mbist_mem_cell(h, 512, 0, 0), 1);
  CHECK_EQ(sc_mbist_mem_cell(h, 512, 0, 32), 0);
  CHECK_EQ(sc_mbist_mem_cell(h, 513, 0, 0), 0);

  /* Both IO slots name bit 6: slot 0 wins */
  sc_mbist_mem_set_repair(h, sc_mbist_repair_make(0, 0, 0, 0, 1, 6, 1, 6));
  sc_mbist_mem_write(h, 10 << 3, 0x40);
  CHECK_EQ(sc_mbist_mem_read(h, 10 << 3), 0x40);
  CHECK_EQ(sc_mbist_mem_cell(h, 10, 0, 32), 1);
  CHECK_EQ(sc_mbist_mem_cell(h, 10, 0, 33), 0);
  sc_mbist_mem_destroy(h);

  /* A cell of memory 3 is read 256 + RETENTION cycles after its write in the checkerboard run */
  int handles[SC_MBIST_NUM_MEMS] = {-1, -1, -1, sc_mbist_mem_create(3)};
  struct sc_mbist_config config;
  struct sc_mbist_result result;
  memset(&result, 0, sizeof(result));
  config_for(&config, 1 << 3, SC_MBIST_ALG_CHECKERBOARD, SC_MBIST_BG_SOLID, 0, 0, 700);
  for (int extra = 0; extra < 2; extra++) {
    sc_mbist_mem_reset(handles[3]);
    sc_mbist_mem_inject_fault(handles[3], SC_MBIST_FAULT_RETENTION, 5, 1, 9, 0, 0, 0, 0, 0,
                              256 + 700 + extra);
    sc_mbist_march(handles, &config, &result);
    CHECK_EQ(result.fail_words, extra ? 0 : 1);
    CHECK_EQ(sc_mbist_mem_time(handles[3]), 4 * 256 + 2 * 700);
  }
  sc_mbist_mem_destroy(handles[3]);
  printf("memory model: every fault kind and the repair checked on hand-worked accesses\n");
}

/* Fault-free memories pass under every algorithm, background and order */
static void test_fault_free(void) {
  int handles[SC_MBIST_NUM_MEMS];
  struct sc_mbist_result result;
  int runs = 0;
  memset(&result, 0, sizeof(result));
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) {
    handles[m] = sc_mbist_mem_create(m);
    sc_mbist_mem_randomize(handles[m], 17 + m);
  }
  for (int a = 0; a <= SC_MBIST_ALG_USER; a++)
    for (int bg = 0; bg < 4; bg++)
      for (int order = 0; order < 4; order++) {
        struct sc_mbist_config config;
        config_for(&config, 0xf, a, bg, order & 1, order >> 1, 1000);
        sc_mbist_algorithm_get(SC_MBIST_ALG_MARCH_C, &config.user);
        config.user.elements[5].pause = 1;
        CHECK_EQ(sc_mbist_march(handles, &config, &result), 0);
        CHECK(result.fail_words == 0, "%lld fails, algorithm %d background %d order %d",
              result.fail_words, a, bg, order);
        CHECK(result.reads > 0, "no reads");
        runs++;
      }

  /* A repair on a fault-free memory changes nothing visible */
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++)
    sc_mbist_mem_set_repair(handles[m], sc_mbist_repair_make(1, 3, 1, 100, 1, 0, 1, 17));
  struct sc_mbist_config config;
  config_for(&config, 0xf, SC_MBIST_ALG_MARCH_SS, SC_MBIST_BG_CHECKERBOARD, 0, 0, 1);
  sc_mbist_march(handles, &config, &result);
  CHECK_EQ(result.fail_words, 0);
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) sc_mbist_mem_destroy(handles[m]);
  printf("fault-free: %d runs over 4 memories, 5 algorithms, 4 backgrounds, 4 orders: 0 fails\n",
         runs + 1);
}

/* Detection table */
enum {
  CLASS_SA, CLASS_TF, CLASS_AF_NONE, CLASS_AF_ALIAS, CLASS_AF_MULTI, CLASS_CFIN, CLASS_CFID,
  CLASS_CFST, CLASS_RDF, CLASS_DRDF, CLASS_DRF, CLASSES
};

static const char *class_names[CLASSES] = {
    "stuck-at", "transition", "address none", "address alias", "address multi",
    "inversion coupling", "idempotent coupling", "state coupling", "read destructive",
    "deceptive read", "retention"};

static void random_fault(int cls, int mem, struct sc_mbist_fault *f) {
  static const int kinds[CLASSES] = {
      SC_MBIST_FAULT_STUCK_AT,      SC_MBIST_FAULT_TRANSITION,       SC_MBIST_FAULT_ADDRESS_NONE,
      SC_MBIST_FAULT_ADDRESS_ALIAS, SC_MBIST_FAULT_ADDRESS_MULTI,    SC_MBIST_FAULT_INVERSION,
      SC_MBIST_FAULT_IDEMPOTENT,    SC_MBIST_FAULT_STATE,            SC_MBIST_FAULT_READ_DESTRUCTIVE,
      SC_MBIST_FAULT_DECEPTIVE_READ, SC_MBIST_FAULT_RETENTION};
  int rows = sc_mbist_rows(mem);
  int wpr = 1 << sc_mbist_col_bits(mem);
  int width = sc_mbist_width(mem);
  memset(f, 0, sizeof(*f));
  f->kind = kinds[cls];
  f->row = below(rows);
  f->col = below(wpr);
  f->bit = below(width);
  f->value = below(2);
  f->aggressor_value = below(2);
  f->hold = HOLD_CYCLES;
  if (cls == CLASS_AF_ALIAS || cls == CLASS_AF_MULTI) {
    do {
      f->aggressor_row = below(rows);
      f->aggressor_col = below(wpr);
    } while (f->aggressor_row == f->row && f->aggressor_col == f->col);
  }
  if (cls >= CLASS_CFIN && cls <= CLASS_CFST) {
    int row, col, bit;
    while (!sc_mbist_neighbour(mem, f->row, f->col, f->bit, below(4), &row, &col, &bit) ||
           row >= rows || bit >= width) {
    }
    f->aggressor_row = row;
    f->aggressor_col = col;
    f->aggressor_bit = bit;
  }
}

static void test_detection(void) {
  int handles[SC_MBIST_NUM_MEMS] = {-1, -1, -1, -1};
  int detected[4][CLASSES][ALGORITHMS];
  int instances = 0;
  struct sc_mbist_result result;
  memset(detected, 0, sizeof(detected));
  memset(&result, 0, sizeof(result));
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) handles[m] = sc_mbist_mem_create(m);

  /* Inject one fault at a time; every algorithm and background sees the same faults */
  for (int cls = 0; cls < CLASSES; cls++)
    for (int i = 0; i < DETECT_INSTANCES; i++) {
      int mem = i % SC_MBIST_NUM_MEMS;
      struct sc_mbist_fault fault;
      random_fault(cls, mem, &fault);
      for (int bg = 0; bg < 4; bg++)
        for (int a = 0; a < ALGORITHMS; a++) {
          struct sc_mbist_config config;
          sc_mbist_mem_reset(handles[mem]);
          CHECK(sc_mbist_mem_inject(handles[mem], &fault) == 0, "fault of class %s refused",
                class_names[cls]);
          config_for(&config, 1 << mem, a, bg, i & 1, (i >> 1) & 1, HOLD_CYCLES);
          sc_mbist_march(handles, &config, &result);
          detected[bg][cls][a] += result.fail_words > 0;
        }
      instances++;
    }

  printf("detection, %d single faults per class, solid background (detected / injected):\n",
         DETECT_INSTANCES);
  printf("  %-20s", "class");
  for (int a = 0; a < ALGORITHMS; a++) printf(" %12s", algorithm_names[a]);
  printf("\n");
  for (int cls = 0; cls < CLASSES; cls++) {
    printf("  %-20s", class_names[cls]);
    for (int a = 0; a < ALGORITHMS; a++) printf(" %9d/%2d", detected[0][cls][a], DETECT_INSTANCES);
    printf("\n");
  }
  for (int bg = 1; bg < 4; bg++) {
    printf("  March SS, %s background:", background_names[bg]);
    for (int cls = 0; cls < CLASSES; cls++)
      if (detected[bg][cls][SC_MBIST_ALG_MARCH_SS] != DETECT_INSTANCES)
        printf(" %s %d/%d", class_names[cls], detected[bg][cls][SC_MBIST_ALG_MARCH_SS],
               DETECT_INSTANCES);
    printf(" (every other class detected)\n");
  }

  /* Report the classes each algorithm misses */
  for (int a = 0; a < ALGORITHMS; a++) {
    printf("  %s misses:", algorithm_names[a]);
    int any = 0;
    for (int cls = 0; cls < CLASSES; cls++)
      if (detected[0][cls][a] < DETECT_INSTANCES) {
        printf("%s %s", any ? "," : "", class_names[cls]);
        any = 1;
      }
    printf("%s\n", any ? "" : " none");
  }

  /* Known coverage of the algorithms on the solid background */
  for (int cls = 0; cls < CLASSES; cls++) {
    if (cls != CLASS_DRF)
      CHECK(detected[0][cls][SC_MBIST_ALG_MARCH_SS] == DETECT_INSTANCES, "March SS misses %s",
            class_names[cls]);
    if (cls <= CLASS_CFST)
      CHECK(detected[0][cls][SC_MBIST_ALG_MARCH_C] == DETECT_INSTANCES, "March C- misses %s",
            class_names[cls]);
  }
  CHECK_EQ(detected[0][CLASS_SA][SC_MBIST_ALG_MATS_PLUS], DETECT_INSTANCES);
  CHECK_EQ(detected[0][CLASS_AF_NONE][SC_MBIST_ALG_MATS_PLUS], DETECT_INSTANCES);
  CHECK_EQ(detected[0][CLASS_AF_ALIAS][SC_MBIST_ALG_MATS_PLUS], DETECT_INSTANCES);
  CHECK_EQ(detected[0][CLASS_AF_MULTI][SC_MBIST_ALG_MATS_PLUS], DETECT_INSTANCES);
  CHECK_EQ(detected[0][CLASS_DRF][SC_MBIST_ALG_CHECKERBOARD], DETECT_INSTANCES);
  CHECK_EQ(detected[0][CLASS_DRF][SC_MBIST_ALG_MARCH_SS], 0);

  /* Faulty spares: seen only through a repair that uses them */
  int h = handles[1];
  struct sc_mbist_config config;
  config_for(&config, 1 << 1, SC_MBIST_ALG_MARCH_SS, SC_MBIST_BG_SOLID, 0, 0, 1);
  sc_mbist_mem_reset(h);
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_STUCK_AT, 513, 4, 9, 0, 0, 0, 0, 0, 0);
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_STUCK_AT, 77, 2, 33, 1, 0, 0, 0, 0, 0);
  sc_mbist_march(handles, &config, &result);
  CHECK_EQ(result.fail_words, 0);
  sc_mbist_mem_set_repair(h, sc_mbist_repair_make(0, 0, 1, 200, 0, 0, 1, 21));
  result.fails = calloc(64, sizeof(struct sc_mbist_fail));
  result.capacity = 64;
  sc_mbist_march(handles, &config, &result);
  int row_seen = 0, io_seen = 0;
  for (long long i = 0; i < result.stored; i++) {
    const struct sc_mbist_fail *fail = &result.fails[i];
    row_seen |= fail->row == 200 && fail->col == 4 && fail->mask == 1ull << 9;
    io_seen |= fail->row == 77 && fail->col == 2 && fail->mask == 1ull << 21;
    CHECK((fail->row == 200 && fail->col == 4) || (fail->row == 77 && fail->col == 2),
          "fail at row %d col %d", fail->row, fail->col);
  }
  CHECK(row_seen, "spare row fault not seen at row 200");
  CHECK(io_seen, "spare IO fault not seen at bit 21");
  free(result.fails);
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) sc_mbist_mem_destroy(handles[m]);
  printf("detection: %d faults x 4 algorithms x 4 backgrounds, faulty spares seen through the repair\n",
         instances);
}

/* BIRA against the exhaustive search over random fail maps */
static void test_repair_maps(void) {
  int handles[SC_MBIST_NUM_MEMS];
  struct sc_mbist_result result;
  long long total_maps = 0, total_verify = 0;
  int *rows = malloc(4096 * 22 * sizeof(int));
  uint64_t *masks = malloc(4096 * 22 * sizeof(uint64_t));
  memset(&result, 0, sizeof(result));
  result.fails = malloc(4096 * 22 * sizeof(struct sc_mbist_fail));
  result.capacity = 4096 * 22;
  CHECK(rows && masks && result.fails, "out of memory");
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) handles[m] = sc_mbist_mem_create(m);

  /* Memory 1 has the geometry of memory 0 */
  static const int geometry_mems[] = {0, 2, 3};
  for (int g = 0; g < 3; g++) {
    int mem = geometry_mems[g];
    int repairable[SC_MBIST_MAP_KINDS] = {0}, maps[SC_MBIST_MAP_KINDS] = {0};
    int fused = 0, spares = 0, verified = 0, reordered = 0, analyzer_used[SC_MBIST_ANALYZERS] = {0};
    uint64_t state = 0x6d617073ull + (uint64_t)mem;

    for (int i = 0; i < MAPS_PER_MEMORY; i++) {
      struct sc_mbist_failmap map;
      struct sc_mbist_bira bira;
      struct sc_mbist_config config;
      int kind = i % SC_MBIST_MAP_KINDS;
      int variant = (i / SC_MBIST_MAP_KINDS) % 4;
      int fuse = variant == 1 || variant == 2;
      int faulty_spares = variant == 2;

      /* Run 1 with the initial repair */
      sc_mbist_failmap_random(&map, mem, kind, fuse, faulty_spares, &state);
      CHECK_EQ(sc_mbist_failmap_apply(&map, handles[mem]), 0);
      config_for(&config, 1 << mem, SC_MBIST_ALG_MATS_PLUS, SC_MBIST_BG_SOLID, 0, 0, 1);
      sc_mbist_march(handles, &config, &result);
      CHECK(result.stored == result.fail_words, "fail buffer too small");

      /* Analyze in stream order, and reversed in every tenth map */
      sc_mbist_bira_init(&bira, mem, map.initial);
      for (long long f = 0; f < result.stored; f++) {
        rows[f] = result.fails[f].row;
        masks[f] = result.fails[f].mask;
        sc_mbist_bira_take(&bira, rows[f], masks[f]);
      }
      uint64_t exhaustive_repair = 0;
      int exhaustive = sc_mbist_exhaustive(mem, map.initial, result.stored, rows, masks,
                                           &exhaustive_repair);
      int bira_ok = !sc_mbist_bira_all_overflow(&bira);
      CHECK(bira_ok == exhaustive, "memory %d map %d kind %d: BIRA %d, exhaustive %d", mem, i,
            kind, bira_ok, exhaustive);
      if (i % 10 == 0) {
        struct sc_mbist_bira reversed;
        sc_mbist_bira_init(&reversed, mem, map.initial);
        for (long long f = result.stored - 1; f >= 0; f--)
          sc_mbist_bira_take(&reversed, rows[f], masks[f]);
        CHECK_EQ(!sc_mbist_bira_all_overflow(&reversed), exhaustive);
        reordered++;
      }

      maps[kind]++;
      fused += map.initial != 0;
      spares += faulty_spares;
      if (!bira_ok) continue;
      repairable[kind]++;

      /* Initial slots stay; the verify run passes */
      uint64_t repair = sc_mbist_bira_result(&bira);
      for (int k = 0; k < SC_MBIST_ANALYZERS; k++)
        if (!bira.overflow[k]) {
          analyzer_used[k]++;
          break;
        }
      struct sc_mbist_repair before, after;
      sc_mbist_repair_unpack((long long)map.initial, &before);
      sc_mbist_repair_unpack((long long)repair, &after);
      for (int s = 0; s < 2; s++) {
        if (before.row_valid[s]) CHECK(after.row_valid[s] && after.row[s] == before.row[s], "row slot moved");
        if (before.io_valid[s]) CHECK(after.io_valid[s] && after.io[s] == before.io[s], "IO slot moved");
      }
      CHECK_EQ(sc_mbist_bira_adds_spares(&bira), result.fail_words > 0);
      sc_mbist_mem_set_repair(handles[mem], (long long)repair);
      sc_mbist_march(handles, &config, &result);
      CHECK(result.fail_words == 0, "memory %d map %d: verify run fails %lld words", mem, i,
            result.fail_words);
      verified++;
    }

    printf("repair maps, geometry of memory %d (%dx%d): %d maps, %d from a fuse repair, %d with faulty spares, "
           "%d reversed\n",
           mem, sc_mbist_words(mem), sc_mbist_width(mem), MAPS_PER_MEMORY, fused, spares, reordered);
    for (int kind = 0; kind < SC_MBIST_MAP_KINDS; kind++)
      printf("  %-6s %5d maps, %5d repairable, BIRA equals exhaustive in every map\n",
             (const char *[]){"cells", "rows", "IOs", "mixed"}[kind], maps[kind], repairable[kind]);
    printf("  %d repaired memories pass the verify run; repair taken from sub-analyzer:", verified);
    for (int k = 0; k < SC_MBIST_ANALYZERS; k++) printf(" %d", analyzer_used[k]);
    printf("\n");
    total_maps += MAPS_PER_MEMORY;
    total_verify += verified;
  }
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) sc_mbist_mem_destroy(handles[m]);
  free(rows);
  free(masks);
  free(result.fails);
  printf("repair maps: %lld maps over 3 geometries agree, %lld verify runs pass\n", total_maps, total_verify);
}

/* Hand-worked analyses */
static void test_bira_cases(void) {
  struct sc_mbist_bira bira;
  uint64_t repair;
  int rows[4];
  uint64_t masks[4];

  /* A field fail at a fuse-repaired row takes an IO */
  sc_mbist_bira_init(&bira, 0, (uint64_t)sc_mbist_repair_make(1, 37, 0, 0, 0, 0, 0, 0));
  sc_mbist_bira_take(&bira, 37, 1ull << 5);
  CHECK_EQ(bira.overflow[0], 1);
  CHECK_EQ(bira.overflow[1], 0);
  CHECK_EQ(sc_mbist_bira_all_overflow(&bira), 0);
  CHECK_EQ(sc_mbist_bira_result(&bira), sc_mbist_repair_make(1, 37, 0, 0, 1, 5, 0, 0));
  CHECK_EQ(sc_mbist_bira_adds_spares(&bira), 1);

  /* The same through the memory model: the fail lies in spare row 0 */
  int h = sc_mbist_mem_create(0);
  int handles[SC_MBIST_NUM_MEMS] = {h, -1, -1, -1};
  struct sc_mbist_result result;
  struct sc_mbist_config config;
  struct sc_mbist_fail fails[8];
  memset(&result, 0, sizeof(result));
  result.fails = fails;
  result.capacity = 8;
  sc_mbist_mem_inject_fault(h, SC_MBIST_FAULT_STUCK_AT, 512, 3, 5, 1, 0, 0, 0, 0, 0);
  sc_mbist_mem_set_repair(h, sc_mbist_repair_make(1, 37, 0, 0, 0, 0, 0, 0));
  config_for(&config, 1, SC_MBIST_ALG_MARCH_C, SC_MBIST_BG_SOLID, 0, 0, 1);
  sc_mbist_march(handles, &config, &result);
  CHECK(result.fail_words > 0 && fails[0].row == 37 && fails[0].col == 3 && fails[0].mask == 1u << 5,
        "fail at the fuse-repaired row expected");
  CHECK_EQ(result.first_fail.element, 1);
  CHECK_EQ(result.first_fail.op, 0);
  sc_mbist_bira_init(&bira, 0, (uint64_t)sc_mbist_repair_make(1, 37, 0, 0, 0, 0, 0, 0));
  for (long long f = 0; f < result.stored; f++) sc_mbist_bira_take(&bira, fails[f].row, fails[f].mask);
  CHECK_EQ(sc_mbist_bira_result(&bira), sc_mbist_repair_make(1, 37, 0, 0, 1, 5, 0, 0));
  sc_mbist_mem_set_repair(h, (long long)sc_mbist_bira_result(&bira));
  sc_mbist_march(handles, &config, &result);
  CHECK_EQ(result.fail_words, 0);

  /* A fail in a fuse-repaired IO takes a row; one at both is unrepairable */
  sc_mbist_bira_init(&bira, 0, (uint64_t)sc_mbist_repair_make(0, 0, 0, 0, 0, 0, 1, 7));
  sc_mbist_bira_take(&bira, 100, 1ull << 7);
  CHECK_EQ(sc_mbist_bira_result(&bira), sc_mbist_repair_make(1, 100, 0, 0, 0, 0, 1, 7));
  rows[0] = 100;
  masks[0] = 1ull << 7;
  CHECK_EQ(sc_mbist_exhaustive(0, (uint64_t)sc_mbist_repair_make(1, 100, 0, 0, 1, 7, 0, 0), 1, rows,
                               masks, &repair),
           0);
  sc_mbist_bira_init(&bira, 0, (uint64_t)sc_mbist_repair_make(1, 100, 0, 0, 1, 7, 0, 0));
  sc_mbist_bira_take(&bira, 100, 1ull << 7);
  CHECK_EQ(sc_mbist_bira_all_overflow(&bira), 1);
  CHECK_EQ(sc_mbist_bira_result(&bira), sc_mbist_repair_make(1, 100, 0, 0, 1, 7, 0, 0));

  /* Three stuck IOs overflow every sub-analyzer at the third row; then a sequence */
  sc_mbist_bira_clear(2, 0);
  for (int r = 0; r < 3; r++) sc_mbist_bira_fail(2, r, (1ll << 2) | (1ll << 9) | (1ll << 20));
  CHECK_EQ(sc_mbist_bira_overflow(2), 1);
  sc_mbist_bira_clear(2, 0);
  sc_mbist_bira_fail(2, 0, (1ll << 2) | (1ll << 9));
  sc_mbist_bira_fail(2, 1, (1ll << 2) | (1ll << 9));
  CHECK_EQ(sc_mbist_bira_overflow(2), 0);
  CHECK_EQ(sc_mbist_bira_repair(2), sc_mbist_repair_make(1, 0, 1, 1, 0, 0, 0, 0));
  sc_mbist_bira_fail(2, 2, 1ll << 9);
  CHECK_EQ(sc_mbist_bira_repair(2), sc_mbist_repair_make(1, 0, 1, 1, 1, 9, 0, 0));
  sc_mbist_bira_fail(2, 3, 1ll << 20);
  CHECK_EQ(sc_mbist_bira_analyzer_overflow(2, 0), 0);
  CHECK_EQ(sc_mbist_bira_analyzer_overflow(2, 1), 1);
  CHECK_EQ(sc_mbist_bira_repair(2), sc_mbist_repair_make(1, 0, 1, 1, 1, 9, 1, 20));
  sc_mbist_bira_fail(2, 4, 1ll << 5);
  for (int k = 0; k < 5; k++) CHECK_EQ(sc_mbist_bira_analyzer_overflow(2, k), 1);
  CHECK_EQ(sc_mbist_bira_repair(2), sc_mbist_repair_make(1, 3, 1, 4, 1, 2, 1, 9));
  sc_mbist_bira_fail(2, 5, 1ll << 20);
  CHECK_EQ(sc_mbist_bira_overflow(2), 1);
  CHECK_EQ(sc_mbist_bira_new_spares(2), 0);
  CHECK_EQ(sc_mbist_bira_repair(2), 0);

  /* Only IRRI and IIRR end without overflow, and IRRI gives the repair */
  static const int order_rows[4] = {0, 2, 3, 1};
  static const uint64_t order_masks[4] = {0x1, 0x3, 0xa, 0x5};
  sc_mbist_bira_init(&bira, 2, 0);
  for (int f = 0; f < 4; f++) sc_mbist_bira_take(&bira, order_rows[f], order_masks[f]);
  for (int k = 0; k < SC_MBIST_ANALYZERS; k++) CHECK_EQ(bira.overflow[k], k != 3 && k != 5);
  CHECK_EQ(sc_mbist_bira_result(&bira), sc_mbist_repair_make(1, 2, 1, 3, 1, 0, 1, 2));

  /* Several spares in one step: IIRR takes IO 1, IO 2, then the row */
  sc_mbist_bira_init(&bira, 3, 0);
  sc_mbist_bira_take(&bira, 10, 0xe);
  CHECK_EQ(bira.new_io_count[5], 2);
  CHECK_EQ(bira.new_row_count[5], 1);
  CHECK_EQ(bira.new_row_count[0], 1);
  CHECK_EQ(sc_mbist_bira_result(&bira), sc_mbist_repair_make(1, 10, 0, 0, 0, 0, 0, 0));

  /* The initial spares fill the first positions of their kind: RIIR with one IO in use */
  sc_mbist_bira_init(&bira, 3, (uint64_t)sc_mbist_repair_make(0, 0, 0, 0, 0, 0, 1, 40));
  CHECK_EQ(bira.used[2], 0x2);
  CHECK_EQ(bira.used[3], 0x1);
  sc_mbist_bira_take(&bira, 5, 1);
  sc_mbist_bira_take(&bira, 6, 2);
  CHECK_EQ(sc_mbist_bira_result(&bira), sc_mbist_repair_make(1, 5, 1, 6, 0, 0, 1, 40));
  sc_mbist_mem_destroy(h);
  printf("BIRA cases: fuse-repaired row and IO, three stuck IOs, multi-spare step checked\n");
}

/* Independent CRC: polynomial division over the bit stream */
static int reference_crc(const int *words, int count) {
  unsigned remainder = 0xffff;
  for (int k = 0; k < count; k++)
    for (int i = 0; i < 16; i++) {
      remainder = (remainder << 1) | 0;
      if (((remainder >> 16) ^ ((unsigned)words[k] >> i)) & 1) remainder ^= 0x11021;
      remainder &= 0xffff;
    }
  return (int)remainder;
}

static void test_fuse(void) {
  int words[SC_MBIST_FUSE_WORDS];
  long long repairs[SC_MBIST_NUM_MEMS], parsed[SC_MBIST_NUM_MEMS];
  int round_trips = 0, errors = 0;

  for (int i = 0; i < 2000; i++) {
    for (int m = 0; m < SC_MBIST_NUM_MEMS; m++)
      repairs[m] = (long long)(next_random() & ((1ull << SC_MBIST_REPAIR_WIDTH) - 1));
    sc_mbist_fuse_build(repairs, words);
    CHECK_EQ(words[0], SC_MBIST_FUSE_MARKER_PROGRAMMED);
    CHECK_EQ(words[SC_MBIST_FUSE_WORDS - 1], reference_crc(words, SC_MBIST_FUSE_WORDS - 1));
    CHECK_EQ(words[9] >> 8, 0);
    CHECK_EQ(words[1], repairs[0] & 0xffff);
    CHECK_EQ(words[3] & 3, (repairs[0] >> 32) & 3);
    CHECK_EQ(words[3] >> 2, repairs[1] & 0x3fff);
    CHECK_EQ(sc_mbist_fuse_parse(words, parsed), SC_MBIST_FUSE_LOADED);
    for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) CHECK_EQ(parsed[m], repairs[m]);
    round_trips++;

    /* One flipped bit anywhere is a CRC error and loads nothing */
    int word = 1 + below(SC_MBIST_FUSE_WORDS - 1);
    words[word] ^= 1 << below(16);
    CHECK_EQ(sc_mbist_fuse_parse(words, parsed), SC_MBIST_FUSE_CRC_ERROR);
    for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) CHECK_EQ(parsed[m], 0);
    errors++;
  }

  /* Blank box, bad marker */
  memset(words, 0, sizeof(words));
  words[5] = 0x1234;
  CHECK_EQ(sc_mbist_fuse_parse(words, parsed), SC_MBIST_FUSE_BLANK);
  CHECK_EQ(parsed[0], 0);
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) repairs[m] = 0;
  sc_mbist_fuse_build(repairs, words);
  words[0] = 0x5a3d;
  words[SC_MBIST_FUSE_WORDS - 1] = reference_crc(words, SC_MBIST_FUSE_WORDS - 1);
  CHECK_EQ(sc_mbist_fuse_parse(words, parsed), SC_MBIST_FUSE_CRC_ERROR);
  CHECK_EQ(sc_mbist_crc16_word(0xffff, 0), reference_crc((int[]){0}, 1));
  printf("fuse record: %d round trips, %d single-bit CRC errors, blank and bad marker checked\n",
         round_trips, errors);
}

/* Testbench entry points: fail-map generator, run fail words, exhaustive over them */
static void test_flat_entries(void) {
  long long fails = sc_mbist_failmap_generate(3, SC_MBIST_MAP_MIXED, 1, 1, 99, SC_MBIST_ALG_MARCH_C);
  CHECK(fails >= 0, "fail map not generated");
  long long initial = sc_mbist_failmap_initial();
  sc_mbist_bira_clear(3, initial);
  for (long long i = 0; i < fails; i++) {
    int mem, row, col, element, op;
    long long mask;
    CHECK(sc_mbist_run_fail(i, &mem, &row, &col, &mask, &element, &op), "fail word %lld", i);
    CHECK_EQ(mem, 3);
    sc_mbist_bira_fail(mem, row, mask);
  }
  CHECK_EQ(sc_mbist_exhaustive_last(3, initial), !sc_mbist_bira_overflow(3));
  if (!sc_mbist_bira_overflow(3))
    CHECK_EQ(sc_mbist_failmap_verify(sc_mbist_bira_repair(3), SC_MBIST_ALG_MARCH_C), 0);

  /* A fail on every read of a 48-read user algorithm: all kept, count saturates */
  int elements[SC_MBIST_MAX_ELEMENTS];
  for (int e = 0; e < SC_MBIST_MAX_ELEMENTS; e++) elements[e] = 0x6000;
  sc_mbist_user_set(SC_MBIST_MAX_ELEMENTS, elements);
  int handles[SC_MBIST_NUM_MEMS] = {sc_mbist_mem_create(0), -1, -1, sc_mbist_mem_create(3)};
  sc_mbist_mem_inject_fault(handles[0], SC_MBIST_FAULT_STUCK_AT, -1, -1, -1, 1, 0, 0, 0, 0, 0);
  sc_mbist_mem_inject_fault(handles[3], SC_MBIST_FAULT_STUCK_AT, -1, 0, 63, 1, 0, 0, 0, 0, 0);
  long long every = sc_mbist_run(handles, 0x9, SC_MBIST_ALG_USER, SC_MBIST_BG_SOLID, 0, 0, 1);
  CHECK_EQ(every, 48 * 4096 + 48 * 128);
  CHECK_EQ(sc_mbist_run_fail_count(0), SC_MBIST_FAIL_COUNT_MAX);
  CHECK_EQ(sc_mbist_run_fail_count(3), 48 * 128);
  int mem, row, col, element, op;
  long long mask;
  CHECK_EQ(sc_mbist_run_fail(every - 1, &mem, &row, &col, &mask, &element, &op), 1);
  CHECK(mem == 3 && row == 127 && col == 0 && mask == (long long)(1ull << 63) && element == 7 && op == 5,
        "last fail word of the run");
  CHECK_EQ(sc_mbist_run_fail(every, &mem, &row, &col, &mask, &element, &op), 0);
  sc_mbist_mem_destroy(handles[0]);
  sc_mbist_mem_destroy(handles[3]);
  printf("flat entries: generated map with %lld fail words analyzed and verified, "
         "%lld fail words of a run that fails every read kept\n", fails, every);
}

/* Run control: faults for one memory of each result, from a fuse repair on memory 2 */
static void load_each_result(const int *handles) {
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) sc_mbist_mem_reset(handles[m]);
  sc_mbist_mem_inject_fault(handles[1], SC_MBIST_FAULT_STUCK_AT, 100, 3, 5, 1, 0, 0, 0, 0, 0);
  sc_mbist_mem_inject_fault(handles[2], SC_MBIST_FAULT_STUCK_AT, -1, -1, 3, 1, 0, 0, 0, 0, 0);
  sc_mbist_mem_inject_fault(handles[2], SC_MBIST_FAULT_STUCK_AT, -1, -1, 7, 0, 0, 0, 0, 0, 0);
  sc_mbist_mem_inject_fault(handles[2], SC_MBIST_FAULT_STUCK_AT, -1, -1, 11, 1, 0, 0, 0, 0, 0);
  sc_mbist_mem_inject_fault(handles[3], SC_MBIST_FAULT_STUCK_AT, 10, 1, 0, 1, 0, 0, 0, 0, 0);
  sc_mbist_mem_inject_fault(handles[3], SC_MBIST_FAULT_STUCK_AT, sc_mbist_rows(3), -1, 9, 1, 0, 0,
                            0, 0, 0);
}

static void check_results(const struct sc_mbist_outcome *outcome, int r0, int r1, int r2, int r3) {
  const int expected[SC_MBIST_NUM_MEMS] = {r0, r1, r2, r3};
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++)
    CHECK(outcome->result[m] == expected[m], "memory %d result %d, expected %d", m,
          outcome->result[m], expected[m]);
}

static void test_run_control(void) {
  int handles[SC_MBIST_NUM_MEMS];
  uint64_t initial[SC_MBIST_NUM_MEMS] = {0, 0, 0, 0};
  long long flat_initial[SC_MBIST_NUM_MEMS];
  long long repairs[SC_MBIST_NUM_MEMS];
  int words[SC_MBIST_FUSE_WORDS];
  struct sc_mbist_config config;
  struct sc_mbist_outcome outcome;
  const uint64_t fuse_row = (uint64_t)sc_mbist_repair_make(1, 5, 0, 0, 0, 0, 0, 0);
  const uint64_t repair_1 = (uint64_t)sc_mbist_repair_make(1, 100, 0, 0, 0, 0, 0, 0);
  const uint64_t repair_3 = (uint64_t)sc_mbist_repair_make(1, 10, 0, 0, 0, 0, 0, 0);
  const long long mem_ops = 10 * 4096;

  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) handles[m] = sc_mbist_mem_create(m);
  initial[2] = fuse_row;
  config_for(&config, 0xf, SC_MBIST_ALG_MARCH_C, SC_MBIST_BG_SOLID, 0, 0, 1);

  /* Each memory decides alone: PASS, REPAIRED, FAIL by overflow, FAIL in the verify run */
  load_each_result(handles);
  CHECK_EQ(sc_mbist_session_run(handles, &config, 1, initial, -1, &outcome), 0);
  check_results(&outcome, SC_MBIST_RESULT_PASS, SC_MBIST_RESULT_REPAIRED, SC_MBIST_RESULT_FAIL,
                SC_MBIST_RESULT_FAIL);
  CHECK_EQ(outcome.verify_select, 0xa);
  CHECK_EQ(outcome.aborted, 0);
  CHECK_EQ(outcome.fault, 1);
  CHECK_EQ(outcome.repair[0], 0);
  CHECK_EQ(outcome.repair[1], repair_1);
  CHECK_EQ(outcome.repair[2], fuse_row);
  CHECK_EQ(outcome.repair[3], repair_3);
  CHECK_EQ(outcome.fail_count[1], 3);
  CHECK_EQ(outcome.fail_count[2], 5 * 2048);
  CHECK_EQ(outcome.fail_count[3], 3);
  CHECK_EQ(outcome.verify_count[1], 0);
  CHECK_EQ(outcome.verify_count[3], 6);
  CHECK_EQ(outcome.overflow[2], 1);
  CHECK_EQ(outcome.overflow[3], 0);
  CHECK(outcome.new_repair[0] == 0 && outcome.new_repair[1] == 1 && outcome.new_repair[2] == 0 &&
            outcome.new_repair[3] == 1,
        "new repair flags");
  CHECK_EQ(outcome.run_ops, 10 * (4096 + 4096 + 2048 + 256));
  CHECK_EQ(outcome.verify_ops, 10 * (4096 + 256));
  CHECK(outcome.first_fail_valid && outcome.first_fail_verify && outcome.first_fail.mem == 3 &&
            outcome.first_fail.row == 10 && outcome.first_fail.col == 0 &&
            outcome.first_fail.mask == 1ull << 9 && outcome.first_fail.element == 1,
        "first fail of the verify run");
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) repairs[m] = (long long)outcome.repair[m];
  sc_mbist_fuse_build(repairs, words);
  for (int k = 0; k < SC_MBIST_FUSE_WORDS; k++) CHECK_EQ(outcome.fuse[k], words[k]);

  /* The same through the testbench entry */
  load_each_result(handles);
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) flat_initial[m] = (long long)initial[m];
  CHECK_EQ(sc_mbist_session(handles, 0xf, SC_MBIST_ALG_MARCH_C, SC_MBIST_BG_SOLID, 0, 0, 1, 1,
                            flat_initial, -1),
           0);
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) {
    CHECK_EQ(sc_mbist_session_result(m), outcome.result[m]);
    CHECK_EQ(sc_mbist_session_repair(m), (long long)outcome.repair[m]);
    CHECK_EQ(sc_mbist_session_fail_count(m), outcome.fail_count[m]);
    CHECK_EQ(sc_mbist_session_verify_count(m), outcome.verify_count[m]);
  }
  CHECK_EQ(sc_mbist_session_verify_select(), 0xa);
  CHECK_EQ(sc_mbist_session_fail_words(), 3 + 5 * 2048 + 3);
  sc_mbist_session_fuse(words);
  CHECK_EQ(words[SC_MBIST_FUSE_WORDS - 1], outcome.fuse[SC_MBIST_FUSE_WORDS - 1]);

  /* Repair disabled: every memory with fails reports FAIL, no word changes */
  load_each_result(handles);
  CHECK_EQ(sc_mbist_session_run(handles, &config, 0, initial, -1, &outcome), 0);
  check_results(&outcome, SC_MBIST_RESULT_PASS, SC_MBIST_RESULT_FAIL, SC_MBIST_RESULT_FAIL,
                SC_MBIST_RESULT_FAIL);
  CHECK_EQ(outcome.verify_select, 0);
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) CHECK_EQ(outcome.repair[m], initial[m]);
  CHECK(outcome.first_fail_valid && !outcome.first_fail_verify && outcome.first_fail.mem == 1 &&
            outcome.first_fail.row == 100 && outcome.first_fail.col == 3,
        "first fail of run 1");

  /* Aborts in run 1: a fail of memory 0 read at operation 4,178 */
  static const struct {
    long long after;
    int count;
    int result0;
    int result1;
  } run_aborts[] = {
      {0, 0, SC_MBIST_RESULT_ABORTED, SC_MBIST_RESULT_ABORTED},
      {4178, 0, SC_MBIST_RESULT_ABORTED, SC_MBIST_RESULT_ABORTED},
      {4179, 1, SC_MBIST_RESULT_ABORTED_FAILS, SC_MBIST_RESULT_ABORTED},
      {mem_ops, 3, SC_MBIST_RESULT_ABORTED_FAILS, SC_MBIST_RESULT_ABORTED},
      {mem_ops + 1, 3, SC_MBIST_RESULT_ABORTED_FAILS, SC_MBIST_RESULT_ABORTED},
  };
  config.mem_select = 0x3;
  for (size_t i = 0; i < sizeof(run_aborts) / sizeof(run_aborts[0]); i++) {
    for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) sc_mbist_mem_reset(handles[m]);
    sc_mbist_mem_inject_fault(handles[0], SC_MBIST_FAULT_STUCK_AT, 5, 1, 2, 1, 0, 0, 0, 0, 0);
    CHECK_EQ(sc_mbist_session_run(handles, &config, 1, initial, run_aborts[i].after, &outcome), 0);
    CHECK_EQ(outcome.aborted, 1);
    CHECK_EQ(outcome.run_ops, run_aborts[i].after);
    CHECK_EQ(outcome.fail_count[0], run_aborts[i].count);
    check_results(&outcome, run_aborts[i].result0, run_aborts[i].result1,
                  SC_MBIST_RESULT_NOT_RUN, SC_MBIST_RESULT_NOT_RUN);
    CHECK_EQ(outcome.fault, run_aborts[i].count != 0);
    CHECK_EQ(outcome.verify_select, 0);
    CHECK_EQ(outcome.repair[0], 0);
  }

  /* Aborts around the end of memory 0, in the verify run and at its end */
  static const struct {
    long long after;
    int result0;
    int result1;
    int new_repair;
  } verify_aborts[] = {
      {mem_ops - 1, SC_MBIST_RESULT_ABORTED, SC_MBIST_RESULT_ABORTED, 0},
      {mem_ops, SC_MBIST_RESULT_PASS, SC_MBIST_RESULT_ABORTED, 0},
      {2 * mem_ops, SC_MBIST_RESULT_PASS, SC_MBIST_RESULT_ABORTED_FAILS, 0},
      {2 * mem_ops + 100, SC_MBIST_RESULT_PASS, SC_MBIST_RESULT_ABORTED_FAILS, 1},
      {3 * mem_ops - 1, SC_MBIST_RESULT_PASS, SC_MBIST_RESULT_ABORTED_FAILS, 1},
      {3 * mem_ops, SC_MBIST_RESULT_PASS, SC_MBIST_RESULT_REPAIRED, 1},
      {-1, SC_MBIST_RESULT_PASS, SC_MBIST_RESULT_REPAIRED, 1},
  };
  for (size_t i = 0; i < sizeof(verify_aborts) / sizeof(verify_aborts[0]); i++) {
    for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) sc_mbist_mem_reset(handles[m]);
    sc_mbist_mem_inject_fault(handles[1], SC_MBIST_FAULT_STUCK_AT, 100, 3, 5, 1, 0, 0, 0, 0, 0);
    CHECK_EQ(sc_mbist_session_run(handles, &config, 1, initial, verify_aborts[i].after, &outcome),
             0);
    check_results(&outcome, verify_aborts[i].result0, verify_aborts[i].result1,
                  SC_MBIST_RESULT_NOT_RUN, SC_MBIST_RESULT_NOT_RUN);
    CHECK_EQ(outcome.aborted, verify_aborts[i].after >= 0 && verify_aborts[i].after < 3 * mem_ops);
    CHECK_EQ(outcome.new_repair[1], verify_aborts[i].new_repair);
    CHECK_EQ(outcome.repair[1], verify_aborts[i].new_repair ? repair_1 : 0);
    CHECK_EQ(outcome.fault, verify_aborts[i].result1 == SC_MBIST_RESULT_ABORTED_FAILS);
  }
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) sc_mbist_mem_destroy(handles[m]);
  printf("run control: per-memory decision, verify selection, repair disabled, %d aborts checked\n",
         (int)(sizeof(run_aborts) / sizeof(run_aborts[0]) +
               sizeof(verify_aborts) / sizeof(verify_aborts[0])));
}

int main(void) {
  setvbuf(stdout, NULL, _IOLBF, 0);
  test_layouts();
  test_streams();
  test_memory_faults();
  test_fault_free();
  test_bira_cases();
  test_fuse();
  test_flat_entries();
  test_run_control();
  test_detection();
  test_repair_maps();
  printf("%d checks\nTEST PASSED\n", checks);
  return 0;
}
