/* Codeword compressor and CODEWORD frame builder */

#include <stdlib.h>
#include <string.h>

#include "sc_model_internal.h"

#define HEADER_SALT 0x5
#define CODEWORD_PREFIX_LITERAL 0x8
#define CODEWORD_PREFIX_RUN 0x9
#define CODEWORD_PREFIX_CONTROL 0xa
#define CODEWORD_PREFIX_PAD 0xb
#define OPCODE_MASK 0x1
#define OPCODE_DICT_WRITE 0x5
#define OPCODE_CRC 0x6

#define LITERAL_MAX 32
#define RUN_MAX 2048
#define ENTRY_MAX 32
#define DICT_COST 4
#define RUN_COST 16
#define LITERAL_OVERHEAD 9
#define DICT_WRITE_OVERHEAD 17
#define CHAIN_BUCKET_LIMIT 256
#define RING_BUCKET_LIMIT 32
#define CHAIN_PAUSE_EXTRA 8
#define RING_PAUSE_EXTRA 16
#define MASK_BITS 24
#define RUN_CHUNK 128
#define SPAN_REST_MAX 128
#define HEADER_NIBBLES 7
#define PAYLOAD_NIBBLES_MAX 0xffff

#define PATTERN_MAX 64
#define PATTERN_BITS_MAX (SC_NUM_CHAINS * SC_MAX_CHAIN_LEN)
#define SEGMENT_BITS 1024
#define WORD_WIDTHS 5

static const int word_widths[WORD_WIDTHS] = {4, 6, 8, 12, 16};

/* Patterns queued for compression, in decoded bit order */
struct cw_pattern {
  uint8_t *bits;
  int count;
  int mask;
};

static struct cw_pattern patterns[PATTERN_MAX];
static int pattern_count;

/* Stream bit positions of each load's last data codeword and CRC codeword */
static int last_data_mark[PATTERN_MAX];
static int crc_mark[PATTERN_MAX];

/* Longest run the rate rule lets through in one codeword */
static int run_limit = RUN_MAX;

/* Dictionary as the decoder will hold it when the stream reaches it */
static int dict_length[SC_DICT_ENTRIES];
static uint32_t dict_data[SC_DICT_ENTRIES];

/* Codeword bits of the frame under construction */
static uint8_t *payload;
static int payload_count;
static int payload_capacity;

static void rate_admit(int codeword_bits, int decoded_bits, int run);
static void rate_charge(int decoded_bits, int run);

/* Figures of the last build */
static long long stat_values[SC_CW_STATS];

static void payload_bit(int bit) {
  if (payload_count == payload_capacity) {
    payload_capacity = payload_capacity ? 2 * payload_capacity : 65536;
    payload = (uint8_t *)realloc(payload, (size_t)payload_capacity);
    if (!payload) {
      abort();
    }
  }
  payload[payload_count++] = (uint8_t)(bit & 1);
}

static void payload_field(uint32_t value, int width) {
  for (int b = width - 1; b >= 0; b--) {
    payload_bit((int)((value >> b) & 1));
  }
}

/* Pattern queue */

void sc_model_cw_clear(void) {
  for (int p = 0; p < pattern_count; p++) {
    free(patterns[p].bits);
  }
  pattern_count = 0;
}

static uint8_t *new_pattern(int count, int mask) {
  if (pattern_count == PATTERN_MAX || count <= 0 || count > PATTERN_BITS_MAX) {
    return NULL;
  }
  struct cw_pattern *pattern = &patterns[pattern_count++];
  pattern->bits = (uint8_t *)calloc((size_t)count, 1);
  if (!pattern->bits) {
    abort();
  }
  pattern->count = count;
  pattern->mask = mask;
  return pattern->bits;
}

int sc_model_cw_pattern_count(void) { return pattern_count; }

/* Chain load in shift order: slice j, chain 0 first */
static int chain_load_bits(void) { return SC_NUM_CHAINS * sc_model_load_length(); }

/*
 * ATPG-like chain load: care bits at the given density, the rest filled with
 * zeros (fill 0), ones (fill 1) or the previous care value of the same chain
 * (fill 2), which is how ATPG tools usually fill don't-care cells.
 */
