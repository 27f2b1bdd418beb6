/* Memory BIST geometry, algorithms, stream and fuse record */

#include <stdlib.h>
#include <string.h>

#include "sc_mbist_internal.h"
#include "sc_mbist_model.h"

static const int geometry_words[SC_MBIST_NUM_MEMS] = {4096, 4096, 2048, 256};
static const int geometry_width[SC_MBIST_NUM_MEMS] = {32, 32, 24, 64};
static const int geometry_col_bits[SC_MBIST_NUM_MEMS] = {3, 3, 2, 1};

#define ROW_BITS 9
#define IO_BITS 6
#define OP_FIELD_BITS 2
#define COUNT_SHIFT 12
#define DOWN_SHIFT 16
#define PAUSE_SHIFT 17
#define FUSE_DATA_WORDS (SC_MBIST_FUSE_WORDS - 2)

static int valid_mem(int mem) { return mem >= 0 && mem < SC_MBIST_NUM_MEMS; }

/* Geometry */
int sc_mbist_words(int mem) { return valid_mem(mem) ? geometry_words[mem] : 0; }
int sc_mbist_width(int mem) { return valid_mem(mem) ? geometry_width[mem] : 0; }
int sc_mbist_col_bits(int mem) { return valid_mem(mem) ? geometry_col_bits[mem] : 0; }
int sc_mbist_rows(int mem) { return valid_mem(mem) ? geometry_words[mem] >> geometry_col_bits[mem] : 0; }

long long sc_mbist_data_mask(int mem) {
  int width = sc_mbist_width(mem);
  return (long long)(width >= 64 ? ~0ull : (1ull << width) - 1);
}

int sc_mbist_neighbour(int mem, int row, int col, int bit, int direction, int *neighbour_row,
                       int *neighbour_col, int *neighbour_bit) {
  if (!valid_mem(mem)) return 0;
  int wpr = 1 << geometry_col_bits[mem];
  int physical_rows = sc_mbist_rows(mem) + SC_MBIST_SPARE_ROWS;
  int physical_cols = (geometry_width[mem] + SC_MBIST_SPARE_IOS) * wpr;
  int r = row;
  int pc = bit * wpr + col;
  switch (direction) {
    case SC_MBIST_EAST: pc++; break;
    case SC_MBIST_WEST: pc--; break;
    case SC_MBIST_NORTH: r--; break;
    case SC_MBIST_SOUTH: r++; break;
    default: return 0;
  }
  if (r < 0 || r >= physical_rows || pc < 0 || pc >= physical_cols) return 0;
  *neighbour_row = r;
  *neighbour_col = pc % wpr;
  *neighbour_bit = pc / wpr;
  return 1;
}

/* Repair word */
long long sc_mbist_repair_pack(const struct sc_mbist_repair *repair) {
  uint64_t word = 0;
  for (int i = 0; i < SC_MBIST_SPARE_ROWS; i++) {
    word |= (uint64_t)(repair->row[i] & ((1 << ROW_BITS) - 1)) << (ROW_BITS * i);
    word |= (uint64_t)(repair->row_valid[i] & 1) << (ROW_BITS * SC_MBIST_SPARE_ROWS + i);
  }
  int io_base = (ROW_BITS + 1) * SC_MBIST_SPARE_ROWS;
  for (int j = 0; j < SC_MBIST_SPARE_IOS; j++) {
    word |= (uint64_t)(repair->io[j] & ((1 << IO_BITS) - 1)) << (io_base + IO_BITS * j);
    word |= (uint64_t)(repair->io_valid[j] & 1) << (io_base + IO_BITS * SC_MBIST_SPARE_IOS + j);
  }
  return (long long)word;
}

void sc_mbist_repair_unpack(long long word, struct sc_mbist_repair *repair) {
  uint64_t w = (uint64_t)word;
  for (int i = 0; i < SC_MBIST_SPARE_ROWS; i++) {
    repair->row[i] = (int)((w >> (ROW_BITS * i)) & ((1 << ROW_BITS) - 1));
    repair->row_valid[i] = (int)((w >> (ROW_BITS * SC_MBIST_SPARE_ROWS + i)) & 1);
  }
  int io_base = (ROW_BITS + 1) * SC_MBIST_SPARE_ROWS;
  for (int j = 0; j < SC_MBIST_SPARE_IOS; j++) {
    repair->io[j] = (int)((w >> (io_base + IO_BITS * j)) & ((1 << IO_BITS) - 1));
    repair->io_valid[j] = (int)((w >> (io_base + IO_BITS * SC_MBIST_SPARE_IOS + j)) & 1);
  }
}

