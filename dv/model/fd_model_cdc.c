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
                                fd_cplx64_t *filtered, fd_cplx_t *out) {
  fd_cplx64_t values[FD_FFT_N_MAX];
  int k;
  int i;
  for (k = 0; k < fd_fft_n; k++) {
    int64_t hc = table[k].re;
    int64_t hs = table[k].im;
    values[k].re = fd_sat(fd_round(bins[k].re * hc - bins[k].im * hs, FD_TRIG_FRAC), FD_CDC_FFT_W);
    values[k].im = fd_sat(fd_round(bins[k].re * hs + bins[k].im * hc, FD_TRIG_FRAC), FD_CDC_FFT_W);
  }
  memcpy(filtered, values, sizeof(fd_cplx64_t) * (size_t)fd_fft_n);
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
  static fd_cdc_bins_t filtered;
  fd_cdc_bins_t *forward = bins ? bins : &local;
  const fd_cdc_coef_t *table;

  if (in_tag->commit) state->active_bank ^= 1;
  table = state->bank[state->active_bank];

  frame_build(state->previous_x, in->x, forward->x);
  frame_build(state->previous_y, in->y, forward->y);
  fd_cdc_fft(forward->x, 0);
  fd_cdc_fft(forward->y, 0);

  filter_polarization(table, forward->x, filtered.x, out->x);
  filter_polarization(table, forward->y, filtered.y, out->y);

  /* Clock tone of the filtered bins */
  tone->valid = 1;
  tone->seq = in_tag->seq;
  tone->xx = tone_sum(filtered.x, filtered.x);
  tone->xy = tone_sum(filtered.x, filtered.y);
  tone->yx = tone_sum(filtered.y, filtered.x);
  tone->yy = tone_sum(filtered.y, filtered.y);
  *out_tag = *in_tag;

  memcpy(state->previous_x, in->x, sizeof(fd_cplx_t) * (size_t)fd_spb);
  memcpy(state->previous_y, in->y, sizeof(fd_cplx_t) * (size_t)fd_spb);
}

/* Dispersion scan ------------------------------------------------------------ */

static int scan_bins(void) { return fd_lanes / 2; }

static int scan_first_bin(void) { return 3 * fd_lanes / 4; }

static fd_cplx64_t pair_product(const fd_cplx64_t *a, const fd_cplx64_t *b) {
  fd_cplx64_t product;
  product.re = a->re * b->re + a->im * b->im;
  product.im = a->im * b->re - a->re * b->im;
  return product;
}

static void scan_accumulate(fd_cdc_scan_t *scan, const fd_cdc_bins_t *bins) {
  const fd_cplx64_t *first[FD_CDC_PAIRS] = {bins->x, bins->x, bins->y, bins->y};
  const fd_cplx64_t *second[FD_CDC_PAIRS] = {bins->x, bins->y, bins->x, bins->y};
  int half = fd_fft_n / 2;
  for (int pair = 0; pair < FD_CDC_PAIRS; pair++) {
    for (int i = 0; i < scan_bins(); i++) {
      int m = scan_first_bin() + i;
      fd_cplx64_t product = pair_product(&first[pair][m], &second[pair][m + half]);
      if (fd_sat_hit(product.re, 32) || fd_sat_hit(product.im, 32))
        fd_model_error("CDC scan product leaves 32 bits");
      scan->accumulation[pair][i].re += product.re;
      scan->accumulation[pair][i].im += product.im;
    }
  }
}

void fd_cdc_scan_normalize(const fd_cplx64_t accumulation[FD_CDC_PAIRS][FD_CDC_SCAN_BINS_MAX],
                           fd_cplx64_t normalized[FD_CDC_PAIRS][FD_CDC_SCAN_BINS_MAX]) {
  uint64_t bits = 0;
  int length = 0;
  int shift;
  for (int pair = 0; pair < FD_CDC_PAIRS; pair++) {
    for (int i = 0; i < scan_bins(); i++) {
      int64_t re = accumulation[pair][i].re;
      int64_t im = accumulation[pair][i].im;
      if (fd_sat_hit(re, 48) || fd_sat_hit(im, 48)) fd_model_error("CDC scan sum leaves 48 bits");
      bits |= (uint64_t)(re >= 0 ? re : -re - 1);
      bits |= (uint64_t)(im >= 0 ? im : -im - 1);
    }
  }
  while (bits != 0) {
    length++;
    bits >>= 1;
  }
  shift = length > 15 ? length - 15 : 0;
  for (int pair = 0; pair < FD_CDC_PAIRS; pair++) {
    for (int i = 0; i < scan_bins(); i++) {
      normalized[pair][i].re = fd_rshift(accumulation[pair][i].re, shift);
      normalized[pair][i].im = fd_rshift(accumulation[pair][i].im, shift);
    }
  }
}

