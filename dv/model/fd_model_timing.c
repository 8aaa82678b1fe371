/* Timing recovery model */
#include "fd_model_timing.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* Cubic Lagrange weights at mu/256, rounded half away from zero from the exact fraction */
static int64_t round_fraction(int64_t numerator, int64_t denominator) {
  int64_t magnitude = numerator < 0 ? -numerator : numerator;
  int64_t quotient = (2 * magnitude + denominator) / (2 * denominator);
  return numerator < 0 ? -quotient : quotient;
}

int32_t fd_tr_farrow(int tap, int mu) {
  int64_t m = mu;
  int64_t cube = (int64_t)256 * 256 * 256;
  switch (tap) {
    case 0: return (int32_t)round_fraction(16384 * (-m * (m - 256) * (m - 512)), 6 * cube);
    case 1: return (int32_t)round_fraction(16384 * ((m + 256) * (m - 256) * (m - 512)), 2 * cube);
    case 2: return (int32_t)round_fraction(16384 * (-(m + 256) * m * (m - 512)), 2 * cube);
    default: return (int32_t)round_fraction(16384 * ((m + 256) * m * (m - 256)), 6 * cube);
  }
}

void fd_tr_reset(fd_tr_state_t *state, const fd_tr_cfg_t *active_cfg) {
  memset(state, 0, sizeof(*state));
  state->cfg = *active_cfg;
}

/* Tone average shift K = max(0, 7 - log2(LANES)), which also widens the loop shifts */
static int average_shift(void) {
  int shift = 7;
  for (int lanes = fd_lanes; lanes > 1 && shift > 0; lanes >>= 1) shift--;
  return shift;
}

static int bit_length(uint64_t value) {
  int length = 0;
  while (value != 0) {
    length++;
    value >>= 1;
  }
  return length;
}

void fd_tr_tone(fd_tr_state_t *state, const fd_tone_fb_t *tone) {
  int64_t v[8];
  int64_t r[8];
  uint64_t bits = 0;
  int shift;
  int length;
  int i;
  int64_t det_re;
  int64_t det_im;
  uint32_t phase;
  int64_t magnitude;
  uint32_t seq = tone->seq & (FD_SEQ_MOD - 1);

  if (!tone->valid) return;
  v[0] = tone->xx.re;
  v[1] = tone->xx.im;
  v[2] = tone->xy.re;
  v[3] = tone->xy.im;
  v[4] = tone->yx.re;
  v[5] = tone->yx.im;
  v[6] = tone->yy.re;
  v[7] = tone->yy.im;

  /* Average */
  for (i = 0; i < 8; i++) {
    state->tone_average[i] = state->tone_average[i] - fd_rshift(state->tone_average[i], average_shift()) + v[i];
    v[i] = state->tone_average[i];
  }

  /* Reduction */
  for (i = 0; i < 8; i++) bits |= (uint64_t)(v[i] >= 0 ? v[i] : -v[i] - 1);
  length = bit_length(bits);
  shift = length > 15 ? length - 15 : 0;
  for (i = 0; i < 8; i++) r[i] = fd_rshift(v[i], shift);

  /* Determinant r_xx r_yy - r_xy r_yx */
  det_re = (r[0] * r[6] - r[1] * r[7]) - (r[2] * r[4] - r[3] * r[5]);
  det_im = (r[0] * r[7] + r[1] * r[6]) - (r[2] * r[5] + r[3] * r[4]);

  /* Angle and unwrap */
  fd_cordic(fd_rshift(det_re, 10), fd_rshift(det_im, 10), 24, &phase, &magnitude);
  state->unwrapped =
      fd_wrap(state->unwrapped + fd_wrap((int64_t)phase - (int64_t)state->last_phase, 16), 32);
  state->last_phase = phase;
  if (getenv("FD_MODEL_TRACE"))
    printf("tr model tone seq %u shift %d det (%lld, %lld) phase %u U %lld\n", seq, shift, (long long)det_re,
           (long long)det_im, phase, (long long)state->unwrapped);
  state->tone_u[seq] = state->unwrapped;
  state->tone_valid[seq] = 1;
}