long long sc_mbist_repair_make(int row_valid0, int row0, int row_valid1, int row1, int io_valid0,
                               int io0, int io_valid1, int io1) {
  struct sc_mbist_repair repair = {{row_valid0, row_valid1}, {row0, row1}, {io_valid0, io_valid1},
                                   {io0, io1}};
  return sc_mbist_repair_pack(&repair);
}

int sc_mbist_repair_field(long long word, int field) {
  struct sc_mbist_repair repair;
  sc_mbist_repair_unpack(word, &repair);
  switch (field) {
    case 0: return repair.row_valid[0];
    case 1: return repair.row[0];
    case 2: return repair.row_valid[1];
    case 3: return repair.row[1];
    case 4: return repair.io_valid[0];
    case 5: return repair.io[0];
    case 6: return repair.io_valid[1];
    case 7: return repair.io[1];
    default: return -1;
  }
}

/* Elements */
int sc_mbist_element_encode(const struct sc_mbist_element *element) {
  int word = 0;
  for (int i = 0; i < SC_MBIST_MAX_OPS; i++) {
    int op = ((element->write[i] & 1) << 1) | (element->value[i] & 1);
    word |= op << (OP_FIELD_BITS * i);
  }
  word |= (element->count & 7) << COUNT_SHIFT;
  word |= (element->down & 1) << DOWN_SHIFT;
  word |= (element->pause & 1) << PAUSE_SHIFT;
  return word;
}

void sc_mbist_element_decode(int word, struct sc_mbist_element *element) {
  for (int i = 0; i < SC_MBIST_MAX_OPS; i++) {
    element->write[i] = (word >> (OP_FIELD_BITS * i + 1)) & 1;
    element->value[i] = (word >> (OP_FIELD_BITS * i)) & 1;
  }
  element->count = (word >> COUNT_SHIFT) & 7;
  element->down = (word >> DOWN_SHIFT) & 1;
  element->pause = (word >> PAUSE_SHIFT) & 1;
}

/* Built-in table: ops as strings of w0, w1, r0, r1 */
struct builtin_element {
  int down;
  int pause;
  const char *ops;
};

struct builtin_algorithm {
  int count;
  int checkerboard;
  struct builtin_element elements[SC_MBIST_MAX_ELEMENTS];
};

static const struct builtin_algorithm builtin_table[4] = {
    {3, 0, {{0, 0, "w0"}, {0, 0, "r0w1"}, {1, 0, "r1w0"}}},
    {6, 0, {{0, 0, "w0"}, {0, 0, "r0w1"}, {0, 0, "r1w0"}, {1, 0, "r0w1"}, {1, 0, "r1w0"},
            {0, 0, "r0"}}},
    {6, 0, {{0, 0, "w0"}, {0, 0, "r0r0w0r0w1"}, {0, 0, "r1r1w1r1w0"}, {1, 0, "r0r0w0r0w1"},
            {1, 0, "r1r1w1r1w0"}, {0, 0, "r0"}}},
    {4, 1, {{0, 0, "w0"}, {0, 1, "r0"}, {0, 0, "w1"}, {0, 1, "r1"}}},
};

static struct sc_mbist_algorithm user_algorithm;

static void builtin_expand(int algorithm, struct sc_mbist_algorithm *result) {
  const struct builtin_algorithm *source = &builtin_table[algorithm];
  memset(result, 0, sizeof(*result));
  result->count = source->count;
  result->checkerboard = source->checkerboard;
  for (int e = 0; e < source->count; e++) {
    struct sc_mbist_element *element = &result->elements[e];
    const char *ops = source->elements[e].ops;
    element->down = source->elements[e].down;
    element->pause = source->elements[e].pause;
    element->count = (int)strlen(ops) / 2;
    for (int i = 0; i < element->count; i++) {
      element->write[i] = ops[2 * i] == 'w';
      element->value[i] = ops[2 * i + 1] == '1';
    }
  }
}

