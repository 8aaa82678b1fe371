/* Carrier recovery pilot stage, one call per valid block, and the known
 * symbols that carrier recovery and the demapper share */
#include "fd_model_units_b.h"

#include <string.h>

void fd_lane_cfg_from(const fd_frame_cfg_t *cfg, fd_lane_cfg_t *lane) {
  lane->format = cfg->format == 3 ? (uint32_t)FD_FMT_QPSK : cfg->format;
  lane->spacing = cfg->spacing < FD_SPACING_MIN   ? FD_SPACING_MIN
                  : cfg->spacing > FD_SPACING_MAX ? FD_SPACING_MAX
                                                  : cfg->spacing;
  lane->avg_m = cfg->avg_m > FD_AVG_M_MAX ? FD_AVG_M_MAX : cfg->avg_m;
  lane->seed[0] = cfg->seed_x;
  lane->seed[1] = cfg->seed_y;
  lane->noise_shift = cfg->noise_shift;
  lane->llr_shift = cfg->llr_shift;
}

int fd_lane_role(uint32_t index, const fd_lane_cfg_t *lane) {
  return fd_frame_role(index, lane->spacing);
}

void fd_known_signs(uint32_t seed, uint32_t index, int *a, int *b) {
  uint32_t bits = fd_prbs_symbol_bits(seed, index);
  *a = (bits & 2) ? -1 : 1;
  *b = (bits & 1) ? -1 : 1;
}

/* Reciprocal spacing, 65536 / g rounded half up */
uint32_t fd_cpr_rs(int g) {
  if (g <= 0) return 0;
  return (uint32_t)((131072 + g) / (2 * g));
}

void fd_carrier_reset(fd_carrier_state_t *state, const fd_frame_cfg_t *active) {
  memset(state, 0, sizeof(*state));
  state->copy[0] = *active;
  state->copy[1] = *active;
}

static fd_cpr_ref_t *cpr_ref(fd_carrier_state_t *state, int64_t id) {
  return &state->ref[id & (FD_CPR_REF_RING - 1)];
}

static int cpr_ref_exists(const fd_carrier_state_t *state, int64_t id) {
  return id >= 0 && id < state->ref_total && id >= state->ref_total - FD_CPR_REF_RING;
}

static fd_cpr_lane_t *cpr_lane(fd_carrier_state_t *state, int64_t k) {
  if (k < 0 || k >= state->lane_total || k < state->lane_total - FD_CPR_STREAM)
    fd_model_error("carrier lane %lld is not held", (long long)k);
  return &state->lane[k & (FD_CPR_STREAM - 1)];
}

/* Whether lane k counts in a window: a lane of an unlocked block or before the first block
 * after reset counts as zero, a lane of another lock interval counts with its values */
static int cpr_in_window(fd_carrier_state_t *state, int64_t k) {
  if (k < 0) return 0;
  if (k >= state->lane_total) fd_model_error("carrier look-ahead misses lane %lld", (long long)k);
  return cpr_lane(state, k)->interval >= 0;
}

/* Phase of reference id once its neighbours are known */
static void cpr_phase(fd_carrier_state_t *state, int64_t id, uint32_t phase[2]) {
  fd_cpr_ref_t *ref = cpr_ref(state, id);
  int64_t sum[2][2] = {{0, 0}, {0, 0}};
  if (ref->phase_ready) {
    phase[0] = ref->phase[0];
    phase[1] = ref->phase[1];
    return;
  }
  for (int64_t k = id - ref->m; k <= id + ref->m; k++) {
    fd_cpr_ref_t *neighbour;
    if (k >= state->ref_total) {
      if (ref->rinterval > state->closed_rinterval)
        fd_model_error("carrier look-ahead misses reference %lld", (long long)k);
      continue;
    }
    if (!cpr_ref_exists(state, k)) continue;
    neighbour = cpr_ref(state, k);
    if (neighbour->rinterval != ref->rinterval) continue;
    for (int p = 0; p < 2; p++) {
      sum[p][0] += neighbour->r[p][0];
      sum[p][1] += neighbour->r[p][1];
    }
  }
  for (int p = 0; p < 2; p++) {
    int64_t magnitude;
    if (fd_sat_hit(sum[p][0], 20) || fd_sat_hit(sum[p][1], 20))
      fd_model_error("carrier average leaves 20 bits");
    fd_cordic(sum[p][0], sum[p][1], 20, &phase[p], &magnitude);
    ref->phase[p] = phase[p];
  }
  ref->phase_ready = 1;
}

