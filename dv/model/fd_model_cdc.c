/* Chromatic dispersion compensator model */
#include "fd_model_cdc.h"

#include <math.h>
#include <string.h>

static int32_t twiddle_cos[FD_FFT_N_MAX / 2];
static int32_t twiddle_sin[FD_FFT_N_MAX / 2];
static int twiddle_size = 0;

static void twiddle_build(void) {
  const double pi = 3.14159265358979323846;
  int m;
  if (twiddle_size == fd_fft_n) return;
  for (m = 0; m < fd_fft_n / 2; m++) {
    twiddle_cos[m] = (int32_t)fd_round_half_away(16384.0 * cos(2.0 * pi * m / fd_fft_n));
    twiddle_sin[m] = (int32_t)fd_round_half_away(16384.0 * sin(2.0 * pi * m / fd_fft_n));
  }
  twiddle_size = fd_fft_n;
}

static int log2_int(int n) {
  int s = 0;
  while ((1 << s) < n) s++;
  return s;
}

static int bit_reverse(int q, int bits) {
  int r = 0;
  int i;
  for (i = 0; i < bits; i++)
    if ((q >> i) & 1) r |= 1 << (bits - 1 - i);
  return r;
}

/* Radix-2 DIF in place, input and output in natural order */
void fd_cdc_fft(fd_cplx64_t *values, int inverse) {
  fd_cplx64_t work[FD_FFT_N_MAX];
  int stages = log2_int(fd_fft_n);
  int shift = inverse ? 0 : 1;
  int s;
  int q;
  twiddle_build();
  memcpy(work, values, sizeof(fd_cplx64_t) * (size_t)fd_fft_n);
  for (s = 0; s < stages; s++) {
    int h = fd_fft_n >> (s + 1);
    int g;
    for (g = 0; g < (1 << s); g++) {
      int j;
      for (j = 0; j < h; j++) {
        int top = g * 2 * h + j;
        int bottom = top + h;
        int m = j << s;
        int64_t w_re = twiddle_cos[m];
        int64_t w_im = inverse ? twiddle_sin[m] : -twiddle_sin[m];
        fd_cplx64_t a = work[top];
        fd_cplx64_t b = work[bottom];
        fd_cplx64_t u;
        fd_cplx64_t d;
        fd_cplx64_t e;
        u.re = a.re + b.re;
        u.im = a.im + b.im;
        d.re = a.re - b.re;
        d.im = a.im - b.im;
        e.re = d.re * w_re - d.im * w_im;
        e.im = d.re * w_im + d.im * w_re;
        work[top].re = fd_sat(fd_round(u.re, shift), FD_CDC_FFT_W);
        work[top].im = fd_sat(fd_round(u.im, shift), FD_CDC_FFT_W);
        work[bottom].re = fd_sat(fd_round(e.re, FD_CDC_TWIDDLE_FRAC + shift), FD_CDC_FFT_W);
        work[bottom].im = fd_sat(fd_round(e.im, FD_CDC_TWIDDLE_FRAC + shift), FD_CDC_FFT_W);
      }
    }
  }
  for (q = 0; q < fd_fft_n; q++) values[bit_reverse(q, stages)] = work[q];
}

void fd_cdc_table(int32_t beta, fd_cdc_coef_t *table) {
  int m;
  for (m = 0; m < fd_fft_n; m++) {
    int64_t k = m < fd_fft_n / 2 ? m : m - fd_fft_n;
    uint64_t phase = (uint64_t)((int64_t)beta * k * k - ((int64_t)1 << 30) * k);
    int32_t c;
    int32_t s;
    fd_trig((uint32_t)((phase >> 16) & 0xFFFF), &c, &s);
    table[m].re = (int16_t)c;
    table[m].im = (int16_t)s;
  }
}

void fd_cdc_reset(fd_cdc_state_t *state) {
  memset(state, 0, sizeof(*state));
  fd_cdc_table(0, state->bank[0]);
  fd_cdc_table(0, state->bank[1]);
  state->active_bank = 0;
}

