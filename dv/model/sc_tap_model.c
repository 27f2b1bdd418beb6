/* TAP controller reference model */
#include "sc_tap_model.h"

#include "sc_ijtag_model.h"

#include <stdint.h>
#include <string.h>

/* Instruction codes */
#define IR_EXTEST 0x00
#define IR_SAMPLE_PRELOAD 0x01
#define IR_IDCODE 0x02
#define IR_CWDATA 0x10
#define IR_CONFIG 0x11
#define IR_LBIST 0x12
#define IR_STATUS 0x13
#define IR_IJTAG SC_IJTAG_IR
#define IR_CAPTURE_VALUE 0x01
#define IR_MASK 0xff

struct tap_model {
  int state;
  uint32_t idcode;
  unsigned ir;
  unsigned ir_shift;
  uint32_t dr[SC_TAP_DR_WORDS];
  uint32_t dr_known[SC_TAP_DR_WORDS];
  int capture_pending;
  uint32_t capture_value[SC_TAP_DR_WORDS];
  uint32_t capture_care[SC_TAP_DR_WORDS];
  int tdo;
  int tdo_en;
  int tdo_known;
};

static struct tap_model tap;

/* IEEE 1149.1 state diagram, next state for TMS 0 and 1 */
static const int next_state_table[16][2] = {
    /* EXIT2_DR    */ {SC_TAP_SHIFT_DR, SC_TAP_UPDATE_DR},
    /* EXIT1_DR    */ {SC_TAP_PAUSE_DR, SC_TAP_UPDATE_DR},
    /* SHIFT_DR    */ {SC_TAP_SHIFT_DR, SC_TAP_EXIT1_DR},
    /* PAUSE_DR    */ {SC_TAP_PAUSE_DR, SC_TAP_EXIT2_DR},
    /* SELECT_IR   */ {SC_TAP_CAPTURE_IR, SC_TAP_TEST_LOGIC_RESET},
    /* UPDATE_DR   */ {SC_TAP_RUN_IDLE, SC_TAP_SELECT_DR},
    /* CAPTURE_DR  */ {SC_TAP_SHIFT_DR, SC_TAP_EXIT1_DR},
    /* SELECT_DR   */ {SC_TAP_CAPTURE_DR, SC_TAP_SELECT_IR},
    /* EXIT2_IR    */ {SC_TAP_SHIFT_IR, SC_TAP_UPDATE_IR},
    /* EXIT1_IR    */ {SC_TAP_PAUSE_IR, SC_TAP_UPDATE_IR},
    /* SHIFT_IR    */ {SC_TAP_SHIFT_IR, SC_TAP_EXIT1_IR},
    /* PAUSE_IR    */ {SC_TAP_PAUSE_IR, SC_TAP_EXIT2_IR},
    /* RUN_IDLE    */ {SC_TAP_RUN_IDLE, SC_TAP_SELECT_DR},
    /* UPDATE_IR   */ {SC_TAP_RUN_IDLE, SC_TAP_SELECT_DR},
    /* CAPTURE_IR  */ {SC_TAP_SHIFT_IR, SC_TAP_EXIT1_IR},
    /* TLR         */ {SC_TAP_RUN_IDLE, SC_TAP_TEST_LOGIC_RESET}};

int sc_tap_model_next_state(int state, int tms) {
  return next_state_table[state & 0xf][tms ? 1 : 0];
}

int sc_tap_model_dr_select(void) {
  switch (tap.ir) {
    case IR_EXTEST:
    case IR_SAMPLE_PRELOAD:
      return SC_TAP_DR_BSR;
    case IR_IDCODE:
      return SC_TAP_DR_IDCODE;
    case IR_CWDATA:
      return SC_TAP_DR_CWDATA;
    case IR_CONFIG:
      return SC_TAP_DR_CONFIG;
    case IR_LBIST:
      return SC_TAP_DR_LBIST;
    case IR_STATUS:
      return SC_TAP_DR_STATUS;
    case IR_IJTAG:
      return SC_TAP_DR_IJTAG;
    default:
      return SC_TAP_DR_BYPASS;
  }
}

