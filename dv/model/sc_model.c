/* Scan datapath reference model */

#include <stdlib.h>
#include <string.h>

#include "sc_model_internal.h"
#include "sc_tables.h"

#define COUNT_MAX 0xffff
#define CAPTURE_COUNT_MASK 0xffff
#define SMALL_COUNT_MAX 0xff
#define HEADER_SALT 0x5
#define RESUME_IDLE_MIN 2
#define DICT_WRITE_MAX 4
#define PAYLOAD_MAX 4095

/* Cell flags: faulty value, unknown, good-machine value */
#define CELL_VALUE 0x1
#define CELL_UNKNOWN 0x2
#define CELL_GOOD 0x4

enum parse_state {
  PARSE_IDLE,
  PARSE_LINEAR_WARMUP,
  PARSE_LINEAR_LOAD,
  PARSE_LINEAR_CRC,
  PARSE_CONTROL_LENGTH,
  PARSE_CONTROL_PAYLOAD,
  PARSE_CONTROL_CRC,
  PARSE_CODEWORD_HEADER,
  PARSE_CODEWORD_PAYLOAD,
  PARSE_RESUME
};

enum control_op {
  OP_MASK = 0x1,
  OP_EXPECT_LO = 0x2,
  OP_EXPECT_HI = 0x3,
  OP_MISR_RESET = 0x4,
  OP_DICT_WRITE = 0x5
};

struct staged_effect {
  int op;
  uint32_t value;
  int entry;
  int length;
};

struct model_state {
  /* Configuration */
  int chain_len;
  int warmup;
  int len[SC_NUM_CHAINS];

  /* Circuit under test */
  uint8_t x_cell[SC_NUM_CHAINS][SC_MAX_CHAIN_LEN];
  uint8_t defect[SC_NUM_CHAINS][SC_MAX_CHAIN_LEN];
  uint8_t chain[SC_NUM_CHAINS][SC_MAX_CHAIN_LEN];
  int base[SC_NUM_CHAINS];
  uint8_t loaded[SC_NUM_CHAINS][SC_MAX_CHAIN_LEN];
  uint8_t scratch[SC_NUM_CHAINS][SC_MAX_CHAIN_LEN];

  /* Registers and counters */
  uint64_t misr;
  uint64_t good_misr;
  uint64_t expect;
  int mask;
  int no_response;
  int compare_done;
  int fail;
  int load_error;
  int frame_error;
  int control_error;
  int resume_wait;
  int capture_count;
  int compacted_count;
  int first_fail_index;
  int mismatch_count;
  int load_error_count;
  int frame_error_count;
  int commit_count;
  int control_error_count;
  int x_leak_count;
  int dict_length[SC_DICT_ENTRIES];
  uint32_t dict_data[SC_DICT_ENTRIES];

  /* Receiver */
  enum parse_state state;
  int count;
  int idle_run;
  int field[SC_RESUME_NIBBLES];
  int mask_mode;
  uint64_t ring;
  uint16_t crc;
  uint16_t crc_received;
  int latched_mask;
  int unload_mask;
  int unload_response;
  int last_outputs;
  int payload_length;
  uint8_t payload_bits[PAYLOAD_MAX * 4];
  int payload_bit_count;
  int resume_in_wait;

  /* CODEWORD receiver */
  int cw_ring;
  int cw_left;
  int cw_load_mask;
  uint8_t cw_window[64];
  int cw_window_count;
  int cw_in_load;
  int cw_expect_crc;
  int cw_run_left;
  int cw_run_value;
  uint64_t cw_slice[2];
  int cw_fill;
  int cw_nibble;
  int cw_nibble_index;
};

static struct model_state model;
static uint64_t column_mask[8][2];

/* Count a saturating counter up */
static int saturate(int value, int max) { return value < max ? value + 1 : max; }

static void build_column_masks(void) {
  memset(column_mask, 0, sizeof(column_mask));
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    for (int k = 0; k < 8; k++) {
      if ((sc_cmp_column[c] >> k) & 1) {
        column_mask[k][c >> 6] |= 1ULL << (c & 63);
      }
    }
  }
}

/* Arithmetic */

uint64_t sc_ring_step(uint64_t ring, unsigned nibble) {
  uint64_t next = (ring << 1) | (ring >> 63);
  for (int t = 0; t < SC_RING_FEEDBACK_COUNT; t++) {
    if ((ring >> sc_ring_feedback_src[t]) & 1) {
      next ^= 1ULL << sc_ring_feedback_dst[t];
    }
  }
  for (int k = 0; k < 4; k++) {
    if ((nibble >> k) & 1) {
      next ^= sc_ring_injector_mask[k];
    }
  }
  return next;
}

int sc_ps_output(uint64_t ring, int output) {
  return __builtin_parityll(ring & sc_ps_row[output]);
}

void sc_ps_slice(uint64_t ring, uint64_t slice[2]) {
  slice[0] = 0;
  slice[1] = 0;
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    if (sc_ps_output(ring, c)) {
      slice[c >> 6] |= 1ULL << (c & 63);
    }
  }
}