int sc_model_cw_add_atpg(int seed, int care_per_mille, int fill) {
  int load = sc_model_load_length();
  uint8_t *bits = new_pattern(chain_load_bits(), 0);
  uint64_t state = sc_random_seed((uint64_t)(uint32_t)seed);
  uint8_t last[SC_NUM_CHAINS];
  int care = 0;

  if (!bits) {
    return -1;
  }
  memset(last, 0, sizeof(last));
  for (int j = 0; j < load; j++) {
    for (int c = 0; c < SC_NUM_CHAINS; c++) {
      uint64_t draw = sc_random_next(&state);
      int value;
      if ((int)(draw % 1000) < care_per_mille) {
        value = (int)((draw >> 32) & 1);
        last[c] = (uint8_t)value;
        care++;
      } else if (fill == 2) {
        value = last[c];
      } else {
        value = fill & 1;
      }
      bits[j * SC_NUM_CHAINS + c] = (uint8_t)value;
    }
  }
  return care;
}

/* Chain load taken from the model's view of a random LINEAR pattern */
int sc_model_cw_add_random(int seed) {
  uint8_t *bits = new_pattern(chain_load_bits(), 0);
  uint64_t state = sc_random_seed((uint64_t)(uint32_t)seed);
  if (!bits) {
    return -1;
  }
  for (int i = 0; i < chain_load_bits(); i++) {
    bits[i] = (uint8_t)(sc_random_next(&state) & 1);
  }
  return 0;
}

/* Ring pattern from the injection buffer: W + L nibbles, bit 0 first */
int sc_model_cw_add_injection(void) {
  int total = sc_model_warmup_length() + sc_model_load_length();
  if (sc_inject_count != total) {
    return -1;
  }
  uint8_t *bits = new_pattern(4 * total, 0);
  if (!bits) {
    return -1;
  }
  for (int i = 0; i < total; i++) {
    for (int b = 0; b < 4; b++) {
      bits[4 * i + b] = (uint8_t)((sc_inject_buffer[i] >> b) & 1);
    }
  }
  return 0;
}

/* Set one bit of the newest pattern, for hand-made corner cases */
int sc_model_cw_set_bit(int index, int value) {
  if (pattern_count == 0 || index < 0 || index >= patterns[pattern_count - 1].count) {
    return -1;
  }
  patterns[pattern_count - 1].bits[index] = (uint8_t)(value & 1);
  return 0;
}

int sc_model_cw_bit(int pattern, int index) {
  if (pattern < 0 || pattern >= pattern_count || index < 0 || index >= patterns[pattern].count) {
    return -1;
  }
  return patterns[pattern].bits[index];
}

/* MASK codeword sent ahead of the pattern's data, -1 for none */
int sc_model_cw_set_mask(int mask) {
  if (pattern_count == 0) {
    return -1;
  }
  patterns[pattern_count - 1].mask = mask < 0 ? -1 : (mask & 0xffff) | 0x10000;
  return 0;
}

/* Dictionary tracking */

void sc_model_cw_dict_reset(void) {
  for (int i = 0; i < SC_DICT_ENTRIES; i++) {
    dict_length[i] = 32;
    dict_data[i] = (i & 1) ? 0xffffffffu : 0;
  }
}

void sc_model_cw_dict_sync(void) {
  for (int i = 0; i < SC_DICT_ENTRIES; i++) {
    dict_length[i] = sc_model_dict_length(i);
    dict_data[i] = (uint32_t)sc_model_dict_data(i);
  }
}

static int run_length(const uint8_t *bits, int left, int limit) {
  int n = 1;
  while (n < left && n < limit && bits[n] == bits[0]) {
    n++;
  }
  return n;
}

static uint32_t word_value(const uint8_t *bits, int width) {
  uint32_t value = 0;
  for (int k = 0; k < width; k++) {
    value = (value << 1) | bits[k];
  }
  return value;
}

/*
 * Greedy choice at one position, after the heuristic retargeting tool of
 * "Design for Testability, Debugging and Reliability" (section "Heuristisches
 * Retargeting-Werkzeug"), with run-length codewords added.
 */

enum choice_kind { CHOOSE_RUN, CHOOSE_ENTRY, CHOOSE_LITERAL };

struct choice {
  enum choice_kind kind;
  int length;
  int entry;
};

