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

static int64_t sat32(int64_t x) { return fd_sat(x, 32); }

#define SEARCH_COARSE_ANGLES 4
#define SEARCH_FINE_ANGLES 32
#define SEARCH_COLUMNS 8

/* Eight trial-and-angle columns per pass: two coarse trials, or a quarter of a fine trial */
int fd_freq_search_blocks(void) {
  int coarse_per_pass = SEARCH_COLUMNS / SEARCH_COARSE_ANGLES;
  int passes = (FD_SEARCH_COARSE_TRIALS + coarse_per_pass - 1) / coarse_per_pass +
               FD_SEARCH_FINE_TRIALS * SEARCH_FINE_ANGLES / SEARCH_COLUMNS;
  return FD_SEARCH_SYMBOLS / fd_lanes + passes * 512 / fd_lanes + 64;
}

/* Search grid of a capture: the fixed QPSK points, or the odd multiples of a unit taken from
 * the capture's component magnitudes for 16QAM (A >> 9) and 64QAM (A >> 10) */
typedef struct {
  int levels;
  int32_t unit;
} search_grid_t;

static search_grid_t search_grid(const fd_cplx_t *capture, uint32_t format) {
  search_grid_t grid = {1, FD_UNIT_QPSK};
  int32_t magnitudes = 0;
  for (int n = 0; n < FD_SEARCH_SYMBOLS; n++)
    magnitudes += (capture[n].re < 0 ? -capture[n].re : capture[n].re) +
                  (capture[n].im < 0 ? -capture[n].im : capture[n].im);
  if (format == FD_FMT_16QAM) {
    grid.levels = 2;
    grid.unit = magnitudes >> 9;
  } else if (format == FD_FMT_64QAM) {
    grid.levels = 4;
    grid.unit = magnitudes >> 10;
  }
  return grid;
}

/* |component| less its nearest grid point: level k holds a >= 2 k unit */
static int64_t grid_error(int64_t component, const search_grid_t *grid) {
  int64_t magnitude = component < 0 ? -component : component;
  int level = 0;
  for (int k = 1; k < grid->levels; k++)
    if (magnitude >= 2 * k * (int64_t)grid->unit) level = k;
  return magnitude - (2 * level + 1) * (int64_t)grid->unit;
}

/* Least pass sum over test angles spaced 2^14 / angles apart */
static uint32_t trial_metric(const fd_cplx_t *capture, const search_grid_t *grid, int32_t word,
                             int angles) {
  uint32_t spacing = 16384u / (uint32_t)angles;
  uint32_t best = 0;
  for (int b = 0; b < angles; b++) {
    uint32_t sum = 0;
    for (int n = 0; n < FD_SEARCH_SYMBOLS; n++) {
      uint32_t ramp = ((uint32_t)n * (uint32_t)word) >> 16;
      uint32_t angle = (ramp + spacing * (uint32_t)b) & 0xFFFFu;
      int32_t c;
      int32_t s;
      int64_t re;
      int64_t im;
      fd_trig(angle, &c, &s);
      re = fd_sat(fd_round((int64_t)capture[n].re * c + (int64_t)capture[n].im * s, 12), 12);
      im = fd_sat(fd_round((int64_t)capture[n].im * c - (int64_t)capture[n].re * s, 12), 12);
      re = grid_error(re, grid);
      im = grid_error(im, grid);
      sum += (uint32_t)(re * re + im * im);
    }
    if (b == 0 || sum < best) best = sum;
  }
  return best;
}

/* Metric of a coarse trial */
uint32_t fd_freq_search_metric(const fd_cplx_t *capture, int32_t word, uint32_t format) {
  search_grid_t grid = search_grid(capture, format);
  return trial_metric(capture, &grid, word, SEARCH_COARSE_ANGLES);
}

