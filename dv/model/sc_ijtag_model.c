/* IEEE 1687 network reference model */
#include "sc_ijtag_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static struct sc_ijtag_instrument instruments[SC_IJTAG_PORT_COUNT];
static int instruments_ready;
static struct sc_ijtag_net tap_net;
static int int_attached[SC_IJTAG_INT_COUNT];
static int int_refusing[SC_IJTAG_INT_COUNT];
static int int_refused_from[SC_IJTAG_INT_COUNT];

/* Host SIB of each port */
static int port_host(int port) {
  for (int i = 0; i < SC_IJTAG_SIB_COUNT; i++) {
    if (sc_ijtag_port[i] == port) {
      return i;
    }
  }
  return -1;
}

int sc_ijtag_instruments_load(const char *path) {
  FILE *file = fopen(path, "r");
  char line[256];
  int seen[SC_IJTAG_PORT_COUNT] = {0};
  int line_number = 0;
  if (!file) {
    printf("ijtag model: cannot open %s\n", path);
    return -1;
  }
  instruments_ready = 0;
  while (fgets(line, sizeof(line), file)) {
    char name[SC_IJTAG_NAME_MAX];
    char sib[SC_IJTAG_NAME_MAX];
    char reg[SC_IJTAG_NAME_MAX];
    int length;
    int host;
    int port;
    line_number++;
    char *hash = strchr(line, '#');
    if (hash) {
      *hash = '\0';
    }
    if (strspn(line, " \t\r\n") == strlen(line)) {
      continue;
    }
    if (sscanf(line, "%31s %31s %31s %d", name, sib, reg, &length) != 4) {
      printf("ijtag model: %s:%d: expected <instance> <SIB> <register> <length>\n", path,
             line_number);
      fclose(file);
      return -1;
    }
    host = sc_ijtag_find_sib(sib);
    port = host < 0 ? -1 : sc_ijtag_port[host];
    if (port < 0 || seen[port] || length < 1 || length > SC_IJTAG_TDR_MAX) {
      printf("ijtag model: %s:%d: bad instrument %s on %s, length %d\n", path, line_number, name,
             sib, length);
      fclose(file);
      return -1;
    }
    seen[port] = 1;
    snprintf(instruments[port].name, SC_IJTAG_NAME_MAX, "%s", name);
    snprintf(instruments[port].reg, SC_IJTAG_NAME_MAX, "%s", reg);
    instruments[port].length = length;
  }
  fclose(file);
  for (int port = 0; port < SC_IJTAG_PORT_COUNT; port++) {
    if (!seen[port]) {
      printf("ijtag model: %s: no instrument on port %d\n", path, port);
      return -1;
    }
  }
  instruments_ready = 1;
  return 0;
}

int sc_ijtag_instruments_loaded(void) { return instruments_ready; }

const struct sc_ijtag_instrument *sc_ijtag_instrument(int port) { return &instruments[port]; }

int sc_ijtag_find_instrument(const char *name) {
  for (int port = 0; port < SC_IJTAG_PORT_COUNT; port++) {
    if (instruments_ready && strcmp(instruments[port].name, name) == 0) {
      return port;
    }
  }
  return -1;
}

int sc_ijtag_find_sib(const char *name) {
  for (int i = 0; i < SC_IJTAG_SIB_COUNT; i++) {
    if (strcmp(sc_ijtag_name[i], name) == 0) {
      return i;
    }
  }
  return -1;
}

uint64_t sc_ijtag_tdr_mask(int port) {
  int length = instruments[port].length;
  return length >= 64 ? ~0ull : (1ull << length) - 1;
}

/* The instrument captures its update register XOR a pattern of its update count */
uint64_t sc_ijtag_capture_value(const struct sc_ijtag_net *net, int port) {
  uint64_t pattern = (uint64_t)net->tdr_count[port] * SC_IJTAG_CAPTURE_KEY;
  return (net->tdr_update[port] ^ pattern) & sc_ijtag_tdr_mask(port);
}

/* Host SIB of each internal segment */
static int int_host(int segment) {
  for (int i = 0; i < SC_IJTAG_SIB_COUNT; i++) {
    if (sc_ijtag_int[i] == segment) {
      return i;
    }
  }
  return -1;
}

void sc_ijtag_model_attach(int segment, int attached) { int_attached[segment] = attached != 0; }

int sc_ijtag_model_attached(int segment) { return int_attached[segment]; }

void sc_ijtag_model_refuse_from(int segment, int word) {
  int_refusing[segment] = 1;
  int_refused_from[segment] = word;
}

static uint64_t field_mask(int width) { return width >= 64 ? ~0ull : (1ull << width) - 1; }