int sc_ps_mask(uint64_t ring) {
  int mask = 0;
  for (int g = 0; g < SC_NUM_GROUPS; g++) {
    mask |= sc_ps_output(ring, SC_MASK_OUTPUT_BASE + g) << g;
  }
  return mask;
}

uint16_t sc_crc16_bit(uint16_t crc, int bit) {
  int feedback = ((crc >> 15) & 1) ^ (bit & 1);
  crc = (uint16_t)(crc << 1);
  return feedback ? (uint16_t)(crc ^ 0x1021) : crc;
}

uint16_t sc_crc16_bytes(const uint8_t *data, int count) {
  uint16_t crc = 0xffff;
  for (int i = 0; i < count; i++) {
    for (int b = 7; b >= 0; b--) {
      crc = sc_crc16_bit(crc, (data[i] >> b) & 1);
    }
  }
  return crc;
}

uint64_t sc_misr_step(uint64_t misr, unsigned outputs) {
  uint64_t next = misr << 1;
  if (misr >> 63) {
    next ^= 0x1bULL;
  }
  for (int k = 0; k < 8; k++) {
    if ((outputs >> k) & 1) {
      next ^= 1ULL << (8 * k);
    }
  }
  return next;
}

unsigned sc_compact(const uint8_t *unload_bits) {
  unsigned outputs = 0;
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    if (unload_bits[c] & 1) {
      outputs ^= sc_cmp_column[c];
    }
  }
  return outputs;
}

static unsigned compact_words(const uint64_t bits[2]) {
  unsigned outputs = 0;
  for (int k = 0; k < 8; k++) {
    int parity = __builtin_parityll(bits[0] & column_mask[k][0]) ^
                 __builtin_parityll(bits[1] & column_mask[k][1]);
    outputs |= (unsigned)parity << k;
  }
  return outputs;
}

/* Deterministic generator (splitmix64) */

uint64_t sc_random_next(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

uint64_t sc_random_seed(uint64_t seed) {
  uint64_t state = seed ^ 0x5c1acca0000000ULL;
  sc_random_next(&state);
  return state;
}

/* Configuration */

static void reset_dictionary(void) {
  for (int i = 0; i < SC_DICT_ENTRIES; i++) {
    model.dict_length[i] = 32;
    model.dict_data[i] = (i & 1) ? 0xffffffffu : 0;
  }
}

static void clear_results(void) {
  model.misr = 0;
  model.good_misr = 0;
  model.compare_done = 0;
  model.fail = 0;
  model.load_error = 0;
  model.frame_error = 0;
  model.control_error = 0;
  model.capture_count = 0;
  model.compacted_count = 0;
  model.first_fail_index = 0;
  model.mismatch_count = 0;
  model.load_error_count = 0;
  model.frame_error_count = 0;
  model.commit_count = 0;
  model.control_error_count = 0;
  model.x_leak_count = 0;
}

/* Set the chain lengths once, so a core reset keeps the CUT */
static void init_once(void) {
  static int done;
  if (done) {
    return;
  }
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    model.len[c] = SC_MAX_CHAIN_LEN;
  }
  build_column_masks();
  done = 1;
}

void sc_model_reset(void) {
  init_once();
  model.chain_len = SC_MAX_CHAIN_LEN;
  model.warmup = 8;
  model.expect = 0;
  model.mask = 0;
  model.no_response = 1;
  model.resume_wait = 0;
  model.state = PARSE_IDLE;
  model.idle_run = 0;
  model.last_outputs = 0;
  memset(model.chain, 0, sizeof(model.chain));
  memset(model.loaded, 0, sizeof(model.loaded));
  memset(model.base, 0, sizeof(model.base));
  reset_dictionary();
  clear_results();
}

void sc_model_config(int chain_len, int warmup) {
  if (chain_len >= 1 && chain_len <= SC_MAX_CHAIN_LEN) {
    model.chain_len = chain_len;
  }
  if (warmup >= 1 && warmup <= SC_MAX_WARMUP) {
    model.warmup = warmup;
  }
}

void sc_model_set_chain_length(int chain, int len) {
  init_once();
  if (chain < 0 || chain >= SC_NUM_CHAINS || len < 1 || len > SC_MAX_CHAIN_LEN) {
    return;
  }
  model.len[chain] = len;
  model.base[chain] = 0;
}

int sc_model_chain_length(int chain) { return model.len[chain]; }
int sc_model_load_length(void) { return model.chain_len; }
int sc_model_warmup_length(void) { return model.warmup; }

void sc_model_take_path(void) { model.no_response = 1; }

void sc_model_set_mask(int mask) { model.mask = mask & 0xffff; }

void sc_model_clear(void) { clear_results(); }

/* Circuit under test */

void sc_model_cut_clear(void) {
  init_once();
  memset(model.x_cell, 0, sizeof(model.x_cell));
  memset(model.defect, 0, sizeof(model.defect));
}

static int cell_in_range(int chain, int cell) {
  return chain >= 0 && chain < SC_NUM_CHAINS && cell >= 0 && cell < model.len[chain];
}

void sc_model_cut_set_x(int chain, int cell) {
  init_once();
  if (cell_in_range(chain, cell)) {
    model.x_cell[chain][cell] = 1;
  }
}

