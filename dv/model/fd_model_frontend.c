/* Front end model */
#include "fd_model_frontend.h"

#include <string.h>

static int64_t round_fraction(int64_t numerator, int64_t denominator) {
  int64_t magnitude = numerator < 0 ? -numerator : numerator;
  int64_t quotient = (2 * magnitude + denominator) / (2 * denominator);
  return numerator < 0 ? -quotient : quotient;
}

/* Cubic Lagrange weights at f/64 */
int32_t fd_fe_deskew_tap(int tap, int fraction) {
  int64_t f = fraction;
  int64_t cube = (int64_t)64 * 64 * 64;
  switch (tap) {
    case 0: return (int32_t)round_fraction(4096 * (-f * (f - 64) * (f - 128)), 6 * cube);
    case 1: return (int32_t)round_fraction(4096 * ((f + 64) * (f - 64) * (f - 128)), 2 * cube);
    case 2: return (int32_t)round_fraction(4096 * (-(f + 64) * f * (f - 128)), 2 * cube);
    default: return (int32_t)round_fraction(4096 * ((f + 64) * f * (f - 64)), 6 * cube);
  }
}

void fd_fe_reset(fd_fe_state_t *state, const fd_fe_cfg_t *active_cfg) {
  int t;
  memset(state, 0, sizeof(*state));
  state->cfg = *active_cfg;
  for (t = 0; t < FD_FE_TRIBUTARIES; t++) state->gain[t] = 4096;
}

static int spb_log(void) {
  int s = 0;
  while ((1 << s) < fd_spb) s++;
  return s;
}

static void deskew(fd_fe_state_t *state, int tributary, const int8_t *samples, int64_t *out) {
  int8_t window[FD_SPB_MAX + FD_FE_HISTORY];
  uint32_t skew = state->cfg.skew_int[tributary];
  int whole = skew > 4 ? 4 : (int)skew;
  int fraction = (int)state->cfg.skew_frac[tributary];
  int n;
  int j;
  memcpy(window, state->history[tributary], FD_FE_HISTORY);
  memcpy(window + FD_FE_HISTORY, samples, (size_t)fd_spb);
  for (n = 0; n < fd_spb; n++) {
    int64_t sum = 0;
    for (j = 0; j < 4; j++) sum += (int64_t)fd_fe_deskew_tap(j, fraction) * window[FD_FE_HISTORY + n - whole - j];
    out[n] = fd_round(sum, 8);
  }
  memcpy(state->history[tributary], samples + fd_spb - FD_FE_HISTORY, FD_FE_HISTORY);
}

static void gain_update(int64_t *gain, int64_t power_sum, uint32_t target, uint32_t shift) {
  int64_t mean = fd_rshift(power_sum, spb_log());
  int64_t error = mean - (int64_t)target;
  int64_t magnitude = error < 0 ? -error : error;
  int64_t step;
  int k;
  if (error == 0 || magnitude < fd_rshift(target, 7)) return;
  for (k = 0; k < 7; k++)
    if (magnitude >= fd_rshift(target, k)) break;
  step = fd_rshift(*gain, (int)shift + k) + 1;
  if (error > 0)
    *gain = *gain - step < 0 ? 0 : *gain - step;
  else
    *gain = *gain + step > 65535 ? 65535 : *gain + step;
}

static void loops_update(fd_fe_state_t *state) {
  const fd_fe_sums_t *sums;
  int p;
  if (state->blocks < FD_FE_LOOP_DELAY) return;
  for (p = 0; p < 2; p++) {
    sums = &state->sums[(state->blocks - FD_FE_LOOP_DELAY) % FD_FE_LOOP_DELAY][p];
    if (state->cfg.dc_enable) {
      int shift = spb_log() + (int)state->cfg.dc_shift;
      state->dc[2 * p] = fd_sat(state->dc[2 * p] + fd_round(sums->sum_i * 256, shift), 21);
      state->dc[2 * p + 1] = fd_sat(state->dc[2 * p + 1] + fd_round(sums->sum_q * 256, shift), 21);
    }
    if (state->cfg.gain_enable) {
      gain_update(&state->gain[2 * p], sums->power_i, state->cfg.power_target, state->cfg.gain_shift);
      gain_update(&state->gain[2 * p + 1], sums->power_q, state->cfg.power_target, state->cfg.gain_shift);
    }
    if (state->cfg.orth_enable)
      state->rho[p] = fd_sat(state->rho[p] + fd_round(sums->cross, spb_log() + 4 + (int)state->cfg.orth_shift), 16);
  }
}

void fd_fe_block(fd_fe_state_t *state, const fd_fe_cfg_t *active_cfg, const fd_adc_block_t *in,
                 int commit, fd_sample_block_t *out, fd_tag_t *out_tag) {
  int64_t deskewed[FD_FE_TRIBUTARIES][FD_SPB_MAX];
  const int8_t *raw[FD_FE_TRIBUTARIES];
  uint64_t power = 0;
  int t;
  int p;
  int n;

  if (commit) state->cfg = *active_cfg;
  loops_update(state);

  raw[0] = in->xi;
  raw[1] = in->xq;
  raw[2] = in->yi;
  raw[3] = in->yq;
  for (t = 0; t < FD_FE_TRIBUTARIES; t++) {
    for (n = 0; n < fd_spb; n++) power += (uint64_t)((int64_t)raw[t][n] * raw[t][n]);
    deskew(state, t, raw[t], deskewed[t]);
  }

  /* Corrections and the block sums */
  for (p = 0; p < 2; p++) {
    fd_fe_sums_t *sums = &state->sums[state->blocks % FD_FE_LOOP_DELAY][p];
    fd_cplx_t *samples = p == 0 ? out->x : out->y;
    memset(sums, 0, sizeof(*sums));
    for (n = 0; n < fd_spb; n++) {
      int64_t a = deskewed[2 * p][n] - fd_round(state->dc[2 * p], 8);
      int64_t b = deskewed[2 * p + 1][n] - fd_round(state->dc[2 * p + 1], 8);
      int64_t b_projected = b - fd_round(state->rho[p] * a, 14);
      int64_t i_out = fd_sat(fd_round(a * state->gain[2 * p], 12), FD_DATA_W);
      int64_t q_out = fd_sat(fd_round(b_projected * state->gain[2 * p + 1], 12), FD_DATA_W);
      if (fd_sat_hit(a, 14) || fd_sat_hit(b, 14) || fd_sat_hit(b_projected, 16))
        fd_model_error("front end: correction leaves its width");
      samples[n].re = (int32_t)i_out;
      samples[n].im = (int32_t)q_out;
      sums->sum_i += a;
      sums->sum_q += b;
      sums->power_i += i_out * i_out;
      sums->power_q += q_out * q_out;
      sums->cross += i_out * q_out;
    }
  }

  out_tag->seq = state->blocks & (FD_SEQ_MOD - 1);
  out_tag->commit = commit != 0;
  out_tag->drop = 0;
  state->status.valid = 1;
  state->status.power = (uint32_t)power;
  state->blocks++;
}