static int longest_entry(const uint8_t *bits, int left, int *entry) {
  int best = 0;
  int span = left < ENTRY_MAX ? left : ENTRY_MAX;
  uint32_t window = word_value(bits, span);
  for (int i = 0; i < SC_DICT_ENTRIES; i++) {
    int length = dict_length[i];
    if (length <= best || length > span) {
      continue;
    }
    uint32_t head = (uint32_t)((uint64_t)window >> (span - length));
    uint32_t data = length == 32 ? dict_data[i] : dict_data[i] & ((1u << length) - 1);
    if (head == data) {
      best = length;
      *entry = i;
    }
  }
  return best;
}

/* A run pays from 17 bits on against a literal, and earlier against entries */
static int worth_run(int run, int entry_length) {
  return run >= RUN_COST + 1 && run > 4 * entry_length;
}

static struct choice choose(const uint8_t *bits, int left) {
  struct choice result;
  int entry = 0;
  int run = run_length(bits, left, run_limit);
  int entry_length = longest_entry(bits, left, &entry);

  if (worth_run(run, entry_length)) {
    result.kind = CHOOSE_RUN;
    result.length = run;
    result.entry = 0;
    return result;
  }
  if (entry_length > 0) {
    result.kind = CHOOSE_ENTRY;
    result.length = entry_length;
    result.entry = entry;
    return result;
  }

  /* Literal up to the next position where an entry or a run takes over */
  int n = 1;
  while (n < left && n < LITERAL_MAX) {
    int next_entry = 0;
    int next_length = longest_entry(bits + n, left - n, &next_entry);
    int next_run = run_length(bits + n, left - n, run_limit);
    if (next_length > 0 || worth_run(next_run, 0)) {
      break;
    }
    n++;
  }
  result.kind = CHOOSE_LITERAL;
  result.length = n;
  result.entry = 0;
  return result;
}

static int choice_cost(struct choice c) {
  switch (c.kind) {
    case CHOOSE_RUN:
      return RUN_COST;
    case CHOOSE_ENTRY:
      return DICT_COST;
    default:
      return LITERAL_OVERHEAD + c.length;
  }
}

/* Cost of a stretch with the current dictionary, without emitting anything */
static long long stretch_cost(const uint8_t *bits, int count) {
  long long cost = 0;
  int position = 0;
  while (position < count) {
    struct choice c = choose(bits + position, count - position);
    cost += choice_cost(c);
    position += c.length;
  }
  return cost;
}

/* Dictionary choice from word frequencies */

struct word_count {
  uint32_t value;
  int count;
};

static int compare_counts(const void *a, const void *b) {
  const struct word_count *x = (const struct word_count *)a;
  const struct word_count *y = (const struct word_count *)b;
  if (x->count != y->count) {
    return y->count - x->count;
  }
  return x->value < y->value ? -1 : (x->value > y->value);
}

static int compare_values(const void *a, const void *b) {
  uint32_t x = *(const uint32_t *)a;
  uint32_t y = *(const uint32_t *)b;
  return x < y ? -1 : (x > y);
}

/*
 * Count the words of one width in the stretches that runs do not cover, and
 * return the most frequent ones that occur at least twice.
 */
static int frequent_words(const uint8_t *bits, int count, int width, struct word_count *top,
                          int wanted) {
  static uint32_t words[PATTERN_BITS_MAX / 4 + 1];
  static struct word_count distinct[PATTERN_BITS_MAX / 4 + 1];
  int word_count = 0;
  int distinct_count = 0;
  int position = 0;
  int found = 0;

  while (position + width <= count) {
    int run = run_length(bits + position, count - position, RUN_MAX);
    if (run >= RUN_COST + 1) {
      position += run;
      continue;
    }
    words[word_count++] = word_value(bits + position, width);
    position += width;
  }
  qsort(words, (size_t)word_count, sizeof(words[0]), compare_values);
  for (int i = 0; i < word_count; i++) {
    if (distinct_count > 0 && distinct[distinct_count - 1].value == words[i]) {
      distinct[distinct_count - 1].count++;
    } else {
      distinct[distinct_count].value = words[i];
      distinct[distinct_count].count = 1;
      distinct_count++;
    }
  }
  qsort(distinct, (size_t)distinct_count, sizeof(distinct[0]), compare_counts);
  for (int i = 0; i < distinct_count && found < wanted; i++) {
    if (distinct[i].count < 2) {
      break;
    }
    top[found++] = distinct[i];
  }
  return found;
}

/* Codeword emission */

