/* Demapper, one call per valid block */
#include "fd_model_units_b.h"

#include <string.h>

static uint32_t dm_reciprocal(int64_t n) { return (uint32_t)((131072 + n) / (2 * n)); }

static int32_t dm_unit(uint32_t format) {
  return format == FD_FMT_16QAM ? FD_UNIT_16QAM : format == FD_FMT_64QAM ? FD_UNIT_64QAM : FD_UNIT_QPSK;
}

void fd_demapper_reset(fd_demapper_state_t *state, const fd_frame_cfg_t *active) {
  memset(state, 0, sizeof(*state));
  state->copy[0] = *active;
  state->copy[1] = *active;
  state->noise[0] = 16384;
  state->noise[1] = 16384;
}

uint32_t fd_dm_gain(uint32_t noise, uint32_t format, uint32_t llr_shift) {
  int64_t q = noise > 0 ? noise : 1;
  int x = 0;
  int64_t n;
  int64_t v;
  int s;
  int64_t gain;
  while (x < 63 && (q >> (x + 1)) != 0) x++;
  n = x >= 7 ? q >> (x - 7) : q << (7 - x);
  v = 4 * (int64_t)dm_unit(format) * dm_reciprocal(n);
  s = x - 7 - (int)llr_shift;
  gain = s > 0 ? fd_round(v, s) : v * ((int64_t)1 << (-s));
  if (gain > 65535) gain = 65535;
  return (uint32_t)gain;
}

static int8_t dm_field(int64_t t, uint32_t gain) {
  return (int8_t)fd_sat(fd_round(t * (int64_t)gain, 20), FD_LLR_W);
}

void fd_dm_llr(const fd_cplx_t *z, uint32_t format, uint32_t gain, int8_t *fields) {
  int64_t u = dm_unit(format);
  memset(fields, 0, FD_LLR_FIELDS);
  if (format == FD_FMT_QPSK) {
    fields[0] = dm_field(z->re, gain);
    fields[1] = dm_field(z->im, gain);
  } else if (format == FD_FMT_16QAM) {
    int64_t coord[2] = {z->re, z->im};
    for (int d = 0; d < 2; d++) {
      int64_t y = coord[d];
      int64_t magnitude = y < 0 ? -y : y;
      int64_t sign_term = magnitude <= 2 * u ? y : (y > 0 ? 2 * (y - u) : 2 * (y + u));
      fields[2 * d] = dm_field(sign_term, gain);
      fields[2 * d + 1] = dm_field(2 * u - magnitude, gain);
    }
  } else if (format == FD_FMT_64QAM) {
    int64_t coord[2] = {z->re, z->im};
    for (int d = 0; d < 2; d++) {
      int64_t y = coord[d];
      int64_t a = y < 0 ? -y : y;
      int64_t r = (a > 2 * u) + (a > 4 * u) + (a > 6 * u);
      int64_t sign_term = (y < 0 ? -1 : 1) * ((r + 1) * a - r * (r + 1) * u);
      int64_t middle = (a > 4 * u ? a - 4 * u : 4 * u - a) - 2 * u;
      int64_t inner = r == 0 ? 6 * u - 2 * a : r == 3 ? 10 * u - 2 * a : 4 * u - a;
      fields[3 * d] = dm_field(sign_term, gain);
      fields[3 * d + 1] = dm_field(middle, gain);
      fields[3 * d + 2] = dm_field(inner, gain);
    }
  }
}

/* Quadrant of a point, a quarter turn adding one */
static int dm_quadrant(const fd_cplx_t *z) {
  static const int quadrant[2][2] = {{0, 3}, {1, 2}}; /* [re < 0][im < 0] */
  return quadrant[z->re < 0][z->im < 0];
}

static int dm_magnitude(int value) { return value < 0 ? -value : value; }

/* Differential decoding of one blind payload lane of one polarization. The fields come in as
 * in pilot mode and leave with the magnitude fields in the quadrant 0 frame and the quadrant
 * difference to the reference in the sign fields. */