void sc_mbist_algorithm_get(int algorithm, struct sc_mbist_algorithm *result) {
  if (algorithm >= SC_MBIST_ALG_MATS_PLUS && algorithm <= SC_MBIST_ALG_CHECKERBOARD)
    builtin_expand(algorithm, result);
  else if (algorithm == SC_MBIST_ALG_USER)
    *result = user_algorithm;
  else
    memset(result, 0, sizeof(*result));
}

int sc_mbist_algorithm_count(int algorithm) {
  struct sc_mbist_algorithm a;
  sc_mbist_algorithm_get(algorithm, &a);
  return a.count;
}

int sc_mbist_algorithm_checkerboard(int algorithm) {
  struct sc_mbist_algorithm a;
  sc_mbist_algorithm_get(algorithm, &a);
  return a.checkerboard;
}

int sc_mbist_algorithm_element(int algorithm, int element) {
  struct sc_mbist_algorithm a;
  sc_mbist_algorithm_get(algorithm, &a);
  if (element < 0 || element >= SC_MBIST_MAX_ELEMENTS) return 0;
  return sc_mbist_element_encode(&a.elements[element]);
}

static int element_ops(const struct sc_mbist_element *element) {
  return element->count > SC_MBIST_MAX_OPS ? SC_MBIST_MAX_OPS : element->count;
}

static int algorithm_elements(const struct sc_mbist_algorithm *a) {
  return a->count > SC_MBIST_MAX_ELEMENTS ? SC_MBIST_MAX_ELEMENTS : a->count;
}

int sc_mbist_algorithm_ops_per_word(int algorithm) {
  struct sc_mbist_algorithm a;
  int ops = 0;
  sc_mbist_algorithm_get(algorithm, &a);
  for (int e = 0; e < algorithm_elements(&a); e++) ops += element_ops(&a.elements[e]);
  return ops;
}

int sc_mbist_algorithm_pauses(int algorithm) {
  struct sc_mbist_algorithm a;
  int pauses = 0;
  sc_mbist_algorithm_get(algorithm, &a);
  for (int e = 0; e < algorithm_elements(&a); e++)
    pauses += a.elements[e].pause && element_ops(&a.elements[e]) > 0;
  return pauses;
}

void sc_mbist_user_set(int count, const int *elements) {
  memset(&user_algorithm, 0, sizeof(user_algorithm));
  user_algorithm.count = count;
  for (int e = 0; e < SC_MBIST_MAX_ELEMENTS; e++)
    sc_mbist_element_decode(elements[e], &user_algorithm.elements[e]);
}

/* Backgrounds */
long long sc_mbist_background_word(int mem, int background, int row, int col) {
  int bit;
  switch (background) {
    case SC_MBIST_BG_CHECKERBOARD: bit = (row ^ col) & 1; break;
    case SC_MBIST_BG_ROW_STRIPE: bit = row & 1; break;
    case SC_MBIST_BG_COLUMN_STRIPE: bit = col & 1; break;
    default: bit = 0; break;
  }
  return bit ? sc_mbist_data_mask(mem) : 0;
}

long long sc_mbist_op_data(int mem, int background, int row, int col, int value) {
  uint64_t data = (uint64_t)sc_mbist_background_word(mem, background, row, col);
  if (value) data ^= (uint64_t)sc_mbist_data_mask(mem);
  return (long long)data;
}

/* Stream: per-memory constants of the current memory */
static void stream_cache(struct sc_mbist_stream *s) {
  int mem = s->mem;
  int rows = sc_mbist_rows(mem);
  s->data_mask = (uint64_t)sc_mbist_data_mask(mem);
  s->row_bits = 0;
  while ((1 << s->row_bits) < rows) s->row_bits++;
  for (int parity = 0; parity < 4; parity++)
    s->background_mask[parity] =
        (uint64_t)sc_mbist_background_word(mem, s->background, parity >> 1, parity & 1);
  s->first_element = 0;
  while (s->first_element < algorithm_elements(&s->algorithm) &&
         element_ops(&s->algorithm.elements[s->first_element]) == 0)
    s->first_element++;
}