static int64_t floor_div(int64_t x, int64_t d) {
  int64_t q = x / d;
  if ((x % d != 0) && ((x < 0) != (d < 0))) q--;
  return q;
}

static int cpr_levels(int format) {
  return format == FD_FMT_16QAM ? 4 : format == FD_FMT_64QAM ? 8 : 2;
}

static int64_t cpr_unit(int format) {
  return format == FD_FMT_16QAM ? FD_UNIT_16QAM : format == FD_FMT_64QAM ? FD_UNIT_64QAM : FD_UNIT_QPSK;
}

/* Reduced units of the search, UNIT_* / 8 rounded */
static int64_t cpr_reduced_unit(int format) {
  return format == FD_FMT_16QAM ? 29 : format == FD_FMT_64QAM ? 14 : 64;
}

/* Level index k of one component, a value on a threshold going up */
static int cpr_level(int64_t x, int64_t unit, int levels) {
  int64_t k = floor_div(x, 2 * unit);
  if (k < -levels / 2) k = -levels / 2;
  if (k > levels / 2 - 1) k = levels / 2 - 1;
  return (int)k;
}

static int32_t cpr_decide(int32_t x, int format) {
  return (int32_t)((2 * cpr_level(x, cpr_unit(format), cpr_levels(format)) + 1) * cpr_unit(format));
}

/* Grid of a lane in the search and the ML stages, QPSK on known lanes */
static int cpr_grid(const fd_cpr_lane_t *lane) {
  return lane->known ? FD_FMT_QPSK : lane->format;
}

/* Derotation by a 16-bit phase with the sign of sin reversed */
static fd_cplx_t cpr_derotate(fd_cplx_t z, uint32_t phase) {
  int32_t c;
  int32_t s;
  fd_cplx_t out;
  fd_trig(phase, &c, &s);
  out.re = (int32_t)fd_sat(fd_round((int64_t)z.re * c + (int64_t)z.im * s, 12), 12);
  out.im = (int32_t)fd_sat(fd_round((int64_t)z.im * c - (int64_t)z.re * s, 12), 12);
  return out;
}

/* Test angles and their rotation constants */
static const int32_t cpr_cos_table[9] = {256, 255, 251, 245, 237, 226, 213, 198, 181};
static const int32_t cpr_sin_table[9] = {0, 25, 50, 74, 98, 121, 142, 162, 181};

static int32_t cpr_test_angle(int j) { return j < 8 ? 1024 * j : 1024 * (j - 16); }

/* Pilot quarter count of a wrapped phase difference, 0 below 3/8 of a turn */
static int cpr_quarter_count(int64_t delta) {
  int64_t magnitude = delta < 0 ? -delta : delta;
  int64_t n = (magnitude + 4096) / 16384;
  return (int)(delta < 0 ? -n : n);
}

/* n(Q) of a reference lane: the quarter count of the interval that ends at it */
static int cpr_reference_quarters(fd_carrier_state_t *state, int64_t k, int p) {
  fd_cpr_lane_t *lane = cpr_lane(state, k);
  int64_t id = lane->ref_last;
  uint32_t phase_q[2];
  uint32_t phase_p[2];
  if (!lane->reference) fd_model_error("carrier lane %lld is not a reference", (long long)k);
  if (!cpr_ref_exists(state, id - 1) || cpr_ref(state, id - 1)->rinterval != lane->rinterval) return 0;
  cpr_phase(state, id, phase_q);
  cpr_phase(state, id - 1, phase_p);
  return cpr_quarter_count(fd_wrap((int64_t)phase_q[p] - (int64_t)phase_p[p], 16));
}

/* Whether the pilot phase turned by an eighth of a turn or more over the 2M + 1 reference steps
 * that end at reference lane k, with M of that reference */
static int cpr_pilot_turned(fd_carrier_state_t *state, int64_t k, int p) {
  fd_cpr_lane_t *lane = cpr_lane(state, k);
  int64_t id = lane->ref_last;
  int64_t span = 0;
  int m = cpr_ref(state, id)->m;
  for (int64_t step = id; step > id - 2 * m - 1; step--) {
    uint32_t phase_later[2];
    uint32_t phase_earlier[2];
    if (!cpr_ref_exists(state, step - 1) || cpr_ref(state, step - 1)->rinterval != lane->rinterval) break;
    cpr_phase(state, step, phase_later);
    cpr_phase(state, step - 1, phase_earlier);
    span += fd_wrap((int64_t)phase_later[p] - (int64_t)phase_earlier[p], 16);
  }
  return span >= 8192 || span <= -8192;
}