int32_t fd_freq_search(const fd_cplx_t *capture, uint32_t coarse, uint32_t fine, uint32_t format,
                       int32_t *coarse_word) {
  search_grid_t grid = search_grid(capture, format);
  int32_t centre = 0;
  int32_t result = 0;
  uint32_t best = 0;

  /* coarse trials, the earlier wins a tie */
  for (int i = 0; i < FD_SEARCH_COARSE_TRIALS; i++) {
    int32_t word = (int32_t)((int64_t)(i - 89) * (int64_t)coarse);
    uint32_t metric = trial_metric(capture, &grid, word, SEARCH_COARSE_ANGLES);
    if (i == 0 || metric < best) {
      best = metric;
      centre = word;
    }
  }

  /* fine trials around the winner */
  for (int j = 0; j < FD_SEARCH_FINE_TRIALS; j++) {
    int32_t word = (int32_t)((int64_t)centre + (int64_t)(j - 5) * (int64_t)fine);
    uint32_t metric = trial_metric(capture, &grid, word, SEARCH_FINE_ANGLES);
    if (j == 0 || metric < best) {
      best = metric;
      result = word;
    }
  }
  if (coarse_word != NULL) *coarse_word = centre;
  return result;
}

void fd_freq_block(fd_freq_state_t *state, const fd_symbol_block_t *in, const fd_tag_t *tag,
                   const fd_foe_cfg_t *active, fd_symbol_block_t *out, fd_nco_tag_t *nco) {
  int slot = (int)(tag->seq & (uint32_t)(state->fb_depth - 1));
  int64_t error = 0;
  int landing = 0;
  int started = 0;
  uint32_t word;
  uint32_t start;

  /* copy load, with a landed result that control has not copied yet in place of the base */
  if (tag->commit) {
    state->cfg = *active;
    if (state->result_pending) {
      state->cfg.freq_base = state->landed_result;
      state->pending_loads++;
    }
  }

  /* the search result on its landing block */
  if (state->search_running) {
    state->search_block++;
    if (state->search_block == fd_freq_search_blocks()) {
      landing = 1;
      state->search_running = 0;
      state->cfg.freq_base = state->search_result;
      state->landed_result = state->search_result;
      state->result_pending = 1;
      state->search_landings++;
    }
  }

  /* search start and capture. A search still running is abandoned and never lands. */
  if (tag->commit && state->cfg.search_start) {
    started = 1;
    state->search_running = 1;
    state->search_block = 0;
    state->search_coarse = state->cfg.search_coarse & 0xFFFFFFu;
    state->search_fine = state->cfg.search_fine & 0xFFFFFFu;
    state->search_format = state->cfg.format;
    state->search_starts++;
  }
  if (state->search_running && state->search_block * fd_lanes < FD_SEARCH_SYMBOLS) {
    for (int k = 0; k < fd_lanes; k++) state->search_capture[state->search_block * fd_lanes + k] = in->x[k];
    if ((state->search_block + 1) * fd_lanes >= FD_SEARCH_SYMBOLS)
      state->search_result = fd_freq_search(state->search_capture, state->search_coarse,
                                            state->search_fine, state->search_format,
                                            &state->search_coarse_word);
  }

  /* applied error */
  if (state->fb_pending[slot] && state->fb_seq[slot] == tag->seq) error = state->fb_error[slot];
  state->fb_pending[slot] = 0;

  /* integrator, word and phases */
  if (landing || !state->cfg.track_enable)
    state->integrator = 0;
  else
    state->integrator = (uint32_t)sat32((int64_t)(int32_t)state->integrator +
                                        fd_round(error, (int)state->cfg.ki_shift));
  word = (uint32_t)sat32((int64_t)state->cfg.freq_base + (int64_t)(int32_t)state->integrator);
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
  state->status.search_started = started;
  state->status.search_done = landing;
  state->status.freq = word;
}

/* Control's copy event: the copy is visible from this cycle on, with or without a block, and
 * the pending result clears whatever value the copy holds */
void fd_freq_copy_seen(fd_freq_state_t *state) { state->result_pending = 0; }

uint64_t fd_foe_status_pack(const fd_foe_status_t *status) {
  return ((uint64_t)(status->search_started != 0) << (FD_NCO_W + 1)) |
         ((uint64_t)(status->search_done != 0) << FD_NCO_W) | (uint64_t)status->freq;
}
