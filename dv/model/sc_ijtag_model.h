/* IEEE 1687 network reference model and PDL retargeter */
#ifndef SC_IJTAG_MODEL_H
#define SC_IJTAG_MODEL_H

#include <stdint.h>

#include "sc_ijtag_net.h"

#ifdef __cplusplus
extern "C" {
#endif

#define SC_IJTAG_IR 0x14
#define SC_IJTAG_TDR_MAX 64
#define SC_IJTAG_NAME_MAX 32
#define SC_IJTAG_PATH_MAX 1024

/* Capture pattern multiplier of the instrument models */
#define SC_IJTAG_CAPTURE_KEY 0x9e3779b97f4a7c15ull

/* Words of the register file behind a register-access TDR */
#define SC_IJTAG_INT_WORDS 64

/* One external instrument: a TDR on its port */
struct sc_ijtag_instrument {
  char name[SC_IJTAG_NAME_MAX];
  char reg[SC_IJTAG_NAME_MAX];
  int length;
};

/* Register-access TDR of an internal segment and the register file behind it.
   Every access completes before the next Capture-DR and the core is never in
   reset, so ready is always 1 and no access is dropped. */
struct sc_ijtag_int_state {
  uint64_t shift;
  uint64_t last;       /* word of the last Update-DR, which a retargeter shifts back */
  int shifts;          /* shifts since Capture-DR, up to the length */
  int tag;             /* tag of the last accepted access */
  int done;
  int refused;
  int rejected;        /* a word with a new tag was rejected since the last capture */
  uint32_t rdata;
  unsigned accesses;   /* accepted accesses, kept over a TAP reset */
  unsigned rejections; /* rejected words, kept over a TAP reset */
  uint32_t regs[SC_IJTAG_INT_WORDS];
};

/* Network state: SIB cells and the registers behind the ports and internal segments */
struct sc_ijtag_net {
  int shift[SC_IJTAG_SIB_COUNT];
  int update[SC_IJTAG_SIB_COUNT];
  uint64_t tdr_shift[SC_IJTAG_PORT_COUNT];
  uint64_t tdr_update[SC_IJTAG_PORT_COUNT];
  unsigned tdr_count[SC_IJTAG_PORT_COUNT];
  struct sc_ijtag_int_state internal[SC_IJTAG_INT_COUNT];
};

/* One cell of the active path, position 0 next to TDO */
struct sc_ijtag_cell {
  int sib;     /* SIB shift cell, or -1 */
  int port;    /* instrument port, or -1 */
  int bit;     /* bit of the instrument register or internal TDR */
  int segment; /* internal segment, or -1 */
};

/* Instrument descriptions, read once from instruments.txt */
int sc_ijtag_instruments_load(const char *path);
int sc_ijtag_instruments_loaded(void);
const struct sc_ijtag_instrument *sc_ijtag_instrument(int port);
int sc_ijtag_find_instrument(const char *name);
int sc_ijtag_find_sib(const char *name);
uint64_t sc_ijtag_tdr_mask(int port);
uint64_t sc_ijtag_capture_value(const struct sc_ijtag_net *net, int port);

/* Internal segments. An unattached segment stands for a scan input tied to 0,
   as the TAP testbench makes it by detaching the memory BIST TDR, and segments
   start unattached. A register word at or above the one given to
   sc_ijtag_model_refuse_from is refused. */
void sc_ijtag_model_attach(int segment, int attached);
int sc_ijtag_model_attached(int segment);
void sc_ijtag_model_refuse_from(int segment, int word);
uint64_t sc_ijtag_int_mask(int segment);
uint64_t sc_ijtag_int_capture_value(const struct sc_ijtag_net *net, int segment);
uint64_t sc_ijtag_int_word(int segment, int tag, int write, int word, uint32_t data);

/* Check field: the CRC of the format over the count low bits of value, most
   significant first, and a word with its check field set from its payload */
unsigned sc_ijtag_int_crc(int segment, uint64_t value, int count);
unsigned sc_ijtag_int_check(int segment, uint64_t word);
uint64_t sc_ijtag_int_seal(int segment, uint64_t word);

/* Cycle-level network, called with IJTAG the current instruction. A TAP reset
   keeps the register files; power-on clears them too. */
void sc_ijtag_net_power_on(struct sc_ijtag_net *net);
void sc_ijtag_net_reset(struct sc_ijtag_net *net);
int sc_ijtag_net_on_path(const struct sc_ijtag_net *net, int sib);
int sc_ijtag_net_selected(const struct sc_ijtag_net *net, int sib);
int sc_ijtag_net_port_selected(const struct sc_ijtag_net *net, int port);
int sc_ijtag_net_int_selected(const struct sc_ijtag_net *net, int segment);
void sc_ijtag_net_capture(struct sc_ijtag_net *net);
void sc_ijtag_net_shift(struct sc_ijtag_net *net, int tdi);
void sc_ijtag_net_update(struct sc_ijtag_net *net);
int sc_ijtag_net_tdo(const struct sc_ijtag_net *net);
int sc_ijtag_net_scan_input_port(const struct sc_ijtag_net *net, int port, int tdi);
int sc_ijtag_net_path(const struct sc_ijtag_net *net, struct sc_ijtag_cell *cells, int max_cells);
int sc_ijtag_net_equal(const struct sc_ijtag_net *a, const struct sc_ijtag_net *b);

/* Network of the TAP model */
struct sc_ijtag_net *sc_ijtag_tap_net(void);

/* Retargeter operations */
enum sc_ijtag_op {
  SC_IJTAG_OP_END = 0,
  SC_IJTAG_OP_IR = 1,
  SC_IJTAG_OP_DR = 2,
  SC_IJTAG_OP_TMS_RESET = 3,
  SC_IJTAG_OP_TRST = 4,
  SC_IJTAG_OP_DR_TRST = 5,
  SC_IJTAG_OP_DR_TMS_RESET = 6,
  SC_IJTAG_OP_OTHER_DR = 7,
  SC_IJTAG_OP_FLIP_UPDATE = 8,
  SC_IJTAG_OP_CHECK = 9,
  SC_IJTAG_OP_MESSAGE = 10,
  SC_IJTAG_OP_IDLE = 11, /* length TCK cycles in Run-Test/Idle for an access to complete */
  SC_IJTAG_OP_ERROR = -1
};

/* Retargeter, one PDL file at a time (int and string arguments for DPI-C) */
int sc_ijtag_rt_open(const char *pdl_path);
int sc_ijtag_rt_open_random(int seed, int groups);
int sc_ijtag_rt_next(void);
int sc_ijtag_rt_value(void);
int sc_ijtag_rt_length(void);
int sc_ijtag_rt_abort_bit(void);
int sc_ijtag_rt_tdi(int bit);
int sc_ijtag_rt_expect(int bit);
int sc_ijtag_rt_care(int bit);
const char *sc_ijtag_rt_message(void);
int sc_ijtag_rt_line(void);
int sc_ijtag_rt_scans(void);
int sc_ijtag_rt_reads(void);

/* Network state of the TAP model, for the testbench's comparisons */
int sc_ijtag_model_tdr_length(int port);
int sc_ijtag_model_tdr_update(int port, int word);
int sc_ijtag_model_tdr_count(int port);
int sc_ijtag_model_sib_update(int sib);
int sc_ijtag_model_load(const char *cases_dir);

#ifdef __cplusplus
}
#endif

#endif
