/* Equalizer model */
#include "fd_model_equalizer.h"

#include <string.h>

static const int64_t rings_16qam[3] = {104882, 524410, 943938};
static const int64_t thresholds_16qam[2] = {314646, 734174};
static const int64_t rings_64qam[9] = {25088, 125440, 225792, 326144, 426496,
                                       627200, 727552, 928256, 1229312};
static const int64_t thresholds_64qam[8] = {75264, 175616, 275968, 376320,
                                            526848, 677376, 827904, 1078784};

int32_t fd_eq_dispersion_constant(uint32_t format) {
  if (format == FD_FMT_16QAM) return 692221;
  if (format == FD_FMT_64QAM) return 727552;
  return 524288;
}

int32_t fd_eq_ring(uint32_t format, int64_t power, int64_t average) {
  const int64_t *rings;
  const int64_t *thresholds;
  int count;
  int i;
  if (format == FD_FMT_16QAM) {
    rings = rings_16qam;
    thresholds = thresholds_16qam;
    count = 3;
  } else if (format == FD_FMT_64QAM) {
    rings = rings_64qam;
    thresholds = thresholds_64qam;
    count = 9;
  } else {
    return 524288;
  }
  for (i = 0; i < count - 1; i++)
    if (power <= fd_rshift(thresholds[i] * average, 19)) return (int32_t)rings[i];
  return (int32_t)rings[count - 1];
}

/* Initial low-pass of the XX and YY filters, coefficient units (1.0 is 2^14) */
static const int64_t initial_shape[FD_EQ_TAPS] = {-319, -318, 715, 392, -1555, -442, 5280, 8878,
                                                  5280, -442, -1555, 392, 715,  -318, -319};

static void initial_taps(fd_eq_state_t *state) {
  memset(state->taps, 0, sizeof(state->taps));
  for (int j = 0; j < FD_EQ_TAPS; j++) {
    state->taps[FD_EQ_XX][j].re = initial_shape[j] * 256;
    state->taps[FD_EQ_YY][j].re = initial_shape[j] * 256;
  }
}

void fd_eq_reset(fd_eq_state_t *state, const fd_eq_cfg_t *active_cfg) {
  uint32_t short_steps = state->short_steps;
  uint32_t long_steps = state->long_steps;
  uint32_t errors_ignored = state->errors_ignored;
  uint32_t guard_triggers = state->guard_triggers;
  uint32_t reloads = state->reloads;
  uint32_t commands = state->commands;
  uint32_t centre_steps = state->centre_steps;
  uint32_t steps_discarded = state->steps_discarded;
  uint32_t reloads_moved = state->reloads_moved;
  uint32_t long_discarded = state->long_discarded;
  uint32_t x_row_shifts = state->x_row_shifts;
  int s;
  memset(state, 0, sizeof(*state));
  state->long_discarded = long_discarded;
  state->x_row_shifts = x_row_shifts;
  state->power_average[0] = FD_EQ_POWER_NOMINAL;
  state->power_average[1] = FD_EQ_POWER_NOMINAL;
  for (s = 0; s < FD_SEQ_MOD; s++) {
    state->power_at[s][0] = FD_EQ_POWER_NOMINAL;
    state->power_at[s][1] = FD_EQ_POWER_NOMINAL;
    state->main_tap_at[s][0] = FD_EQ_CENTRE;
    state->main_tap_at[s][1] = FD_EQ_CENTRE;
  }
  state->centre_steps = centre_steps;
  state->steps_discarded = steps_discarded;
  state->reloads_moved = reloads_moved;
  state->guard_triggers = guard_triggers;
  state->reloads = reloads;
  state->commands = commands;
  /* The step counters span resets, they only feed the testbench's summary */
  state->short_steps = short_steps;
  state->long_steps = long_steps;
  state->errors_ignored = errors_ignored;
  state->cfg = *active_cfg;
  initial_taps(state);
}

static int64_t coefficient(int64_t accumulator) { return fd_rshift(accumulator, 8); }

