/* Shared arithmetic, tables and packing of the reference model */
#include "fd_model.h"

#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <string.h>

int fd_lanes = 128;
int fd_spb = 256;
int fd_fft_n = 512;
int fd_lane_w = 7;
int fd_model_errors = 0;

void fd_model_error(const char *format, ...) {
  va_list args;
  fd_model_errors++;
  fprintf(stderr, "fd_model error: ");
  va_start(args, format);
  vfprintf(stderr, format, args);
  va_end(args);
  fprintf(stderr, "\n");
}

int fd_set_lanes(int lanes) {
  int width = 0;
  if (lanes < 2 || lanes > FD_LANES_MAX || (lanes & (lanes - 1)) != 0) {
    fd_model_error("unsupported LANES %d", lanes);
    return -1;
  }
  while ((1 << width) < lanes) width++;
  fd_lanes = lanes;
  fd_spb = 2 * lanes;
  fd_fft_n = 4 * lanes;
  fd_lane_w = width;
  return 0;
}

/* Constants that follow LANES, as in fd_pkg */
int fd_cpr_lookahead_blocks(void) {
  int front = (FD_CPR_FRONT_SYMBOLS + fd_lanes - 1) / fd_lanes;
  int halo = (FD_HALO_MAX + fd_lanes - 1) / fd_lanes;
  int back = (FD_CPR_INTERVAL_MAX + fd_lanes - 1) / fd_lanes;
  return front + halo + back;
}

int fd_cpr_front_blocks(void) { return (FD_CPR_FRONT_SYMBOLS + fd_lanes - 1) / fd_lanes; }

int fd_cpr_refs_max(void) { return (fd_lanes + 15) / 16 + 1; }

int fd_fs_window_blocks(void) {
  return (fd_lanes + FD_HEADER_LEN - 1 + fd_lanes - 1) / fd_lanes;
}

int fd_delay_cpr_path(void) {
  return FD_LAT_FOE + FD_LAT_FS + (fd_fs_window_blocks() - 1) + FD_LAT_CPR +
         fd_cpr_lookahead_blocks();
}

int fd_delay_eq_long(void) { return FD_LAT_EQ + fd_delay_cpr_path() + 16; }

int fd_delay_freq(void) { return fd_delay_cpr_path() + 8; }

/* Rounding and saturation */
int64_t fd_rshift(int64_t x, int k) {
  if (k <= 0) return x;
  if (k >= 63) return x < 0 ? -1 : 0;
  /* Floor division by 2^k without relying on the sign behaviour of >> */
  if (x >= 0) return x >> k;
  return -(((-x) + ((int64_t)1 << k) - 1) >> k);
}

int64_t fd_round(int64_t x, int k) {
  if (k <= 0) return x;
  return fd_rshift(x + ((int64_t)1 << (k - 1)), k);
}

int64_t fd_sat(int64_t x, int w) {
  int64_t high = ((int64_t)1 << (w - 1)) - 1;
  int64_t low = -((int64_t)1 << (w - 1));
  if (x > high) return high;
  if (x < low) return low;
  return x;
}

int fd_sat_hit(int64_t x, int w) { return fd_sat(x, w) != x; }

int64_t fd_wrap(int64_t x, int w) {
  uint64_t mask;
  uint64_t bits;
  if (w >= 64) return x;
  mask = ((uint64_t)1 << w) - 1;
  bits = (uint64_t)x & mask;
  if (bits & ((uint64_t)1 << (w - 1))) return (int64_t)(bits | ~mask);
  return (int64_t)bits;
}

int64_t fd_round_half_away(double v) {
  if (v >= 0) return (int64_t)floor(v + 0.5);
  return -(int64_t)floor(-v + 0.5);
}

/* Quarter-wave table sampled at bin centres */
static int32_t trig_table[256];
static int trig_table_ready = 0;

int32_t fd_trig_table(int a) {
  if (!trig_table_ready) {
    const double pi = 3.14159265358979323846;
    int i;
    for (i = 0; i < 256; i++)
      trig_table[i] = (int32_t)fd_round_half_away(4095.0 * sin(2.0 * pi * (i + 0.5) / 1024.0));
    trig_table_ready = 1;
  }
  return trig_table[a & 255];
}

