/* Arithmetic model of the circuit under test */

#include "sc_cut_model.h"

#include <math.h>
#include <stdint.h>

#define SAMPLE_MAX 32767
#define SAMPLE_MIN (-32768)
#define FRACTION_BITS 15
#define TWIDDLE_SCALE 32767.0

/* Floor of a signed value divided by 2^shift */
static int64_t shift_floor(int64_t value, int shift) {
  int64_t divisor = (int64_t)1 << shift;
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) {
    quotient -= 1;
  }
  return quotient;
}

static int saturate(int64_t value) {
  if (value > SAMPLE_MAX) {
    return SAMPLE_MAX;
  }
  if (value < SAMPLE_MIN) {
    return SAMPLE_MIN;
  }
  return (int)value;
}

/* Two's complement wrap to the CIC register width */
static int64_t wrap_cic(int64_t value) {
  const int64_t modulus = (int64_t)1 << SC_CUT_CIC_WIDTH;
  int64_t wrapped = value % modulus;
  if (wrapped < 0) {
    wrapped += modulus;
  }
  if (wrapped >= modulus / 2) {
    wrapped -= modulus;
  }
  return wrapped;
}

void sc_cut_model_twiddle(int k, int *re, int *im) {
  double angle = 2.0 * M_PI * (double)k / (double)SC_CUT_FFT_POINTS;
  *re = (int)lround(cos(angle) * TWIDDLE_SCALE);
  *im = (int)lround(-sin(angle) * TWIDDLE_SCALE);
}

void sc_cut_model_butterfly(int a_re, int a_im, int b_re, int b_im, int twiddle_addr, int *x_re,
                            int *x_im, int *y_re, int *y_im) {
  int w_re;
  int w_im;
  sc_cut_model_twiddle(twiddle_addr & (SC_CUT_TWIDDLES - 1), &w_re, &w_im);

  /* Rotate b by w and round back to Q1.15 */
  int64_t round = (int64_t)1 << (FRACTION_BITS - 1);
  int64_t t_re = shift_floor((int64_t)b_re * w_re - (int64_t)b_im * w_im + round, FRACTION_BITS);
  int64_t t_im = shift_floor((int64_t)b_re * w_im + (int64_t)b_im * w_re + round, FRACTION_BITS);

  /* Add and subtract, halve with rounding */
  *x_re = saturate(shift_floor((int64_t)a_re + t_re + 1, 1));
  *x_im = saturate(shift_floor((int64_t)a_im + t_im + 1, 1));
  *y_re = saturate(shift_floor((int64_t)a_re - t_re + 1, 1));
  *y_im = saturate(shift_floor((int64_t)a_im - t_im + 1, 1));
}

/* Filter state of one channel */
struct cic_channel {
  int64_t integrator[SC_CUT_CIC_STAGES];
  int64_t decimated;
  int64_t delay[SC_CUT_CIC_STAGES];
  int64_t comb[SC_CUT_CIC_STAGES];
};

static struct {
  struct cic_channel channel[2];
  int phase;
  int comb_steps;
} cic;

void sc_cut_model_cic_reset(void) {
  for (int c = 0; c < 2; c++) {
    for (int k = 0; k < SC_CUT_CIC_STAGES; k++) {
      cic.channel[c].integrator[k] = 0;
      cic.channel[c].delay[k] = 0;
      cic.channel[c].comb[k] = 0;
    }
    cic.channel[c].decimated = 0;
  }
  cic.phase = 0;
  cic.comb_steps = 0;
}

/* Round away the gain */
static int cic_scale(int64_t comb) {
  int64_t rounded = wrap_cic(comb + ((int64_t)1 << (SC_CUT_CIC_GROWTH - 1)));
  return (int)shift_floor(rounded, SC_CUT_CIC_GROWTH);
}

/* Integrate one sample; on the last phase take the decimated value first */
static void cic_integrate(struct cic_channel *channel, int sample, int take) {
  if (take) {
    channel->decimated = channel->integrator[SC_CUT_CIC_STAGES - 1];
  }
  for (int k = SC_CUT_CIC_STAGES - 1; k > 0; k--) {
    channel->integrator[k] = wrap_cic(channel->integrator[k] + channel->integrator[k - 1]);
  }
  channel->integrator[0] = wrap_cic(channel->integrator[0] + sample);
}

/* One comb step, every stage from its neighbour's previous value */
static int cic_comb(struct cic_channel *channel) {
  int out = cic_scale(channel->comb[SC_CUT_CIC_STAGES - 1]);
  for (int k = SC_CUT_CIC_STAGES - 1; k >= 0; k--) {
    int64_t in = k == 0 ? channel->decimated : channel->comb[k - 1];
    channel->comb[k] = wrap_cic(in - channel->delay[k]);
    channel->delay[k] = in;
  }
  return out;
}

int sc_cut_model_cic_push(int sample_i, int sample_q, int *out_i, int *out_q) {
  int take = cic.phase == SC_CUT_DECIMATION - 1;
  cic_integrate(&cic.channel[0], sample_i, take);
  cic_integrate(&cic.channel[1], sample_q, take);
  cic.phase = (cic.phase + 1) % SC_CUT_DECIMATION;
  if (!take) {
    return 0;
  }
  *out_i = cic_comb(&cic.channel[0]);
  *out_q = cic_comb(&cic.channel[1]);
  if (cic.comb_steps < SC_CUT_CIC_WARMUP) {
    cic.comb_steps++;
    return 0;
  }
  return 1;
}