/* Stream: find the next non-empty element from (mem, element), across memories */
static int stream_settle(struct sc_mbist_stream *s) {
  while (s->mem < SC_MBIST_NUM_MEMS) {
    if ((s->config.mem_select >> s->mem) & 1) {
      while (s->element < algorithm_elements(&s->algorithm)) {
        if (element_ops(&s->algorithm.elements[s->element]) > 0) {
          stream_cache(s);
          return 1;
        }
        s->element++;
      }
    }
    s->mem++;
    s->element = 0;
  }
  s->done = 1;
  return 0;
}

void sc_mbist_stream_init(struct sc_mbist_stream *stream, const struct sc_mbist_config *config) {
  memset(stream, 0, sizeof(*stream));
  stream->config = *config;
  if (config->algorithm == SC_MBIST_ALG_USER)
    stream->algorithm = config->user;
  else
    sc_mbist_algorithm_get(config->algorithm, &stream->algorithm);
  stream->background =
      stream->algorithm.checkerboard ? SC_MBIST_BG_CHECKERBOARD : config->background & 3;
  stream_settle(stream);
}

int sc_mbist_stream_next(struct sc_mbist_stream *s, struct sc_mbist_op *op) {
  if (s->done) return 0;
  const struct sc_mbist_element *element = &s->algorithm.elements[s->element];
  int mem = s->mem;
  int words = geometry_words[mem];
  int col_bits = geometry_col_bits[mem];
  int down = element->down ^ (s->config.addr_down & 1);
  int index = down ? words - 1 - s->position : s->position;
  int row, col;

  /* Map the sequence index to a word */
  if (s->config.row_fast) {
    int rows = words >> col_bits;
    row = index & (rows - 1);
    col = index >> (s->row_bits);
  } else {
    row = index >> col_bits;
    col = index & ((1 << col_bits) - 1);
  }
  op->mem = mem;
  op->row = row;
  op->col = col;
  op->addr = (row << col_bits) | col;
  op->write = element->write[s->op];
  op->data = s->background_mask[(row & 1) * 2 + (col & 1)];
  if (element->value[s->op]) op->data ^= s->data_mask;
  op->element = s->element;
  op->op = s->op;
  op->pause_before = element->pause && s->position == 0 && s->op == 0;
  op->mem_first = s->position == 0 && s->op == 0 && s->element == s->first_element;

  /* Advance: op, address, element, memory */
  if (++s->op >= element_ops(element)) {
    s->op = 0;
    if (++s->position >= words) {
      s->position = 0;
      s->element++;
      stream_settle(s);
    }
  }
  op->mem_last = s->done || s->mem != mem;
  return 1;
}

long long sc_mbist_stream_length(const struct sc_mbist_config *config) {
  struct sc_mbist_algorithm a;
  long long ops = 0;
  if (config->algorithm == SC_MBIST_ALG_USER)
    a = config->user;
  else
    sc_mbist_algorithm_get(config->algorithm, &a);
  int per_word = 0;
  for (int e = 0; e < algorithm_elements(&a); e++) per_word += element_ops(&a.elements[e]);
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++)
    if ((config->mem_select >> m) & 1) ops += (long long)per_word * geometry_words[m];
  return ops;
}

/* Stream for testbenches */
static struct sc_mbist_stream dpi_stream;

static void flat_config(struct sc_mbist_config *config, int mem_select, int algorithm,
                        int background, int row_fast, int addr_down) {
  memset(config, 0, sizeof(*config));
  config->mem_select = mem_select;
  config->algorithm = algorithm;
  config->background = background;
  config->row_fast = row_fast;
  config->addr_down = addr_down;
  config->user = user_algorithm;
}

void sc_mbist_stream_begin(int mem_select, int algorithm, int background, int row_fast,
                           int addr_down) {
  struct sc_mbist_config config;
  flat_config(&config, mem_select, algorithm, background, row_fast, addr_down);
  sc_mbist_stream_init(&dpi_stream, &config);
}

