/* Frequency offset estimator, one call per valid block */
#include "fd_model_units_b.h"

#include <string.h>

static int freq_fb_depth(void) {
  int depth = 1;
  while (depth < fd_delay_freq() + 1) depth *= 2;
  return depth;
}

void fd_freq_reset(fd_freq_state_t *state, const fd_foe_cfg_t *active) {
  memset(state, 0, sizeof(*state));
  state->cfg = *active;
  state->fb_depth = freq_fb_depth();
  if (state->fb_depth > FD_FREQ_FB_DEPTH_MAX) fd_model_error("freq buffer depth %d", state->fb_depth);
}

void fd_freq_feedback(fd_freq_state_t *state, const fd_freq_fb_t *feedback) {
  uint32_t target;
  int slot;
  if (!feedback->valid) return;
  target = fd_seq_add(feedback->seq, fd_delay_freq());
  slot = (int)(target & (uint32_t)(state->fb_depth - 1));
  state->fb_pending[slot] = 1;
  state->fb_seq[slot] = target;
  state->fb_error[slot] = (int32_t)fd_wrap(feedback->error, 24);
}

void fd_freq_block(fd_freq_state_t *state, const fd_symbol_block_t *in, const fd_tag_t *tag,
                   const fd_foe_cfg_t *active, fd_symbol_block_t *out, fd_nco_tag_t *nco) {
  int slot = (int)(tag->seq & (uint32_t)(state->fb_depth - 1));
  int64_t error = 0;
  uint32_t word;
  uint32_t start;

  /* copy load and applied error */
  if (tag->commit) state->cfg = *active;
  if (state->fb_pending[slot] && state->fb_seq[slot] == tag->seq) error = state->fb_error[slot];
  state->fb_pending[slot] = 0;

  /* integrator, word and phases */
  if (state->cfg.track_enable)
    state->integrator =
        (uint32_t)fd_wrap((int64_t)(int32_t)state->integrator + fd_round(error, (int)state->cfg.ki_shift), 32);
  else
    state->integrator = 0;
  word = (uint32_t)state->cfg.freq_base + state->integrator;
  start = state->accumulator;
  state->accumulator = start + (uint32_t)fd_lanes * word;

  for (int k = 0; k < fd_lanes; k++) {
    uint32_t phase = (start + (uint32_t)k * word) >> 16;
    int32_t c;
    int32_t s;
    fd_trig(phase, &c, &s);
    for (int p = 0; p < 2; p++) {
      const fd_cplx_t *z = p == 0 ? &in->x[k] : &in->y[k];
      fd_cplx_t *o = p == 0 ? &out->x[k] : &out->y[k];
      o->re = (int32_t)fd_sat(fd_round((int64_t)z->re * c + (int64_t)z->im * s, 12), 12);
      o->im = (int32_t)fd_sat(fd_round((int64_t)z->im * c - (int64_t)z->re * s, 12), 12);
    }
  }

  nco->phase = start >> 16;
  nco->freq = word;
  state->status.search_done = 0;
  state->status.freq = word;
}

uint64_t fd_foe_status_pack(const fd_foe_status_t *status) {
  return ((uint64_t)(status->search_done != 0) << FD_NCO_W) | (uint64_t)status->freq;
}