void fd_trig(uint32_t phase, int32_t *cos_value, int32_t *sin_value) {
  uint32_t k = (phase & 0xFFFF) >> 6;
  uint32_t quadrant = (k >> 8) & 3;
  uint32_t a = k & 255;
  int32_t s = fd_trig_table((int)a);
  int32_t c = fd_trig_table((int)(255 - a));
  switch (quadrant) {
    case 0:
      *cos_value = c;
      *sin_value = s;
      break;
    case 1:
      *cos_value = -s;
      *sin_value = c;
      break;
    case 2:
      *cos_value = -c;
      *sin_value = -s;
      break;
    default:
      *cos_value = s;
      *sin_value = -c;
      break;
  }
}

fd_cplx_t fd_rotate(fd_cplx_t z, uint32_t phase, int width) {
  int32_t c;
  int32_t s;
  fd_cplx_t out;
  fd_trig(phase, &c, &s);
  out.re = (int32_t)fd_sat(fd_round((int64_t)z.re * c - (int64_t)z.im * s, FD_TRIG_FRAC), width);
  out.im = (int32_t)fd_sat(fd_round((int64_t)z.re * s + (int64_t)z.im * c, FD_TRIG_FRAC), width);
  return out;
}

/* Vectoring CORDIC */
const int32_t fd_cordic_atan[FD_CORDIC_ITER] = {8192, 4836, 2555, 1297, 651, 326, 163,
                                                81,   41,   20,   10,   5,   3,   1};

void fd_cordic(int64_t x, int64_t y, int in_w, uint32_t *phase, int64_t *magnitude) {
  int64_t angle = 0;
  int internal_w = in_w + 2;
  int i;
  if (x == 0 && y == 0) {
    *phase = 0;
    *magnitude = 0;
    return;
  }
  if (x < 0) {
    x = -x;
    y = -y;
    angle = 0x8000;
  }
  for (i = 0; i < FD_CORDIC_ITER; i++) {
    int64_t x_next;
    int64_t y_next;
    if (y >= 0) {
      x_next = x + fd_rshift(y, i);
      y_next = y - fd_rshift(x, i);
      angle += fd_cordic_atan[i];
    } else {
      x_next = x - fd_rshift(y, i);
      y_next = y + fd_rshift(x, i);
      angle -= fd_cordic_atan[i];
    }
    x = x_next;
    y = y_next;
    if (fd_sat_hit(x, internal_w) || fd_sat_hit(y, internal_w))
      fd_model_error("CORDIC leaves its %d-bit internal width", internal_w);
  }
  *phase = (uint32_t)angle & 0xFFFF;
  *magnitude = x;
}

/* Frame PRBS */
void fd_prbs_init(fd_prbs_t *prbs, uint32_t seed) { prbs->state = seed & 0x7FFF; }

int fd_prbs_step(fd_prbs_t *prbs) {
  int bit = (int)(((prbs->state >> 14) ^ (prbs->state >> 13)) & 1);
  prbs->state = ((prbs->state << 1) | (uint32_t)bit) & 0x7FFF;
  return bit;
}

uint32_t fd_prbs_symbol_bits(uint32_t seed, uint32_t index) {
  fd_prbs_t prbs;
  uint32_t i;
  int bit_i;
  int bit_q;
  fd_prbs_init(&prbs, seed);
  for (i = 0; i < 2 * index; i++) fd_prbs_step(&prbs);
  bit_i = fd_prbs_step(&prbs);
  bit_q = fd_prbs_step(&prbs);
  return ((uint32_t)bit_i << 1) | (uint32_t)bit_q;
}

fd_cplx_t fd_prbs_symbol(uint32_t seed, uint32_t index) {
  uint32_t bits = fd_prbs_symbol_bits(seed, index);
  fd_cplx_t z;
  z.re = (bits & 2) ? -FD_UNIT_QPSK : FD_UNIT_QPSK;
  z.im = (bits & 1) ? -FD_UNIT_QPSK : FD_UNIT_QPSK;
  return z;
}

int fd_frame_role(uint32_t index, uint32_t spacing) {
  index %= FD_FRAME_LEN;
  if (index < FD_HEADER_LEN) return 1;
  if (spacing != 0 && (index - FD_HEADER_LEN) % spacing == 0) return 2;
  return 0;
}

/* Packed vectors over 32-bit words, bit 0 is the LSB of word 0 */
uint64_t fd_bits_get(const uint32_t *words, int lsb, int width) {
  uint64_t value = 0;
  int i;
  for (i = 0; i < width; i++) {
    int bit = lsb + i;
    if ((words[bit >> 5] >> (bit & 31)) & 1) value |= (uint64_t)1 << i;
  }
  return value;
}