void sc_model_cut_set_defect(int chain, int cell, int stuck_value) {
  init_once();
  if (cell_in_range(chain, cell)) {
    model.defect[chain][cell] = (uint8_t)(2 | (stuck_value & 1));
  }
}

int sc_model_cut_is_x(int chain, int cell) {
  return cell_in_range(chain, cell) ? model.x_cell[chain][cell] : 0;
}

static int right_chain(int chain) { return (chain + SC_CUT_RIGHT_OFFSET) % SC_NUM_CHAINS; }
static int other_chain(int chain) { return (chain + SC_CUT_OTHER_OFFSET) % SC_NUM_CHAINS; }

int sc_model_cut_capture(int chain, int cell, int self, int right, int other) {
  init_once();
  if (!cell_in_range(chain, cell)) {
    return 0;
  }
  if (!cell_in_range(right_chain(chain), cell + 1)) {
    right = 0;
  }
  if (!cell_in_range(other_chain(chain), cell)) {
    other = 0;
  }
  if (model.defect[chain][cell]) {
    return model.defect[chain][cell] & 1;
  }
  if (model.x_cell[chain][cell]) {
    return SC_CUT_UNKNOWN;
  }
  return (self ^ (right & other)) & 1;
}

/* Cell i counts from the scan-in end, and base points at cell 0 */
static uint8_t *chain_cell(int chain, int cell) {
  int position = model.base[chain] + cell;
  if (position >= model.len[chain]) {
    position -= model.len[chain];
  }
  return &model.chain[chain][position];
}

static uint8_t shift_chain(int chain, uint8_t scan_in) {
  int len = model.len[chain];
  int position = model.base[chain] + len - 1;
  if (position >= len) {
    position -= len;
  }
  uint8_t scan_out = model.chain[chain][position];
  model.chain[chain][position] = scan_in;
  model.base[chain] = position;
  return scan_out;
}

/* Capture inputs, with out-of-range cells reading a known zero */
static uint8_t input_cell(int chain, int cell) {
  if (!cell_in_range(chain, cell)) {
    return 0;
  }
  return model.scratch[chain][cell];
}

/* An AND with a known zero input is known */
static int and_unknown(uint8_t a, uint8_t b) {
  int a_known_zero = !(a & (CELL_UNKNOWN | CELL_VALUE));
  int b_known_zero = !(b & (CELL_UNKNOWN | CELL_VALUE));
  if (a_known_zero || b_known_zero) {
    return 0;
  }
  return (a & CELL_UNKNOWN) || (b & CELL_UNKNOWN);
}

static void capture_all(void) {
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    for (int i = 0; i < model.len[c]; i++) {
      model.scratch[c][i] = *chain_cell(c, i);
    }
  }
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    int right = right_chain(c);
    int other = other_chain(c);
    for (int i = 0; i < model.len[c]; i++) {
      uint8_t self_cell = model.scratch[c][i];
      uint8_t right_cell = input_cell(right, i + 1);
      uint8_t other_cell = input_cell(other, i);
      int value = (self_cell ^ (right_cell & other_cell)) & CELL_VALUE;
      int good = ((self_cell ^ (right_cell & other_cell)) & CELL_GOOD) ? 1 : 0;
      int unknown = (self_cell & CELL_UNKNOWN) || and_unknown(right_cell, other_cell);
      if (model.x_cell[c][i]) {
        value = 0;
        good = 0;
        unknown = 1;
      }
      if (model.defect[c][i]) {
        value = model.defect[c][i] & 1;
        unknown = 0;
      }
      *chain_cell(c, i) = (uint8_t)(value | (unknown ? CELL_UNKNOWN : 0) | (good ? CELL_GOOD : 0));
    }
  }
}

static void snapshot_load(void) {
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    for (int i = 0; i < model.len[c]; i++) {
      model.loaded[c][i] = *chain_cell(c, i) & CELL_VALUE;
    }
  }
}

int sc_model_loaded(int chain, int cell) {
  if (!cell_in_range(chain, cell)) {
    return -1;
  }
  return model.loaded[chain][cell];
}

/* Run one load shift and feed the unload into the MISR */
static int load_shift(int shift, const uint64_t slice[2]) {
  int events = SC_EV_SHIFT;
  uint64_t faulty[2] = {0, 0};
  uint64_t good[2] = {0, 0};
  int leak = 0;

  if (shift == 0) {
    model.unload_response = !model.no_response;
    model.unload_mask = model.unload_response ? model.mask : 0xffff;
  }

  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    int bit = (int)((slice[c >> 6] >> (c & 63)) & 1);
    uint8_t scan_in = (uint8_t)(bit ? (CELL_VALUE | CELL_GOOD) : 0);
    uint8_t scan_out = shift_chain(c, scan_in);
    if (shift >= model.len[c] || ((model.unload_mask >> (c / 8)) & 1)) {
      continue;
    }
    if (scan_out & CELL_UNKNOWN) {
      leak = 1;
    }
    if (scan_out & CELL_VALUE) {
      faulty[c >> 6] |= 1ULL << (c & 63);
    }
    if (scan_out & CELL_GOOD) {
      good[c >> 6] |= 1ULL << (c & 63);
    }
  }

  model.last_outputs = (int)compact_words(faulty);
  if (model.unload_response) {
    model.misr = sc_misr_step(model.misr, (unsigned)model.last_outputs);
    model.good_misr = sc_misr_step(model.good_misr, compact_words(good));
    if (leak) {
      model.x_leak_count = saturate(model.x_leak_count, COUNT_MAX);
      events |= SC_EV_X_LEAK;
    }
  }
  return events;
}