/* Symbol phase by interpolation between the references around the lane, of the quarter-folded
 * difference */
static void cpr_symbol_phase(fd_carrier_state_t *state, int64_t k) {
  fd_cpr_lane_t *lane = cpr_lane(state, k);
  int64_t prev_id = -1;
  int64_t next_id = -1;
  int64_t last_ref = lane->ref_last;
  uint32_t index;
  uint32_t phi[2] = {0, 0};

  if (lane->have_phase) return;
  if (lane->interval < 0) fd_model_error("carrier searches an unlocked lane");
  lane->half = 0;
  if (lane->blind) {
    for (int p = 0; p < 2; p++) {
      lane->phase[p] = 0;
      lane->derotated[p] = cpr_derotate(lane->z[p], 0);
    }
    lane->have_phase = 1;
    return;
  }

  if (cpr_ref_exists(state, last_ref) && cpr_ref(state, last_ref)->rinterval == lane->rinterval)
    prev_id = last_ref;
  if (last_ref + 1 < state->ref_total) {
    if (cpr_ref(state, last_ref + 1)->rinterval == lane->rinterval) next_id = last_ref + 1;
  } else if (lane->rinterval > state->closed_rinterval) {
    fd_model_error("carrier look-ahead has no reference after lane %lld", (long long)k);
  }

  index = lane->index;
  if (prev_id >= 0 && next_id >= 0) {
    uint32_t phase_p[2];
    uint32_t phase_n[2];
    fd_cpr_ref_t *p_ref = cpr_ref(state, prev_id);
    fd_cpr_ref_t *n_ref = cpr_ref(state, next_id);
    int64_t g = (int64_t)((n_ref->pos + FD_FRAME_LEN - p_ref->pos) % FD_FRAME_LEN);
    int64_t d;
    int64_t w;
    cpr_phase(state, prev_id, phase_p);
    cpr_phase(state, next_id, phase_n);
    if (g > 255) g = 255;
    d = (int64_t)((index + FD_FRAME_LEN - p_ref->pos) % FD_FRAME_LEN);
    if (d > g) d = g;
    w = d * (int64_t)fd_cpr_rs((int)g);
    lane->half = 2 * d >= g;
    for (int p = 0; p < 2; p++) {
      int64_t delta = fd_wrap((int64_t)phase_n[p] - (int64_t)phase_p[p], 16);
      int64_t folded = delta - 16384 * (int64_t)cpr_quarter_count(delta);
      phi[p] = (uint32_t)((int64_t)phase_p[p] + fd_round(folded * w, 16)) & 0xFFFF;
    }
  } else if (prev_id >= 0) {
    cpr_phase(state, prev_id, phi);
  } else if (next_id >= 0) {
    cpr_phase(state, next_id, phi);
  }
  for (int p = 0; p < 2; p++) {
    lane->phase[p] = phi[p];
    lane->derotated[p] = cpr_derotate(lane->z[p], phi[p]);
  }
  lane->have_phase = 1;
}

/* Distances of one lane to its grid at every test angle, in reduced precision */
static void cpr_metric(fd_carrier_state_t *state, int64_t k) {
  fd_cpr_lane_t *lane = cpr_lane(state, k);
  int grid;
  int64_t unit;
  int levels;
  if (lane->have_metric) return;
  cpr_symbol_phase(state, k);
  grid = cpr_grid(lane);
  unit = cpr_reduced_unit(grid);
  levels = cpr_levels(grid);
  for (int p = 0; p < 2; p++) {
    int64_t v_re = fd_rshift(lane->derotated[p].re, 3);
    int64_t v_im = fd_rshift(lane->derotated[p].im, 3);
    for (int j = 0; j < FD_CPR_ANGLES; j++) {
      int32_t theta = cpr_test_angle(j);
      int a = (theta < 0 ? -theta : theta) / 1024;
      int64_t c = cpr_cos_table[a];
      int64_t s = theta < 0 ? -cpr_sin_table[a] : cpr_sin_table[a];
      int64_t y[2];
      uint32_t m = 0;
      y[0] = fd_rshift(v_re * c + v_im * s + 128, 8);
      y[1] = fd_rshift(v_im * c - v_re * s + 128, 8);
      for (int part = 0; part < 2; part++) {
        int kc = cpr_level(y[part], unit, levels);
        int64_t e = y[part] - (2 * kc + 1) * unit;
        int64_t clipped = e < 0 ? -e : e;
        if (clipped > 63) clipped = 63;
        m += (uint32_t)(clipped * clipped);
        lane->level[p][j][part] = (int8_t)kc;
      }
      lane->metric[p][j] = m;
    }
  }
  lane->have_metric = 1;
}

