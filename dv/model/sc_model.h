/* Scan datapath reference model */

#ifndef SC_MODEL_H
#define SC_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Sizes */
#define SC_NUM_CHAINS 128
#define SC_NUM_GROUPS 16
#define SC_MAX_CHAIN_LEN 1200
#define SC_MAX_WARMUP 15
#define SC_MAX_NIBBLES (SC_MAX_WARMUP + SC_MAX_CHAIN_LEN)
#define SC_DICT_ENTRIES 12

/* RESUME frame: header, 6 count nibbles, 4 CRC nibbles, after at least 12 IDLE nibbles */
#define SC_RESUME_NIBBLES 11
#define SC_RESUME_PREAMBLE 12

/* Events returned by sc_model_push_nibble */
#define SC_EV_SHIFT 0x0001           /* one load shift ran on this nibble */
#define SC_EV_LOAD_DONE 0x0002       /* last load shift of a LINEAR frame */
#define SC_EV_CAPTURE 0x0004         /* CRC matched, pattern captured */
#define SC_EV_LOAD_ERROR 0x0008      /* capture suppressed, load error counted */
#define SC_EV_FRAME_ERROR 0x0010     /* frame error counted */
#define SC_EV_CONTROL_COMMIT 0x0020  /* CONTROL frame committed */
#define SC_EV_CONTROL_ERROR 0x0040   /* CONTROL frame dropped */
#define SC_EV_RESUME 0x0080          /* RESUME frame accepted */
#define SC_EV_COMPARE 0x0100         /* an EXPECT_HI compare ran */
#define SC_EV_MISMATCH 0x0200        /* a compare mismatched */
#define SC_EV_X_LEAK 0x0400          /* an unknown bit reached the MISR */
#define SC_EV_DROPPED 0x0800         /* nibble dropped in resume wait */
#define SC_EV_HEADER 0x1000          /* nibble started a frame */

/* Fields for sc_model_status */
#define SC_ST_COMPARE_DONE 0
#define SC_ST_FAIL 1
#define SC_ST_LOAD_ERROR 2
#define SC_ST_FRAME_ERROR 3
#define SC_ST_CONTROL_ERROR 4
#define SC_ST_RESUME_WAIT 5
#define SC_ST_CAPTURE_COUNT 6
#define SC_ST_FIRST_FAIL_INDEX 7
#define SC_ST_MISMATCH_COUNT 8
#define SC_ST_LOAD_ERROR_COUNT 9
#define SC_ST_FRAME_ERROR_COUNT 10
#define SC_ST_CONTROL_COMMIT_COUNT 11
#define SC_ST_CONTROL_ERROR_COUNT 12
#define SC_ST_MASK 13
#define SC_ST_X_LEAK_COUNT 14
#define SC_ST_COMPACTED_COUNT 15
#define SC_ST_CHAIN_LEN 16
#define SC_ST_WARMUP 17
#define SC_ST_IN_FRAME 18

/* Mask modes of a LINEAR header */
#define SC_MASK_HOLD 0
#define SC_MASK_NEW 1
#define SC_MASK_FULL 2

/* Return value of sc_model_cut_capture for an X source */
#define SC_CUT_UNKNOWN 2

/* Capture function neighbours: chain offsets of the two input cells */
#define SC_CUT_RIGHT_OFFSET 1
#define SC_CUT_OTHER_OFFSET 37

/* Configuration and commands */
void sc_model_reset(void);
void sc_model_config(int chain_len, int warmup);
void sc_model_set_chain_length(int chain, int len);
void sc_model_take_path(void);
void sc_model_set_mask(int mask);
void sc_model_clear(void);
void sc_model_tap_abort(void);
void sc_model_overflow(void);

/* Circuit under test, cell 0 at the scan-in end */
void sc_model_cut_clear(void);
void sc_model_cut_set_x(int chain, int cell);
void sc_model_cut_set_defect(int chain, int cell, int stuck_value);
int sc_model_cut_is_x(int chain, int cell);
int sc_model_cut_capture(int chain, int cell, int self, int right, int other);

/* Stream input */
int sc_model_push_nibble(int nibble);