/* Energy centroid over the filters of one or both rows, D = 0 reported through zero_energy */
static int32_t centroid_of(const fd_eq_state_t *state, int first_filter, int filters, int *zero_energy) {
  int64_t energy_sum = 0;
  int64_t moment = 0;
  int64_t magnitude;
  int64_t quotient;
  int f;
  int j;
  for (j = 0; j < FD_EQ_TAPS; j++) {
    int64_t energy = 0;
    for (f = first_filter; f < first_filter + filters; f++) {
      int64_t re = coefficient(state->taps[f][j].re);
      int64_t im = coefficient(state->taps[f][j].im);
      energy += re * re + im * im;
    }
    energy_sum += energy;
    moment += (j - FD_EQ_CENTRE) * energy;
  }
  *zero_energy = energy_sum == 0;
  if (energy_sum == 0) return 0;
  magnitude = moment < 0 ? -moment : moment;
  quotient = (16 * magnitude) / energy_sum;
  return (int32_t)(moment < 0 ? -quotient : quotient);
}

/* X row alone, for the mirror index of a reload */
static int32_t centroid_raw(const fd_eq_state_t *state, int *zero_energy) {
  return centroid_of(state, FD_EQ_XX, 2, zero_energy);
}

/* Main tap of one row, the first of the largest tap energies */
static int main_tap_of(const fd_eq_state_t *state, int first_filter) {
  int64_t best = -1;
  int main_tap = 0;
  for (int j = 0; j < FD_EQ_TAPS; j++) {
    int64_t energy = 0;
    for (int f = first_filter; f < first_filter + 2; f++) {
      int64_t re = coefficient(state->taps[f][j].re);
      int64_t im = coefficient(state->taps[f][j].im);
      energy += re * re + im * im;
    }
    if (energy > best) {
      best = energy;
      main_tap = j;
    }
  }
  return main_tap;
}

/* Main lobe of one row: the main tap and its two neighbours. Sets *empty when the row has no energy. */
static int32_t main_lobe_of(const fd_eq_state_t *state, int first_filter, int filters, int *empty) {
  int64_t energy[FD_EQ_TAPS];
  int64_t low;
  int64_t centre;
  int64_t high;
  int64_t difference;
  int64_t fraction;
  int main_tap = 0;
  int f;
  int j;
  for (j = 0; j < FD_EQ_TAPS; j++) {
    energy[j] = 0;
    for (f = first_filter; f < first_filter + filters; f++) {
      int64_t re = coefficient(state->taps[f][j].re);
      int64_t im = coefficient(state->taps[f][j].im);
      energy[j] += re * re + im * im;
    }
    if (energy[j] > energy[main_tap]) main_tap = j;
  }
  *empty = energy[main_tap] == 0;
  if (*empty) return 0;
  low = main_tap > 0 ? energy[main_tap - 1] : 0;
  centre = energy[main_tap];
  high = main_tap < FD_EQ_TAPS - 1 ? energy[main_tap + 1] : 0;
  difference = high - low;
  fraction = (16 * (difference < 0 ? -difference : difference)) / (low + centre + high);
  if (difference < 0) fraction = -fraction;
  return (int32_t)(16 * (main_tap - FD_EQ_CENTRE) + fraction);
}

/* Midpoint of the two rows' main lobes for timing recovery, or the lobe of the one row with energy */
static int32_t main_lobe(const fd_eq_state_t *state) {
  int empty_x;
  int empty_y;
  int32_t lobe_x = main_lobe_of(state, FD_EQ_XX, 2, &empty_x);
  int32_t lobe_y = main_lobe_of(state, FD_EQ_YX, 2, &empty_y);
  if (empty_x) return lobe_y;
  if (empty_y) return lobe_x;
  return (int32_t)fd_rshift(lobe_x + lobe_y, 1);
}

int32_t fd_eq_centroid(const fd_eq_state_t *state) {
  return state->cfg.center_enable ? main_lobe(state) : 0;
}