static void dm_differential(fd_demapper_state_t *state, int pol, const fd_cplx_t *z,
                            uint32_t format, int8_t *fields) {
  static const int difference_bits[4][2] = {{0, 0}, {1, 0}, {1, 1}, {0, 1}};
  int half = format == FD_FMT_64QAM ? 3 : format == FD_FMT_16QAM ? 2 : 1;
  int quadrant = dm_quadrant(z);
  int magnitude[2] = {dm_magnitude(fields[0]), dm_magnitude(fields[half])};
  int reference = state->reference_valid[pol] ? state->reference_quadrant[pol] : 0;
  int mu = 31;
  int difference;

  if (state->reference_valid[pol]) {
    for (int d = 0; d < 2; d++)
      if (state->reference_magnitude[pol][d] < mu) mu = state->reference_magnitude[pol][d];
  }
  for (int d = 0; d < 2; d++)
    if (magnitude[d] < mu) mu = magnitude[d];

  if (quadrant & 1) {
    for (int j = 1; j < half; j++) {
      int8_t swap = fields[j];
      fields[j] = fields[half + j];
      fields[half + j] = swap;
    }
  }
  difference = (quadrant - reference) & 3;
  fields[0] = (int8_t)(difference_bits[difference][0] ? -mu : mu);
  fields[half] = (int8_t)(difference_bits[difference][1] ? -mu : mu);

  state->reference_valid[pol] = 1;
  state->reference_quadrant[pol] = quadrant;
  state->reference_magnitude[pol][0] = magnitude[0];
  state->reference_magnitude[pol][1] = magnitude[1];
}

static void dm_emit(fd_demapper_state_t *state, int count, fd_dm_word_t *word) {
  memset(word, 0, sizeof(*word));
  word->valid = 1;
  for (int l = 0; l < count; l++) {
    const fd_dm_symbol_t *symbol = &state->buffer[l];
    memcpy(word->llr[0][l], symbol->llr[0], FD_LLR_FIELDS);
    memcpy(word->llr[1][l], symbol->llr[1], FD_LLR_FIELDS);
    word->lane_mask[l] = 1;
    if (symbol->damaged) word->damaged = 1;
    if (symbol->frame_start) {
      word->frame_start = 1;
      word->start_lane = (uint32_t)l;
    }
  }
  memmove(&state->buffer[0], &state->buffer[count],
          (size_t)(state->buffered - count) * sizeof(state->buffer[0]));
  state->buffered -= count;
}