/* Length of the selected register, -1 for the external boundary-scan register */
int sc_tap_model_dr_length(void) {
  switch (sc_tap_model_dr_select()) {
    case SC_TAP_DR_BSR:
      return -1;
    case SC_TAP_DR_IDCODE:
      return 32;
    case SC_TAP_DR_CWDATA:
      return 4;
    case SC_TAP_DR_CONFIG:
    case SC_TAP_DR_LBIST:
      return 40;
    case SC_TAP_DR_STATUS:
      return 192;
    case SC_TAP_DR_IJTAG: {
      struct sc_ijtag_cell cells[SC_IJTAG_PATH_MAX];
      return sc_ijtag_net_path(sc_ijtag_tap_net(), cells, SC_IJTAG_PATH_MAX);
    }
    default:
      return 1;
  }
}

static int get_bit(const uint32_t *words, int index) {
  return (int)((words[index / 32] >> (index % 32)) & 1u);
}

static void put_bit(uint32_t *words, int index, int value) {
  uint32_t mask = 1u << (index % 32);
  if (value) {
    words[index / 32] |= mask;
  } else {
    words[index / 32] &= ~mask;
  }
}

/* Load the data register in Capture-DR */
static void capture_dr(void) {
  int length = sc_tap_model_dr_length();
  int i;
  memset(tap.dr, 0, sizeof(tap.dr));
  memset(tap.dr_known, 0, sizeof(tap.dr_known));
  switch (sc_tap_model_dr_select()) {
    case SC_TAP_DR_BSR:
      break;
    case SC_TAP_DR_IDCODE:
      tap.dr[0] = tap.idcode;
      tap.dr_known[0] = 0xffffffffu;
      break;
    case SC_TAP_DR_BYPASS:
      tap.dr_known[0] = 1u;
      break;
    case SC_TAP_DR_IJTAG:
      sc_ijtag_net_capture(sc_ijtag_tap_net());
      break;
    default:
      /* Private registers take the value the testbench predicted, if any */
      if (tap.capture_pending) {
        for (i = 0; i < length; i++) {
          put_bit(tap.dr, i, get_bit(tap.capture_value, i));
          put_bit(tap.dr_known, i, get_bit(tap.capture_care, i));
        }
      }
      break;
  }
  tap.capture_pending = 0;
}

/* Shift one bit toward TDO, TDI entering at the far end */
static void shift_dr(int tdi) {
  int length = sc_tap_model_dr_length();
  int i;
  if (length < 0) {
    return;
  }
  if (sc_tap_model_dr_select() == SC_TAP_DR_IJTAG) {
    sc_ijtag_net_shift(sc_ijtag_tap_net(), tdi);
    return;
  }
  for (i = 0; i < length - 1; i++) {
    put_bit(tap.dr, i, get_bit(tap.dr, i + 1));
    put_bit(tap.dr_known, i, get_bit(tap.dr_known, i + 1));
  }
  put_bit(tap.dr, length - 1, tdi);
  put_bit(tap.dr_known, length - 1, 1);
}

void sc_tap_model_init(int idcode) {
  memset(&tap, 0, sizeof(tap));
  tap.idcode = (uint32_t)idcode;
  sc_tap_model_trst();
}

void sc_tap_model_trst(void) {
  tap.state = SC_TAP_TEST_LOGIC_RESET;
  sc_ijtag_net_reset(sc_ijtag_tap_net());
  tap.ir = IR_IDCODE;
  tap.ir_shift = 0;
  tap.tdo_en = 0;
  tap.tdo_known = 0;
  tap.capture_pending = 0;
}

void sc_tap_model_set_capture(const svBitVecVal *value, const svBitVecVal *care) {
  int i;
  for (i = 0; i < SC_TAP_DR_WORDS; i++) {
    tap.capture_value[i] = value[i];
    tap.capture_care[i] = care[i];
  }
  tap.capture_pending = 1;
}

/* Rising TCK: act on the state being left, then move */
void sc_tap_model_rise(int tms, int tdi) {
  tdi = tdi ? 1 : 0;
  switch (tap.state) {
    case SC_TAP_TEST_LOGIC_RESET:
      sc_ijtag_net_reset(sc_ijtag_tap_net());
      break;
    case SC_TAP_CAPTURE_IR:
      tap.ir_shift = IR_CAPTURE_VALUE;
      break;
    case SC_TAP_SHIFT_IR:
      tap.ir_shift = ((tap.ir_shift >> 1) | ((unsigned)tdi << 7)) & IR_MASK;
      break;
    case SC_TAP_CAPTURE_DR:
      capture_dr();
      break;
    case SC_TAP_SHIFT_DR:
      shift_dr(tdi);
      break;
    case SC_TAP_UPDATE_DR:
      if (sc_tap_model_dr_select() == SC_TAP_DR_IJTAG) {
        sc_ijtag_net_update(sc_ijtag_tap_net());
      }
      break;
    default:
      break;
  }
  tap.state = sc_tap_model_next_state(tap.state, tms);
}