/* Finish an unload in progress, counting its response */
static void finish_unload(void) {
  if (model.unload_response) {
    model.compacted_count = saturate(model.compacted_count, COUNT_MAX);
  }
}

static int frame_error(void) {
  model.frame_error = 1;
  model.frame_error_count = saturate(model.frame_error_count, COUNT_MAX);
  model.resume_wait = 1;
  model.idle_run = 0;
  model.state = PARSE_IDLE;
  return SC_EV_FRAME_ERROR;
}

static int load_error(void) {
  model.load_error = 1;
  model.load_error_count = saturate(model.load_error_count, COUNT_MAX);
  model.no_response = 1;
  model.resume_wait = 1;
  model.idle_run = 0;
  model.state = PARSE_IDLE;
  return SC_EV_LOAD_ERROR;
}

static int control_error(void) {
  model.control_error = 1;
  model.control_error_count = saturate(model.control_error_count, SMALL_COUNT_MAX);
  model.resume_wait = 1;
  model.idle_run = 0;
  model.state = PARSE_IDLE;
  return SC_EV_CONTROL_ERROR;
}

/* LINEAR frame */

static int linear_nibble(int nibble) {
  int events = 0;
  uint64_t slice[2];
  int shift;

  switch (model.state) {
    case PARSE_LINEAR_WARMUP:
      model.ring = sc_ring_step(model.ring, (unsigned)nibble);
      model.count++;
      if (model.count == model.warmup) {
        model.state = PARSE_LINEAR_LOAD;
        model.count = 0;
        model.crc = 0xffff;
      }
      break;

    case PARSE_LINEAR_LOAD:
      model.ring = sc_ring_step(model.ring, (unsigned)nibble);
      sc_ps_slice(model.ring, slice);
      for (int c = 0; c < SC_NUM_CHAINS; c++) {
        model.crc = sc_crc16_bit(model.crc, (int)((slice[c >> 6] >> (c & 63)) & 1));
      }
      shift = model.count;
      events |= load_shift(shift, slice);
      model.count++;
      if (model.count == model.chain_len) {
        model.latched_mask = sc_ps_mask(model.ring);
        finish_unload();
        snapshot_load();
        events |= SC_EV_LOAD_DONE;
        model.state = PARSE_LINEAR_CRC;
        model.count = 0;
        model.crc_received = 0;
      }
      break;

    default:
      model.crc_received = (uint16_t)((model.crc_received << 4) | nibble);
      model.count++;
      if (model.count < 4) {
        break;
      }
      model.state = PARSE_IDLE;
      if (model.crc_received != model.crc) {
        events |= load_error();
        break;
      }
      capture_all();
      model.capture_count = (model.capture_count + 1) & CAPTURE_COUNT_MASK;
      model.no_response = 0;
      if (model.mask_mode == SC_MASK_NEW) {
        model.mask = model.latched_mask;
      } else if (model.mask_mode == SC_MASK_FULL) {
        model.mask = 0xffff;
      }
      events |= SC_EV_CAPTURE;
      break;
  }
  return events;
}

/* CONTROL frame payload, parsed when the CRC has arrived */

static uint32_t payload_field(int *position, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; b++) {
    value = (value << 1) | model.payload_bits[(*position)++];
  }
  return value;
}

/* A CONTROL frame stages at most eight effects */
#define STAGED_EFFECT_MAX 8

static int parse_payload(struct staged_effect *effects, int *effect_count) {
  int position = 0;
  int total = model.payload_bit_count;
  int dict_writes = 0;
  *effect_count = 0;

  while (position < total) {
    int left = total - position;
    if (left < 4) {
      for (int b = position; b < total; b++) {
        if (model.payload_bits[b]) {
          return 0;
        }
      }
      return 1;
    }
    uint32_t prefix = payload_field(&position, 4);
    if (prefix == 0xb) {
      continue;
    }
    if (prefix != 0xa || total - position < 4) {
      return 0;
    }
    if (*effect_count == STAGED_EFFECT_MAX) {
      return 0;
    }
    struct staged_effect *effect = &effects[*effect_count];
    effect->op = (int)payload_field(&position, 4);
    switch (effect->op) {
      case OP_MASK:
        if (total - position < 16) {
          return 0;
        }
        effect->value = payload_field(&position, 16);
        break;
      case OP_EXPECT_LO:
      case OP_EXPECT_HI:
        if (total - position < 32) {
          return 0;
        }
        effect->value = payload_field(&position, 32);
        break;
      case OP_MISR_RESET:
        break;
      case OP_DICT_WRITE:
        if (total - position < 9 || ++dict_writes > DICT_WRITE_MAX) {
          return 0;
        }
        effect->entry = (int)payload_field(&position, 4);
        effect->length = (int)payload_field(&position, 5) + 1;
        if (effect->entry >= SC_DICT_ENTRIES || total - position < effect->length) {
          return 0;
        }
        effect->value = payload_field(&position, effect->length);
        break;
      default:
        return 0;
    }
    (*effect_count)++;
  }
  return 1;
}