void fd_bits_put(uint32_t *words, int lsb, int width, uint64_t value) {
  int i;
  for (i = 0; i < width; i++) {
    int bit = lsb + i;
    uint32_t mask = (uint32_t)1 << (bit & 31);
    if ((value >> i) & 1)
      words[bit >> 5] |= mask;
    else
      words[bit >> 5] &= ~mask;
  }
}

int64_t fd_bits_get_signed(const uint32_t *words, int lsb, int width) {
  return fd_wrap((int64_t)fd_bits_get(words, lsb, width), width);
}

/* cplx_t is {re, im}, a vector puts element 0 lowest, a block is {x, y} */
#define FD_CPLX_BITS (2 * FD_DATA_W)

static void cplx_vec_unpack(const uint32_t *words, int lsb, int count, fd_cplx_t *vec) {
  int k;
  for (k = 0; k < count; k++) {
    int base = lsb + k * FD_CPLX_BITS;
    vec[k].im = (int32_t)fd_bits_get_signed(words, base, FD_DATA_W);
    vec[k].re = (int32_t)fd_bits_get_signed(words, base + FD_DATA_W, FD_DATA_W);
  }
}

static void cplx_vec_pack(const fd_cplx_t *vec, int lsb, int count, uint32_t *words) {
  int k;
  for (k = 0; k < count; k++) {
    int base = lsb + k * FD_CPLX_BITS;
    fd_bits_put(words, base, FD_DATA_W, (uint64_t)(int64_t)vec[k].im);
    fd_bits_put(words, base + FD_DATA_W, FD_DATA_W, (uint64_t)(int64_t)vec[k].re);
  }
}

int fd_sample_block_bits(void) { return 2 * fd_spb * FD_CPLX_BITS; }

int fd_symbol_block_bits(void) { return 2 * fd_lanes * FD_CPLX_BITS; }

void fd_sample_block_unpack(const uint32_t *words, fd_sample_block_t *block) {
  cplx_vec_unpack(words, 0, fd_spb, block->y);
  cplx_vec_unpack(words, fd_spb * FD_CPLX_BITS, fd_spb, block->x);
}

void fd_sample_block_pack(const fd_sample_block_t *block, uint32_t *words) {
  cplx_vec_pack(block->y, 0, fd_spb, words);
  cplx_vec_pack(block->x, fd_spb * FD_CPLX_BITS, fd_spb, words);
}

void fd_symbol_block_unpack(const uint32_t *words, fd_symbol_block_t *block) {
  cplx_vec_unpack(words, 0, fd_lanes, block->y);
  cplx_vec_unpack(words, fd_lanes * FD_CPLX_BITS, fd_lanes, block->x);
}

void fd_symbol_block_pack(const fd_symbol_block_t *block, uint32_t *words) {
  cplx_vec_pack(block->y, 0, fd_lanes, words);
  cplx_vec_pack(block->x, fd_lanes * FD_CPLX_BITS, fd_lanes, words);
}

void fd_adc_vec_unpack(const uint32_t *words, int8_t *samples) {
  int k;
  for (k = 0; k < fd_spb; k++) samples[k] = (int8_t)fd_bits_get_signed(words, k * FD_ADC_W, FD_ADC_W);
}

uint32_t fd_tag_pack(const fd_tag_t *tag) {
  return ((tag->seq & (FD_SEQ_MOD - 1)) << 2) | ((uint32_t)(tag->commit != 0) << 1) |
         (uint32_t)(tag->drop != 0);
}

void fd_tag_unpack(uint32_t bits, fd_tag_t *tag) {
  tag->seq = (bits >> 2) & (FD_SEQ_MOD - 1);
  tag->commit = (int)((bits >> 1) & 1);
  tag->drop = (int)(bits & 1);
}

/* Packed structs are read field by field from the most significant end */
typedef struct {
  const uint32_t *words;
  int position;
} field_reader_t;

static uint64_t read_field(field_reader_t *reader, int width) {
  reader->position -= width;
  return fd_bits_get(reader->words, reader->position, width);
}

static int64_t read_signed_field(field_reader_t *reader, int width) {
  return fd_wrap((int64_t)read_field(reader, width), width);
}

int fd_fe_cfg_bits(void) { return 12 + 24 + 3 + 12 + 24; }

