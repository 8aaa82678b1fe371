/* Frame synchronizer, one call per valid block */
#include "fd_model_units_b.h"

#include <string.h>

enum { PAIR_XX = 0, PAIR_YY = 1, PAIR_XY = 2, PAIR_YX = 3 };

/* Largest lag the equalizer's 15 T/2 taps can put between its outputs */
#define FD_FS_SAME_LAG 7

static void fs_load(fd_framesync_state_t *state, const fd_fs_cfg_t *fs_cfg,
                    const fd_frame_cfg_t *frame_cfg) {
  state->cfg = *fs_cfg;
  for (int j = 0; j < FD_HEADER_LEN; j++) {
    int a;
    int b;
    fd_known_signs(frame_cfg->seed_x, (uint32_t)j, &a, &b);
    state->hx[j][0] = a;
    state->hx[j][1] = b;
    fd_known_signs(frame_cfg->seed_y, (uint32_t)j, &a, &b);
    state->hy[j][0] = a;
    state->hy[j][1] = b;
  }
}

void fd_framesync_reset(fd_framesync_state_t *state, const fd_fs_cfg_t *fs_cfg,
                        const fd_frame_cfg_t *frame_cfg) {
  memset(state, 0, sizeof(*state));
  fs_load(state, fs_cfg, frame_cfg);
}

uint32_t fd_fs_status_pack(const fd_fs_status_t *status) {
  int dist_w = fd_lane_w + 1;
  uint32_t bits = 0;
  bits = (bits << 1) | (uint32_t)(status->same_header != 0);
  bits = (bits << 1) | (uint32_t)(status->lock != 0);
  bits = (bits << 1) | (uint32_t)(status->locked_event != 0);
  bits = (bits << 1) | (uint32_t)(status->unlocked_event != 0);
  bits = (bits << 1) | (uint32_t)(status->header_found != 0);
  bits = (bits << 1) | (uint32_t)(status->swap != 0);
  bits = (bits << dist_w) | ((uint32_t)status->lane_distance & ((1u << dist_w) - 1));
  bits = (bits << 2) | (status->quadrant_x & 3);
  bits = (bits << 2) | (status->quadrant_y & 3);
  return bits;
}

static int fs_level(int32_t x) { return (int)(2 * fd_rshift(x, 10) + 1); }

static uint32_t fs_quadrant(int64_t re, int64_t im) {
  int u_neg = (re - im) < 0;
  int v_neg = (re + im) < 0;
  if (!u_neg && !v_neg) return 0;
  if (u_neg && !v_neg) return 1;
  if (u_neg && v_neg) return 2;
  return 3;
}

/* Candidates of the oldest block in the window for one pair */
static void fs_pair(const fd_framesync_state_t *state, int pol, int ref, int hit[FD_LANES_MAX],
                    uint32_t quadrant[FD_LANES_MAX]) {
  const int(*h)[2] = ref == 0 ? state->hx : state->hy;
  for (int o = 0; o < fd_lanes; o++) {
    int64_t c_re = 0;
    int64_t c_im = 0;
    int64_t energy = 0;
    for (int j = 0; j < FD_HEADER_LEN; j++) {
      int position = o + j;
      int block = position / fd_lanes;
      int lane = position % fd_lanes;
      int r_re = state->rho[block][pol][lane][0];
      int r_im = state->rho[block][pol][lane][1];
      c_re += r_re * h[j][0] + r_im * h[j][1];
      c_im += r_im * h[j][0] - r_re * h[j][1];
      energy += r_re * r_re + r_im * r_im;
    }
    hit[o] = 2 * (c_re * c_re + c_im * c_im) > (int64_t)state->cfg.threshold * energy;
    quadrant[o] = fs_quadrant(c_re, c_im);
  }
}

static fd_fs_pair_result_t fs_lowest(const int hit[FD_LANES_MAX], const uint32_t quadrant[FD_LANES_MAX]) {
  fd_fs_pair_result_t result = {0, 0, 0};
  for (int o = 0; o < fd_lanes; o++) {
    if (hit[o]) {
      result.hit = 1;
      result.lane = o;
      result.quadrant = quadrant[o];
      break;
    }
  }
  return result;
}

