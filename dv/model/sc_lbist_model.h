/* LBIST session reference model */

#ifndef SC_LBIST_MODEL_H
#define SC_LBIST_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Sizes */
#define SC_LBIST_WINDOW_PATTERNS 256
#define SC_LBIST_MAX_PATTERNS 65536
#define SC_LBIST_MAX_WINDOWS 256
#define SC_LBIST_MAX_DEFECTS 64

/* Defects scheduled by pattern window and run (runs: bit 0 first run, bit 1 re-run) */
void sc_lbist_model_reset(void);
void sc_lbist_model_defect_window(int chain, int cell, int stuck_value, int first_pattern,
                                  int last_pattern, int runs);

/* Capture function of the main model with the scheduled defects of pattern and run applied */
int sc_lbist_model_cut_capture(int pattern, int run, int chain, int cell, int self, int right,
                               int other);

/* Session: returns W, or -1 for arguments out of range */
int sc_lbist_model_run(long long seed, int patterns, int chain_len, int mask, int double_pulse,
                       int run);

/* Results of the last run. The CUT starts every run unknown. An unknown unload bit of an
   unmasked group enters the MISR as 0 and counts once in x_leak, so the signature holds only
   when x_leak is 0. load_bit is -1 for a cell the load does not write. first_failing_window
   is -1 without a mismatch, and -2 for a table of fewer than W - 1 entries. */
long long sc_lbist_model_signature(void);
long long sc_lbist_model_checkpoint(int window);

/* MISR of the last run after its first `shifts` shifts, counted from 0 over every load, as
   an aborted run leaves it (the final signature for shifts past the flush) */
long long sc_lbist_model_signature_after(long long shifts);
int sc_lbist_model_windows(void);
int sc_lbist_model_load_bit(int pattern, int chain, int cell);
int sc_lbist_model_x_leak(void);
int sc_lbist_model_first_failing_window(const long long *table, int table_entries,
                                        long long expected);

/* Built-in checks, 0 when they pass */
int sc_lbist_model_selftest(void);

#ifdef __cplusplus
}
#endif

#endif