static int compare_signature(void) {
  int events = SC_EV_COMPARE;
  model.compare_done = 1;
  if (model.misr != model.expect) {
    events |= SC_EV_MISMATCH;
    if (!model.fail) {
      model.first_fail_index = model.compacted_count;
    }
    model.fail = 1;
    model.mismatch_count = saturate(model.mismatch_count, COUNT_MAX);
  }
  return events;
}

static int commit_control(const struct staged_effect *effects, int effect_count) {
  int events = SC_EV_CONTROL_COMMIT;
  for (int e = 0; e < effect_count; e++) {
    const struct staged_effect *effect = &effects[e];
    switch (effect->op) {
      case OP_MASK:
        model.mask = (int)effect->value;
        break;
      case OP_EXPECT_LO:
        model.expect = (model.expect & 0xffffffff00000000ULL) | effect->value;
        break;
      case OP_EXPECT_HI:
        model.expect = (model.expect & 0xffffffffULL) | ((uint64_t)effect->value << 32);
        events |= compare_signature();
        break;
      case OP_MISR_RESET:
        model.misr = 0;
        model.good_misr = 0;
        break;
      default:
        model.dict_length[effect->entry] = effect->length;
        model.dict_data[effect->entry] = effect->value;
        break;
    }
  }
  model.commit_count = (model.commit_count + 1) & 0xff;
  return events;
}

static int control_nibble(int nibble) {
  static struct staged_effect effects[PAYLOAD_MAX];
  int effect_count;
  int check;

  switch (model.state) {
    case PARSE_CONTROL_LENGTH:
      model.field[model.count++] = nibble;
      if (model.count < 4) {
        break;
      }
      check = HEADER_SALT ^ model.field[0] ^ model.field[1] ^ model.field[2];
      model.payload_length = (model.field[0] << 8) | (model.field[1] << 4) | model.field[2];
      if (check != model.field[3] || model.payload_length == 0) {
        return frame_error();
      }
      model.state = PARSE_CONTROL_PAYLOAD;
      model.count = 0;
      model.payload_bit_count = 0;
      model.crc = 0xffff;
      break;

    case PARSE_CONTROL_PAYLOAD:
      for (int b = 3; b >= 0; b--) {
        int bit = (nibble >> b) & 1;
        model.payload_bits[model.payload_bit_count++] = (uint8_t)bit;
        model.crc = sc_crc16_bit(model.crc, bit);
      }
      model.count++;
      if (model.count == model.payload_length) {
        model.state = PARSE_CONTROL_CRC;
        model.count = 0;
        model.crc_received = 0;
      }
      break;

    default:
      model.crc_received = (uint16_t)((model.crc_received << 4) | nibble);
      model.count++;
      if (model.count < 4) {
        break;
      }
      model.state = PARSE_IDLE;
      if (model.crc_received != model.crc || !parse_payload(effects, &effect_count)) {
        return control_error();
      }
      return commit_control(effects, effect_count);
  }
  return 0;
}

/* CODEWORD frame */

static void cw_start_load(void) {
  model.count = 0;
  model.cw_slice[0] = 0;
  model.cw_slice[1] = 0;
  model.cw_fill = 0;
  model.cw_nibble_index = 0;
  model.cw_nibble = 0;
  model.ring = 0;
  model.crc = 0xffff;
}

/*
 * Load error in a CODEWORD frame. A load with some of its slices shifted is
 * finished with zero slices, a load with all of them shifted only loses its
 * capture, and an error before the first slice leaves the next unload alone.
 */
static int cw_error(void) {
  uint64_t zero[2] = {0, 0};
  int events;
  model.cw_load_mask = -1;
  if (model.cw_expect_crc) {
    model.cw_expect_crc = 0;
    return load_error();
  }
  if (model.cw_in_load && model.count > 0) {
    for (int shift = model.count; shift < model.chain_len; shift++) {
      load_shift(shift, zero);
    }
    finish_unload();
    snapshot_load();
    model.cw_in_load = 0;
    return load_error();
  }
  model.cw_in_load = 0;
  int keep = model.no_response;
  events = load_error();
  model.no_response = keep;
  return events;
}

/* One slice into the chains */
static int cw_shift(const uint64_t slice[2]) {
  int events;
  for (int c = 0; c < SC_NUM_CHAINS; c++) {
    model.crc = sc_crc16_bit(model.crc, (int)((slice[c >> 6] >> (c & 63)) & 1));
  }
  events = load_shift(model.count, slice);
  model.count++;
  if (model.count == model.chain_len) {
    finish_unload();
    snapshot_load();
    model.cw_in_load = 0;
    model.cw_expect_crc = 1;
    events |= SC_EV_LOAD_DONE;
  }
  return events;
}