void fd_fe_cfg_unpack(const uint32_t *words, fd_fe_cfg_t *cfg) {
  field_reader_t reader = {words, fd_fe_cfg_bits()};
  int t;
  for (t = 3; t >= 0; t--) cfg->skew_int[t] = (uint32_t)read_field(&reader, 3);
  for (t = 3; t >= 0; t--) cfg->skew_frac[t] = (uint32_t)read_field(&reader, 6);
  cfg->dc_enable = (int)read_field(&reader, 1);
  cfg->gain_enable = (int)read_field(&reader, 1);
  cfg->orth_enable = (int)read_field(&reader, 1);
  cfg->dc_shift = (uint32_t)read_field(&reader, 4);
  cfg->gain_shift = (uint32_t)read_field(&reader, 4);
  cfg->orth_shift = (uint32_t)read_field(&reader, 4);
  cfg->power_target = (uint32_t)read_field(&reader, 24);
}

int fd_cdc_cfg_bits(void) { return 32 + 16 + 1 + 32 + 32 + 24 + 24; }

void fd_cdc_cfg_unpack(const uint32_t *words, fd_cdc_cfg_t *cfg) {
  field_reader_t reader = {words, fd_cdc_cfg_bits()};
  cfg->beta = (int32_t)read_signed_field(&reader, 32);
  cfg->scan_blocks = (uint32_t)read_field(&reader, 16);
  cfg->scan_start = (int)read_field(&reader, 1);
  cfg->scan_min = (int32_t)read_signed_field(&reader, 32);
  cfg->scan_max = (int32_t)read_signed_field(&reader, 32);
  cfg->scan_coarse = (uint32_t)read_field(&reader, 24);
  cfg->scan_fine = (uint32_t)read_field(&reader, 24);
}

int fd_tr_cfg_bits(void) { return 3 + 4 * 5; }

void fd_tr_cfg_unpack(const uint32_t *words, fd_tr_cfg_t *cfg) {
  field_reader_t reader = {words, fd_tr_cfg_bits()};
  cfg->loop_enable = (int)read_field(&reader, 1);
  cfg->track = (int)read_field(&reader, 1);
  cfg->centroid_enable = (int)read_field(&reader, 1);
  cfg->kp_shift_acq = (uint32_t)read_field(&reader, 5);
  cfg->ki_shift_acq = (uint32_t)read_field(&reader, 5);
  cfg->kp_shift_trk = (uint32_t)read_field(&reader, 5);
  cfg->ki_shift_trk = (uint32_t)read_field(&reader, 5);
}

int fd_eq_cfg_bits(void) { return 2 + 2 + 1 + 1 + 1 + 4 + 1 + 15 + 1 + 16 + 8 + 1; }

void fd_eq_cfg_unpack(const uint32_t *words, fd_eq_cfg_t *cfg) {
  field_reader_t reader = {words, fd_eq_cfg_bits()};
  cfg->mode = (uint32_t)read_field(&reader, 2);
  cfg->format = (uint32_t)read_field(&reader, 2);
  cfg->freeze = (int)read_field(&reader, 1);
  cfg->tap_init = (int)read_field(&reader, 1);
  cfg->row_exchange = (int)read_field(&reader, 1);
  cfg->y_shift = (int32_t)read_signed_field(&reader, 4);
  cfg->y_reload = (int)read_field(&reader, 1);
  cfg->mu_shift_cma = (uint32_t)read_field(&reader, 5);
  cfg->mu_shift_rde = (uint32_t)read_field(&reader, 5);
  cfg->mu_shift_dd = (uint32_t)read_field(&reader, 5);
  cfg->guard_enable = (int)read_field(&reader, 1);
  cfg->guard_threshold = (uint32_t)read_field(&reader, 16);
  cfg->guard_blocks = (uint32_t)read_field(&reader, 8);
  cfg->center_enable = (int)read_field(&reader, 1);
}

/* tone_fb_t is {valid, seq, xx, xy, yx, yy}, each tone {re, im} of 32 bits */
int fd_tone_fb_bits(void) { return 1 + FD_SEQ_W + 4 * 64; }

void fd_tone_fb_unpack(const uint32_t *words, fd_tone_fb_t *tone) {
  field_reader_t reader = {words, fd_tone_fb_bits()};
  fd_tone_t *sums[4];
  int i;
  sums[0] = &tone->xx;
  sums[1] = &tone->xy;
  sums[2] = &tone->yx;
  sums[3] = &tone->yy;
  tone->valid = (int)read_field(&reader, 1);
  tone->seq = (uint32_t)read_field(&reader, FD_SEQ_W);
  for (i = 0; i < 4; i++) {
    sums[i]->re = read_signed_field(&reader, 32);
    sums[i]->im = read_signed_field(&reader, 32);
  }
}