static void emit_entry_write(int entry, int length, uint32_t data) {
  rate_admit(DICT_WRITE_OVERHEAD + length, 0, 0);
  payload_field(CODEWORD_PREFIX_CONTROL, 4);
  payload_field(OPCODE_DICT_WRITE, 4);
  payload_field((uint32_t)entry, 4);
  payload_field((uint32_t)(length - 1), 5);
  payload_field(data, length);
  rate_charge(0, 0);
  dict_length[entry] = length;
  dict_data[entry] = data;
  stat_values[SC_CW_STAT_DICT_WRITES]++;
}

/*
 * Rewrite the entries that the stretch ahead uses least with its most frequent
 * words, where the saving on the stretch exceeds the cost of the writes.
 */
static void reconfigure(const uint8_t *bits, int count) {
  struct word_count top[SC_DICT_ENTRIES];
  int saved_length[SC_DICT_ENTRIES];
  uint32_t saved_data[SC_DICT_ENTRIES];
  long long best_cost = stretch_cost(bits, count);
  int best_width = 0;
  int best_lengths[SC_DICT_ENTRIES];
  uint32_t best_data[SC_DICT_ENTRIES];

  memcpy(saved_length, dict_length, sizeof(saved_length));
  memcpy(saved_data, dict_data, sizeof(saved_data));

  for (int w = 0; w < WORD_WIDTHS; w++) {
    int width = word_widths[w];
    int found = frequent_words(bits, count, width, top, SC_DICT_ENTRIES);
    long long writes = 0;
    if (found == 0) {
      continue;
    }

    /* Keep the two reset entries 0 and 1 for long zero and one stretches */
    memcpy(dict_length, saved_length, sizeof(dict_length));
    memcpy(dict_data, saved_data, sizeof(dict_data));
    for (int i = 0; i < found && i + 2 < SC_DICT_ENTRIES; i++) {
      int entry = i + 2;
      if (dict_length[entry] != width || dict_data[entry] != top[i].value) {
        writes += DICT_WRITE_OVERHEAD + width;
      }
      dict_length[entry] = width;
      dict_data[entry] = top[i].value;
    }
    long long cost = writes + stretch_cost(bits, count);
    if (cost < best_cost) {
      best_cost = cost;
      best_width = width;
      memcpy(best_lengths, dict_length, sizeof(best_lengths));
      memcpy(best_data, dict_data, sizeof(best_data));
    }
  }

  memcpy(dict_length, saved_length, sizeof(dict_length));
  memcpy(dict_data, saved_data, sizeof(dict_data));
  if (best_width == 0) {
    return;
  }
  for (int i = 0; i < SC_DICT_ENTRIES; i++) {
    if (best_lengths[i] != dict_length[i] || best_data[i] != dict_data[i]) {
      emit_entry_write(i, best_lengths[i], best_data[i]);
    }
  }
}

/* Data codewords */

static void emit_choice(struct choice c, const uint8_t *bits) {
  switch (c.kind) {
    case CHOOSE_RUN:
      payload_field(CODEWORD_PREFIX_RUN, 4);
      payload_field((uint32_t)(c.length - 1), 11);
      payload_bit(bits[0]);
      stat_values[SC_CW_STAT_RUNS]++;
      break;
    case CHOOSE_ENTRY:
      payload_field(c.entry < 8 ? (uint32_t)c.entry : (uint32_t)(0xc | (c.entry - 8)), 4);
      stat_values[SC_CW_STAT_ENTRIES]++;
      break;
    default:
      payload_field(CODEWORD_PREFIX_LITERAL, 4);
      payload_field((uint32_t)(c.length - 1), 5);
      for (int k = 0; k < c.length; k++) {
        payload_bit(bits[k]);
      }
      stat_values[SC_CW_STAT_LITERALS]++;
      break;
  }
}

static void emit_pad(void) {
  payload_field(CODEWORD_PREFIX_PAD, 4);
  stat_values[SC_CW_STAT_PADS]++;
}

static void emit_mask(int mask) {
  payload_field(CODEWORD_PREFIX_CONTROL, 4);
  payload_field(OPCODE_MASK, 4);
  payload_field((uint32_t)mask, 16);
}

static void emit_crc(uint16_t crc) {
  payload_field(CODEWORD_PREFIX_CONTROL, 4);
  payload_field(OPCODE_CRC, 4);
  payload_field(crc, 16);
}