static void apply_step(fd_eq_state_t *state, const fd_eq_gradient_t *gradient, uint32_t shift) {
  int f;
  int j;
  for (f = 0; f < FD_EQ_FILTERS; f++)
    for (j = 0; j < FD_EQ_TAPS; j++) {
      state->taps[f][j].re += fd_round(256 * gradient->gradient[f][j].re, (int)shift);
      state->taps[f][j].im += fd_round(256 * gradient->gradient[f][j].im, (int)shift);
    }
}

/* Last centering step carried by one of the blocks seq - count + 1 ... seq, 0 if none */
static int last_step_within(const fd_eq_state_t *state, uint32_t seq, int count) {
  int k;
  for (k = 0; k < count; k++)
    if (state->step_at[fd_seq_add(seq, -k)] != 0) return state->step_at[fd_seq_add(seq, -k)];
  return 0;
}

static int any_not_dd_within(const fd_eq_state_t *state, uint32_t seq, int count) {
  int k;
  for (k = 0; k < count; k++)
    if (!state->dd_at[fd_seq_add(seq, -k)]) return 1;
  return 0;
}

static int any_step_within(const fd_eq_state_t *state, uint32_t seq, int count) {
  int k;
  for (k = 0; k < count; k++)
    if (state->step_at[fd_seq_add(seq, -k)] != 0) return 1;
  return 0;
}

static void adapt(fd_eq_state_t *state, uint32_t seq) {
  fd_eq_gradient_t *short_gradient = &state->short_queue[fd_seq_add(seq, -FD_DELAY_EQ_SHORT)];
  fd_eq_gradient_t *long_gradient = &state->long_queue[fd_seq_add(seq, -fd_delay_eq_long())];
  int f;
  int j;

  /* A gradient formed before a centering step belongs to the taps before the move */
  if (short_gradient->valid && any_step_within(state, seq, FD_DELAY_EQ_SHORT)) {
    short_gradient->valid = 0;
    state->steps_discarded++;
  }
  if (long_gradient->valid && any_step_within(state, seq, fd_delay_eq_long())) {
    long_gradient->valid = 0;
    state->steps_discarded++;
  }

  /* A DD gradient needs its whole delay in DD (DR-13) */
  if (long_gradient->valid && any_not_dd_within(state, seq, fd_delay_eq_long())) {
    long_gradient->valid = 0;
    state->long_discarded++;
  }
  if (short_gradient->valid && long_gradient->valid)
    fd_model_error("equalizer: short and long steps on block seq %u", seq);
  if (!state->cfg.freeze) {
    if (short_gradient->valid) {
      uint32_t shift = short_gradient->mode == FD_EQ_RDE ? state->cfg.mu_shift_rde
                                                        : state->cfg.mu_shift_cma;
      apply_step(state, short_gradient, shift);
      state->short_steps++;
    }
    if (long_gradient->valid) {
      apply_step(state, long_gradient, state->cfg.mu_shift_dd);
      state->long_steps++;
    }
    for (f = 0; f < FD_EQ_FILTERS; f++)
      for (j = 0; j < FD_EQ_TAPS; j++) {
        state->taps[f][j].re = fd_sat(state->taps[f][j].re, FD_EQ_ACC_W);
        state->taps[f][j].im = fd_sat(state->taps[f][j].im, FD_EQ_ACC_W);
      }
  }
  short_gradient->valid = 0;
  long_gradient->valid = 0;
}

/* Steps due on a block that takes commands are lost */
static void discard_steps(fd_eq_state_t *state, uint32_t seq) {
  state->short_queue[fd_seq_add(seq, -FD_DELAY_EQ_SHORT)].valid = 0;
  state->long_queue[fd_seq_add(seq, -fd_delay_eq_long())].valid = 0;
}

/* A Y-row shift moves the Y row by 2s taps, or the X row by -2s when the Y row's main tap would leave
 * the filter and the X row's stays in it. The main taps are those of the block
 * DELAY_EQ_SHORT earlier, moved with the last centering step since, and follow the block's own
 * initialization and row exchange. */