void fd_tr_centroid(fd_tr_state_t *state, const fd_centroid_fb_t *centroid) {
  uint32_t seq = centroid->seq & (FD_SEQ_MOD - 1);
  if (!centroid->valid) return;
  state->centroid[seq] = centroid->offset;
  if (getenv("FD_MODEL_TRACE")) printf("tr model centroid in seq %u offset %d\n", seq, centroid->offset);
  state->centroid_valid[seq] = 1;
}

/* Repacker emit of the oldest SPB samples, carrying the announced centering step */
static void emit(fd_tr_state_t *state, fd_tr_output_t *out, int insert) {
  int i;
  for (i = 0; i < fd_spb; i++) {
    out->block.x[i] = state->stream_x[i];
    out->block.y[i] = state->stream_y[i];
  }
  memmove(state->stream_x, state->stream_x + fd_spb, sizeof(fd_cplx_t) * (size_t)(state->held - fd_spb));
  memmove(state->stream_y, state->stream_y + fd_spb, sizeof(fd_cplx_t) * (size_t)(state->held - fd_spb));
  state->held -= fd_spb;
  out->tag.seq = state->seq_out;
  out->tag.commit = state->marker_pending && state->marker_position < fd_spb;
  out->tag.drop = state->drop_pending;
  out->insert = insert;
  memset(&out->centre, 0, sizeof(out->centre));
  out->centre.step = state->step_announced;
  if (state->step_announced == -1) {
    for (i = 0; i < 2; i++) {
      out->centre.x[i] = state->pair_x[i];
      out->centre.y[i] = state->pair_y[i];
    }
  }
  state->step_announced = 0;
  if (out->tag.commit) state->marker_pending = 0;
  if (state->marker_pending) state->marker_position -= fd_spb;
  state->drop_pending = 0;
  state->seq_out = (state->seq_out + 1) & (FD_SEQ_MOD - 1);
  state->blocks_out++;
  if (insert) state->inserts++;
}

/* Centering step of -1 after an emit: the next two samples go into the pair */
static void remove_symbol(fd_tr_state_t *state) {
  int i;
  for (i = 0; i < 2; i++) {
    state->pair_x[i] = state->stream_x[i];
    state->pair_y[i] = state->stream_y[i];
  }
  memmove(state->stream_x, state->stream_x + 2, sizeof(fd_cplx_t) * (size_t)(state->held - 2));
  memmove(state->stream_y, state->stream_y + 2, sizeof(fd_cplx_t) * (size_t)(state->held - 2));
  state->held -= 2;
  if (state->marker_pending) {
    if (state->marker_position < 2) {
      state->marker_position = 0;
      state->marker_moves++;
    } else {
      state->marker_position -= 2;
    }
  }
  state->step_announced = -1;
  state->step_pending = 0;
  state->centre_removals++;
}

/* Centering step of +1 after an emit: the last two samples of the emitted block stay at the head */
static void repeat_symbol(fd_tr_state_t *state, const fd_tr_output_t *out) {
  int i;
  memmove(state->stream_x + 2, state->stream_x, sizeof(fd_cplx_t) * (size_t)state->held);
  memmove(state->stream_y + 2, state->stream_y, sizeof(fd_cplx_t) * (size_t)state->held);
  for (i = 0; i < 2; i++) {
    state->stream_x[i] = out->block.x[fd_spb - 2 + i];
    state->stream_y[i] = out->block.y[fd_spb - 2 + i];
  }
  state->held += 2;
  if (state->marker_pending) state->marker_position += 2;
  state->step_announced = 1;
  state->step_pending = 0;
  state->centre_repeats++;
}

int fd_tr_idle(fd_tr_state_t *state, fd_tr_output_t *out) {
  state->overflow = 0;
  if (state->held >= fd_spb) {
    emit(state, out, 1);
    return 1;
  }
  return 0;
}