uint64_t sc_ijtag_int_mask(int segment) { return field_mask(sc_ijtag_int_tdr[segment].length); }

/* CRC of the count low bits of value, shifted in from the most significant one */
unsigned sc_ijtag_int_crc(int segment, uint64_t value, int count) {
  const struct sc_ijtag_int_format *tdr = &sc_ijtag_int_tdr[segment];
  unsigned top = 1u << (tdr->check_width - 1);
  unsigned mask = (unsigned)field_mask(tdr->check_width);
  unsigned crc = tdr->check_init;
  for (int bit = count - 1; bit >= 0; bit--) {
    int feedback = ((crc & top) != 0) ^ (int)((value >> bit) & 1u);
    crc = ((crc << 1) & mask) ^ (feedback ? tdr->check_poly : 0u);
  }
  return (crc ^ tdr->check_xorout) & mask;
}

unsigned sc_ijtag_int_check(int segment, uint64_t word) {
  const struct sc_ijtag_int_format *tdr = &sc_ijtag_int_tdr[segment];
  return sc_ijtag_int_crc(segment, word & field_mask(tdr->check_lsb), tdr->check_lsb);
}

uint64_t sc_ijtag_int_seal(int segment, uint64_t word) {
  const struct sc_ijtag_int_format *tdr = &sc_ijtag_int_tdr[segment];
  uint64_t field = field_mask(tdr->check_width) << tdr->check_lsb;
  return (word & ~field) | ((uint64_t)sc_ijtag_int_check(segment, word) << tdr->check_lsb);
}

/* Word to shift into a register-access TDR for one access, with its check field */
uint64_t sc_ijtag_int_word(int segment, int tag, int write, int word, uint32_t data) {
  const struct sc_ijtag_int_format *tdr = &sc_ijtag_int_tdr[segment];
  uint64_t value = ((uint64_t)data & field_mask(tdr->data_width)) << tdr->data_lsb;
  value |= ((uint64_t)word & field_mask(tdr->word_width)) << tdr->word_lsb;
  value |= (uint64_t)(write != 0) << tdr->write;
  value |= (uint64_t)(tag != 0) << tdr->tag;
  return sc_ijtag_int_seal(segment, value);
}

/* Capture: data of the last completed access, its flags and the accepted tag */
uint64_t sc_ijtag_int_capture_value(const struct sc_ijtag_net *net, int segment) {
  const struct sc_ijtag_int_format *tdr = &sc_ijtag_int_tdr[segment];
  const struct sc_ijtag_int_state *state = &net->internal[segment];
  uint64_t value = ((uint64_t)state->rdata & field_mask(tdr->data_width)) << tdr->data_lsb;
  value |= (uint64_t)(state->done != 0) << tdr->done;
  value |= (uint64_t)(state->refused != 0) << tdr->refused;
  value |= 1ull << tdr->ready;
  value |= (uint64_t)(state->rejected != 0) << tdr->rejected;
  value |= (uint64_t)(state->tag != 0) << tdr->tag;
  return value;
}

/* Update-DR: an access goes out only with a tag other than the accepted one,
   and only from a full word of shifts with a matching check field */
static void int_update(struct sc_ijtag_net *net, int segment) {
  const struct sc_ijtag_int_format *tdr = &sc_ijtag_int_tdr[segment];
  struct sc_ijtag_int_state *state = &net->internal[segment];
  uint64_t value = state->shift;
  int tag = (int)((value >> tdr->tag) & 1u);
  int write = (int)((value >> tdr->write) & 1u);
  int word = (int)((value >> tdr->word_lsb) & field_mask(tdr->word_width));
  uint32_t data = (uint32_t)((value >> tdr->data_lsb) & field_mask(tdr->data_width));
  unsigned check = (unsigned)((value >> tdr->check_lsb) & field_mask(tdr->check_width));
  state->last = value;
  if (tag == state->tag) {
    return;
  }
  if (state->shifts < tdr->length || check != sc_ijtag_int_check(segment, value)) {
    state->rejected = 1;
    state->rejections++;
    return;
  }
  state->tag = tag;
  state->accesses++;
  state->done = 1;
  state->refused = (int_refusing[segment] && word >= int_refused_from[segment]) ||
                   word >= SC_IJTAG_INT_WORDS;
  state->rdata = 0;
  if (state->refused) {
    return;
  }
  if (write) {
    state->regs[word] = data;
  } else {
    state->rdata = state->regs[word];
  }
}

void sc_ijtag_net_power_on(struct sc_ijtag_net *net) { memset(net, 0, sizeof(*net)); }

