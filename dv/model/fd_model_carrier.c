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
  state->interval = 0;
  state->closed_interval = 0;
}

static fd_cpr_ref_t *cpr_ref(fd_carrier_state_t *state, int64_t id) {
  return &state->ref[id & (FD_CPR_REF_RING - 1)];
}

static int cpr_ref_exists(const fd_carrier_state_t *state, int64_t id) {
  return id >= 0 && id < state->ref_total && id >= state->ref_total - FD_CPR_REF_RING;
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
      if (ref->interval > state->closed_interval)
        fd_model_error("carrier look-ahead misses reference %lld", (long long)k);
      continue;
    }
    if (!cpr_ref_exists(state, k)) continue;
    neighbour = cpr_ref(state, k);
    if (neighbour->interval != ref->interval) continue;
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

static int32_t cpr_decide(int32_t x, uint32_t format) {
  int64_t unit = format == FD_FMT_16QAM ? FD_UNIT_16QAM : format == FD_FMT_64QAM ? FD_UNIT_64QAM : FD_UNIT_QPSK;
  int64_t levels = format == FD_FMT_16QAM ? 4 : format == FD_FMT_64QAM ? 8 : 2;
  int64_t k = floor_div(x, 2 * unit);
  if (k < -levels / 2) k = -levels / 2;
  if (k > levels / 2 - 1) k = levels / 2 - 1;
  return (int32_t)((2 * k + 1) * unit);
}

