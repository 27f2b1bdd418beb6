/* TAP controller reference model */
#ifndef SC_TAP_MODEL_H
#define SC_TAP_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Longest data register (STATUS) */
#define SC_TAP_DR_MAX 192
#define SC_TAP_DR_WORDS ((SC_TAP_DR_MAX + 31) / 32)

/* Controller states, IEEE 1149.1 encoding as in sc_pkg */
enum sc_tap_state {
  SC_TAP_EXIT2_DR = 0x0,
  SC_TAP_EXIT1_DR = 0x1,
  SC_TAP_SHIFT_DR = 0x2,
  SC_TAP_PAUSE_DR = 0x3,
  SC_TAP_SELECT_IR = 0x4,
  SC_TAP_UPDATE_DR = 0x5,
  SC_TAP_CAPTURE_DR = 0x6,
  SC_TAP_SELECT_DR = 0x7,
  SC_TAP_EXIT2_IR = 0x8,
  SC_TAP_EXIT1_IR = 0x9,
  SC_TAP_SHIFT_IR = 0xa,
  SC_TAP_PAUSE_IR = 0xb,
  SC_TAP_RUN_IDLE = 0xc,
  SC_TAP_UPDATE_IR = 0xd,
  SC_TAP_CAPTURE_IR = 0xe,
  SC_TAP_TEST_LOGIC_RESET = 0xf
};

/* Data register selected by the current instruction */
enum sc_tap_dr {
  SC_TAP_DR_BSR = 0,
  SC_TAP_DR_IDCODE = 1,
  SC_TAP_DR_BYPASS = 2,
  SC_TAP_DR_CWDATA = 3,
  SC_TAP_DR_CONFIG = 4,
  SC_TAP_DR_LBIST = 5,
  SC_TAP_DR_STATUS = 6,
  SC_TAP_DR_IJTAG = 7
};

/* Bits of the word returned by sc_tap_model_expect */
#define SC_TAP_EXP_TDO 0x01
#define SC_TAP_EXP_TDO_EN 0x02
#define SC_TAP_EXP_TDO_KNOWN 0x04
#define SC_TAP_EXP_BSR_CAPTURE 0x08
#define SC_TAP_EXP_BSR_SHIFT 0x10
#define SC_TAP_EXP_BSR_UPDATE 0x20
#define SC_TAP_EXP_BSR_EXTEST 0x40

/* Bits of the word returned by sc_tap_model_ijtag_expect, above one select bit per port */
#define SC_TAP_EXP_IJTAG_CAPTURE 0x100
#define SC_TAP_EXP_IJTAG_SHIFT 0x200
#define SC_TAP_EXP_IJTAG_UPDATE 0x400
#define SC_TAP_EXP_IJTAG_RESET 0x800

void sc_tap_model_init(int idcode);
void sc_tap_model_trst(void);
void sc_tap_model_rise(int tms, int tdi);
void sc_tap_model_fall(int bsr_tdo);
int sc_tap_model_expect(void);
int sc_tap_model_state(void);
int sc_tap_model_ir(void);
int sc_tap_model_dr_select(void);
int sc_tap_model_dr_length(void);
void sc_tap_model_set_capture(const svBitVecVal *value, const svBitVecVal *care);
int sc_tap_model_next_state(int state, int tms);
int sc_tap_model_ijtag_expect(void);
int sc_tap_model_ijtag_si(int tdi);

#ifdef __cplusplus
}
#endif

#endif