int fd_demapper_block(fd_demapper_state_t *state, const fd_symbol_block_t *in,
                      const fd_tag_t *tag, const fd_frame_tag_t *frame,
                      const fd_frame_cfg_t *active, fd_dm_word_t *word, int *commit_done,
                      int *payload_count, int *pilot_count, int *header_count) {
  fd_lane_cfg_t lane_cfg[2];
  uint32_t gain[2][2];
  int role[FD_LANES_MAX];

  memset(word, 0, sizeof(*word));
  *commit_done = 0;
  *payload_count = 0;
  *pilot_count = 0;
  *header_count = 0;

  /* copies, arming and commit done */
  if (tag->commit) {
    state->copy[frame->cfg_epoch & 1] = *active;
    state->armed = 1;
    state->armed_copy = frame->cfg_epoch & 1;
  }
  if (state->armed && (frame->epoch[0] & 1) == state->armed_copy) {
    *commit_done = 1;
    state->armed = 0;
  }
  fd_lane_cfg_from(&state->copy[0], &lane_cfg[0]);
  fd_lane_cfg_from(&state->copy[1], &lane_cfg[1]);

  /* unlocked block, flush on the first one */
  if (!frame->lock) {
    int flushed = 0;
    if (state->last_lock && state->buffered > 0) {
      dm_emit(state, state->buffered, word);
      flushed = 1;
    }
    state->damaged_state = 0;
    state->last_lock = 0;
    state->reference_valid[0] = 0;
    state->reference_valid[1] = 0;
    return flushed;
  }
  state->last_lock = 1;

  /* lane roles and noise estimate */
  {
    int64_t energy[2] = {0, 0};
    int pilots = 0;
    for (int l = 0; l < fd_lanes; l++) {
      uint32_t index = (frame->index + (uint32_t)l) % FD_FRAME_LEN;
      const fd_lane_cfg_t *lane = &lane_cfg[frame->epoch[l] & 1];
      role[l] = fd_lane_role(index, lane);
      if (role[l] == 0) (*payload_count)++;
      if (role[l] == 1) (*header_count)++;
      if (role[l] == 2) {
        (*pilot_count)++;
        pilots++;
        for (int p = 0; p < 2; p++) {
          const fd_cplx_t *z = p == 0 ? &in->x[l] : &in->y[l];
          int a;
          int b;
          int64_t e_re;
          int64_t e_im;
          if (state->copy[frame->epoch[l] & 1].blind) {
            a = z->re < 0 ? -1 : 1;
            b = z->im < 0 ? -1 : 1;
          } else {
            fd_known_signs(lane->seed[p], index, &a, &b);
          }
          e_re = (int64_t)z->re - a * FD_UNIT_QPSK;
          e_im = (int64_t)z->im - b * FD_UNIT_QPSK;
          energy[p] += e_re * e_re + e_im * e_im;
        }
      }
    }
    if (pilots > 0) {
      uint32_t shift = lane_cfg[frame->epoch[0] & 1].noise_shift;
      for (int p = 0; p < 2; p++) {
        int64_t m = fd_round(energy[p] * (int64_t)dm_reciprocal(pilots), 16);
        int64_t noise = (int64_t)state->noise[p] + fd_rshift(m - (int64_t)state->noise[p], (int)shift);
        if (energy[p] >= ((int64_t)1 << 27)) fd_model_error("pilot error energy leaves 27 bits");
        if (noise < 0 || noise >= ((int64_t)1 << 24)) fd_model_error("noise power leaves 24 bits");
        state->noise[p] = (uint32_t)noise;
      }
    }
  }

  /* gains per copy and polarization */
  for (int c = 0; c < 2; c++)
    for (int p = 0; p < 2; p++) {
      gain[c][p] = fd_dm_gain(state->noise[p], lane_cfg[c].format, lane_cfg[c].llr_shift);
      state->gain[c][p] = gain[c][p];
    }

  /* damaged marks, cleared by a frame start on lane 0 before the drop sets them */
  if (frame->index % FD_FRAME_LEN == 0) state->damaged_state = 0;
  if (tag->drop) {
    for (int k = 0; k < state->buffered; k++) state->buffer[k].damaged = 1;
    state->damaged_state = 1;
  }

  /* payload in lane order */
  for (int l = 0; l < fd_lanes; l++) {
    uint32_t index = (frame->index + (uint32_t)l) % FD_FRAME_LEN;
    int copy = frame->epoch[l] & 1;
    fd_dm_symbol_t *symbol;
    if (index == 0 && l > 0) state->damaged_state = 0;
    if (role[l] != 0) continue;
    if (index == 65) {
      state->reference_valid[0] = 0;
      state->reference_valid[1] = 0;
    }
    symbol = &state->buffer[state->buffered++];
    fd_dm_llr(&in->x[l], lane_cfg[copy].format, gain[copy][0], symbol->llr[0]);
    fd_dm_llr(&in->y[l], lane_cfg[copy].format, gain[copy][1], symbol->llr[1]);
    if (state->copy[copy].blind) {
      dm_differential(state, 0, &in->x[l], lane_cfg[copy].format, symbol->llr[0]);
      dm_differential(state, 1, &in->y[l], lane_cfg[copy].format, symbol->llr[1]);
    }
    symbol->damaged = state->damaged_state;
    symbol->frame_start = index == 65;
  }

  if (state->buffered >= fd_lanes) {
    dm_emit(state, fd_lanes, word);
    return 1;
  }
  return 0;
}

int fd_llr_block_bits(void) { return 2 * fd_lanes * FD_LLR_FIELDS * FD_LLR_W; }

/* llr_block_t is {x, y}, lane 0 lowest, field 0 lowest in a lane */
void fd_dm_word_pack_llr(const fd_dm_word_t *word, uint32_t *words) {
  int lane_bits = FD_LLR_FIELDS * FD_LLR_W;
  for (int p = 0; p < 2; p++) {
    int base = p == 0 ? fd_lanes * lane_bits : 0;
    for (int l = 0; l < fd_lanes; l++)
      for (int f = 0; f < FD_LLR_FIELDS; f++)
        fd_bits_put(words, base + l * lane_bits + f * FD_LLR_W, FD_LLR_W,
                    (uint64_t)(int64_t)word->llr[p][l][f]);
  }
}
