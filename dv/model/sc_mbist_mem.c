/* Repairable memory model with injectable faults */

#include <stdlib.h>
#include <string.h>

#include "sc_mbist_model.h"

#define MAX_HANDLES 64
#define MAX_FAULTS 64

struct fault_state {
  struct sc_mbist_fault fault;
  long long last_write;
};

struct memory {
  int mem;
  int rows;
  int physical_rows;
  int col_bits;
  int wpr;
  int width;
  uint64_t data_mask;
  uint64_t *main;
  uint8_t *spare;
  uint64_t *stuck_mask;
  uint64_t *stuck_value;
  uint8_t *stuck_spare_mask;
  uint8_t *stuck_spare_value;
  uint8_t *marked;
  struct fault_state faults[MAX_FAULTS];
  int fault_count;
  long long repair;
  int row_spare_of[SC_MBIST_SPARE_ROWS];
  int io_spare_bit[SC_MBIST_SPARE_IOS];
  uint64_t substituted;
  long long time;
};

static struct memory *memories[MAX_HANDLES];

static struct memory *lookup(int handle) {
  if (handle < 0 || handle >= MAX_HANDLES) return NULL;
  return memories[handle];
}

static int words_of(const struct memory *m) { return m->physical_rows * m->wpr; }

/* Cell access by data-bit position, spare IOs above the width */
static int cell_get(const struct memory *m, int word, int bit) {
  if (bit < m->width) return (int)((m->main[word] >> bit) & 1);
  return (m->spare[word] >> (bit - m->width)) & 1;
}

static void cell_put(struct memory *m, int word, int bit, int value) {
  if (bit < m->width) {
    uint64_t one = 1ull << bit;
    if ((m->stuck_mask[word] & one)) value = (int)((m->stuck_value[word] >> bit) & 1);
    m->main[word] = value ? m->main[word] | one : m->main[word] & ~one;
  } else {
    uint8_t one = (uint8_t)(1u << (bit - m->width));
    if (m->stuck_spare_mask[word] & one) value = (m->stuck_spare_value[word] & one) != 0;
    m->spare[word] = (uint8_t)(value ? m->spare[word] | one : m->spare[word] & ~one);
  }
}

static void apply_stuck(struct memory *m, int word) {
  m->main[word] = (m->main[word] & ~m->stuck_mask[word]) | m->stuck_value[word];
  m->spare[word] =
      (uint8_t)((m->spare[word] & ~m->stuck_spare_mask[word]) | m->stuck_spare_value[word]);
}

static int word_index(const struct memory *m, int row, int col) { return row * m->wpr + col; }

/* Repair decode: slot 0 wins where both slots name the same row or IO */
static void decode_repair(struct memory *m) {
  struct sc_mbist_repair r;
  sc_mbist_repair_unpack(m->repair, &r);
  for (int i = 0; i < SC_MBIST_SPARE_ROWS; i++) {
    m->row_spare_of[i] = r.row_valid[i] && r.row[i] < m->rows ? r.row[i] : -1;
    for (int k = 0; k < i; k++)
      if (m->row_spare_of[k] == m->row_spare_of[i]) m->row_spare_of[i] = -1;
  }
  m->substituted = 0;
  for (int j = 0; j < SC_MBIST_SPARE_IOS; j++) {
    m->io_spare_bit[j] = r.io_valid[j] && r.io[j] < m->width ? r.io[j] : -1;
    for (int k = 0; k < j; k++)
      if (m->io_spare_bit[k] == m->io_spare_bit[j]) m->io_spare_bit[j] = -1;
    if (m->io_spare_bit[j] >= 0) m->substituted |= 1ull << m->io_spare_bit[j];
  }
}

static int physical_row(const struct memory *m, int row) {
  for (int i = 0; i < SC_MBIST_SPARE_ROWS; i++)
    if (m->row_spare_of[i] == row) return m->rows + i;
  return row;
}

/* Data-bit position that holds logical bit b */
static int position_of(const struct memory *m, int bit) {
  for (int j = 0; j < SC_MBIST_SPARE_IOS; j++)
    if (m->io_spare_bit[j] == bit) return m->width + j;
  return bit;
}

static void free_memory(struct memory *m) {
  free(m->main);
  free(m->spare);
  free(m->stuck_mask);
  free(m->stuck_value);
  free(m->stuck_spare_mask);
  free(m->stuck_spare_value);
  free(m->marked);
  free(m);
}