int sc_mbist_stream_step(int *mem, int *addr, int *row, int *col, int *write, long long *data,
                         int *element, int *op, int *pause_before, int *mem_first,
                         int *mem_last) {
  struct sc_mbist_op o;
  if (!sc_mbist_stream_next(&dpi_stream, &o)) return 0;
  *mem = o.mem;
  *addr = o.addr;
  *row = o.row;
  *col = o.col;
  *write = o.write;
  *data = (long long)o.data;
  *element = o.element;
  *op = o.op;
  *pause_before = o.pause_before;
  *mem_first = o.mem_first;
  *mem_last = o.mem_last;
  return 1;
}

long long sc_mbist_stream_ops(int mem_select, int algorithm, int background, int row_fast,
                              int addr_down) {
  struct sc_mbist_config config;
  flat_config(&config, mem_select, algorithm, background, row_fast, addr_down);
  return sc_mbist_stream_length(&config);
}

/* March run on memory models, stopped after limit operations unless limit is negative */
int sc_mbist_march_limit(const int *handles, const struct sc_mbist_config *config,
                         long long limit, struct sc_mbist_result *result) {
  struct sc_mbist_stream stream;
  struct sc_mbist_op op;
  long long base[SC_MBIST_NUM_MEMS];
  long long cycle = 0;
  long long issued = 0;
  uint64_t mask_of[SC_MBIST_NUM_MEMS];

  /* Check every selected memory has a model */
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) {
    mask_of[m] = (uint64_t)sc_mbist_data_mask(m);
    base[m] = 0;
    if (!((config->mem_select >> m) & 1)) continue;
    if (handles[m] < 0 || sc_mbist_mem_time(handles[m]) < 0) return -1;
    base[m] = sc_mbist_mem_time(handles[m]);
  }
  result->reads = 0;
  result->fail_words = 0;
  result->stored = 0;
  result->first_fail_valid = 0;
  memset(result->fail_count, 0, sizeof(result->fail_count));

  sc_mbist_stream_init(&stream, config);
  while ((limit < 0 || issued < limit) && sc_mbist_stream_next(&stream, &op)) {
    int handle = handles[op.mem];
    issued++;

    /* Each access advances its memory one cycle, so only a new memory or a pause idles */
    if (op.pause_before) cycle += config->retention;
    if (op.pause_before || op.mem_first)
      sc_mbist_mem_idle(handle, base[op.mem] + cycle - sc_mbist_mem_time(handle));
    cycle++;
    if (op.write) {
      sc_mbist_mem_write(handle, op.addr, (long long)op.data);
      continue;
    }
    uint64_t mask = ((uint64_t)sc_mbist_mem_read(handle, op.addr) ^ op.data) & mask_of[op.mem];
    result->reads++;
    if (!mask) continue;

    /* Record the fail word */
    struct sc_mbist_fail fail = {op.mem, op.row, op.col, mask, op.element, op.op};
    if (!result->first_fail_valid) {
      result->first_fail_valid = 1;
      result->first_fail = fail;
    }
    if (result->fail_count[op.mem] < SC_MBIST_FAIL_COUNT_MAX) result->fail_count[op.mem]++;
    if (result->stored < result->capacity) result->fails[result->stored++] = fail;
    result->fail_words++;
  }

  /* Bring every selected memory to the end of the run */
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++)
    if ((config->mem_select >> m) & 1)
      sc_mbist_mem_idle(handles[m], base[m] + cycle - sc_mbist_mem_time(handles[m]));
  return 0;
}

int sc_mbist_march(const int *handles, const struct sc_mbist_config *config,
                   struct sc_mbist_result *result) {
  return sc_mbist_march_limit(handles, config, -1, result);
}

/* March run for testbenches: every fail word is kept */
static struct sc_mbist_result dpi_result;

static int run_keep_all(const int *handles, const struct sc_mbist_config *config) {
  struct sc_mbist_algorithm a;
  long long reads = 0;
  int reads_per_word = 0;

  /* Size the buffer for a fail on every read */
  if (config->algorithm == SC_MBIST_ALG_USER)
    a = config->user;
  else
    sc_mbist_algorithm_get(config->algorithm, &a);
  for (int e = 0; e < algorithm_elements(&a); e++)
    for (int i = 0; i < element_ops(&a.elements[e]); i++) reads_per_word += !a.elements[e].write[i];
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++)
    if ((config->mem_select >> m) & 1) reads += (long long)geometry_words[m] * reads_per_word;
  if (dpi_result.capacity < reads) {
    free(dpi_result.fails);
    dpi_result.fails = (struct sc_mbist_fail *)malloc((size_t)reads * sizeof(struct sc_mbist_fail));
    dpi_result.capacity = dpi_result.fails ? reads : 0;
  }
  return sc_mbist_march(handles, config, &dpi_result);
}