/* One decoded bit into the chains or the ring */
static int cw_output_bit(int bit) {
  model.cw_in_load = 1;
  if (!model.cw_ring) {
    model.cw_slice[model.cw_fill >> 6] |= (uint64_t)(bit & 1) << (model.cw_fill & 63);
    model.cw_fill++;
    if (model.cw_fill < SC_NUM_CHAINS) {
      return 0;
    }
    uint64_t slice[2] = {model.cw_slice[0], model.cw_slice[1]};
    model.cw_slice[0] = 0;
    model.cw_slice[1] = 0;
    model.cw_fill = 0;
    return cw_shift(slice);
  }

  model.cw_nibble |= (bit & 1) << model.cw_fill;
  model.cw_fill++;
  if (model.cw_fill < 4) {
    return 0;
  }
  model.ring = sc_ring_step(model.ring, (unsigned)model.cw_nibble);
  model.cw_nibble = 0;
  model.cw_fill = 0;
  if (model.cw_nibble_index++ < model.warmup) {
    return 0;
  }
  uint64_t slice[2];
  sc_ps_slice(model.ring, slice);
  int events = cw_shift(slice);
  if (events & SC_EV_LOAD_DONE) {
    model.latched_mask = sc_ps_mask(model.ring);
  }
  return events;
}

/* Feed held run bits until the run ends or a load completes */
static int cw_drain_run(void) {
  int events = 0;
  while (model.cw_run_left > 0 && !model.cw_expect_crc) {
    if (!model.cw_in_load) {
      cw_start_load();
    }
    events |= cw_output_bit(model.cw_run_value);
    model.cw_run_left--;
  }
  return events;
}

static int cw_capture(void) {
  capture_all();
  model.capture_count = (model.capture_count + 1) & CAPTURE_COUNT_MASK;
  model.no_response = 0;
  if (model.cw_load_mask >= 0) {
    model.mask = model.cw_load_mask;
  } else if (model.mask_mode == SC_MASK_NEW && model.cw_ring) {
    model.mask = model.latched_mask;
  } else if (model.mask_mode == SC_MASK_FULL) {
    model.mask = 0xffff;
  }
  return SC_EV_CAPTURE;
}

static uint32_t cw_take(int *position, int width) {
  uint32_t value = 0;
  for (int b = 0; b < width; b++) {
    value = (value << 1) | model.cw_window[(*position)++];
  }
  return value;
}

/* Length of the codeword at the front of the window, 0 while unknown */
static int cw_needed(void) {
  int have = model.cw_window_count;
  int position = 0;
  if (have < 4) {
    return 0;
  }
  uint32_t prefix = cw_take(&position, 4);
  if (!(prefix & 0x8) || (prefix & 0xc) == 0xc || prefix == 0xb) {
    return 4;
  }
  if (prefix == 0x8) {
    return have < 9 ? 0 : 9 + (int)cw_take(&position, 5) + 1;
  }
  if (prefix == 0x9) {
    return 16;
  }
  if (have < 8) {
    return 0;
  }
  switch (cw_take(&position, 4)) {
    case 0x1:
      return 24;
    case 0x5:
      if (have < 17) {
        return 0;
      }
      position = 12;
      return 17 + (int)cw_take(&position, 5) + 1;
    case 0x6:
      return 24;
    default:
      return 8;
  }
}

/* Decode one complete codeword at the front of the window */
static int cw_decode(int length) {
  int position = 0;
  int events = 0;
  uint32_t prefix = cw_take(&position, 4);
  int entry;

  if (model.cw_expect_crc) {
    if (prefix != 0xa || length != 24 || cw_take(&position, 4) != 0x6) {
      return cw_error();
    }
    if ((uint16_t)cw_take(&position, 16) != model.crc) {
      return cw_error();
    }
    model.cw_expect_crc = 0;
    events |= cw_capture();
    model.cw_load_mask = -1;
    return events | cw_drain_run();
  }

  if (!(prefix & 0x8) || (prefix & 0xc) == 0xc) {
    entry = (prefix & 0x8) ? 8 + (int)(prefix & 0x3) : (int)prefix;
    for (int k = 0; k < model.dict_length[entry]; k++) {
      if (!model.cw_in_load) {
        cw_start_load();
      }
      if (model.cw_expect_crc) {
        return events | cw_error();
      }
      int shift = model.dict_length[entry] - 1 - k;
      events |= cw_output_bit((int)((model.dict_data[entry] >> shift) & 1));
    }
    return events;
  }

  switch (prefix) {
    case 0x8: {
      int count = (int)cw_take(&position, 5) + 1;
      for (int k = 0; k < count; k++) {
        if (!model.cw_in_load) {
          cw_start_load();
        }
        if (model.cw_expect_crc) {
          return events | cw_error();
        }
        events |= cw_output_bit(model.cw_window[position + k]);
      }
      return events;
    }
    case 0x9:
      model.cw_run_left = (int)cw_take(&position, 11) + 1;
      model.cw_run_value = (int)cw_take(&position, 1);
      return cw_drain_run();
    case 0xb:
      return 0;
    default:
      break;
  }

  switch (cw_take(&position, 4)) {
    case OP_MASK:
      model.cw_load_mask = (int)cw_take(&position, 16);
      return 0;
    case OP_DICT_WRITE:
      entry = (int)cw_take(&position, 4);
      if (entry >= SC_DICT_ENTRIES) {
        return cw_error();
      }
      model.dict_length[entry] = (int)cw_take(&position, 5) + 1;
      model.dict_data[entry] = cw_take(&position, model.dict_length[entry]);
      return 0;
    default:
      return cw_error();
  }
}