int sc_mbist_mem_create(int mem) {
  if (mem < 0 || mem >= SC_MBIST_NUM_MEMS) return -1;
  int handle = 0;
  while (handle < MAX_HANDLES && memories[handle]) handle++;
  if (handle == MAX_HANDLES) return -1;

  struct memory *m = (struct memory *)calloc(1, sizeof(*m));
  if (!m) return -1;
  m->mem = mem;
  m->rows = sc_mbist_rows(mem);
  m->physical_rows = m->rows + SC_MBIST_SPARE_ROWS;
  m->col_bits = sc_mbist_col_bits(mem);
  m->wpr = 1 << m->col_bits;
  m->width = sc_mbist_width(mem);
  m->data_mask = (uint64_t)sc_mbist_data_mask(mem);
  size_t n = (size_t)words_of(m);
  m->main = (uint64_t *)calloc(n, sizeof(uint64_t));
  m->spare = (uint8_t *)calloc(n, 1);
  m->stuck_mask = (uint64_t *)calloc(n, sizeof(uint64_t));
  m->stuck_value = (uint64_t *)calloc(n, sizeof(uint64_t));
  m->stuck_spare_mask = (uint8_t *)calloc(n, 1);
  m->stuck_spare_value = (uint8_t *)calloc(n, 1);
  m->marked = (uint8_t *)calloc(n, 1);
  if (!m->main || !m->spare || !m->stuck_mask || !m->stuck_value || !m->stuck_spare_mask ||
      !m->stuck_spare_value || !m->marked) {
    free_memory(m);
    return -1;
  }
  decode_repair(m);
  memories[handle] = m;
  return handle;
}

void sc_mbist_mem_destroy(int handle) {
  struct memory *m = lookup(handle);
  if (!m) return;
  free_memory(m);
  memories[handle] = NULL;
}

void sc_mbist_mem_clear_faults(int handle) {
  struct memory *m = lookup(handle);
  if (!m) return;
  size_t n = (size_t)words_of(m);
  memset(m->stuck_mask, 0, n * sizeof(uint64_t));
  memset(m->stuck_value, 0, n * sizeof(uint64_t));
  memset(m->stuck_spare_mask, 0, n);
  memset(m->stuck_spare_value, 0, n);
  memset(m->marked, 0, n);
  m->fault_count = 0;
}

void sc_mbist_mem_reset(int handle) {
  struct memory *m = lookup(handle);
  if (!m) return;
  sc_mbist_mem_clear_faults(handle);
  memset(m->main, 0, (size_t)words_of(m) * sizeof(uint64_t));
  memset(m->spare, 0, (size_t)words_of(m));
  m->repair = 0;
  decode_repair(m);
  m->time = 0;
}