static int64_t cpr_weight(const fd_cpr_lane_t *centre, int64_t distance) {
  if (!centre->triangular) return 1;
  return centre->window_n + 1 - (distance < 0 ? -distance : distance);
}

/* Phase search of lane i: the least window sum among the lane's angles, the lowest index on a tie */
static void cpr_search(fd_carrier_state_t *state, int64_t i) {
  fd_cpr_lane_t *centre = cpr_lane(state, i);
  int64_t sum[2][FD_CPR_ANGLES];
  int n;
  if (centre->have_search) return;
  n = centre->window_n;
  memset(sum, 0, sizeof(sum));
  for (int64_t k = i - n; k <= i + n; k++) {
    fd_cpr_lane_t *lane;
    int64_t weight;
    if (!cpr_in_window(state, k)) continue;
    cpr_metric(state, k);
    lane = cpr_lane(state, k);
    weight = cpr_weight(centre, k - i);
    for (int p = 0; p < 2; p++)
      for (int j = 0; j < FD_CPR_ANGLES; j++) sum[p][j] += weight * lane->metric[p][j];
  }
  cpr_metric(state, i);
  for (int p = 0; p < 2; p++) {
    int best = 0;
    for (int j = 0; j < FD_CPR_ANGLES; j++) {
      if (fd_sat_hit(sum[p][j], 22)) fd_model_error("carrier metric sum leaves 21 bits");
      if (centre->angles == 8 && (j & 1)) continue;
      if (sum[p][j] < sum[p][best]) best = j;
    }
    centre->offset0[p] = (uint32_t)cpr_test_angle(best) & 0xFFFF;
    centre->level0[p][0] = centre->level[p][best][0];
    centre->level0[p][1] = centre->level[p][best][1];
  }
  centre->have_search = 1;
}

/* Quarter count of the search offsets up to lane k, restarting only at the start of a lock interval */
static void cpr_search_count(fd_carrier_state_t *state, int64_t k) {
  int64_t start = k;
  if (cpr_lane(state, k)->have_c0) return;
  while (!cpr_lane(state, start)->first && !cpr_lane(state, start - 1)->have_c0) start--;
  for (int64_t m = start; m <= k; m++) {
    fd_cpr_lane_t *lane = cpr_lane(state, m);
    cpr_search(state, m);
    for (int p = 0; p < 2; p++) {
      int count = 0;
      if (!lane->first) {
        fd_cpr_lane_t *before = cpr_lane(state, m - 1);
        int32_t step = (int32_t)(int16_t)lane->offset0[p] - (int32_t)(int16_t)before->offset0[p];
        count = before->c0[p];
        if (step < -8192) count = (count + 1) & 3;
        if (step >= 8192) count = (count + 3) & 3;
      }
      lane->c0[p] = count;
    }
    lane->have_c0 = 1;
  }
}

/* Odd levels of lane k at the previous stage's offset */
static void cpr_stage_levels(fd_carrier_state_t *state, int64_t k, int stage, int p, int64_t *alpha,
                             int64_t *beta) {
  fd_cpr_lane_t *lane = cpr_lane(state, k);
  if (stage == 1) {
    cpr_search(state, k);
    *alpha = 2 * lane->level0[p][0] + 1;
    *beta = 2 * lane->level0[p][1] + 1;
  } else {
    int grid = cpr_grid(lane);
    fd_cplx_t y;
    cpr_symbol_phase(state, k);
    y = cpr_derotate(lane->derotated[p], lane->offset1[p]);
    *alpha = 2 * cpr_level(y.re, cpr_unit(grid), cpr_levels(grid)) + 1;
    *beta = 2 * cpr_level(y.im, cpr_unit(grid), cpr_levels(grid)) + 1;
  }
}