void fd_tone_fb_pack(const fd_tone_fb_t *tone, uint32_t *words) {
  const fd_tone_t *sums[4];
  int position = fd_tone_fb_bits();
  int i;
  sums[0] = &tone->xx;
  sums[1] = &tone->xy;
  sums[2] = &tone->yx;
  sums[3] = &tone->yy;
  position -= 1;
  fd_bits_put(words, position, 1, (uint64_t)(tone->valid != 0));
  position -= FD_SEQ_W;
  fd_bits_put(words, position, FD_SEQ_W, tone->seq);
  for (i = 0; i < 4; i++) {
    position -= 32;
    fd_bits_put(words, position, 32, (uint64_t)sums[i]->re);
    position -= 32;
    fd_bits_put(words, position, 32, (uint64_t)sums[i]->im);
  }
}

int fd_foe_cfg_bits(void) { return FD_NCO_W + 1 + 5 + 1 + 24 + 24; }

void fd_foe_cfg_unpack(const uint32_t *words, fd_foe_cfg_t *cfg) {
  field_reader_t reader = {words, fd_foe_cfg_bits()};
  cfg->freq_base = (int32_t)read_signed_field(&reader, FD_NCO_W);
  cfg->track_enable = (int)read_field(&reader, 1);
  cfg->ki_shift = (uint32_t)read_field(&reader, 5);
  cfg->search_start = (int)read_field(&reader, 1);
  cfg->search_coarse = (uint32_t)read_field(&reader, 24);
  cfg->search_fine = (uint32_t)read_field(&reader, 24);
  cfg->format = 0;
}

int fd_fs_cfg_bits(void) { return 4 + 4 + 8; }

void fd_fs_cfg_unpack(const uint32_t *words, fd_fs_cfg_t *cfg) {
  field_reader_t reader = {words, fd_fs_cfg_bits()};
  cfg->lock_hits = (uint32_t)read_field(&reader, 4);
  cfg->unlock_misses = (uint32_t)read_field(&reader, 4);
  cfg->threshold = (uint32_t)read_field(&reader, 8);
}

int fd_frame_cfg_bits(void) {
  return 2 + FD_SPACING_W + 2 * FD_PRBS_W + 1 + 2 + 4 + 2 + 1 + 1 + 4 + 4;
}

void fd_frame_cfg_unpack(const uint32_t *words, fd_frame_cfg_t *cfg) {
  field_reader_t reader = {words, fd_frame_cfg_bits()};
  cfg->format = (uint32_t)read_field(&reader, 2);
  cfg->spacing = (uint32_t)read_field(&reader, FD_SPACING_W);
  cfg->seed_x = (uint32_t)read_field(&reader, FD_PRBS_W);
  cfg->seed_y = (uint32_t)read_field(&reader, FD_PRBS_W);
  cfg->blind = (int)read_field(&reader, 1);
  cfg->avg_m = (uint32_t)read_field(&reader, 2);
  cfg->window_n = (uint32_t)read_field(&reader, 4);
  cfg->ml_stages = (uint32_t)read_field(&reader, 2);
  cfg->bps_16 = (int)read_field(&reader, 1);
  cfg->triangular = (int)read_field(&reader, 1);
  cfg->noise_shift = (uint32_t)read_field(&reader, 4);
  cfg->llr_shift = (uint32_t)read_field(&reader, 4);
}

int fd_nco_tag_bits(void) { return FD_PHASE_W + FD_NCO_W; }

void fd_nco_tag_pack(const fd_nco_tag_t *tag, uint32_t *words) {
  fd_bits_put(words, FD_NCO_W, FD_PHASE_W, tag->phase);
  fd_bits_put(words, 0, FD_NCO_W, tag->freq);
}

void fd_nco_tag_unpack(const uint32_t *words, fd_nco_tag_t *tag) {
  tag->phase = (uint32_t)fd_bits_get(words, FD_NCO_W, FD_PHASE_W);
  tag->freq = (uint32_t)fd_bits_get(words, 0, FD_NCO_W);
}

int fd_frame_tag_bits(void) { return 1 + FD_INDEX_W + fd_lanes + 1; }