void fd_cdc_prepare(fd_cdc_state_t *state, int32_t beta) {
  fd_cdc_table(beta, state->bank[state->active_bank ^ 1]);
}

static fd_tone_t tone_sum(const fd_cplx64_t *a, const fd_cplx64_t *b) {
  int half = fd_fft_n / 2;
  int64_t re = 0;
  int64_t im = 0;
  fd_tone_t sum;
  int k;
  for (k = 0; k < half; k++) {
    re += a[k].re * b[k + half].re + a[k].im * b[k + half].im;
    im += a[k].im * b[k + half].re - a[k].re * b[k + half].im;
  }
  if (fd_sat_hit(re, 32) || fd_sat_hit(im, 32)) fd_model_error("CDC tone sum leaves 32 bits");
  sum.re = fd_wrap(re, 32);
  sum.im = fd_wrap(im, 32);
  return sum;
}

static void filter_polarization(const fd_cdc_coef_t *table, const fd_cplx64_t *bins,
                                fd_cplx_t *out) {
  fd_cplx64_t values[FD_FFT_N_MAX];
  int k;
  int i;
  for (k = 0; k < fd_fft_n; k++) {
    int64_t hc = table[k].re;
    int64_t hs = table[k].im;
    values[k].re = fd_sat(fd_round(bins[k].re * hc - bins[k].im * hs, FD_TRIG_FRAC), FD_CDC_FFT_W);
    values[k].im = fd_sat(fd_round(bins[k].re * hs + bins[k].im * hc, FD_TRIG_FRAC), FD_CDC_FFT_W);
  }
  fd_cdc_fft(values, 1);
  for (i = 0; i < fd_spb; i++) {
    out[i].re = (int32_t)fd_sat(fd_round(values[fd_spb + i].re, 3), FD_DATA_W);
    out[i].im = (int32_t)fd_sat(fd_round(values[fd_spb + i].im, 3), FD_DATA_W);
  }
}

static void frame_build(const fd_cplx_t *previous, const fd_cplx_t *current, fd_cplx64_t *frame) {
  int i;
  for (i = 0; i < fd_spb; i++) {
    frame[i].re = 8 * (int64_t)previous[i].re;
    frame[i].im = 8 * (int64_t)previous[i].im;
    frame[fd_spb + i].re = 8 * (int64_t)current[i].re;
    frame[fd_spb + i].im = 8 * (int64_t)current[i].im;
  }
}

void fd_cdc_block(fd_cdc_state_t *state, const fd_sample_block_t *in, const fd_tag_t *in_tag,
                  fd_sample_block_t *out, fd_tag_t *out_tag, fd_tone_fb_t *tone,
                  fd_cdc_bins_t *bins) {
  static fd_cdc_bins_t local;
  fd_cdc_bins_t *forward = bins ? bins : &local;
  const fd_cdc_coef_t *table;

  if (in_tag->commit) state->active_bank ^= 1;
  table = state->bank[state->active_bank];

  frame_build(state->previous_x, in->x, forward->x);
  frame_build(state->previous_y, in->y, forward->y);
  fd_cdc_fft(forward->x, 0);
  fd_cdc_fft(forward->y, 0);

  tone->valid = 1;
  tone->seq = in_tag->seq;
  tone->xx = tone_sum(forward->x, forward->x);
  tone->xy = tone_sum(forward->x, forward->y);
  tone->yx = tone_sum(forward->y, forward->x);
  tone->yy = tone_sum(forward->y, forward->y);

  filter_polarization(table, forward->x, out->x);
  filter_polarization(table, forward->y, out->y);
  *out_tag = *in_tag;

  memcpy(state->previous_x, in->x, sizeof(fd_cplx_t) * (size_t)fd_spb);
  memcpy(state->previous_y, in->y, sizeof(fd_cplx_t) * (size_t)fd_spb);
}