/* Falling TCK: update the instruction and drive TDO */
void sc_tap_model_fall(int bsr_tdo) {
  if (tap.state == SC_TAP_UPDATE_IR) {
    tap.ir = tap.ir_shift;
  }
  if (tap.state == SC_TAP_TEST_LOGIC_RESET) {
    tap.ir = IR_IDCODE;
  }
  tap.tdo_en = 0;
  tap.tdo_known = 0;
  if (tap.state == SC_TAP_SHIFT_IR) {
    tap.tdo_en = 1;
    tap.tdo_known = 1;
    tap.tdo = (int)(tap.ir_shift & 1u);
  } else if (tap.state == SC_TAP_SHIFT_DR) {
    tap.tdo_en = 1;
    if (sc_tap_model_dr_select() == SC_TAP_DR_BSR) {
      tap.tdo_known = 1;
      tap.tdo = bsr_tdo ? 1 : 0;
    } else if (sc_tap_model_dr_select() == SC_TAP_DR_IJTAG) {
      tap.tdo_known = 1;
      tap.tdo = sc_ijtag_net_tdo(sc_ijtag_tap_net());
    } else {
      tap.tdo_known = get_bit(tap.dr_known, 0);
      tap.tdo = get_bit(tap.dr, 0);
    }
  }
}

int sc_tap_model_expect(void) {
  int word = 0;
  int bsr_selected = sc_tap_model_dr_select() == SC_TAP_DR_BSR;
  if (tap.tdo_en) {
    word |= SC_TAP_EXP_TDO_EN;
    if (tap.tdo_known) {
      word |= SC_TAP_EXP_TDO_KNOWN;
      if (tap.tdo) {
        word |= SC_TAP_EXP_TDO;
      }
    }
  }
  if (bsr_selected && tap.state == SC_TAP_CAPTURE_DR) {
    word |= SC_TAP_EXP_BSR_CAPTURE;
  }
  if (bsr_selected && tap.state == SC_TAP_SHIFT_DR) {
    word |= SC_TAP_EXP_BSR_SHIFT;
  }
  if (bsr_selected && tap.state == SC_TAP_UPDATE_DR) {
    word |= SC_TAP_EXP_BSR_UPDATE;
  }
  if (tap.ir == IR_EXTEST) {
    word |= SC_TAP_EXP_BSR_EXTEST;
  }
  return word;
}

int sc_tap_model_state(void) { return tap.state; }

int sc_tap_model_ir(void) { return (int)tap.ir; }

/* Network port pins: select per port, then capture, shift, update and reset */
int sc_tap_model_ijtag_expect(void) {
  int word = 0;
  int ijtag = tap.ir == IR_IJTAG;
  for (int port = 0; port < SC_IJTAG_PORT_COUNT; port++) {
    if (ijtag && sc_ijtag_net_port_selected(sc_ijtag_tap_net(), port)) {
      word |= 1 << port;
    }
  }
  if (ijtag && tap.state == SC_TAP_CAPTURE_DR) {
    word |= SC_TAP_EXP_IJTAG_CAPTURE;
  }
  if (ijtag && tap.state == SC_TAP_SHIFT_DR) {
    word |= SC_TAP_EXP_IJTAG_SHIFT;
  }
  if (ijtag && tap.state == SC_TAP_UPDATE_DR) {
    word |= SC_TAP_EXP_IJTAG_UPDATE;
  }
  if (tap.state == SC_TAP_TEST_LOGIC_RESET) {
    word |= SC_TAP_EXP_IJTAG_RESET;
  }
  return word;
}

/* Scan data into each instrument for the TDI now on the pin */
int sc_tap_model_ijtag_si(int tdi) {
  int word = 0;
  for (int port = 0; port < SC_IJTAG_PORT_COUNT; port++) {
    if (sc_ijtag_net_scan_input_port(sc_ijtag_tap_net(), port, tdi)) {
      word |= 1 << port;
    }
  }
  return word;
}