/* CRC of one queued pattern as the receiver computes it */
static uint16_t pattern_crc(const struct cw_pattern *pattern, int ring_destination) {
  uint16_t crc = 0xffff;
  if (!ring_destination) {
    for (int i = 0; i < pattern->count; i++) {
      crc = sc_crc16_bit(crc, pattern->bits[i]);
    }
    return crc;
  }

  int warmup = sc_model_warmup_length();
  int nibbles = pattern->count / 4;
  uint64_t ring = 0;
  uint64_t slice[2];
  for (int i = 0; i < nibbles; i++) {
    unsigned nibble = 0;
    for (int b = 0; b < 4; b++) {
      nibble |= (unsigned)pattern->bits[4 * i + b] << b;
    }
    ring = sc_ring_step(ring, nibble);
    if (i < warmup) {
      continue;
    }
    sc_ps_slice(ring, slice);
    for (int c = 0; c < SC_NUM_CHAINS; c++) {
      crc = sc_crc16_bit(crc, (int)((slice[c >> 6] >> (c & 63)) & 1));
    }
  }
  return crc;
}

/* Rate rule: a leaky bucket over the payload nibbles */

struct rate_state {
  int drain;
  int limit;
  int pause_length;
  int load_size;
  int nibble;
  int fill;
  int peak;
  int pause_left;
  int run_left;
  int run_nibble;
  int load_counted;
};

static struct rate_state rate;

static void rate_start(int ring_destination, int capture_config, int load_size) {
  int settle = (capture_config & 0xf) + ((capture_config >> 4) & 0xf);
  rate.drain = ring_destination ? 4 : SC_NUM_CHAINS;
  rate.limit = ring_destination ? RING_BUCKET_LIMIT : CHAIN_BUCKET_LIMIT;
  rate.pause_length = settle + (ring_destination ? sc_model_warmup_length() + RING_PAUSE_EXTRA
                                                 : CHAIN_PAUSE_EXTRA);
  rate.load_size = load_size;
  rate.nibble = -1;
  rate.fill = 0;
  rate.peak = 0;
  rate.pause_left = rate.pause_length;
  rate.run_left = 0;
  rate.run_nibble = -1;
  rate.load_counted = 0;
}

/* Count decoded bits into the bucket and start a pause at the end of a load */
static void rate_count(struct rate_state *state, int bits) {
  state->fill += bits;
  if (state->fill > state->peak) {
    state->peak = state->fill;
  }
  state->load_counted += bits;
  if (state->load_counted >= state->load_size) {
    state->load_counted -= state->load_size;
    state->pause_left = state->pause_length;
  }
}

/* Bucket after the nibbles up to the given one, with held run bits counted */
static struct rate_state rate_advance(struct rate_state state, int last) {
  while (state.nibble < last) {
    state.nibble++;
    if (state.pause_left > 0) {
      state.pause_left--;
    } else {
      state.fill = state.fill > state.drain ? state.fill - state.drain : 0;
    }
    if (state.run_left > 0) {
      int chunk = state.run_left < RUN_CHUNK ? state.run_left : RUN_CHUNK;
      state.run_left -= chunk;
      state.run_nibble = state.nibble;
      rate_count(&state, chunk);
    }
  }
  return state;
}

/* Add a data codeword that ends in the given nibble */
static void rate_add(struct rate_state *state, int run, int bits) {
  if (run) {
    int chunk = bits < RUN_CHUNK ? bits : RUN_CHUNK;
    state->run_left = bits - chunk;
    state->run_nibble = state->nibble;
    rate_count(state, chunk);
  } else {
    rate_count(state, bits);
  }
}

/*
 * Whether a codeword ending after codeword_bits more payload bits keeps the
 * rule: the bucket never passes its limit until a run has been counted in
 * full, and no data codeword ends while an earlier run is still counted.
 */
static int rate_fits(int codeword_bits, int run, int decoded_bits) {
  struct rate_state trial = rate_advance(rate, (payload_count + codeword_bits - 1) / 4);
  if (decoded_bits == 0) {
    return 1;
  }
  if (trial.run_left > 0 || trial.run_nibble == trial.nibble) {
    return 0;
  }
  trial.peak = trial.fill;
  rate_add(&trial, run, decoded_bits);
  while (trial.run_left > 0) {
    trial = rate_advance(trial, trial.nibble + 1);
  }
  return trial.peak <= trial.limit;
}