/* Reference path of an arriving block */
static void cpr_enter(fd_carrier_state_t *state, fd_cpr_block_t *entry, const fd_frame_cfg_t *active) {
  const fd_symbol_block_t *in = &entry->block;
  const fd_frame_tag_t *frame = &entry->frame;
  int locked = frame->lock;

  if (entry->tag.commit) state->copy[frame->cfg_epoch & 1] = *active;

  if (locked) {
    if (!state->interval_open) state->interval++;
    state->interval_open = 1;
  } else {
    if (state->interval_open) state->closed_interval = state->interval;
    state->interval_open = 0;
  }
  entry->interval = locked ? state->interval : -1;
  entry->ref_first = state->ref_total;
  entry->ref_count = 0;
  entry->ref_before = state->ref_total - 1;

  for (int l = 0; l < fd_lanes; l++) {
    fd_lane_cfg_t lane;
    uint32_t index = (frame->index + (uint32_t)l) % FD_FRAME_LEN;
    int role;
    int64_t q[2][2] = {{0, 0}, {0, 0}};
    int closes_group;
    fd_lane_cfg_from(&state->copy[frame->epoch[l] & 1], &lane);
    entry->format[l] = (int)lane.format;
    role = locked ? fd_lane_role(index, &lane) : 0;
    entry->known[l] = role != 0;
    entry->ref_lane[l] = -1;
    if (role != 0) {
      for (int p = 0; p < 2; p++) {
        const fd_cplx_t *z = p == 0 ? &in->x[l] : &in->y[l];
        int a;
        int b;
        fd_known_signs(lane.seed[p], index, &a, &b);
        entry->known_value[p][l][0] = a * FD_UNIT_QPSK;
        entry->known_value[p][l][1] = b * FD_UNIT_QPSK;
        q[p][0] = (int64_t)a * z->re + (int64_t)b * z->im;
        q[p][1] = (int64_t)a * z->im - (int64_t)b * z->re;
      }
    }
    closes_group = role == 1 && (index % 16) == 15;
    if (closes_group || role == 2) {
      fd_cpr_ref_t *ref = cpr_ref(state, state->ref_total);
      memset(ref, 0, sizeof(*ref));
      ref->interval = state->interval;
      ref->pos = index;
      ref->m = (int)lane.avg_m;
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
      entry->ref_lane[l] = (int)(state->ref_total - entry->ref_first);
      entry->ref_count++;
      state->ref_total++;
    }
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

/* Symbol path of the leaving block */
static void cpr_leave(fd_carrier_state_t *state, fd_cpr_block_t *entry, fd_symbol_block_t *out,
                      fd_error_fb_t *error, fd_freq_fb_t *freq) {
  int64_t last_ref = entry->ref_before;
  int64_t pair_sum = 0;

  error->valid = 0;
  freq->valid = 0;
  error->seq = entry->tag.seq;
  freq->seq = entry->tag.seq;
  freq->error = 0;
  if (!entry->frame.lock) {
    *out = entry->block;
    return;
  }

  for (int l = 0; l < fd_lanes; l++) {
    uint32_t index = (entry->frame.index + (uint32_t)l) % FD_FRAME_LEN;
    int64_t prev_id = -1;
    int64_t next_id = -1;
    uint32_t phi[2] = {0, 0};

    /* references around the lane within its lock interval */
    if (entry->ref_lane[l] >= 0) last_ref = entry->ref_first + entry->ref_lane[l];
    if (cpr_ref_exists(state, last_ref) && cpr_ref(state, last_ref)->interval == entry->interval)
      prev_id = last_ref;
    if (last_ref + 1 < state->ref_total) {
      if (cpr_ref(state, last_ref + 1)->interval == entry->interval) next_id = last_ref + 1;
    } else if (entry->interval > state->closed_interval) {
      fd_model_error("carrier look-ahead has no reference after lane %d", l);
    }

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
      for (int p = 0; p < 2; p++) {
        int64_t delta = fd_wrap((int64_t)phase_n[p] - (int64_t)phase_p[p], 16);
        phi[p] = (uint32_t)((int64_t)phase_p[p] + fd_round(delta * w, 16)) & 0xFFFF;
      }
    } else if (prev_id >= 0) {
      cpr_phase(state, prev_id, phi);
    } else if (next_id >= 0) {
      cpr_phase(state, next_id, phi);
    }

    {
      uint32_t lane_nco =
          (uint32_t)(((uint32_t)entry->nco.phase << 16) + (uint32_t)l * entry->nco.freq) >> 16;
      for (int p = 0; p < 2; p++) {
        const fd_cplx_t *z = p == 0 ? &entry->block.x[l] : &entry->block.y[l];
        fd_cplx_t *o = p == 0 ? &out->x[l] : &out->y[l];
        fd_cplx_t *e_out = p == 0 ? &error->error.x[l] : &error->error.y[l];
        int32_t c;
        int32_t s;
        fd_cplx_t e;
        int32_t dre;
        int32_t dim;
        fd_trig(phi[p], &c, &s);
        o->re = (int32_t)fd_sat(fd_round((int64_t)z->re * c + (int64_t)z->im * s, 12), 12);
        o->im = (int32_t)fd_sat(fd_round((int64_t)z->im * c - (int64_t)z->re * s, 12), 12);
        if (entry->known[l]) {
          dre = entry->known_value[p][l][0];
          dim = entry->known_value[p][l][1];
        } else {
          dre = cpr_decide(o->re, (uint32_t)entry->format[l]);
          dim = cpr_decide(o->im, (uint32_t)entry->format[l]);
        }
        e.re = dre - o->re;
        e.im = dim - o->im;
        *e_out = fd_rotate(e, (phi[p] + lane_nco) & 0xFFFF, 12);
      }
    }
  }
  error->valid = 1;

  /* frequency error from the pairs that end in this block */
  for (int r = 0; r < entry->ref_count; r++) {
    int64_t later = entry->ref_first + r;
    int64_t earlier = later - 1;
    uint32_t phase_l[2];
    uint32_t phase_e[2];
    if (!cpr_ref_exists(state, earlier)) continue;
    if (cpr_ref(state, earlier)->interval != cpr_ref(state, later)->interval) continue;
    cpr_phase(state, later, phase_l);
    cpr_phase(state, earlier, phase_e);
    for (int p = 0; p < 2; p++) pair_sum += fd_wrap((int64_t)phase_l[p] - (int64_t)phase_e[p], 16);
  }
  freq->error = (int32_t)fd_sat(pair_sum * ((int64_t)1 << (15 - fd_lane_w)), 24);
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
  if (state->queue_count <= lookahead) return 0;

  entry = &state->queue[state->queue_head];
  cpr_leave(state, entry, out, error, freq);
  *out_tag = entry->tag;
  *out_frame = entry->frame;
  state->queue_head = (state->queue_head + 1) % FD_CPR_BLOCKS_MAX;
  state->queue_count--;
  return 1;
}