void fd_cdc_scan_score(const fd_cplx64_t normalized[FD_CDC_PAIRS][FD_CDC_SCAN_BINS_MAX],
                       int32_t beta, uint64_t *score_high, uint64_t *score_low,
                       fd_cplx64_t reduced[FD_CDC_PAIRS]) {
  fd_cplx64_t t[FD_CDC_PAIRS];
  int reduce = FD_TRIG_FRAC;
  int64_t det_re;
  int64_t det_im;
  unsigned __int128 score;
  while ((1 << (reduce - FD_TRIG_FRAC)) < scan_bins()) reduce++;

  for (int pair = 0; pair < FD_CDC_PAIRS; pair++) {
    int64_t sum_re = 0;
    int64_t sum_im = 0;
    for (int i = 0; i < scan_bins(); i++) {
      uint32_t theta = (uint32_t)beta * (uint32_t)fd_fft_n * (uint32_t)i;
      int32_t c;
      int32_t s;
      fd_trig(theta >> 16, &c, &s);
      sum_re += normalized[pair][i].re * c - normalized[pair][i].im * s;
      sum_im += normalized[pair][i].re * s + normalized[pair][i].im * c;
    }
    t[pair].re = fd_rshift(sum_re, reduce);
    t[pair].im = fd_rshift(sum_im, reduce);
    if (fd_sat_hit(t[pair].re, 17) || fd_sat_hit(t[pair].im, 17))
      fd_model_error("CDC scan reduced sum leaves 17 bits");
  }

  /* Determinant of the tone matrix */
  det_re = (t[FD_CDC_PAIR_XX].re * t[FD_CDC_PAIR_YY].re - t[FD_CDC_PAIR_XX].im * t[FD_CDC_PAIR_YY].im) -
           (t[FD_CDC_PAIR_XY].re * t[FD_CDC_PAIR_YX].re - t[FD_CDC_PAIR_XY].im * t[FD_CDC_PAIR_YX].im);
  det_im = (t[FD_CDC_PAIR_XX].re * t[FD_CDC_PAIR_YY].im + t[FD_CDC_PAIR_XX].im * t[FD_CDC_PAIR_YY].re) -
           (t[FD_CDC_PAIR_XY].re * t[FD_CDC_PAIR_YX].im + t[FD_CDC_PAIR_XY].im * t[FD_CDC_PAIR_YX].re);
  score = (unsigned __int128)((__int128)det_re * det_re) + (unsigned __int128)((__int128)det_im * det_im);
  *score_high = (uint64_t)(score >> 64);
  *score_low = (uint64_t)score;
  if (reduced != NULL)
    for (int pair = 0; pair < FD_CDC_PAIRS; pair++) reduced[pair] = t[pair];
}

static unsigned __int128 candidate_score(
    const fd_cplx64_t normalized[FD_CDC_PAIRS][FD_CDC_SCAN_BINS_MAX], int32_t beta) {
  uint64_t high;
  uint64_t low;
  fd_cdc_scan_score(normalized, beta, &high, &low, NULL);
  return ((unsigned __int128)high << 64) | low;
}

int32_t fd_cdc_scan_search(const fd_cplx64_t normalized[FD_CDC_PAIRS][FD_CDC_SCAN_BINS_MAX],
                           int32_t low, int32_t high, uint32_t coarse, uint32_t fine,
                           int32_t *coarse_winner) {
  int64_t top = high > low ? high : low;
  int32_t centre = low;
  int32_t result = low;
  unsigned __int128 best = 0;

  /* coarse candidates, the earlier wins a tie */
  for (int j = 0; j < FD_CDC_SCAN_COARSE_MAX; j++) {
    int64_t beta = (int64_t)low + (int64_t)j * (int64_t)coarse;
    unsigned __int128 score;
    if (j > 0 && beta > top) break;
    score = candidate_score(normalized, (int32_t)beta);
    if (j == 0 || score > best) {
      best = score;
      centre = (int32_t)beta;
    }
  }

  /* fine candidates around the winner, clamped to the range */
  for (int j = -FD_CDC_SCAN_FINE_HALF; j <= FD_CDC_SCAN_FINE_HALF; j++) {
    int64_t beta = (int64_t)centre + (int64_t)j * (int64_t)fine;
    unsigned __int128 score;
    if (beta < low) beta = low;
    if (beta > top) beta = top;
    score = candidate_score(normalized, (int32_t)beta);
    if (j == -FD_CDC_SCAN_FINE_HALF || score > best) {
      best = score;
      result = (int32_t)beta;
    }
  }
  if (coarse_winner != NULL) *coarse_winner = centre;
  return result;
}

void fd_cdc_scan_block(fd_cdc_state_t *state, const fd_cdc_cfg_t *cfg, const fd_tag_t *tag,
                       const fd_cdc_bins_t *bins) {
  fd_cdc_scan_t *scan = &state->scan;

  /* report on block N - 1 + SCAN_WAIT */
  scan->started = 0;
  scan->done = 0;
  if (scan->running) {
    scan->block++;
    if (scan->block == (int)scan->blocks - 1 + FD_CDC_SCAN_WAIT) {
      scan->running = 0;
      scan->done = 1;
      scan->beta = scan->result;
      scan->reports++;
    }
  }

  /* start, with the range kept from block 0. A scan still running is abandoned and never
   * reports. */
  if (tag->commit && cfg->scan_start) {
    scan->running = 1;
    scan->started = 1;
    scan->block = 0;
    scan->blocks = cfg->scan_blocks > 0 ? cfg->scan_blocks : 1;
    scan->low = cfg->scan_min;
    scan->high = cfg->scan_max;
    scan->coarse = cfg->scan_coarse & 0xFFFFFFu;
    scan->fine = cfg->scan_fine & 0xFFFFFFu;
    memset(scan->accumulation, 0, sizeof(scan->accumulation));
    scan->starts++;
  }

  /* accumulation, then the candidates after the last block */
  if (scan->running && scan->block < (int)scan->blocks) {
    scan_accumulate(scan, bins);
    if (scan->block == (int)scan->blocks - 1) {
      static fd_cplx64_t normalized[FD_CDC_PAIRS][FD_CDC_SCAN_BINS_MAX];
      fd_cdc_scan_normalize((const fd_cplx64_t(*)[FD_CDC_SCAN_BINS_MAX])scan->accumulation,
                            normalized);
      scan->result = fd_cdc_scan_search((const fd_cplx64_t(*)[FD_CDC_SCAN_BINS_MAX])normalized,
                                        scan->low, scan->high, scan->coarse, scan->fine,
                                        &scan->coarse_winner);
    }
  }
}