/* Queries */
int sc_model_status(int field);
int sc_model_status_word(int word);
long long sc_model_signature(void);
long long sc_model_good_signature(void);
long long sc_model_expect(void);
int sc_model_loaded(int chain, int cell); /* -1 outside the chain */
int sc_model_dict_length(int entry);
int sc_model_dict_data(int entry);
int sc_model_last_outputs(void); /* compactor outputs of the last load shift */

/* Stream builders */
void sc_model_stream_clear(void);
int sc_model_stream_length(void);
int sc_model_stream_nibble(int index);
void sc_model_build_idle(int count);
void sc_model_build_raw(int nibble);
int sc_model_build_linear(int mask_mode, int crc_flip); /* 0, or -1 without W + L nibbles */
void sc_model_build_codeword(int mode, int length, int check_flip);
void sc_model_build_resume(int index, int control_count, int crc_flip);
int sc_model_resume_crc(int index, int control_count);
int sc_model_build_control(int crc_flip, int check_flip); /* P, or -1 */

/* Figures of the last CODEWORD build, for sc_model_cw_stat */
#define SC_CW_STAT_DECODED_BITS 0
#define SC_CW_STAT_PAYLOAD_NIBBLES 1
#define SC_CW_STAT_STREAM_NIBBLES 2
#define SC_CW_STAT_FRAMES 3
#define SC_CW_STAT_ENTRIES 4
#define SC_CW_STAT_RUNS 5
#define SC_CW_STAT_LITERALS 6
#define SC_CW_STAT_PADS 7
#define SC_CW_STAT_DICT_WRITES 8
#define SC_CW_STAT_MIDLOAD_WRITES 9
#define SC_CW_STAT_SPANNING_RUNS 10
#define SC_CW_STAT_IDLES 11
#define SC_CW_STATS 12

/* Compressor: patterns in decoded bit order, then CODEWORD frames */
void sc_model_cw_clear(void);
int sc_model_cw_add_atpg(int seed, int care_per_mille, int fill);
int sc_model_cw_add_random(int seed);
int sc_model_cw_add_injection(void);
int sc_model_cw_set_bit(int index, int value);
int sc_model_cw_set_mask(int mask);
int sc_model_cw_bit(int pattern, int index);
int sc_model_cw_pattern_count(void);
void sc_model_cw_dict_reset(void);
void sc_model_cw_dict_sync(void);
int sc_model_build_cw_frames(int ring_destination, int mask_mode, int per_frame,
                             int capture_config);
long long sc_model_cw_stat(int field);
int sc_model_cw_mark(int pattern, int kind);
void sc_model_cw_dict_unknown(void);
int sc_model_rate_check(int capture_config);

/* Injection buffer of a LINEAR frame */
void sc_model_inject_clear(void);
void sc_model_inject_push(int nibble);
void sc_model_inject_random(int seed);
int sc_model_inject_length(void);
int sc_model_inject_nibble(int index);
int sc_model_inject_crc(void); /* CRC-16 of the L slices, or -1 without W + L nibbles */

/* Control codeword list of a CONTROL frame */
void sc_model_ctl_clear(void);
void sc_model_ctl_mask(int mask);
void sc_model_ctl_expect_lo(int value);
void sc_model_ctl_expect_hi(int value);
void sc_model_ctl_expect(long long value);
void sc_model_ctl_misr_reset(void);
void sc_model_ctl_dict_write(int entry, int length, int data);
void sc_model_ctl_pad(void);
void sc_model_ctl_bits(int value, int count);

/* GF(2) encoder */
void sc_model_care_clear(void);
int sc_model_care_add(int chain, int cell, int value);
void sc_model_care_mask(int mask);
int sc_model_care_count(void);
int sc_model_encode(int seed); /* 1 solved, 0 no solution, -1 model fault */

/* Arithmetic, for C drivers */
uint64_t sc_ring_step(uint64_t ring, unsigned nibble);
int sc_ps_output(uint64_t ring, int output);
uint16_t sc_crc16_bit(uint16_t crc, int bit);
uint16_t sc_crc16_bytes(const uint8_t *data, int count);
uint64_t sc_misr_step(uint64_t misr, unsigned outputs);
unsigned sc_compact(const uint8_t *unload_bits);

#ifdef __cplusplus
}
#endif

#endif