/* Put PAD codewords ahead of a codeword until it keeps the rule */
static void rate_admit(int codeword_bits, int decoded_bits, int run) {
  while (!rate_fits(codeword_bits, run, decoded_bits)) {
    emit_pad();
    rate = rate_advance(rate, (payload_count - 1) / 4);
  }
}

/* Charge the codeword just emitted */
static void rate_charge(int decoded_bits, int run) {
  rate = rate_advance(rate, (payload_count - 1) / 4);
  if (decoded_bits > 0) {
    rate_add(&rate, run, decoded_bits);
  }
}

/* Let a held run be counted in full before the payload ends */
static void rate_finish(void) {
  while (rate.run_left > 0) {
    emit_pad();
    rate = rate_advance(rate, (payload_count - 1) / 4);
  }
}

/* IDLE nibbles after a frame: a whole pause after the end of its last load */
static int rate_tail(void) { return rate.pause_length; }

/* Frame assembly */

static void append_nibble_bits(const uint8_t *bits, int count) {
  for (int i = 0; i < count; i += 4) {
    int nibble = 0;
    for (int b = 0; b < 4; b++) {
      nibble = (nibble << 1) | (i + b < count ? bits[i + b] : 0);
    }
    sc_model_build_raw(nibble);
  }
}

static void append_header(int mode, int length) {
  int check = HEADER_SALT ^ (mode & 0xf);
  for (int i = 3; i >= 0; i--) {
    check ^= (length >> (4 * i)) & 0xf;
  }
  sc_model_build_raw(0x9);
  sc_model_build_raw(mode);
  for (int i = 3; i >= 0; i--) {
    sc_model_build_raw((length >> (4 * i)) & 0xf);
  }
  sc_model_build_raw(check);
}

/*
 * Encode patterns first to last - 1 into one payload. A run may go on past the
 * end of a load into the next load of the same frame: the CRC codeword follows
 * the run at once, and the decoder holds the rest of the run through the
 * capture.
 */
static void encode_frame(int first, int last, int ring_destination) {
  int total = 0;
  for (int p = first; p < last; p++) {
    total += patterns[p].count;
  }
  uint8_t *bits = (uint8_t *)malloc((size_t)total);
  if (!bits) {
    abort();
  }
  int offset = 0;
  for (int p = first; p < last; p++) {
    memcpy(bits + offset, patterns[p].bits, (size_t)patterns[p].count);
    offset += patterns[p].count;
  }

  int position = 0;
  int load_start = 0;
  int next_segment = 0;
  for (int p = first; p < last; p++) {
    int load_end = load_start + patterns[p].count;
    last_data_mark[p] = -1;
    if (patterns[p].mask > 0) {
      rate_admit(MASK_BITS, 0, 0);
      emit_mask(patterns[p].mask & 0xffff);
      rate_charge(0, 0);
    }
    while (position < load_end) {
      /* Reconsider the dictionary at each segment, so a load can change it midway */
      if (position >= next_segment) {
        int length = load_end - position < SEGMENT_BITS ? load_end - position : SEGMENT_BITS;
        long long writes = stat_values[SC_CW_STAT_DICT_WRITES];
        reconfigure(bits + position, length);
        if (stat_values[SC_CW_STAT_DICT_WRITES] != writes && position > load_start) {
          stat_values[SC_CW_STAT_MIDLOAD_WRITES]++;
        }
        next_segment = position + length;
      }

      /* Only a run may cross the end of the load, and only into the next one */
      int limit = load_end - position;
      struct choice c = choose(bits + position, limit);
      if (p + 1 < last && limit < run_limit && run_length(bits + position, limit, limit) == limit) {
        int reach = run_length(bits + position, total - position, run_limit);
        int next_end = load_end + patterns[p + 1].count;
        /* The rest is counted in the pause after the load, so keep it short */
        if (reach > limit + SPAN_REST_MAX) {
          reach = limit + SPAN_REST_MAX;
        }
        if (reach > limit && reach >= RUN_COST + 1) {
          c.kind = CHOOSE_RUN;
          c.entry = 0;
          c.length = reach < next_end - position ? reach : next_end - position - 1;
        }
      }
      rate_admit(choice_cost(c), c.length, c.kind == CHOOSE_RUN);
      last_data_mark[p] = payload_count;
      emit_choice(c, bits + position);
      position += c.length;
      rate_charge(c.length, c.kind == CHOOSE_RUN);
    }
    if (position > load_end) {
      stat_values[SC_CW_STAT_SPANNING_RUNS]++;
      next_segment = position;
    }

    crc_mark[p] = payload_count;
    emit_crc(pattern_crc(&patterns[p], ring_destination));
    rate_charge(0, 0);
    load_start = load_end;
  }
  rate_finish();
  free(bits);
}