void sc_mbist_mem_randomize(int handle, long long seed) {
  struct memory *m = lookup(handle);
  if (!m) return;
  uint64_t state = (uint64_t)seed;
  for (int w = 0; w < words_of(m); w++) {
    uint64_t z = (state += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    z ^= z >> 31;
    m->main[w] = z & m->data_mask;
    m->spare[w] = (uint8_t)(z >> 62);
    apply_stuck(m, w);
  }
}

/* Fault injection */
static int cell_in_range(const struct memory *m, int row, int col, int bit) {
  return row >= 0 && row < m->physical_rows && col >= 0 && col < m->wpr && bit >= 0 &&
         bit < m->width + SC_MBIST_SPARE_IOS;
}

static int neighbours(const struct memory *m, const struct sc_mbist_fault *f) {
  for (int d = SC_MBIST_EAST; d <= SC_MBIST_SOUTH; d++) {
    int row, col, bit;
    if (sc_mbist_neighbour(m->mem, f->row, f->col, f->bit, d, &row, &col, &bit) &&
        row == f->aggressor_row && col == f->aggressor_col && bit == f->aggressor_bit)
      return 1;
  }
  return 0;
}

static void inject_stuck(struct memory *m, const struct sc_mbist_fault *f) {
  for (int row = 0; row < m->physical_rows; row++) {
    if (f->row >= 0 && row != f->row) continue;
    for (int col = 0; col < m->wpr; col++) {
      if (f->col >= 0 && col != f->col) continue;
      int w = word_index(m, row, col);
      if (f->bit < 0) {
        m->stuck_mask[w] = m->data_mask;
        m->stuck_value[w] = f->value ? m->data_mask : 0;
      } else if (f->bit < m->width) {
        m->stuck_mask[w] |= 1ull << f->bit;
        m->stuck_value[w] = (m->stuck_value[w] & ~(1ull << f->bit)) | ((uint64_t)f->value << f->bit);
      } else {
        uint8_t one = (uint8_t)(1u << (f->bit - m->width));
        m->stuck_spare_mask[w] |= one;
        m->stuck_spare_value[w] = (uint8_t)((m->stuck_spare_value[w] & ~one) | (f->value ? one : 0));
      }
      apply_stuck(m, w);
    }
  }
}

int sc_mbist_mem_inject(int handle, const struct sc_mbist_fault *fault) {
  struct memory *m = lookup(handle);
  if (!m) return -1;
  const struct sc_mbist_fault *f = fault;
  int value_ok = f->value == 0 || f->value == 1;
  int aggressor_value_ok = f->aggressor_value == 0 || f->aggressor_value == 1;

  /* Stuck-at takes wildcards and lives in the masks */
  if (f->kind == SC_MBIST_FAULT_STUCK_AT) {
    if (!value_ok || f->row >= m->physical_rows || f->col >= m->wpr ||
        f->bit >= m->width + SC_MBIST_SPARE_IOS || f->row < -1 || f->col < -1 || f->bit < -1)
      return -1;
    inject_stuck(m, f);
    return 0;
  }
  if (m->fault_count == MAX_FAULTS) return -1;

  /* Check the cells of each kind */
  switch (f->kind) {
    case SC_MBIST_FAULT_TRANSITION:
    case SC_MBIST_FAULT_READ_DESTRUCTIVE:
    case SC_MBIST_FAULT_DECEPTIVE_READ:
      if (!cell_in_range(m, f->row, f->col, f->bit) || !value_ok) return -1;
      break;
    case SC_MBIST_FAULT_RETENTION:
      if (!cell_in_range(m, f->row, f->col, f->bit) || !value_ok || f->hold < 1) return -1;
      break;
    case SC_MBIST_FAULT_ADDRESS_NONE:
      if (!cell_in_range(m, f->row, f->col, 0) || !value_ok) return -1;
      break;
    case SC_MBIST_FAULT_ADDRESS_ALIAS:
    case SC_MBIST_FAULT_ADDRESS_MULTI:
      if (!cell_in_range(m, f->row, f->col, 0) ||
          !cell_in_range(m, f->aggressor_row, f->aggressor_col, 0) ||
          (f->row == f->aggressor_row && f->col == f->aggressor_col))
        return -1;
      break;
    case SC_MBIST_FAULT_INVERSION:
    case SC_MBIST_FAULT_IDEMPOTENT:
    case SC_MBIST_FAULT_STATE:
      if (!cell_in_range(m, f->row, f->col, f->bit) ||
          !cell_in_range(m, f->aggressor_row, f->aggressor_col, f->aggressor_bit) || !value_ok ||
          !aggressor_value_ok || !neighbours(m, f))
        return -1;
      break;
    default:
      return -1;
  }

  /* Keep the fault and mark the words it touches */
  struct fault_state *s = &m->faults[m->fault_count++];
  s->fault = *f;
  s->last_write = m->time;
  m->marked[word_index(m, f->row, f->col)] = 1;
  if (f->kind >= SC_MBIST_FAULT_INVERSION && f->kind <= SC_MBIST_FAULT_STATE) {
    m->marked[word_index(m, f->aggressor_row, f->aggressor_col)] = 1;
    if (f->kind == SC_MBIST_FAULT_STATE &&
        cell_get(m, word_index(m, f->aggressor_row, f->aggressor_col), f->aggressor_bit) ==
            f->aggressor_value)
      cell_put(m, word_index(m, f->row, f->col), f->bit, f->value);
  }
  return 0;
}

int sc_mbist_mem_inject_fault(int handle, int kind, int row, int col, int bit, int value,
                              int aggressor_row, int aggressor_col, int aggressor_bit,
                              int aggressor_value, long long hold) {
  struct sc_mbist_fault f = {kind,          row,           col,           bit,           value,
                             aggressor_row, aggressor_col, aggressor_bit, aggressor_value, hold};
  return sc_mbist_mem_inject(handle, &f);
}

/* Repair and time */
void sc_mbist_mem_set_repair(int handle, long long repair) {
  struct memory *m = lookup(handle);
  if (!m) return;
  m->repair = (long long)((uint64_t)repair & ((1ull << SC_MBIST_REPAIR_WIDTH) - 1));
  decode_repair(m);
}

long long sc_mbist_mem_repair(int handle) {
  struct memory *m = lookup(handle);
  return m ? m->repair : 0;
}

void sc_mbist_mem_idle(int handle, long long cycles) {
  struct memory *m = lookup(handle);
  if (m && cycles > 0) m->time += cycles;
}

long long sc_mbist_mem_time(int handle) {
  struct memory *m = lookup(handle);
  return m ? m->time : -1;
}

int sc_mbist_mem_cell(int handle, int row, int col, int bit) {
  struct memory *m = lookup(handle);
  if (!m || !cell_in_range(m, row, col, bit)) return -1;
  return cell_get(m, word_index(m, row, col), bit);
}

/* Words an access reaches after the address decoder */
static int decoder_targets(const struct memory *m, int word, int *targets, int *none_value) {
  *none_value = -1;
  for (int i = 0; i < m->fault_count; i++) {
    const struct sc_mbist_fault *f = &m->faults[i].fault;
    if (word_index(m, f->row, f->col) != word) continue;
    int other = word_index(m, f->aggressor_row, f->aggressor_col);
    switch (f->kind) {
      case SC_MBIST_FAULT_ADDRESS_NONE: *none_value = f->value; return 0;
      case SC_MBIST_FAULT_ADDRESS_ALIAS: targets[0] = other; return 1;
      case SC_MBIST_FAULT_ADDRESS_MULTI:
        targets[0] = word;
        targets[1] = other;
        return 2;
      default: break;
    }
  }
  targets[0] = word;
  return 1;
}

/* Aggressor transitions: couplings act on their victims */
static void couple(struct memory *m, int word, int bit, int old_value, int new_value) {
  for (int i = 0; i < m->fault_count; i++) {
    const struct sc_mbist_fault *f = &m->faults[i].fault;
    if (f->kind < SC_MBIST_FAULT_INVERSION || f->kind > SC_MBIST_FAULT_STATE) continue;
    if (word_index(m, f->aggressor_row, f->aggressor_col) != word || f->aggressor_bit != bit)
      continue;
    int victim = word_index(m, f->row, f->col);
    int moved = old_value != new_value && new_value == f->aggressor_value;
    if (f->kind == SC_MBIST_FAULT_INVERSION && moved)
      cell_put(m, victim, f->bit, !cell_get(m, victim, f->bit));
    else if (f->kind == SC_MBIST_FAULT_IDEMPOTENT && moved)
      cell_put(m, victim, f->bit, f->value);
    else if (f->kind == SC_MBIST_FAULT_STATE && new_value == f->aggressor_value)
      cell_put(m, victim, f->bit, f->value);
  }
}

/* Write one physical word through its cell faults */
static void write_word_slow(struct memory *m, int word, uint64_t main_new, uint8_t spare_new,
                            uint64_t main_written, uint8_t spare_written) {
  int positions = m->width + SC_MBIST_SPARE_IOS;
  int old_values[64 + SC_MBIST_SPARE_IOS];
  int new_values[64 + SC_MBIST_SPARE_IOS];

  for (int p = 0; p < positions; p++) {
    old_values[p] = cell_get(m, word, p);
    int written = p < m->width ? (int)((main_written >> p) & 1) : (spare_written >> (p - m->width)) & 1;
    int value = p < m->width ? (int)((main_new >> p) & 1) : (spare_new >> (p - m->width)) & 1;
    new_values[p] = written ? value : old_values[p];
  }

  /* Apply the victim-side faults of this word */
  for (int i = 0; i < m->fault_count; i++) {
    struct fault_state *s = &m->faults[i];
    const struct sc_mbist_fault *f = &s->fault;
    if (word_index(m, f->row, f->col) != word) continue;
    int p = f->bit;
    switch (f->kind) {
      case SC_MBIST_FAULT_TRANSITION:
        if (old_values[p] != f->value && new_values[p] == f->value) new_values[p] = old_values[p];
        break;
      case SC_MBIST_FAULT_STATE:
        if (cell_get(m, word_index(m, f->aggressor_row, f->aggressor_col), f->aggressor_bit) ==
            f->aggressor_value)
          new_values[p] = f->value;
        break;
      case SC_MBIST_FAULT_RETENTION: s->last_write = m->time; break;
      default: break;
    }
  }

  /* Store, then let the cells that moved act as aggressors */
  for (int p = 0; p < positions; p++) cell_put(m, word, p, new_values[p]);
  for (int p = 0; p < positions; p++) couple(m, word, p, old_values[p], cell_get(m, word, p));
}

void sc_mbist_mem_write(int handle, int addr, long long data) {
  struct memory *m = lookup(handle);
  if (!m) return;
  int row = (addr & (m->rows * m->wpr - 1)) >> m->col_bits;
  int col = addr & (m->wpr - 1);
  uint64_t d = (uint64_t)data & m->data_mask;

  /* Data onto physical positions: substituted bits go to the spare IOs */
  uint64_t main_written = m->data_mask & ~m->substituted;
  uint8_t spare_new = 0;
  uint8_t spare_written = 0;
  for (int j = 0; j < SC_MBIST_SPARE_IOS; j++)
    if (m->io_spare_bit[j] >= 0) {
      spare_written |= (uint8_t)(1u << j);
      spare_new |= (uint8_t)(((d >> m->io_spare_bit[j]) & 1) << j);
    }

  /* Reach the words of the address, through a decoder fault where there is one */
  int word = word_index(m, physical_row(m, row), col);
  int targets[2] = {word, word};
  int none_value;
  int count = m->marked[word] ? decoder_targets(m, word, targets, &none_value) : 1;
  for (int t = 0; t < count; t++) {
    int w = targets[t];
    if (m->marked[w]) {
      write_word_slow(m, w, d, spare_new, main_written, spare_written);
    } else {
      m->main[w] = (m->main[w] & ~main_written) | (d & main_written);
      m->spare[w] = (uint8_t)((m->spare[w] & ~spare_written) | spare_new);
      apply_stuck(m, w);
    }
  }
  m->time++;
}

/* Read one physical word through its cell faults, as logical data */
static uint64_t read_word(struct memory *m, int word) {
  if (m->marked[word]) {
    int flip_after[64 + SC_MBIST_SPARE_IOS] = {0};
    int read_value[64 + SC_MBIST_SPARE_IOS];
    int positions = m->width + SC_MBIST_SPARE_IOS;
    for (int i = 0; i < m->fault_count; i++) {
      struct fault_state *s = &m->faults[i];
      const struct sc_mbist_fault *f = &s->fault;
      if (f->kind == SC_MBIST_FAULT_RETENTION && word_index(m, f->row, f->col) == word &&
          m->time - s->last_write >= f->hold && cell_get(m, word, f->bit) != f->value)
        cell_put(m, word, f->bit, f->value);
    }
    for (int p = 0; p < positions; p++) read_value[p] = cell_get(m, word, p);
    for (int i = 0; i < m->fault_count; i++) {
      const struct sc_mbist_fault *f = &m->faults[i].fault;
      if (word_index(m, f->row, f->col) != word) continue;
      if (f->kind == SC_MBIST_FAULT_READ_DESTRUCTIVE && read_value[f->bit] == f->value) {
        read_value[f->bit] = !f->value;
        flip_after[f->bit] = 1;
      } else if (f->kind == SC_MBIST_FAULT_DECEPTIVE_READ && read_value[f->bit] == f->value) {
        flip_after[f->bit] = 1;
      }
    }
    for (int p = 0; p < positions; p++)
      if (flip_after[p]) cell_put(m, word, p, !cell_get(m, word, p));

    uint64_t data = 0;
    for (int b = 0; b < m->width; b++) data |= (uint64_t)read_value[position_of(m, b)] << b;
    return data;
  }

  uint64_t data = m->main[word] & m->data_mask & ~m->substituted;
  for (int j = 0; j < SC_MBIST_SPARE_IOS; j++)
    if (m->io_spare_bit[j] >= 0)
      data |= (uint64_t)((m->spare[word] >> j) & 1) << m->io_spare_bit[j];
  return data;
}

long long sc_mbist_mem_read(int handle, int addr) {
  struct memory *m = lookup(handle);
  if (!m) return 0;
  int row = (addr & (m->rows * m->wpr - 1)) >> m->col_bits;
  int col = addr & (m->wpr - 1);
  int word = word_index(m, physical_row(m, row), col);
  uint64_t data;

  /* Read through a decoder fault where the word has one */
  if (!m->marked[word]) {
    data = read_word(m, word);
  } else {
    int targets[2];
    int none_value;
    int count = decoder_targets(m, word, targets, &none_value);
    if (count == 0)
      data = none_value ? m->data_mask : 0;
    else
      data = read_word(m, targets[0]);
    if (count == 2) data &= read_word(m, targets[1]);
  }
  m->time++;
  return (long long)data;
}