/* One orientation of the header report, returns 1 when a pair forms */
static int fs_report(fd_fs_memory_t memory[2], fd_fs_pair_result_t a, fd_fs_pair_result_t b,
                     int32_t *distance, uint32_t *quadrant_a, uint32_t *quadrant_b) {
  int formed = 0;
  if (a.hit && b.hit) {
    *distance = b.lane - a.lane;
    *quadrant_a = a.quadrant;
    *quadrant_b = b.quadrant;
    formed = 1;
  } else if (a.hit && memory[1].valid && memory[1].lane > a.lane) {
    *distance = memory[1].lane - fd_lanes - a.lane;
    *quadrant_a = a.quadrant;
    *quadrant_b = memory[1].quadrant;
    formed = 1;
  } else if (b.hit && memory[0].valid && memory[0].lane > b.lane) {
    *distance = b.lane + fd_lanes - memory[0].lane;
    *quadrant_a = memory[0].quadrant;
    *quadrant_b = b.quadrant;
    formed = 1;
  }
  if (formed) {
    memory[0].valid = 0;
    memory[1].valid = 0;
  } else {
    memory[0].valid = a.hit;
    memory[0].lane = a.lane;
    memory[0].quadrant = a.quadrant;
    memory[1].valid = b.hit;
    memory[1].lane = b.lane;
    memory[1].quadrant = b.quadrant;
  }
  return formed;
}

/* One same-header orientation: the rules of the header report, each only for -7 <= d <= 7 */
static int fs_same(fd_fs_memory_t memory[2], fd_fs_pair_result_t a, fd_fs_pair_result_t b) {
  int formed = 0;
  if (a.hit && b.hit && b.lane - a.lane >= -FD_FS_SAME_LAG && b.lane - a.lane <= FD_FS_SAME_LAG)
    formed = 1;
  else if (a.hit && memory[1].valid && memory[1].lane > a.lane &&
           memory[1].lane - fd_lanes - a.lane >= -FD_FS_SAME_LAG)
    formed = 1;
  else if (b.hit && memory[0].valid && memory[0].lane > b.lane &&
           b.lane + fd_lanes - memory[0].lane <= FD_FS_SAME_LAG)
    formed = 1;
  if (formed) {
    memory[0].valid = 0;
    memory[1].valid = 0;
  } else {
    memory[0].valid = a.hit;
    memory[0].lane = a.lane;
    memory[0].quadrant = a.quadrant;
    memory[1].valid = b.hit;
    memory[1].lane = b.lane;
    memory[1].quadrant = b.quadrant;
  }
  return formed;
}