static int y_shift_moves_x(const fd_eq_state_t *state, uint32_t seq, int32_t shift) {
  uint32_t source = fd_seq_add(seq, -FD_DELAY_EQ_SHORT);
  int moved = last_step_within(state, seq, FD_DELAY_EQ_SHORT);
  int main_x = state->main_tap_at[source][0] + 2 * moved;
  int main_y = state->main_tap_at[source][1] + 2 * moved;
  int landing_x;
  int landing_y;
  if (state->cfg.tap_init) {
    main_x = FD_EQ_CENTRE;
    main_y = FD_EQ_CENTRE;
  } else if (state->cfg.row_exchange) {
    int swap = main_x;
    main_x = main_y;
    main_y = swap;
  }
  landing_x = main_x - 2 * shift;
  landing_y = main_y + 2 * shift;
  return (landing_y < 0 || landing_y >= FD_EQ_TAPS) && landing_x >= 0 && landing_x < FD_EQ_TAPS;
}

static void y_shift(fd_eq_state_t *state, int32_t shift, int moves_x) {
  fd_cplx64_t row[2][FD_EQ_TAPS];
  int first = moves_x ? FD_EQ_XX : FD_EQ_YX;
  int move = moves_x ? -shift : shift;
  int f;
  int j;
  memcpy(row, state->taps[first], sizeof(row));
  for (f = 0; f < 2; f++)
    for (j = 0; j < FD_EQ_TAPS; j++) {
      int source = j - 2 * move;
      fd_cplx64_t zero = {0, 0};
      state->taps[first + f][j] = (source >= 0 && source < FD_EQ_TAPS) ? row[f][source] : zero;
    }
}

/* Every tap of the four filters moves by 2 step places, tap j takes the old tap j - 2 step */
static void centre_move(fd_eq_state_t *state, int step) {
  fd_cplx64_t old[FD_EQ_FILTERS][FD_EQ_TAPS];
  int f;
  int j;
  memcpy(old, state->taps, sizeof(old));
  for (f = 0; f < FD_EQ_FILTERS; f++)
    for (j = 0; j < FD_EQ_TAPS; j++) {
      int source = j - 2 * step;
      fd_cplx64_t zero = {0, 0};
      state->taps[f][j] = (source >= 0 && source < FD_EQ_TAPS) ? old[f][source] : zero;
    }
}

/* Y row reloaded as the conjugate time-reversed orthogonal of the X row about the mirror index */
static void reload(fd_eq_state_t *state, int mirror) {
  int j;
  for (j = 0; j < FD_EQ_TAPS; j++) {
    int source = mirror - j;
    if (source >= 0 && source < FD_EQ_TAPS) {
      state->taps[FD_EQ_YX][j].re = fd_sat(-state->taps[FD_EQ_XY][source].re, FD_EQ_ACC_W);
      state->taps[FD_EQ_YX][j].im = state->taps[FD_EQ_XY][source].im;
      state->taps[FD_EQ_YY][j].re = state->taps[FD_EQ_XX][source].re;
      state->taps[FD_EQ_YY][j].im = fd_sat(-state->taps[FD_EQ_XX][source].im, FD_EQ_ACC_W);
    } else {
      state->taps[FD_EQ_YX][j].re = 0;
      state->taps[FD_EQ_YX][j].im = 0;
      state->taps[FD_EQ_YY][j].re = 0;
      state->taps[FD_EQ_YY][j].im = 0;
    }
  }
}

static void row_exchange(fd_eq_state_t *state) {
  fd_cplx64_t row[2][FD_EQ_TAPS];
  memcpy(row, state->taps[FD_EQ_XX], sizeof(row));
  memcpy(state->taps[FD_EQ_XX], state->taps[FD_EQ_YX], sizeof(row));
  memcpy(state->taps[FD_EQ_YX], row, sizeof(row));
}