void fd_frame_tag_pack(const fd_frame_tag_t *tag, uint32_t *words) {
  int l;
  fd_bits_put(words, 0, 1, (uint64_t)(tag->cfg_epoch != 0));
  for (l = 0; l < fd_lanes; l++) fd_bits_put(words, 1 + l, 1, (uint64_t)(tag->epoch[l] != 0));
  fd_bits_put(words, 1 + fd_lanes, FD_INDEX_W, tag->index);
  fd_bits_put(words, 1 + fd_lanes + FD_INDEX_W, 1, (uint64_t)(tag->lock != 0));
}

void fd_frame_tag_unpack(const uint32_t *words, fd_frame_tag_t *tag) {
  int l;
  tag->cfg_epoch = (int)fd_bits_get(words, 0, 1);
  for (l = 0; l < fd_lanes; l++) tag->epoch[l] = (uint8_t)fd_bits_get(words, 1 + l, 1);
  tag->index = (uint32_t)fd_bits_get(words, 1 + fd_lanes, FD_INDEX_W);
  tag->lock = (int)fd_bits_get(words, 1 + fd_lanes + FD_INDEX_W, 1);
}

/* Feedback headers sit above their content */
int fd_centroid_fb_bits(void) { return 1 + FD_SEQ_W + 8; }

void fd_centroid_fb_pack(const fd_centroid_fb_t *feedback, uint32_t *words) {
  fd_bits_put(words, 0, 8, (uint64_t)(int64_t)feedback->offset);
  fd_bits_put(words, 8, FD_SEQ_W, feedback->seq);
  fd_bits_put(words, 8 + FD_SEQ_W, 1, (uint64_t)(feedback->valid != 0));
}

void fd_centroid_fb_unpack(const uint32_t *words, fd_centroid_fb_t *feedback) {
  feedback->offset = (int32_t)fd_bits_get_signed(words, 0, 8);
  feedback->seq = (uint32_t)fd_bits_get(words, 8, FD_SEQ_W);
  feedback->valid = (int)fd_bits_get(words, 8 + FD_SEQ_W, 1);
}

int fd_centre_shift_bits(void) { return 2 + 4 * FD_CPLX_BITS; }

void fd_centre_shift_pack(const fd_centre_shift_t *centre, uint32_t *words) {
  cplx_vec_pack(centre->y, 0, 2, words);
  cplx_vec_pack(centre->x, 2 * FD_CPLX_BITS, 2, words);
  fd_bits_put(words, 4 * FD_CPLX_BITS, 2, (uint64_t)(int64_t)centre->step);
}

void fd_centre_shift_unpack(const uint32_t *words, fd_centre_shift_t *centre) {
  cplx_vec_unpack(words, 0, 2, centre->y);
  cplx_vec_unpack(words, 2 * FD_CPLX_BITS, 2, centre->x);
  centre->step = (int32_t)fd_bits_get_signed(words, 4 * FD_CPLX_BITS, 2);
}

int fd_error_fb_bits(void) { return 1 + FD_SEQ_W + fd_symbol_block_bits(); }

void fd_error_fb_pack(const fd_error_fb_t *feedback, uint32_t *words) {
  int content = fd_symbol_block_bits();
  fd_symbol_block_pack(&feedback->error, words);
  fd_bits_put(words, content, FD_SEQ_W, feedback->seq);
  fd_bits_put(words, content + FD_SEQ_W, 1, (uint64_t)(feedback->valid != 0));
}

void fd_error_fb_unpack(const uint32_t *words, fd_error_fb_t *feedback) {
  int content = fd_symbol_block_bits();
  fd_symbol_block_unpack(words, &feedback->error);
  feedback->seq = (uint32_t)fd_bits_get(words, content, FD_SEQ_W);
  feedback->valid = (int)fd_bits_get(words, content + FD_SEQ_W, 1);
}

int fd_freq_fb_bits(void) { return 1 + FD_SEQ_W + 24; }

void fd_freq_fb_pack(const fd_freq_fb_t *feedback, uint32_t *words) {
  fd_bits_put(words, 0, 24, (uint64_t)(int64_t)feedback->error);
  fd_bits_put(words, 24, FD_SEQ_W, feedback->seq);
  fd_bits_put(words, 24 + FD_SEQ_W, 1, (uint64_t)(feedback->valid != 0));
}

void fd_freq_fb_unpack(const uint32_t *words, fd_freq_fb_t *feedback) {
  feedback->error = (int32_t)fd_bits_get_signed(words, 0, 24);
  feedback->seq = (uint32_t)fd_bits_get(words, 24, FD_SEQ_W);
  feedback->valid = (int)fd_bits_get(words, 24 + FD_SEQ_W, 1);
}