/* Frame end: a load, a CRC or a run left open is an error */
static int cw_end(void) {
  for (int b = 0; b < model.cw_window_count; b++) {
    if (model.cw_window[b]) {
      return cw_error();
    }
  }
  if (model.cw_in_load || model.cw_expect_crc || model.cw_run_left > 0) {
    return cw_error();
  }
  return 0;
}

static int codeword_nibble(int nibble) {
  int events = 0;

  if (model.state == PARSE_CODEWORD_HEADER) {
    int check = HEADER_SALT;
    model.field[model.count++] = nibble;
    if (model.count < 6) {
      return 0;
    }
    for (int i = 0; i < 5; i++) {
      check ^= model.field[i];
    }
    int mode = model.field[0];
    model.cw_left =
        (model.field[1] << 12) | (model.field[2] << 8) | (model.field[3] << 4) | model.field[4];
    if (check != model.field[5] || model.cw_left == 0 || (mode & 0x2) ||
        (mode >> 2) > SC_MASK_FULL) {
      return frame_error();
    }
    model.cw_ring = mode & 0x1;
    model.mask_mode = mode >> 2;
    model.cw_window_count = 0;
    model.cw_in_load = 0;
    model.cw_expect_crc = 0;
    model.cw_run_left = 0;
    model.cw_load_mask = -1;
    model.state = PARSE_CODEWORD_PAYLOAD;
    return 0;
  }

  model.cw_left--;
  for (int b = 3; b >= 0; b--) {
    model.cw_window[model.cw_window_count++] = (uint8_t)((nibble >> b) & 1);
  }
  for (;;) {
    int length = cw_needed();
    if (length == 0 || length > model.cw_window_count) {
      break;
    }
    events |= cw_decode(length);
    if (model.state != PARSE_CODEWORD_PAYLOAD) {
      return events;
    }
    memmove(model.cw_window, model.cw_window + length, (size_t)(model.cw_window_count - length));
    model.cw_window_count -= length;
  }

  if (model.cw_left == 0) {
    events |= cw_end();
    model.state = PARSE_IDLE;
  }
  return events;
}

/* RESUME frame */

static int resume_field(int first, int count) {
  int value = 0;
  for (int i = first; i < first + count; i++) {
    value = (value << 4) | model.field[i];
  }
  return value;
}

static int resume_nibble(int nibble) {
  model.field[model.count++] = nibble;
  if (model.count < SC_RESUME_NIBBLES - 1) {
    return 0;
  }
  int index = resume_field(0, 4);
  int control = resume_field(4, 2);
  if (resume_field(6, 4) != sc_model_resume_crc(index, control) ||
      index != model.capture_count || control != model.commit_count) {
    return frame_error();
  }
  model.state = PARSE_IDLE;
  model.resume_wait = 0;
  model.idle_run = 0;
  return SC_EV_RESUME;
}

/* Header hunt */

static int start_frame(int nibble) {
  model.count = 0;
  switch (nibble) {
    case 0x3:
    case 0x5:
    case 0x6:
      model.mask_mode = nibble == 0x3 ? SC_MASK_HOLD : (nibble == 0x5 ? SC_MASK_NEW : SC_MASK_FULL);
      model.ring = 0;
      model.state = PARSE_LINEAR_WARMUP;
      return SC_EV_HEADER;
    case 0x9:
      model.state = PARSE_CODEWORD_HEADER;
      model.cw_in_load = 0;
      model.cw_expect_crc = 0;
      model.cw_run_left = 0;
      return SC_EV_HEADER;
    case 0xa:
      model.state = PARSE_CONTROL_LENGTH;
      return SC_EV_HEADER;
    case 0xc:
      model.state = PARSE_RESUME;
      return SC_EV_HEADER;
    default:
      return SC_EV_HEADER | frame_error();
  }
}

int sc_model_push_nibble(int nibble) {
  nibble &= 0xf;
  switch (model.state) {
    case PARSE_IDLE:
      if (model.resume_wait) {
        if (nibble == 0xc && model.idle_run >= RESUME_IDLE_MIN) {
          return start_frame(nibble);
        }
        model.idle_run = nibble == 0 ? model.idle_run + 1 : 0;
        return SC_EV_DROPPED;
      }
      if (nibble == 0) {
        return 0;
      }
      return start_frame(nibble);
    case PARSE_LINEAR_WARMUP:
    case PARSE_LINEAR_LOAD:
    case PARSE_LINEAR_CRC:
      return linear_nibble(nibble);
    case PARSE_CONTROL_LENGTH:
    case PARSE_CONTROL_PAYLOAD:
    case PARSE_CONTROL_CRC:
      return control_nibble(nibble);
    case PARSE_CODEWORD_HEADER:
    case PARSE_CODEWORD_PAYLOAD:
      return codeword_nibble(nibble);
    default:
      return resume_nibble(nibble);
  }
}