int fd_framesync_block(fd_framesync_state_t *state, const fd_symbol_block_t *in,
                       const fd_tag_t *tag, const fd_nco_tag_t *nco, const fd_fs_cfg_t *fs_cfg,
                       const fd_frame_cfg_t *frame_cfg, fd_symbol_block_t *out,
                       fd_tag_t *out_tag, fd_nco_tag_t *out_nco, fd_frame_tag_t *out_frame) {
  int window = fd_fs_window_blocks();
  int slot;
  int hit[4][FD_LANES_MAX];
  uint32_t quadrant[4][FD_LANES_MAX];
  fd_fs_pair_result_t result[4];
  uint32_t k_hits;
  uint32_t m_misses;
  uint32_t idx;
  int was_locked;
  int hits_at_start;
  int step4_missed = 0;
  int aligned_lane = -1;
  const fd_tag_t *old_tag;

  if (window > FD_FS_WINDOW_MAX) fd_model_error("frame sync window %d", window);

  /* settings at the marker, window shift */
  if (tag->commit) fs_load(state, fs_cfg, frame_cfg);
  slot = state->count;
  for (int l = 0; l < fd_lanes; l++) {
    state->rho[slot][0][l][0] = (int8_t)fs_level(in->x[l].re);
    state->rho[slot][0][l][1] = (int8_t)fs_level(in->x[l].im);
    state->rho[slot][1][l][0] = (int8_t)fs_level(in->y[l].re);
    state->rho[slot][1][l][1] = (int8_t)fs_level(in->y[l].im);
  }
  state->block[slot] = *in;
  state->tag[slot] = *tag;
  state->nco[slot] = *nco;
  state->count++;
  if (state->count < window) return 0;

  /* correlations of the oldest block */
  fs_pair(state, 0, 0, hit[PAIR_XX], quadrant[PAIR_XX]);
  fs_pair(state, 1, 1, hit[PAIR_YY], quadrant[PAIR_YY]);
  fs_pair(state, 1, 0, hit[PAIR_XY], quadrant[PAIR_XY]);
  fs_pair(state, 0, 1, hit[PAIR_YX], quadrant[PAIR_YX]);
  for (int p = 0; p < 4; p++) result[p] = fs_lowest(hit[p], quadrant[p]);
  for (int o = 0; o < fd_lanes; o++) {
    if (hit[PAIR_XX][o] && hit[PAIR_YY][o]) {
      aligned_lane = o;
      break;
    }
  }

  /* flywheel */
  old_tag = &state->tag[0];
  k_hits = state->cfg.lock_hits > 0 ? state->cfg.lock_hits : 1;
  m_misses = state->cfg.unlock_misses > 0 ? state->cfg.unlock_misses : 1;
  idx = (state->next + (old_tag->drop ? (uint32_t)fd_lanes : 0)) % FD_FRAME_LEN;
  was_locked = state->lock;
  hits_at_start = state->hits;
  {
    uint32_t e = (FD_FRAME_LEN - idx) % FD_FRAME_LEN;
    int at_header = e < (uint32_t)fd_lanes;
    int expected_hit = at_header && hit[PAIR_XX][e] && hit[PAIR_YY][e];
    if (state->lock) {
      if (at_header) {
        if (expected_hit) {
          state->misses = 0;
        } else {
          state->misses++;
          if (state->misses >= m_misses) {
            state->lock = 0;
            state->misses = 0;
          }
        }
      }
    } else if (state->hits != 0) {
      if (at_header) {
        if (expected_hit) {
          state->hits++;
          if (state->hits >= k_hits) {
            state->lock = 1;
            state->hits = 0;
          }
        } else {
          state->hits = 0;
          step4_missed = 1;
        }
      }
    }
  }
  if (!was_locked && (hits_at_start == 0 || step4_missed) && aligned_lane >= 0) {
    idx = (FD_FRAME_LEN - (uint32_t)aligned_lane) % FD_FRAME_LEN;
    state->hits = 1;
    if (k_hits == 1) {
      state->lock = 1;
      state->hits = 0;
    }
  }
  state->next = (idx + (uint32_t)fd_lanes) % FD_FRAME_LEN;

  /* sideband */
  out_frame->lock = state->lock;
  out_frame->index = idx;
  out_frame->cfg_epoch = !state->newest;
  if (old_tag->commit) state->newest = !state->newest;
  if (state->epoch == state->newest) {
    for (int l = 0; l < fd_lanes; l++) out_frame->epoch[l] = (uint8_t)state->epoch;
  } else if (!state->lock) {
    for (int l = 0; l < fd_lanes; l++) out_frame->epoch[l] = (uint8_t)state->newest;
    state->epoch = state->newest;
  } else {
    uint32_t s = (FD_FRAME_LEN - idx) % FD_FRAME_LEN;
    if (s < (uint32_t)fd_lanes) {
      for (int l = 0; l < fd_lanes; l++)
        out_frame->epoch[l] = (uint8_t)((uint32_t)l < s ? state->epoch : state->newest);
      state->epoch = state->newest;
    } else {
      for (int l = 0; l < fd_lanes; l++) out_frame->epoch[l] = (uint8_t)state->epoch;
    }
  }

  /* header report */
  {
    int32_t distance[2] = {0, 0};
    uint32_t qa[2] = {0, 0};
    uint32_t qb[2] = {0, 0};
    int straight = fs_report(state->memory[0], result[PAIR_XX], result[PAIR_YY], &distance[0], &qa[0], &qb[0]);
    int swapped = fs_report(state->memory[1], result[PAIR_XY], result[PAIR_YX], &distance[1], &qa[1], &qb[1]);
    int same_x = fs_same(state->same_memory[0], result[PAIR_XX], result[PAIR_XY]);
    int same_y = fs_same(state->same_memory[1], result[PAIR_YX], result[PAIR_YY]);
    state->status.same_header = (same_x || same_y) && !straight && !swapped && !state->lock;
    state->status.header_found = straight || swapped;
    if (straight) {
      state->status.swap = 0;
      state->status.lane_distance = distance[0];
      state->status.quadrant_x = qa[0];
      state->status.quadrant_y = qb[0];
    } else if (swapped) {
      state->status.swap = 1;
      state->status.lane_distance = distance[1];
      state->status.quadrant_x = qb[1];
      state->status.quadrant_y = qa[1];
    }
  }
  state->status.lock = state->lock;
  state->status.locked_event = state->lock && !state->last_lock;
  state->status.unlocked_event = !state->lock && state->last_lock;
  state->last_lock = state->lock;

  /* the oldest block leaves */
  *out = state->block[0];
  *out_tag = state->tag[0];
  *out_nco = state->nco[0];
  for (int b = 1; b < state->count; b++) {
    memcpy(state->rho[b - 1], state->rho[b], sizeof(state->rho[0]));
    state->block[b - 1] = state->block[b];
    state->tag[b - 1] = state->tag[b];
    state->nco[b - 1] = state->nco[b];
  }
  state->count--;
  return 1;
}