void sc_ijtag_net_reset(struct sc_ijtag_net *net) {
  struct sc_ijtag_int_state kept[SC_IJTAG_INT_COUNT];
  memcpy(kept, net->internal, sizeof(kept));
  memset(net, 0, sizeof(*net));
  for (int segment = 0; segment < SC_IJTAG_INT_COUNT; segment++) {
    net->internal[segment].accesses = kept[segment].accesses;
    net->internal[segment].rejections = kept[segment].rejections;
    memcpy(net->internal[segment].regs, kept[segment].regs, sizeof(kept[segment].regs));
  }
}

int sc_ijtag_net_on_path(const struct sc_ijtag_net *net, int sib) {
  int parent = sc_ijtag_parent[sib];
  return parent < 0 || sc_ijtag_net_selected(net, parent);
}

int sc_ijtag_net_selected(const struct sc_ijtag_net *net, int sib) {
  return net->update[sib] && sc_ijtag_net_on_path(net, sib);
}

int sc_ijtag_net_port_selected(const struct sc_ijtag_net *net, int port) {
  int host = port_host(port);
  return host >= 0 && sc_ijtag_net_selected(net, host);
}

int sc_ijtag_net_int_selected(const struct sc_ijtag_net *net, int segment) {
  int host = int_host(segment);
  return host >= 0 && sc_ijtag_net_selected(net, host);
}

/* An unattached internal segment has no cells */
static int int_present(const struct sc_ijtag_net *net, int segment) {
  return int_attached[segment] && sc_ijtag_net_int_selected(net, segment);
}

/* Scan input of a SIB: the previous SIB's cell, or the input of its segment */
static int scan_input(const struct sc_ijtag_net *net, int sib, int tdi) {
  if (sc_ijtag_prev[sib] >= 0) {
    return net->shift[sc_ijtag_prev[sib]];
  }
  if (sc_ijtag_parent[sib] < 0) {
    return tdi;
  }
  return scan_input(net, sc_ijtag_parent[sib], tdi);
}

/* Output of the segment hosted by a SIB */
static int hosted_output(const struct sc_ijtag_net *net, int sib) {
  if (sc_ijtag_last_child[sib] >= 0) {
    return net->shift[sc_ijtag_last_child[sib]];
  }
  if (sc_ijtag_int[sib] >= 0) {
    int segment = sc_ijtag_int[sib];
    return int_attached[segment] ? (int)(net->internal[segment].shift & 1u) : 0;
  }
  return (int)(net->tdr_shift[sc_ijtag_port[sib]] & 1u);
}

void sc_ijtag_net_capture(struct sc_ijtag_net *net) {
  struct sc_ijtag_net old = *net;
  for (int i = 0; i < SC_IJTAG_SIB_COUNT; i++) {
    if (sc_ijtag_net_on_path(&old, i)) {
      net->shift[i] = old.update[i];
    }
  }
  for (int port = 0; port < SC_IJTAG_PORT_COUNT; port++) {
    if (sc_ijtag_net_port_selected(&old, port)) {
      net->tdr_shift[port] = sc_ijtag_capture_value(&old, port);
    }
  }
  for (int segment = 0; segment < SC_IJTAG_INT_COUNT; segment++) {
    if (int_present(&old, segment)) {
      net->internal[segment].shift = sc_ijtag_int_capture_value(&old, segment);
      net->internal[segment].shifts = 0;
      net->internal[segment].rejected = 0;
    }
  }
}

void sc_ijtag_net_shift(struct sc_ijtag_net *net, int tdi) {
  struct sc_ijtag_net old = *net;
  tdi = tdi ? 1 : 0;
  for (int i = 0; i < SC_IJTAG_SIB_COUNT; i++) {
    if (sc_ijtag_net_on_path(&old, i)) {
      net->shift[i] = old.update[i] ? hosted_output(&old, i) : scan_input(&old, i, tdi);
    }
  }
  for (int port = 0; port < SC_IJTAG_PORT_COUNT; port++) {
    if (sc_ijtag_net_port_selected(&old, port)) {
      uint64_t in = (uint64_t)scan_input(&old, port_host(port), tdi);
      int length = instruments[port].length;
      if (length < 1) {
        continue;
      }
      net->tdr_shift[port] = (old.tdr_shift[port] >> 1) | (in << (length - 1));
    }
  }
  for (int segment = 0; segment < SC_IJTAG_INT_COUNT; segment++) {
    if (int_present(&old, segment)) {
      uint64_t in = (uint64_t)scan_input(&old, int_host(segment), tdi);
      int length = sc_ijtag_int_tdr[segment].length;
      net->internal[segment].shift = (old.internal[segment].shift >> 1) | (in << (length - 1));
      if (old.internal[segment].shifts < length) {
        net->internal[segment].shifts = old.internal[segment].shifts + 1;
      }
    }
  }
}