/* ML stage of lane i: the CORDIC angle of the window sum of z' times the conjugate levels */
static void cpr_ml(fd_carrier_state_t *state, int64_t i, int stage) {
  fd_cpr_lane_t *centre = cpr_lane(state, i);
  int64_t sum[2][2] = {{0, 0}, {0, 0}};
  int n;
  if (stage == 1 ? centre->have_ml1 : centre->have_ml2) return;
  n = centre->window_n;
  for (int64_t k = i - n; k <= i + n; k++) {
    fd_cpr_lane_t *lane;
    int64_t weight;
    if (!cpr_in_window(state, k)) continue;
    if (stage == 2) cpr_ml(state, k, 1);
    cpr_symbol_phase(state, k);
    lane = cpr_lane(state, k);
    weight = cpr_weight(centre, k - i);
    for (int p = 0; p < 2; p++) {
      int64_t alpha;
      int64_t beta;
      const fd_cplx_t *z = &lane->derotated[p];
      int64_t product[2];
      cpr_stage_levels(state, k, stage, p, &alpha, &beta);
      product[0] = z->re * alpha + z->im * beta;
      product[1] = z->im * alpha - z->re * beta;
      /* stage 1 sums every product in the quadrant frame of its symbol's search count */
      if (stage == 1) {
        cpr_search_count(state, k);
        for (int turn = 0; turn < lane->c0[p]; turn++) {
          int64_t re = product[0];
          product[0] = -product[1];
          product[1] = re;
        }
      }
      sum[p][0] += weight * product[0];
      sum[p][1] += weight * product[1];
    }
  }
  for (int p = 0; p < 2; p++) {
    uint32_t angle;
    int64_t magnitude;
    if (fd_sat_hit(sum[p][0], 24) || fd_sat_hit(sum[p][1], 24))
      fd_model_error("carrier ML sum leaves 24 bits");
    fd_cordic(sum[p][0], sum[p][1], 24, &angle, &magnitude);
    if (stage == 1)
      centre->offset1[p] = angle;
    else
      centre->offset2[p] = angle;
  }
  if (stage == 1)
    centre->have_ml1 = 1;
  else
    centre->have_ml2 = 1;
}

/* Offset of lane i after its own number of ML stages, folded into a quarter turn */
static int32_t cpr_folded(fd_carrier_state_t *state, int64_t i, int p) {
  fd_cpr_lane_t *lane = cpr_lane(state, i);
  uint32_t offset;
  if (lane->stages == 0) {
    cpr_search(state, i);
    offset = lane->offset0[p];
  } else {
    cpr_ml(state, i, lane->stages);
    offset = lane->stages == 1 ? lane->offset1[p] : lane->offset2[p];
  }
  return (int32_t)((offset + 8192) & 0x3FFF) - 8192;
}

/* Quarter count of a blind lane at frame index 0 from the angle of the first header symbol */
static int cpr_anchor(fd_carrier_state_t *state, int64_t k, int p) {
  fd_cpr_lane_t *lane = cpr_lane(state, k);
  int64_t a = lane->known_value[p][0] / FD_UNIT_QPSK;
  int64_t b = lane->known_value[p][1] / FD_UNIT_QPSK;
  const fd_cplx_t *z = &lane->derotated[p];
  int64_t w_re = a * z->re + b * z->im;
  int64_t w_im = a * z->im - b * z->re;
  uint32_t angle;
  int64_t magnitude;
  fd_cordic(w_re, w_im, 14, &angle, &magnitude);
  return (int)((((int64_t)angle - cpr_folded(state, k, p) + 8192) & 0xFFFF) >> 14);
}

/* Whether lane m ends the crossing search of a reference whose running count is run */
static int cpr_differs(fd_carrier_state_t *state, int64_t m, int p, int run) {
  fd_cpr_lane_t *lane = cpr_lane(state, m);
  if (lane->reference || lane->first || lane->ranchor || lane->rinterval < 0) return 1;
  if (lane->carry[p] != run) return 1;
  return run == 0 && !lane->half;
}

