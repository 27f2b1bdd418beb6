/* Arithmetic model of the circuit under test */

#ifndef SC_CUT_MODEL_H
#define SC_CUT_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* Sizes */
#define SC_CUT_FFT_POINTS 256
#define SC_CUT_TWIDDLES (SC_CUT_FFT_POINTS / 2)
#define SC_CUT_CIC_STAGES 4
#define SC_CUT_DECIMATION 8
#define SC_CUT_CIC_GROWTH 12
#define SC_CUT_CIC_WIDTH 28
#define SC_CUT_CIC_WARMUP 12

/* Twiddle factor k in Q1.15 */
void sc_cut_model_twiddle(int k, int *re, int *im);

/* One butterfly: x = (a + b w) / 2, y = (a - b w) / 2, rounded and saturated */
void sc_cut_model_butterfly(int a_re, int a_im, int b_re, int b_im, int twiddle_addr, int *x_re,
                            int *x_im, int *y_re, int *y_im);

/* Decimation filter: reset, then one input sample pair per call; returns 1
   with an output pair once a decimated sample leaves the flushed filter */
void sc_cut_model_cic_reset(void);
int sc_cut_model_cic_push(int sample_i, int sample_q, int *out_i, int *out_q);

#ifdef __cplusplus
}
#endif

#endif