/* A LINEAR frame cut short: the rest of its load runs with zero slices */
static void abort_linear(void) {
  uint64_t zero[2] = {0, 0};
  if (model.state == PARSE_LINEAR_WARMUP) {
    model.count = 0;
  }
  if (model.state != PARSE_LINEAR_CRC) {
    for (int shift = model.count; shift < model.chain_len; shift++) {
      load_shift(shift, zero);
    }
    finish_unload();
    snapshot_load();
  }
  load_error();
}

/* A TAP reset aborts the frame in flight */
void sc_model_tap_abort(void) {
  switch (model.state) {
    case PARSE_IDLE:
      return;
    case PARSE_LINEAR_WARMUP:
    case PARSE_LINEAR_LOAD:
    case PARSE_LINEAR_CRC:
      abort_linear();
      return;
    case PARSE_CONTROL_LENGTH:
    case PARSE_CONTROL_PAYLOAD:
    case PARSE_CONTROL_CRC:
      control_error();
      return;
    case PARSE_CODEWORD_HEADER:
    case PARSE_CODEWORD_PAYLOAD:
      cw_error();
      return;
    default:
      frame_error();
      return;
  }
}

/*
 * An input FIFO overflow ends the frame in flight as a load error. Outside a
 * load nothing is shifted, so a CONTROL or RESUME frame leaves the next
 * unload as it was. Between frames it only sets the overrun flag, which the
 * model does not keep.
 */
void sc_model_overflow(void) {
  int keep;
  switch (model.state) {
    case PARSE_IDLE:
      return;
    case PARSE_LINEAR_WARMUP:
    case PARSE_LINEAR_LOAD:
    case PARSE_LINEAR_CRC:
      abort_linear();
      return;
    case PARSE_CODEWORD_HEADER:
    case PARSE_CODEWORD_PAYLOAD:
      cw_error();
      return;
    default:
      keep = model.no_response;
      load_error();
      model.no_response = keep;
      return;
  }
}

/* Queries */

int sc_model_status(int field) {
  switch (field) {
    case SC_ST_COMPARE_DONE:
      return model.compare_done;
    case SC_ST_FAIL:
      return model.fail;
    case SC_ST_LOAD_ERROR:
      return model.load_error;
    case SC_ST_FRAME_ERROR:
      return model.frame_error;
    case SC_ST_CONTROL_ERROR:
      return model.control_error;
    case SC_ST_RESUME_WAIT:
      return model.resume_wait;
    case SC_ST_CAPTURE_COUNT:
      return model.capture_count;
    case SC_ST_FIRST_FAIL_INDEX:
      return model.first_fail_index;
    case SC_ST_MISMATCH_COUNT:
      return model.mismatch_count;
    case SC_ST_LOAD_ERROR_COUNT:
      return model.load_error_count;
    case SC_ST_FRAME_ERROR_COUNT:
      return model.frame_error_count;
    case SC_ST_CONTROL_COMMIT_COUNT:
      return model.commit_count;
    case SC_ST_CONTROL_ERROR_COUNT:
      return model.control_error_count;
    case SC_ST_MASK:
      return model.mask;
    case SC_ST_X_LEAK_COUNT:
      return model.x_leak_count;
    case SC_ST_COMPACTED_COUNT:
      return model.compacted_count;
    case SC_ST_CHAIN_LEN:
      return model.chain_len;
    case SC_ST_WARMUP:
      return model.warmup;
    case SC_ST_IN_FRAME:
      return model.state != PARSE_IDLE;
    default:
      return -1;
  }
}

/* STATUS register words 0 to 5 (bits 31:0 up to 191:160), model fields only */
int sc_model_status_word(int word) {
  uint32_t value = 0;
  switch (word) {
    case 0:
      value = (uint32_t)(model.compare_done << 2) | (uint32_t)(model.fail << 3) |
              (uint32_t)(model.load_error << 4) | (uint32_t)(model.frame_error << 5) |
              (uint32_t)(model.control_error << 6) | (uint32_t)(model.resume_wait << 7) |
              ((uint32_t)model.capture_count << 16);
      break;
    case 1:
      value = (uint32_t)model.first_fail_index | ((uint32_t)model.mismatch_count << 16);
      break;
    case 2:
      value = (uint32_t)model.load_error_count | ((uint32_t)model.frame_error_count << 16);
      break;
    case 3:
      value = (uint32_t)model.commit_count | ((uint32_t)model.control_error_count << 8);
      break;
    case 4:
      value = (uint32_t)model.misr;
      break;
    case 5:
      value = (uint32_t)(model.misr >> 32);
      break;
    default:
      break;
  }
  return (int)value;
}

long long sc_model_signature(void) { return (long long)model.misr; }
long long sc_model_good_signature(void) { return (long long)model.good_misr; }
long long sc_model_expect(void) { return (long long)model.expect; }

int sc_model_dict_length(int entry) {
  return entry >= 0 && entry < SC_DICT_ENTRIES ? model.dict_length[entry] : -1;
}

int sc_model_last_outputs(void) { return model.last_outputs; }

int sc_model_dict_data(int entry) {
  return entry >= 0 && entry < SC_DICT_ENTRIES ? (int)model.dict_data[entry] : 0;
}