/* Quarter counts up to lane i, with the slip check at every reference on the way */
static void cpr_count(fd_carrier_state_t *state, int64_t i) {
  int64_t start = i;
  if (cpr_lane(state, i)->have_count) return;
  while (!cpr_lane(state, start)->first && !cpr_lane(state, start - 1)->have_count) start--;
  for (int64_t k = start; k <= i; k++) {
    fd_cpr_lane_t *lane = cpr_lane(state, k);
    if (lane->have_count) continue;
    cpr_search_count(state, k);
    for (int p = 0; p < 2; p++) {
      int run = 0;
      if (!lane->first) {
        fd_cpr_lane_t *before = cpr_lane(state, k - 1);
        int32_t step = cpr_folded(state, k, p) - cpr_folded(state, k - 1, p);
        run = before->carry[p];
        if (step < -8192) run = (run + 1) & 3;
        if (step >= 8192) run = (run + 3) & 3;
      }
      if (lane->blind && lane->known && lane->index == 0) run = cpr_anchor(state, k, p);
      if (lane->ranchor) run = 0;
      lane->count[p] = run;
      lane->carry[p] = lane->reference ? 0 : run;
      lane->slip[p] = 0;
      /* a reference's own count is its correction, since its pilot phase holds the step */
      if (lane->reference) lane->count[p] = 0;
      if (lane->reference && !lane->unchecked) {
        int n = cpr_reference_quarters(state, k, p);
        int q = (run - n) & 3;
        lane->quarters[p] = n;
        lane->count[p] = q;
        if (q != 0) {
          int64_t x = k;
          while (!cpr_differs(state, x - 1, p, run)) x--;
          if (x < state->lane_released)
            fd_model_error("carrier slip at lane %lld reaches a lane that has left", (long long)k);
          for (int64_t m = x; m <= k; m++) cpr_lane(state, m)->turn[p] = q;
          /* a correction without a turn of the pilot phase takes back a fold crossing of the
           * symbol path, and only the others are slips */
          if (cpr_pilot_turned(state, k, p)) {
            lane->slip[p] = 1;
            state->corrections_slip++;
          } else {
            state->corrections_fold++;
          }
        }
      }
    }
    lane->have_count = 1;
  }
}

/* Reference path of an arriving block */
static void cpr_enter(fd_carrier_state_t *state, fd_cpr_block_t *entry, const fd_frame_cfg_t *active) {
  const fd_symbol_block_t *in = &entry->block;
  const fd_frame_tag_t *frame = &entry->frame;
  int locked = frame->lock;
  int opens = 0;

  if (entry->tag.commit) state->copy[frame->cfg_epoch & 1] = *active;

  if (locked) {
    if (!state->interval_open) {
      state->interval++;
      opens = 1;
    }
    state->interval_open = 1;
  } else {
    if (state->interval_open) state->closed_interval = state->interval;
    state->interval_open = 0;
  }
  entry->interval = locked ? state->interval : -1;
  entry->ref_first = state->ref_total;
  entry->ref_count = 0;
  entry->lane_first = state->lane_total;
  memset(&entry->pilots, 0, sizeof(entry->pilots));

  for (int l = 0; l < fd_lanes; l++) {
    const fd_frame_cfg_t *copy = &state->copy[frame->epoch[l] & 1];
    fd_cpr_lane_t *lane = &state->lane[state->lane_total & (FD_CPR_STREAM - 1)];
    fd_lane_cfg_t lane_cfg;
    uint32_t index = (frame->index + (uint32_t)l) % FD_FRAME_LEN;
    int role;
    int64_t q[2][2] = {{0, 0}, {0, 0}};
    int closes_group;
    fd_lane_cfg_from(copy, &lane_cfg);
    memset(lane, 0, sizeof(*lane));
    lane->z[0] = in->x[l];
    lane->z[1] = in->y[l];
    lane->index = index;
    lane->interval = entry->interval;
    lane->first = opens && l == 0;
    lane->format = (int)lane_cfg.format;
    lane->window_n = copy->window_n > FD_WINDOW_N_MAX ? FD_WINDOW_N_MAX : (int)copy->window_n;
    lane->angles = copy->bps_16 ? 16 : 8;
    lane->stages = copy->ml_stages > FD_ML_STAGES_MAX ? FD_ML_STAGES_MAX : (int)copy->ml_stages;
    lane->triangular = copy->triangular != 0;
    lane->blind = copy->blind != 0;

    /* reference intervals: runs of locked lanes that are not blind */
    if (locked && !lane->blind) {
      if (!state->rinterval_open) {
        state->rinterval++;
        lane->ranchor = !lane->first;
        state->suspend = lane->ranchor;
      }
      state->rinterval_open = 1;
      lane->rinterval = state->rinterval;
      /* after blind lanes the header references of the next frame start go unchecked */
      if (state->suspend && index < FD_HEADER_LEN)
        state->suspend = 2;
      else if (state->suspend == 2)
        state->suspend = 0;
    } else {
      if (state->rinterval_open) state->closed_rinterval = state->rinterval;
      state->rinterval_open = 0;
      state->suspend = 0;
      lane->rinterval = -1;
    }
    role = locked ? fd_lane_role(index, &lane_cfg) : 0;
    lane->known = role != 0;
    if (role != 0) {
      for (int p = 0; p < 2; p++) {
        const fd_cplx_t *z = p == 0 ? &in->x[l] : &in->y[l];
        int a;
        int b;
        fd_known_signs(lane_cfg.seed[p], index, &a, &b);
        lane->known_value[p][0] = a * FD_UNIT_QPSK;
        lane->known_value[p][1] = b * FD_UNIT_QPSK;
        if (role == 2) {
          entry->pilots.pilot[l] = 1;
          entry->pilots.bits[p][l] = (uint8_t)(((a < 0) << 1) | (b < 0));
        }
        q[p][0] = (int64_t)a * z->re + (int64_t)b * z->im;
        q[p][1] = (int64_t)a * z->im - (int64_t)b * z->re;
      }
    }
    closes_group = role == 1 && (index % 16) == 15;
    if ((closes_group || role == 2) && !lane->blind) {
      fd_cpr_ref_t *ref = cpr_ref(state, state->ref_total);
      memset(ref, 0, sizeof(*ref));
      ref->interval = state->interval;
      ref->rinterval = lane->rinterval;
      ref->pos = index;
      ref->m = (int)lane_cfg.avg_m;
      ref->lane = state->lane_total;
      for (int p = 0; p < 2; p++) {
        ref->r[p][0] = q[p][0];
        ref->r[p][1] = q[p][1];
        if (closes_group) {
          for (int h = 0; h < 15; h++) {
            ref->r[p][0] += state->q_history[p][h][0];
            ref->r[p][1] += state->q_history[p][h][1];
          }
        }
      }
      lane->reference = 1;
      lane->unchecked = lane->first || state->suspend == 2;
      entry->ref_count++;
      state->ref_total++;
    }
    lane->ref_last = state->ref_total - 1;
    state->lane_total++;

    /* lane history, oldest first */
    for (int p = 0; p < 2; p++) {
      for (int h = 0; h < 14; h++) {
        state->q_history[p][h][0] = state->q_history[p][h + 1][0];
        state->q_history[p][h][1] = state->q_history[p][h + 1][1];
      }
      state->q_history[p][14][0] = q[p][0];
      state->q_history[p][14][1] = q[p][1];
    }
  }
  if (entry->ref_count > fd_cpr_refs_max())
    fd_model_error("block holds %d references", entry->ref_count);
}