/* Gradient of the four filters from the errors and reduced windows of one block */
static void gradient_form(const fd_cplx_t *error_x, const fd_cplx_t *error_y,
                          const fd_eq_delay_entry_t *windows, fd_eq_gradient_t *gradient) {
  int f;
  int j;
  for (f = 0; f < FD_EQ_FILTERS; f++) {
    const fd_cplx_t *error = f < 2 ? error_x : error_y;
    const int8_t *r_re = (f & 1) ? windows->ry_re : windows->rx_re;
    const int8_t *r_im = (f & 1) ? windows->ry_im : windows->rx_im;
    for (j = 0; j < FD_EQ_TAPS; j++) {
      int64_t sum_re = 0;
      int64_t sum_im = 0;
      int k;
      for (k = 0; k < fd_lanes; k++) {
        int64_t e_re = error[k].re;
        int64_t e_im = error[k].im;
        int64_t x_re = r_re[2 * k + j];
        int64_t x_im = r_im[2 * k + j];
        sum_re += e_re * x_re + e_im * x_im;
        sum_im += e_im * x_re - e_re * x_im;
      }
      gradient->gradient[f][j].re = fd_sat(fd_round(sum_re, fd_lane_w), FD_EQ_GRADIENT_W);
      gradient->gradient[f][j].im = fd_sat(fd_round(sum_im, fd_lane_w), FD_EQ_GRADIENT_W);
    }
  }
}

static fd_cplx_t blind_error(fd_cplx_t z, uint32_t mode, uint32_t format, int64_t average) {
  int64_t power = (int64_t)z.re * z.re + (int64_t)z.im * z.im;
  int64_t radius =
      mode == FD_EQ_RDE ? fd_eq_ring(format, power, average) : fd_eq_dispersion_constant(format);
  int64_t difference = radius - power;
  fd_cplx_t e;
  e.re = (int32_t)fd_sat(fd_round(z.re * difference, 19), FD_EQ_ERROR_W);
  e.im = (int32_t)fd_sat(fd_round(z.im * difference, 19), FD_EQ_ERROR_W);
  return e;
}

/* Singularity guard on the reduced outputs, every whole-symbol lag */
static void guard(fd_eq_state_t *state, const fd_symbol_block_t *out, uint32_t seq) {
  static fd_cplx_t gx[FD_LANES_MAX + FD_EQ_GUARD_HISTORY];
  static fd_cplx_t gy[FD_LANES_MAX + FD_EQ_GUARD_HISTORY];
  int64_t power_x = 0;
  int64_t power_y = 0;
  int hit = 0;
  int lag;
  int k;
  int i;

  for (i = 0; i < FD_EQ_GUARD_HISTORY; i++) {
    gx[i] = state->guard_x[i];
    gy[i] = state->guard_y[i];
  }
  for (k = 0; k < fd_lanes; k++) {
    gx[FD_EQ_GUARD_HISTORY + k].re = (int32_t)fd_sat(fd_round(out->x[k].re, 4), FD_EQ_REDUCED_W);
    gx[FD_EQ_GUARD_HISTORY + k].im = (int32_t)fd_sat(fd_round(out->x[k].im, 4), FD_EQ_REDUCED_W);
    gy[FD_EQ_GUARD_HISTORY + k].re = (int32_t)fd_sat(fd_round(out->y[k].re, 4), FD_EQ_REDUCED_W);
    gy[FD_EQ_GUARD_HISTORY + k].im = (int32_t)fd_sat(fd_round(out->y[k].im, 4), FD_EQ_REDUCED_W);
  }
  for (k = 0; k < fd_lanes; k++) {
    const fd_cplx_t *x = &gx[k + FD_EQ_GUARD_LAG];
    const fd_cplx_t *y = &gy[k + FD_EQ_GUARD_LAG];
    power_x += (int64_t)x->re * x->re + (int64_t)x->im * x->im;
    power_y += (int64_t)y->re * y->re + (int64_t)y->im * y->im;
  }
  for (lag = -FD_EQ_GUARD_LAG; lag <= FD_EQ_GUARD_LAG; lag++) {
    int64_t c_re = 0;
    int64_t c_im = 0;
    unsigned __int128 left;
    unsigned __int128 right;
    for (k = 0; k < fd_lanes; k++) {
      const fd_cplx_t *x = &gx[k + FD_EQ_GUARD_LAG];
      const fd_cplx_t *y = &gy[k + FD_EQ_GUARD_LAG + lag];
      c_re += (int64_t)x->re * y->re + (int64_t)x->im * y->im;
      c_im += (int64_t)x->im * y->re - (int64_t)x->re * y->im;
    }
    left = ((unsigned __int128)(uint64_t)(c_re * c_re) + (unsigned __int128)(uint64_t)(c_im * c_im)) << 16;
    right = (unsigned __int128)state->cfg.guard_threshold * (uint64_t)power_x * (uint64_t)power_y;
    if (left > right) hit = 1;
  }
  for (i = 0; i < FD_EQ_GUARD_HISTORY; i++) {
    state->guard_x[i] = gx[fd_lanes + i];
    state->guard_y[i] = gy[fd_lanes + i];
  }

  /* Consecutive hits trigger a reload DELAY_EQ_SHORT blocks later */
  state->singularity = 0;
  if (!state->cfg.guard_enable || !hit) {
    state->guard_count = 0;
  } else {
    uint32_t needed = state->cfg.guard_blocks == 0 ? 1 : state->cfg.guard_blocks;
    state->guard_count++;
    if (state->guard_count >= needed) {
      int zero_energy;
      int32_t r = centroid_raw(state, &zero_energy);
      uint32_t target = fd_seq_add(seq, FD_DELAY_EQ_SHORT);
      state->guard_count = 0;
      state->singularity = 1;
      state->guard_triggers++;
      state->reload_due[target] = 1;
      state->reload_mirror[target] = zero_energy ? 14 : 14 + (int)fd_rshift(r + 4, 3);
    }
  }
}