static void loop_update(fd_tr_state_t *state, uint32_t block_index) {
  uint64_t n = state->blocks_in;
  int64_t error_tone = 0;
  int32_t centroid = 0;
  int step = 0;
  int64_t error;
  uint32_t kp;
  uint32_t ki;

  if (n >= FD_DELAY_TONE) {
    uint32_t source = (uint32_t)((n - FD_DELAY_TONE) & (FD_SEQ_MOD - 1));
    if (!state->tone_valid[source]) fd_model_error("timing: tone of seq %u missing at block %llu", source,
                                                   (unsigned long long)n);
    error_tone = fd_wrap(state->tone_u[source] - state->reference_used[source], 16);
  }

  /* Centroid by output block count of block n - 16 */
  if (n >= FD_TR_CENTROID_LAG) {
    uint32_t lagged = (uint32_t)((n - FD_TR_CENTROID_LAG) & (FD_SEQ_MOD - 1));
    uint64_t completed = state->contributed[lagged] / (uint64_t)fd_spb - state->drops_at[lagged];
    uint32_t output_count = (uint32_t)(completed & (FD_SEQ_MOD - 1));
    if (!state->warm && output_count >= 64 && output_count <= 127) state->warm = 1;
    if (state->warm && state->cfg.centroid_enable) {
      uint32_t source = (output_count - FD_DELAY_CENTROID) & (FD_SEQ_MOD - 1);
      if (!state->centroid_valid[source])
        fd_model_error("timing: centroid of seq %u missing at block %llu", source, (unsigned long long)n);
      centroid = state->centroid[source];
      if (getenv("FD_MODEL_TRACE"))
        printf("tr model centroid use n %llu o %u seq %u offset %d\n", (unsigned long long)n, output_count,
               source, state->centroid[source]);
    }
  }

  /* Whole-symbol centering step, then the hold count */
  /* The threshold is 15 for a step in the direction of the last one and 24 otherwise */
  if (state->cfg.centroid_enable && state->cfg.loop_enable && state->warm && state->hold == 0) {
    if (centroid >= (state->last_step == -1 ? FD_TR_CENTRE_ONWARD : FD_TR_CENTRE_FIRST)) step = -1;
    if (centroid <= -(state->last_step == 1 ? FD_TR_CENTRE_ONWARD : FD_TR_CENTRE_FIRST)) step = 1;
  }
  if (step != 0) state->last_step = step;
  if (step != 0)
    state->hold = 511;
  else if (state->hold > 0)
    state->hold--;
  state->step = step;
  if (step > 0) state->centre_steps_up++;
  if (step < 0) state->centre_steps_down++;

  error = error_tone;
  kp = (state->cfg.track ? state->cfg.kp_shift_trk : state->cfg.kp_shift_acq) + (uint32_t)average_shift();
  ki = (state->cfg.track ? state->cfg.ki_shift_trk : state->cfg.ki_shift_acq) + 2u * (uint32_t)average_shift();
  if (state->cfg.loop_enable) {
    int64_t integrator_previous = state->integrator;
    state->integrator = fd_sat(state->integrator + fd_rshift(error * 256, (int)ki), 24);
    state->accumulator = fd_wrap(state->accumulator + fd_rshift(integrator_previous, 8) +
                                     fd_sat(fd_rshift(error, (int)kp), 16) + (int64_t)step * (1 << 17),
                                 32);
  } else {
    state->integrator = 0;
  }
  state->reference_used[block_index] = fd_wrap(state->accumulator, 16);
  if (getenv("FD_MODEL_TRACE"))
    printf("tr model n %llu e_t %lld step %d H %d I %lld A %lld warm %d\n", (unsigned long long)n,
           (long long)error_tone, step, state->hold, (long long)state->integrator,
           (long long)state->accumulator, state->warm);
}