long long sc_mbist_run(const int *handles, int mem_select, int algorithm, int background,
                       int row_fast, int addr_down, long long retention) {
  struct sc_mbist_config config;
  flat_config(&config, mem_select, algorithm, background, row_fast, addr_down);
  config.retention = retention;
  if (run_keep_all(handles, &config) < 0) return -1;
  return dpi_result.fail_words;
}

int sc_mbist_run_fail(long long index, int *mem, int *row, int *col, long long *mask,
                      int *element, int *op) {
  if (index < 0 || index >= dpi_result.stored) return 0;
  const struct sc_mbist_fail *fail = &dpi_result.fails[index];
  *mem = fail->mem;
  *row = fail->row;
  *col = fail->col;
  *mask = (long long)fail->mask;
  *element = fail->element;
  *op = fail->op;
  return 1;
}

int sc_mbist_run_fail_count(int mem) { return valid_mem(mem) ? dpi_result.fail_count[mem] : 0; }

const struct sc_mbist_result *sc_mbist_last_result(void) { return &dpi_result; }

int sc_mbist_run_config(const int *handles, const struct sc_mbist_config *config) {
  return run_keep_all(handles, config);
}

/* CRC-16, one word bit 0 first */
int sc_mbist_crc16_word(int crc, int word) {
  unsigned value = (unsigned)crc & 0xffff;
  for (int i = 0; i < 16; i++) {
    unsigned feedback = ((value >> 15) ^ ((unsigned)word >> i)) & 1;
    value = ((value << 1) & 0xffff) ^ (feedback ? SC_MBIST_CRC_POLY : 0);
  }
  return (int)value;
}

/* Fuse record */
void sc_mbist_fuse_build(const long long *repairs, int *words) {
  uint16_t data[FUSE_DATA_WORDS] = {0};
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++)
    for (int b = 0; b < SC_MBIST_REPAIR_WIDTH; b++)
      if (((uint64_t)repairs[m] >> b) & 1) {
        int position = m * SC_MBIST_REPAIR_WIDTH + b;
        data[position / 16] |= (uint16_t)(1u << (position % 16));
      }
  words[0] = SC_MBIST_FUSE_MARKER_PROGRAMMED;
  for (int k = 0; k < FUSE_DATA_WORDS; k++) words[k + 1] = data[k];
  int crc = SC_MBIST_CRC_INIT;
  for (int k = 0; k < SC_MBIST_FUSE_WORDS - 1; k++) crc = sc_mbist_crc16_word(crc, words[k]);
  words[SC_MBIST_FUSE_WORDS - 1] = crc;
}

int sc_mbist_fuse_parse(const int *words, long long *repairs) {
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) repairs[m] = 0;
  int marker = words[0] & 0xffff;
  if (marker == SC_MBIST_FUSE_MARKER_BLANK) return SC_MBIST_FUSE_BLANK;
  if (marker != SC_MBIST_FUSE_MARKER_PROGRAMMED) return SC_MBIST_FUSE_CRC_ERROR;
  int crc = SC_MBIST_CRC_INIT;
  for (int k = 0; k < SC_MBIST_FUSE_WORDS - 1; k++) crc = sc_mbist_crc16_word(crc, words[k]);
  if (crc != (words[SC_MBIST_FUSE_WORDS - 1] & 0xffff)) return SC_MBIST_FUSE_CRC_ERROR;

  /* Unpack the repair words */
  for (int m = 0; m < SC_MBIST_NUM_MEMS; m++) {
    uint64_t repair = 0;
    for (int b = 0; b < SC_MBIST_REPAIR_WIDTH; b++) {
      int position = m * SC_MBIST_REPAIR_WIDTH + b;
      if (((unsigned)words[1 + position / 16] >> (position % 16)) & 1) repair |= 1ull << b;
    }
    repairs[m] = (long long)repair;
  }
  return SC_MBIST_FUSE_LOADED;
}