void fd_eq_block(fd_eq_state_t *state, const fd_eq_cfg_t *active_cfg, const fd_sample_block_t *in,
                 const fd_tag_t *in_tag, const fd_centre_shift_t *centre, fd_symbol_block_t *out,
                 fd_tag_t *out_tag, fd_centroid_fb_t *centroid) {
  static fd_cplx_t wx[FD_EQ_WINDOW_MAX];
  static fd_cplx_t wy[FD_EQ_WINDOW_MAX];
  int64_t c_re[FD_EQ_FILTERS][FD_EQ_TAPS];
  int64_t c_im[FD_EQ_FILTERS][FD_EQ_TAPS];
  uint32_t seq = in_tag->seq & (FD_SEQ_MOD - 1);
  fd_eq_delay_entry_t *entry = &state->delay_line[seq];
  int window = fd_spb + FD_EQ_HISTORY;
  int step = centre != NULL ? centre->step : 0;
  int marked_command;
  int reload_due;
  int f;
  int j;
  int i;
  int k;

  /* Centering move first, in every mode, then the configuration and either commands or steps */
  state->step_at[seq] = step;
  if (step != 0) {
    centre_move(state, step);
    state->centre_steps++;
  }
  if (in_tag->commit) state->cfg = *active_cfg;
  state->dd_at[seq] = state->cfg.mode == FD_EQ_DD;
  marked_command = in_tag->commit && (state->cfg.tap_init || state->cfg.row_exchange || state->cfg.y_shift != 0);
  reload_due = state->reload_due[seq];
  if (marked_command || reload_due) {
    int moves_x = in_tag->commit && state->cfg.y_shift != 0 && y_shift_moves_x(state, seq, state->cfg.y_shift);
    if (in_tag->commit && state->cfg.tap_init) initial_taps(state);
    if (in_tag->commit && state->cfg.row_exchange) row_exchange(state);
    if (in_tag->commit && state->cfg.y_shift != 0) {
      y_shift(state, state->cfg.y_shift, moves_x);
      if (moves_x) state->x_row_shifts++;
    }
    if (reload_due) {
      int moved = last_step_within(state, seq, FD_DELAY_EQ_SHORT);
      reload(state, state->reload_mirror[seq] + 4 * moved);
      state->reloads++;
      if (moved != 0) state->reloads_moved++;
    }
    discard_steps(state, seq);
    state->commands++;
  } else {
    adapt(state, seq);
  }
  state->reload_due[seq] = 0;

  /* Same-header reload, as a guard trigger on this block without the pulse */
  if (in_tag->commit && state->cfg.y_reload) {
    int zero_energy;
    int32_t r = centroid_raw(state, &zero_energy);
    uint32_t target = fd_seq_add(seq, FD_DELAY_EQ_SHORT);
    state->reload_due[target] = 1;
    state->reload_mirror[target] = zero_energy ? 14 : 14 + (int)fd_rshift(r + 4, 3);
    state->header_reloads++;
    state->header_reload_seq = seq;
  }

  for (f = 0; f < FD_EQ_FILTERS; f++)
    for (j = 0; j < FD_EQ_TAPS; j++) {
      c_re[f][j] = coefficient(state->taps[f][j].re);
      c_im[f][j] = coefficient(state->taps[f][j].im);
    }

  /* Windows, whose history is the stream before the block as it was before a centering move */
  for (i = 0; i < FD_EQ_HISTORY; i++) {
    int kept = i + (step == 0 ? 2 : (step > 0 ? 0 : 4));
    wx[i] = state->history_x[kept];
    wy[i] = state->history_y[kept];
  }
  if (step < 0) {
    for (i = 0; i < 2; i++) {
      wx[FD_EQ_HISTORY - 2 + i] = centre->x[i];
      wy[FD_EQ_HISTORY - 2 + i] = centre->y[i];
    }
  }
  for (i = 0; i < fd_spb; i++) {
    wx[FD_EQ_HISTORY + i] = in->x[i];
    wy[FD_EQ_HISTORY + i] = in->y[i];
  }

  /* Filter */
  for (k = 0; k < fd_lanes; k++) {
    int64_t sx_re = 0;
    int64_t sx_im = 0;
    int64_t sy_re = 0;
    int64_t sy_im = 0;
    for (j = 0; j < FD_EQ_TAPS; j++) {
      const fd_cplx_t *x = &wx[2 * k + j];
      const fd_cplx_t *y = &wy[2 * k + j];
      sx_re += c_re[FD_EQ_XX][j] * x->re - c_im[FD_EQ_XX][j] * x->im;
      sx_im += c_re[FD_EQ_XX][j] * x->im + c_im[FD_EQ_XX][j] * x->re;
      sx_re += c_re[FD_EQ_XY][j] * y->re - c_im[FD_EQ_XY][j] * y->im;
      sx_im += c_re[FD_EQ_XY][j] * y->im + c_im[FD_EQ_XY][j] * y->re;
      sy_re += c_re[FD_EQ_YX][j] * x->re - c_im[FD_EQ_YX][j] * x->im;
      sy_im += c_re[FD_EQ_YX][j] * x->im + c_im[FD_EQ_YX][j] * x->re;
      sy_re += c_re[FD_EQ_YY][j] * y->re - c_im[FD_EQ_YY][j] * y->im;
      sy_im += c_re[FD_EQ_YY][j] * y->im + c_im[FD_EQ_YY][j] * y->re;
    }
    out->x[k].re = (int32_t)fd_sat(fd_round(sx_re, 14), FD_DATA_W);
    out->x[k].im = (int32_t)fd_sat(fd_round(sx_im, 14), FD_DATA_W);
    out->y[k].re = (int32_t)fd_sat(fd_round(sy_re, 14), FD_DATA_W);
    out->y[k].im = (int32_t)fd_sat(fd_round(sy_im, 14), FD_DATA_W);
  }
  *out_tag = *in_tag;

  /* Reduced windows into the delay line */
  for (i = 0; i < window; i++) {
    entry->rx_re[i] = (int8_t)fd_sat(fd_round(wx[i].re, 4), FD_EQ_REDUCED_W);
    entry->rx_im[i] = (int8_t)fd_sat(fd_round(wx[i].im, 4), FD_EQ_REDUCED_W);
    entry->ry_re[i] = (int8_t)fd_sat(fd_round(wy[i].re, 4), FD_EQ_REDUCED_W);
    entry->ry_im[i] = (int8_t)fd_sat(fd_round(wy[i].im, 4), FD_EQ_REDUCED_W);
  }
  entry->written = 1;
  entry->dd = state->cfg.mode == FD_EQ_DD;

  /* Short gradient from the block's own errors */
  if (state->cfg.mode == FD_EQ_CMA || state->cfg.mode == FD_EQ_RDE) {
    fd_cplx_t error_x[FD_LANES_MAX];
    fd_cplx_t error_y[FD_LANES_MAX];
    fd_eq_gradient_t *gradient = &state->short_queue[seq];
    int64_t average_x = FD_EQ_POWER_NOMINAL;
    int64_t average_y = FD_EQ_POWER_NOMINAL;
    if (state->blocks_since_reset >= FD_EQ_POWER_LAG) {
      average_x = state->power_at[fd_seq_add(seq, -FD_EQ_POWER_LAG)][0];
      average_y = state->power_at[fd_seq_add(seq, -FD_EQ_POWER_LAG)][1];
    }
    for (k = 0; k < fd_lanes; k++) {
      error_x[k] = blind_error(out->x[k], state->cfg.mode, state->cfg.format, average_x);
      error_y[k] = blind_error(out->y[k], state->cfg.mode, state->cfg.format, average_y);
    }
    gradient_form(error_x, error_y, entry, gradient);
    gradient->mode = state->cfg.mode;
    gradient->valid = 1;
  }

  /* Output power averages, in every mode */
  {
    int64_t sum[2] = {0, 0};
    int p;
    for (k = 0; k < fd_lanes; k++) {
      sum[0] += (int64_t)out->x[k].re * out->x[k].re + (int64_t)out->x[k].im * out->x[k].im;
      sum[1] += (int64_t)out->y[k].re * out->y[k].re + (int64_t)out->y[k].im * out->y[k].im;
    }
    for (p = 0; p < 2; p++) {
      int64_t mean = sum[p] >> fd_lane_w;
      state->power_average[p] += fd_rshift(mean - state->power_average[p], FD_EQ_POWER_AVERAGE_SHIFT);
      state->power_at[seq][p] = state->power_average[p];
    }
    state->blocks_since_reset++;
  }

  /* Main lobe of the taps used for this block */
  state->main_tap_at[seq][0] = main_tap_of(state, FD_EQ_XX);
  state->main_tap_at[seq][1] = main_tap_of(state, FD_EQ_YX);
  centroid->valid = 1;
  centroid->seq = seq;
  centroid->offset = fd_eq_centroid(state);
  state->status.centroid = centroid->offset;

  guard(state, out, seq);
  state->status.singularity = state->singularity;

  for (i = 0; i < FD_EQ_HISTORY_KEPT; i++) {
    state->history_x[i] = in->x[fd_spb - FD_EQ_HISTORY_KEPT + i];
    state->history_y[i] = in->y[fd_spb - FD_EQ_HISTORY_KEPT + i];
  }
}