int fd_tr_block(fd_tr_state_t *state, const fd_tr_cfg_t *active_cfg, const fd_sample_block_t *in,
                const fd_tag_t *in_tag, fd_tr_output_t *out) {
  static fd_cplx_t window_x[FD_SPB_MAX + FD_TR_HISTORY];
  static fd_cplx_t window_y[FD_SPB_MAX + FD_TR_HISTORY];
  uint32_t block_index = (uint32_t)(state->blocks_in & (FD_SEQ_MOD - 1));
  uint64_t bits;
  int64_t whole;
  int sample_step;
  int mu;
  int delta;
  int first;
  int count;
  int i;
  int emitted = 0;

  state->overflow = 0;
  if (in_tag->commit) state->cfg = *active_cfg;
  loop_update(state, block_index);

  /* Accumulator fields, N is A[31:17] */
  bits = (uint64_t)state->accumulator & 0xFFFFFFFFu;
  whole = (int64_t)((bits >> 17) & 0x7FFF);
  sample_step = (int)((bits >> 16) & 1);
  mu = (int)((bits >> 8) & 0xFF);
  delta = (int)fd_wrap(whole - state->whole_symbols - state->step, 15);
  if (delta < -1 || delta > 1) fd_model_error("timing: symbol step %d", delta);
  state->whole_symbols = whole;
  if (delta > 0) state->symbol_steps_up++;
  if (delta < 0) state->symbol_steps_down++;

  /* Interpolator over the previous six samples and the block */
  for (i = 0; i < FD_TR_HISTORY; i++) {
    window_x[i] = state->history_x[i];
    window_y[i] = state->history_y[i];
  }
  for (i = 0; i < fd_spb; i++) {
    window_x[FD_TR_HISTORY + i] = in->x[i];
    window_y[FD_TR_HISTORY + i] = in->y[i];
  }
  first = delta > 0 ? -2 : (delta < 0 ? 2 : 0);
  count = fd_spb - first;

  /* Repacker append, the marker sits at the first contributed sample */
  if (in_tag->commit) {
    if (state->marker_pending) fd_model_error("timing: marked block while a marker is pending");
    state->marker_pending = 1;
    state->marker_position = state->held;
  }
  if (state->step != 0) {
    if (state->step_pending != 0) fd_model_error("timing: centering step while one is pending");
    state->step_pending = state->step;
  }
  for (i = first; i < fd_spb; i++) {
    int64_t sum[4] = {0, 0, 0, 0};
    int j;
    for (j = 0; j < 4; j++) {
      int index = FD_TR_HISTORY + i - sample_step - j;
      int64_t tap = fd_tr_farrow(j, mu);
      sum[0] += tap * window_x[index].re;
      sum[1] += tap * window_x[index].im;
      sum[2] += tap * window_y[index].re;
      sum[3] += tap * window_y[index].im;
    }
    state->stream_x[state->held].re = (int32_t)fd_sat(fd_round(sum[0], 14), FD_DATA_W);
    state->stream_x[state->held].im = (int32_t)fd_sat(fd_round(sum[1], 14), FD_DATA_W);
    state->stream_y[state->held].re = (int32_t)fd_sat(fd_round(sum[2], 14), FD_DATA_W);
    state->stream_y[state->held].im = (int32_t)fd_sat(fd_round(sum[3], 14), FD_DATA_W);
    state->held++;
  }
  state->samples_contributed += (uint64_t)count;
  state->positions += (uint64_t)(count + 2 * state->step);
  for (i = 0; i < FD_TR_HISTORY; i++) {
    state->history_x[i] = in->x[fd_spb - FD_TR_HISTORY + i];
    state->history_y[i] = in->y[fd_spb - FD_TR_HISTORY + i];
  }

  /* Emit, or skip when short. A removal with exactly one block held keeps it back a cycle, and a
   * repeat waits while it would reach two blocks held. */
  if (state->held >= fd_spb && state->step_pending == -1 && state->held == fd_spb) {
    state->centre_held++;
  } else if (state->held >= fd_spb) {
    int held_before = state->held;
    emit(state, out, 0);
    emitted = 1;
    if (state->step_pending == -1) {
      remove_symbol(state);
    } else if (state->step_pending == 1) {
      if (held_before <= 3 * fd_spb - 4)
        repeat_symbol(state, out);
      else
        state->centre_waits++;
    }
  } else {
    state->skips++;
  }

  /* Drop at two blocks held */
  if (state->held == 2 * fd_spb) {
    memmove(state->stream_x, state->stream_x + fd_spb, sizeof(fd_cplx_t) * (size_t)fd_spb);
    memmove(state->stream_y, state->stream_y + fd_spb, sizeof(fd_cplx_t) * (size_t)fd_spb);
    state->held = fd_spb;
    if (state->marker_pending) {
      if (state->marker_position < fd_spb) {
        state->marker_position = 0;
        state->marker_moves++;
      } else {
        state->marker_position -= fd_spb;
      }
    }
    state->drop_pending = 1;
    state->drops++;
    state->overflow = 1;
  }
  if (state->held > 2 * fd_spb - 2 || (state->held & 1)) fd_model_error("timing: repacker holds %d", state->held);

  /* P and D of this block for the centroid mapping */
  state->contributed[block_index] = state->positions;
  state->drops_at[block_index] = state->drops;
  state->blocks_in++;
  state->status.clock_offset = (int32_t)state->integrator;
  return emitted;
}