/* Quarter turns of a value, (re, im) to (sat(-im), re) each */
static fd_cplx_t cpr_quarter(fd_cplx_t z, int turns) {
  for (int t = 0; t < (turns & 3); t++) {
    fd_cplx_t next;
    next.re = (int32_t)fd_sat(-(int64_t)z.im, 12);
    next.im = z.re;
    z = next;
  }
  return z;
}

/* Symbol path of the leaving block */
static void cpr_leave(fd_carrier_state_t *state, fd_cpr_block_t *entry, fd_symbol_block_t *out,
                      fd_error_fb_t *error) {
  error->valid = 0;
  error->seq = entry->tag.seq;
  state->status.slip_x = 0;
  state->status.slip_y = 0;
  if (!entry->frame.lock) {
    *out = entry->block;
    state->lane_released = entry->lane_first + fd_lanes;
    return;
  }

  for (int l = 0; l < fd_lanes; l++) {
    int64_t k = entry->lane_first + l;
    fd_cpr_lane_t *lane = cpr_lane(state, k);
    int64_t check = lane->reference ? k : -1;
    uint32_t lane_nco =
        (uint32_t)(((uint32_t)entry->nco.phase << 16) + (uint32_t)l * entry->nco.freq) >> 16;

    /* the reference at or after the lane decides its slip correction */
    if (lane->blind) {
      check = -1;
    } else if (check < 0 && lane->ref_last + 1 < state->ref_total) {
      fd_cpr_ref_t *next = cpr_ref(state, lane->ref_last + 1);
      if (next->rinterval == lane->rinterval) check = next->lane;
    } else if (check < 0 && lane->rinterval > state->closed_rinterval) {
      fd_model_error("carrier look-ahead has no reference after lane %lld", (long long)k);
    }
    cpr_count(state, check >= 0 ? check : k);
    cpr_count(state, k);

    for (int p = 0; p < 2; p++) {
      fd_cplx_t *o = p == 0 ? &out->x[l] : &out->y[l];
      fd_cplx_t *e_out = p == 0 ? &error->error.x[l] : &error->error.y[l];
      /* the folded offset first forms the lane's pilot phase, so it is taken
       * before that phase is read */
      int32_t folded = cpr_folded(state, k, p);
      uint32_t phase =
          (uint32_t)((int64_t)lane->phase[p] + folded + 16384 * lane->count[p]) & 0xFFFF;
      fd_cplx_t turned = cpr_derotate(lane->z[p], phase);
      fd_cplx_t e;
      int32_t dre;
      int32_t dim;
      if (lane->known && lane->blind) {
        dre = cpr_decide(turned.re, FD_FMT_QPSK);
        dim = cpr_decide(turned.im, FD_FMT_QPSK);
      } else if (lane->known) {
        fd_cplx_t known = {lane->known_value[p][0], lane->known_value[p][1]};
        fd_cplx_t back = cpr_quarter(known, 4 - lane->count[p]);
        dre = back.re;
        dim = back.im;
      } else {
        dre = cpr_decide(turned.re, lane->format);
        dim = cpr_decide(turned.im, lane->format);
      }
      e.re = dre - turned.re;
      e.im = dim - turned.im;
      *e_out = fd_rotate(e, (phase + lane_nco) & 0xFFFF, 12);
      *o = cpr_quarter(turned, lane->turn[p]);
      if (lane->slip[p]) {
        if (p == 0) state->status.slip_x = 1;
        if (p == 1) state->status.slip_y = 1;
      }
    }
  }
  state->lane_released = entry->lane_first + fd_lanes;
  error->valid = 1;
}