/*
 * Compress the queued patterns into CODEWORD frames of up to per_frame loads
 * each and append them to the stream. The dictionary starts from the state set
 * by sc_model_cw_dict_reset or sc_model_cw_dict_sync. Returns the number of
 * nibbles appended, or -1.
 */
int sc_model_build_cw_frames(int ring_destination, int mask_mode, int per_frame,
                             int capture_config) {
  int load_bits = ring_destination ? 4 * (sc_model_warmup_length() + sc_model_load_length())
                                   : chain_load_bits();
  int appended = 0;
  if (per_frame < 1 || mask_mode < 0 || mask_mode > 2 || pattern_count == 0) {
    return -1;
  }
  for (int p = 0; p < pattern_count; p++) {
    if (patterns[p].count != load_bits) {
      return -1;
    }
  }
  memset(stat_values, 0, sizeof(stat_values));

  int first = 0;
  int frame_size = per_frame;
  while (first < pattern_count) {
    int last = first + frame_size < pattern_count ? first + frame_size : pattern_count;
    int saved_length[SC_DICT_ENTRIES];
    uint32_t saved_data[SC_DICT_ENTRIES];
    long long saved_stats[SC_CW_STATS];
    memcpy(saved_length, dict_length, sizeof(saved_length));
    memcpy(saved_data, dict_data, sizeof(saved_data));
    memcpy(saved_stats, stat_values, sizeof(saved_stats));
    payload_count = 0;
    rate_start(ring_destination, capture_config, load_bits);
    run_limit = ring_destination ? RING_BUCKET_LIMIT : RUN_MAX;
    encode_frame(first, last, ring_destination);

    /* Split a frame whose payload does not fit its length field */
    int nibbles = (payload_count + 3) / 4;
    if (nibbles > PAYLOAD_NIBBLES_MAX) {
      memcpy(dict_length, saved_length, sizeof(dict_length));
      memcpy(dict_data, saved_data, sizeof(dict_data));
      memcpy(stat_values, saved_stats, sizeof(stat_values));
      if (last - first == 1) {
        return -1;
      }
      frame_size = (last - first) / 2;
      continue;
    }

    /* Whole nibbles, with zero bits after the last codeword */
    int payload_start = 4 * (sc_model_stream_length() + HEADER_NIBBLES);
    for (int p = first; p < last; p++) {
      crc_mark[p] += payload_start;
      if (last_data_mark[p] >= 0) {
        last_data_mark[p] += payload_start;
      }
    }
    append_header(ring_destination | (mask_mode << 2), nibbles);
    append_nibble_bits(payload, payload_count);
    sc_model_build_idle(rate_tail());
    appended += HEADER_NIBBLES + nibbles + rate_tail();
    stat_values[SC_CW_STAT_IDLES] += rate_tail();
    for (int p = first; p < last; p++) {
      stat_values[SC_CW_STAT_DECODED_BITS] += patterns[p].count;
    }
    stat_values[SC_CW_STAT_PAYLOAD_NIBBLES] += nibbles;
    stat_values[SC_CW_STAT_FRAMES]++;
    first = last;
    frame_size = per_frame;
  }
  stat_values[SC_CW_STAT_STREAM_NIBBLES] = appended;
  return appended;
}

/* Stream bit of a load's CRC codeword (kind 0) or of its last data codeword (kind 1) */
int sc_model_cw_mark(int pattern, int kind) {
  if (pattern < 0 || pattern >= pattern_count) {
    return -1;
  }
  return kind ? last_data_mark[pattern] : crc_mark[pattern];
}

/* Forget the decoder's dictionary, so every entry is written before it is used */
void sc_model_cw_dict_unknown(void) {
  for (int i = 0; i < SC_DICT_ENTRIES; i++) {
    dict_length[i] = 0;
    dict_data[i] = 0;
  }
}

long long sc_model_cw_stat(int field) {
  return field >= 0 && field < SC_CW_STATS ? stat_values[field] : -1;
}