void fd_eq_error(fd_eq_state_t *state, const fd_error_fb_t *error) {
  uint32_t seq = error->seq & (FD_SEQ_MOD - 1);
  fd_eq_delay_entry_t *entry = &state->delay_line[seq];
  fd_cplx_t error_x[FD_LANES_MAX];
  fd_cplx_t error_y[FD_LANES_MAX];
  fd_eq_gradient_t *gradient = &state->long_queue[seq];
  int k;
  if (!error->valid) return;
  if (!entry->written || !entry->dd) {
    state->errors_ignored++;
    return;
  }
  for (k = 0; k < fd_lanes; k++) {
    error_x[k].re = (int32_t)fd_sat(fd_round(error->error.x[k].re, 1), FD_EQ_ERROR_W);
    error_x[k].im = (int32_t)fd_sat(fd_round(error->error.x[k].im, 1), FD_EQ_ERROR_W);
    error_y[k].re = (int32_t)fd_sat(fd_round(error->error.y[k].re, 1), FD_EQ_ERROR_W);
    error_y[k].im = (int32_t)fd_sat(fd_round(error->error.y[k].im, 1), FD_EQ_ERROR_W);
  }
  gradient_form(error_x, error_y, entry, gradient);
  gradient->mode = FD_EQ_DD;
  gradient->valid = 1;
}