/* Frequency error of the leaving block: the pilot pairs that end in it and the blind advances of
 * its lanes */
static void cpr_frequency(fd_carrier_state_t *state, const fd_cpr_block_t *entry, fd_freq_fb_t *freq) {
  int64_t sum = 0;
  freq->valid = 0;
  freq->seq = entry->tag.seq;
  freq->error = 0;
  if (!entry->frame.lock) return;
  for (int r = 0; r < entry->ref_count; r++) {
    int64_t later = entry->ref_first + r;
    int64_t earlier = later - 1;
    uint32_t phase_l[2];
    uint32_t phase_e[2];
    if (!cpr_ref_exists(state, earlier)) continue;
    if (cpr_ref(state, earlier)->rinterval != cpr_ref(state, later)->rinterval) continue;
    cpr_phase(state, later, phase_l);
    cpr_phase(state, earlier, phase_e);
    for (int p = 0; p < 2; p++) sum += fd_wrap((int64_t)phase_l[p] - (int64_t)phase_e[p], 16);
  }
  for (int l = 0; l < fd_lanes; l++) {
    int64_t k = entry->lane_first + l;
    fd_cpr_lane_t *lane = cpr_lane(state, k);
    fd_cpr_lane_t *before;
    if (!lane->blind || lane->first) continue;
    before = cpr_lane(state, k - 1);
    if (!before->blind || before->interval != lane->interval) continue;
    for (int p = 0; p < 2; p++) {
      int64_t step = (int64_t)cpr_folded(state, k, p) - cpr_folded(state, k - 1, p);
      if (step < -8192) step += 16384;
      if (step >= 8192) step -= 16384;
      sum += step;
    }
  }
  freq->error = (int32_t)fd_sat(sum * 256, 24);
  freq->valid = 1;
}

int fd_carrier_block(fd_carrier_state_t *state, const fd_symbol_block_t *in, const fd_tag_t *tag,
                     const fd_nco_tag_t *nco, const fd_frame_tag_t *frame,
                     const fd_frame_cfg_t *active, fd_symbol_block_t *out, fd_tag_t *out_tag,
                     fd_frame_tag_t *out_frame, fd_error_fb_t *error, fd_freq_fb_t *freq) {
  int lookahead = fd_cpr_lookahead_blocks();
  int slot;
  fd_cpr_block_t *entry;

  if (lookahead + 1 > FD_CPR_BLOCKS_MAX) fd_model_error("carrier queue too short for %d", lookahead);
  slot = (state->queue_head + state->queue_count) % FD_CPR_BLOCKS_MAX;
  entry = &state->queue[slot];
  entry->block = *in;
  entry->tag = *tag;
  entry->nco = *nco;
  entry->frame = *frame;
  cpr_enter(state, entry, active);
  state->queue_count++;
  state->blocks++;

  error->valid = 0;
  freq->valid = 0;
  state->status.slip_x = 0;
  state->status.slip_y = 0;
  if (state->queue_count <= lookahead) return 0;

  entry = &state->queue[state->queue_head];
  cpr_leave(state, entry, out, error);
  cpr_frequency(state, entry, freq);
  state->pilots = entry->pilots;
  *out_tag = entry->tag;
  *out_frame = entry->frame;
  state->queue_head = (state->queue_head + 1) % FD_CPR_BLOCKS_MAX;
  state->queue_count--;
  return 1;
}