void sc_ijtag_net_update(struct sc_ijtag_net *net) {
  struct sc_ijtag_net old = *net;
  for (int i = 0; i < SC_IJTAG_SIB_COUNT; i++) {
    if (sc_ijtag_net_on_path(&old, i)) {
      net->update[i] = old.shift[i];
    }
  }
  for (int port = 0; port < SC_IJTAG_PORT_COUNT; port++) {
    if (sc_ijtag_net_port_selected(&old, port)) {
      net->tdr_update[port] = old.tdr_shift[port];
      net->tdr_count[port] = (old.tdr_count[port] + 1) & 0xffffu;
    }
  }
  for (int segment = 0; segment < SC_IJTAG_INT_COUNT; segment++) {
    if (int_present(&old, segment)) {
      int_update(net, segment);
    }
  }
}

int sc_ijtag_net_tdo(const struct sc_ijtag_net *net) { return net->shift[SC_IJTAG_TOP_LAST]; }

int sc_ijtag_net_scan_input_port(const struct sc_ijtag_net *net, int port, int tdi) {
  return scan_input(net, port_host(port), tdi ? 1 : 0);
}

/* Append the cells of one segment from its TDO end */
static int list_segment(const struct sc_ijtag_net *net, int last, struct sc_ijtag_cell *cells,
                        int count, int max_cells) {
  for (int sib = last; sib >= 0; sib = sc_ijtag_prev[sib]) {
    if (count >= max_cells) {
      return -1;
    }
    cells[count++] = (struct sc_ijtag_cell){sib, -1, 0, -1};
    if (!net->update[sib]) {
      continue;
    }
    if (sc_ijtag_last_child[sib] >= 0) {
      count = list_segment(net, sc_ijtag_last_child[sib], cells, count, max_cells);
      if (count < 0) {
        return -1;
      }
    } else if (sc_ijtag_int[sib] >= 0) {
      int segment = sc_ijtag_int[sib];
      for (int bit = 0; int_attached[segment] && bit < sc_ijtag_int_tdr[segment].length; bit++) {
        if (count >= max_cells) {
          return -1;
        }
        cells[count++] = (struct sc_ijtag_cell){-1, -1, bit, segment};
      }
    } else {
      int port = sc_ijtag_port[sib];
      for (int bit = 0; bit < instruments[port].length; bit++) {
        if (count >= max_cells) {
          return -1;
        }
        cells[count++] = (struct sc_ijtag_cell){-1, port, bit, -1};
      }
    }
  }
  return count;
}

int sc_ijtag_net_path(const struct sc_ijtag_net *net, struct sc_ijtag_cell *cells, int max_cells) {
  return list_segment(net, SC_IJTAG_TOP_LAST, cells, 0, max_cells);
}

int sc_ijtag_net_equal(const struct sc_ijtag_net *a, const struct sc_ijtag_net *b) {
  for (int i = 0; i < SC_IJTAG_SIB_COUNT; i++) {
    if (a->shift[i] != b->shift[i] || a->update[i] != b->update[i]) {
      return 0;
    }
  }
  for (int port = 0; port < SC_IJTAG_PORT_COUNT; port++) {
    if (a->tdr_update[port] != b->tdr_update[port] || a->tdr_count[port] != b->tdr_count[port]) {
      return 0;
    }
  }
  for (int segment = 0; segment < SC_IJTAG_INT_COUNT; segment++) {
    const struct sc_ijtag_int_state *x = &a->internal[segment];
    const struct sc_ijtag_int_state *y = &b->internal[segment];
    if (x->last != y->last || x->tag != y->tag || x->done != y->done || x->refused != y->refused ||
        x->rejected != y->rejected || x->rdata != y->rdata || x->accesses != y->accesses ||
        x->rejections != y->rejections ||
        memcmp(x->regs, y->regs, sizeof(x->regs)) != 0) {
      return 0;
    }
  }
  return 1;
}

struct sc_ijtag_net *sc_ijtag_tap_net(void) { return &tap_net; }

int sc_ijtag_model_load(const char *cases_dir) {
  char path[512];
  snprintf(path, sizeof(path), "%.400s/instruments.txt", cases_dir);
  return sc_ijtag_instruments_load(path);
}

int sc_ijtag_model_tdr_length(int port) { return instruments[port].length; }

int sc_ijtag_model_tdr_update(int port, int word) {
  return (int)(uint32_t)(tap_net.tdr_update[port] >> (32 * word));
}

int sc_ijtag_model_tdr_count(int port) { return (int)tap_net.tdr_count[port]; }

int sc_ijtag_model_sib_update(int sib) { return tap_net.update[sib]; }
