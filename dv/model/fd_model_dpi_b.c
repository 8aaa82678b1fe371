/* DPI wrappers for the symbol-domain units and their testbench stimulus */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "fd_model.h"
#include "fd_model_units_b.h"

/* Stimulus generator ------------------------------------------------------ */

/* The stimulus keeps its own PRBS on purpose, so that the frame content the
 * testbenches send does not share code with the model under comparison. */

#define GEN_HISTORY 1024
#define FD_PI 3.14159265358979323846

typedef struct {
  uint64_t rng;
  int lanes;
  uint32_t seed_x;
  uint32_t seed_y;
  uint32_t format;
  uint32_t spacing;
  uint32_t next_format;
  uint32_t next_spacing;
  uint32_t index;
  uint32_t prbs_x;
  uint32_t prbs_y;
  int noise_only;
  int swap;
  int quad_x;
  int quad_y;
  double noise_rms;
  double phase;     /* turns */
  double freq;      /* turns per symbol */
  double linewidth; /* Wiener step RMS in turns */
  double amplitude;
  int step_index;   /* frame index that gets the phase step, -1 for none */
  double step_turns;
  int y_delay;
  int y_ring_pos;
  int32_t y_ring[256][2];
  uint32_t slot;
  /* transmitted symbols and injected phase per generated block */
  int32_t tx_re[GEN_HISTORY][2][FD_LANES_MAX];
  int32_t tx_im[GEN_HISTORY][2][FD_LANES_MAX];
  uint32_t tx_phase[GEN_HISTORY][FD_LANES_MAX];
  uint32_t tx_index[GEN_HISTORY];
} gen_state_t;

static gen_state_t gen;

static uint64_t gen_next(void) {
  uint64_t z = (gen.rng += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double gen_uniform(void) { return ((double)(gen_next() >> 11) + 0.5) / 9007199254740992.0; }

static double gen_gauss(void) {
  double u1 = gen_uniform();
  double u2 = gen_uniform();
  return sqrt(-2.0 * log(u1)) * cos(2.0 * FD_PI * u2);
}

static int gen_prbs_bit(uint32_t *state) {
  int b = (int)(((*state >> 14) ^ (*state >> 13)) & 1u);
  *state = ((*state << 1) & 0x7FFFu) | (uint32_t)b;
  return b;
}

static int32_t gen_level(uint32_t format) {
  uint64_t r = gen_next();
  if (format == FD_FMT_QPSK || format == 3) return (r & 1) ? -FD_UNIT_QPSK : FD_UNIT_QPSK;
  if (format == FD_FMT_16QAM) {
    static const int32_t level[4] = {-3, -1, 1, 3};
    return level[r & 3] * FD_UNIT_16QAM;
  }
  {
    static const int32_t level[8] = {-7, -5, -3, -1, 1, 3, 5, 7};
    return level[r & 7] * FD_UNIT_64QAM;
  }
}

static int32_t gen_quantize(double v) {
  double r = floor(v + 0.5);
  if (r > 2047.0) r = 2047.0;
  if (r < -2048.0) r = -2048.0;
  return (int32_t)r;
}

void fdb_gen_init(int lanes, int seed) {
  memset(&gen, 0, sizeof(gen));
  gen.rng = 0x5DEECE66Dull ^ ((uint64_t)(uint32_t)seed << 17);
  gen.lanes = lanes;
  gen.seed_x = FD_SEED_X_DEFAULT;
  gen.seed_y = FD_SEED_Y_DEFAULT;
  gen.format = FD_FMT_QPSK;
  gen.spacing = 32;
  gen.next_format = gen.format;
  gen.next_spacing = gen.spacing;
  gen.prbs_x = gen.seed_x;
  gen.prbs_y = gen.seed_y;
  gen.amplitude = 1.0;
  gen.step_index = -1;
}

int fdb_gen_random(int range) {
  if (range <= 0) return 0;
  return (int)(gen_next() % (uint64_t)range);
}

void fdb_gen_seeds(int seed_x, int seed_y) {
  gen.seed_x = (uint32_t)seed_x & 0x7FFFu;
  gen.seed_y = (uint32_t)seed_y & 0x7FFFu;
}

/* Format and spacing from the next frame start on */
void fdb_gen_frame(int format, int spacing) {
  gen.next_format = (uint32_t)format & 3u;
  gen.next_spacing = spacing < FD_SPACING_MIN   ? FD_SPACING_MIN
                     : spacing > FD_SPACING_MAX ? FD_SPACING_MAX
                                                : (uint32_t)spacing;
}

/* Moves the stream to a frame index, also used to start mid-frame */
void fdb_gen_index(int index) {
  uint32_t target = (uint32_t)index & (FD_FRAME_LEN - 1);
  gen.index = 0;
  gen.prbs_x = gen.seed_x;
  gen.prbs_y = gen.seed_y;
  gen.format = gen.next_format;
  gen.spacing = gen.next_spacing;
  while (gen.index < target) {
    gen_prbs_bit(&gen.prbs_x);
    gen_prbs_bit(&gen.prbs_x);
    gen_prbs_bit(&gen.prbs_y);
    gen_prbs_bit(&gen.prbs_y);
    gen.index++;
  }
}

void fdb_gen_channel(int noise_only, double noise_rms, double amplitude, int swap, int quad_x,
                     int quad_y) {
  gen.noise_only = noise_only;
  gen.noise_rms = noise_rms;
  gen.amplitude = amplitude;
  gen.swap = swap;
  gen.quad_x = quad_x & 3;
  gen.quad_y = quad_y & 3;
}

/* Y arrives later than X by a number of symbols, below 256 */
void fdb_gen_y_delay(int symbols) { gen.y_delay = symbols & 255; }

/* Phase in turns, frequency in turns per symbol, Wiener step RMS in turns */
void fdb_gen_phase(double phase, double freq, double linewidth) {
  gen.phase = phase;
  gen.freq = freq;
  gen.linewidth = linewidth;
}

static int gen_role(uint32_t index, uint32_t spacing) {
  if (index < FD_HEADER_LEN) return 1;
  if (((index - FD_HEADER_LEN) % spacing) == 0) return 2;
  return 0;
}

static void gen_symbol(int32_t *re, int32_t *im, int *known) {
  int bx0;
  int bx1;
  int by0;
  int by1;
  if (gen.index == 0) {
    gen.format = gen.next_format;
    gen.spacing = gen.next_spacing;
  }
  bx0 = gen_prbs_bit(&gen.prbs_x);
  bx1 = gen_prbs_bit(&gen.prbs_x);
  by0 = gen_prbs_bit(&gen.prbs_y);
  by1 = gen_prbs_bit(&gen.prbs_y);
  if (gen_role(gen.index, gen.spacing) != 0) {
    re[0] = bx0 ? -FD_UNIT_QPSK : FD_UNIT_QPSK;
    im[0] = bx1 ? -FD_UNIT_QPSK : FD_UNIT_QPSK;
    re[1] = by0 ? -FD_UNIT_QPSK : FD_UNIT_QPSK;
    im[1] = by1 ? -FD_UNIT_QPSK : FD_UNIT_QPSK;
    *known = 1;
  } else {
    re[0] = gen_level(gen.format);
    im[0] = gen_level(gen.format);
    re[1] = gen_level(gen.format);
    im[1] = gen_level(gen.format);
    *known = 0;
  }
}

static void gen_advance_index(void) {
  gen.index++;
  if (gen.index == FD_FRAME_LEN) {
    gen.index = 0;
    gen.prbs_x = gen.seed_x;
    gen.prbs_y = gen.seed_y;
  }
}

/* A phase step of some turns on the next symbol with this frame index */
void fdb_gen_step(int index, double turns) {
  gen.step_index = index & (FD_FRAME_LEN - 1);
  gen.step_turns = turns;
}

static void gen_apply_step(void) {
  if (gen.step_index != (int)gen.index) return;
  gen.phase += gen.step_turns;
  gen.phase -= floor(gen.phase);
  gen.step_index = -1;
}

/* Next block of LANES symbols per polarization into a symbol_block_t vector.
 * Returns the frame index of lane 0 and keeps the block in history slot. */
int fdb_gen_block(uint32_t *words, int slot) {
  fd_symbol_block_t block;
  int s = slot & (GEN_HISTORY - 1);
  int index0 = (int)gen.index;
  gen.tx_index[s] = gen.index;
  for (int l = 0; l < gen.lanes; l++) {
    int32_t re[2];
    int32_t im[2];
    int known;
    gen_apply_step();
    gen_symbol(re, im, &known);
    for (int p = 0; p < 2; p++) {
      gen.tx_re[s][p][l] = re[p];
      gen.tx_im[s][p][l] = im[p];
    }
    double turns = gen.phase - floor(gen.phase);
    gen.tx_phase[s][l] = (uint32_t)llround(turns * 65536.0) & 0xFFFFu;
    double c = cos(2.0 * FD_PI * gen.phase);
    double sn = sin(2.0 * FD_PI * gen.phase);
    for (int p = 0; p < 2; p++) {
      int src = gen.swap ? 1 - p : p;
      double a = gen.noise_only ? 0.0 : gen.amplitude * re[src];
      double b = gen.noise_only ? 0.0 : gen.amplitude * im[src];
      int quad = p == 0 ? gen.quad_x : gen.quad_y;
      for (int q = 0; q < quad; q++) {
        double t = a;
        a = -b;
        b = t;
      }
      double out_re = a * c - b * sn + gen.noise_rms * gen_gauss();
      double out_im = a * sn + b * c + gen.noise_rms * gen_gauss();
      fd_cplx_t *dst = p == 0 ? &block.x[l] : &block.y[l];
      dst->re = gen_quantize(out_re);
      dst->im = gen_quantize(out_im);
      if (p == 1) {
        int pos = gen.y_ring_pos;
        int back = (pos - gen.y_delay) & 255;
        gen.y_ring[pos][0] = dst->re;
        gen.y_ring[pos][1] = dst->im;
        dst->re = gen.y_ring[back][0];
        dst->im = gen.y_ring[back][1];
        gen.y_ring_pos = (pos + 1) & 255;
      }
    }
    gen.phase += gen.freq + gen.linewidth * gen_gauss();
    gen.phase -= floor(gen.phase);
    gen_advance_index();
  }
  fd_symbol_block_pack(&block, words);
  return index0;
}

/* A block the repacker dropped, its symbols never reach the unit */
void fdb_gen_skip(void) {
  for (int l = 0; l < gen.lanes; l++) {
    int32_t re[2];
    int32_t im[2];
    int known;
    gen_apply_step();
    gen_symbol(re, im, &known);
    gen.phase += gen.freq + gen.linewidth * gen_gauss();
    gen.phase -= floor(gen.phase);
    gen_advance_index();
  }
}

int fdb_gen_tx(int slot, int pol, int lane, int imag) {
  int s = slot & (GEN_HISTORY - 1);
  return imag ? gen.tx_im[s][pol & 1][lane] : gen.tx_re[s][pol & 1][lane];
}

int fdb_gen_tx_phase(int slot, int lane) { return (int)gen.tx_phase[slot & (GEN_HISTORY - 1)][lane]; }

int fdb_gen_tx_index(int slot) { return (int)gen.tx_index[slot & (GEN_HISTORY - 1)]; }

int fdb_gen_current_index(void) { return (int)gen.index; }

/* Model wrappers ---------------------------------------------------------- */

static fd_freq_state_t freq_state;
static fd_framesync_state_t fs_state;
static fd_carrier_state_t cpr_state;
static fd_demapper_state_t dm_state;

int fdb_init(int lanes) { return fd_set_lanes(lanes); }

int fdb_model_errors(void) { return fd_model_errors; }

/* Frequency offset estimator */
void fdb_freq_reset(const uint32_t *cfg_bits) {
  fd_foe_cfg_t cfg;
  fd_foe_cfg_unpack(cfg_bits, &cfg);
  fd_freq_reset(&freq_state, &cfg);
}

void fdb_freq_feedback(const uint32_t *fb_bits) {
  fd_freq_fb_t feedback;
  fd_freq_fb_unpack(fb_bits, &feedback);
  fd_freq_feedback(&freq_state, &feedback);
}

void fdb_freq_block(const uint32_t *block_bits, int tag_bits, const uint32_t *cfg_bits,
                    uint32_t *out_bits, uint32_t *nco_bits, uint32_t *status_bits) {
  fd_symbol_block_t in;
  fd_symbol_block_t out;
  fd_tag_t tag;
  fd_foe_cfg_t cfg;
  fd_nco_tag_t nco;
  uint64_t status;
  fd_symbol_block_unpack(block_bits, &in);
  fd_tag_unpack((uint32_t)tag_bits, &tag);
  fd_foe_cfg_unpack(cfg_bits, &cfg);
  fd_freq_block(&freq_state, &in, &tag, &cfg, &out, &nco);
  fd_symbol_block_pack(&out, out_bits);
  fd_nco_tag_pack(&nco, nco_bits);
  status = fd_foe_status_pack(&freq_state.status);
  fd_bits_put(status_bits, 0, FD_NCO_W + 2, status);
}

/* Frame synchronizer */
void fdb_fs_reset(const uint32_t *fs_cfg_bits, const uint32_t *frame_cfg_bits) {
  fd_fs_cfg_t fs_cfg;
  fd_frame_cfg_t frame_cfg;
  fd_fs_cfg_unpack(fs_cfg_bits, &fs_cfg);
  fd_frame_cfg_unpack(frame_cfg_bits, &frame_cfg);
  fd_framesync_reset(&fs_state, &fs_cfg, &frame_cfg);
}

int fdb_fs_block(const uint32_t *block_bits, int tag_bits, const uint32_t *nco_bits,
                 const uint32_t *fs_cfg_bits, const uint32_t *frame_cfg_bits, uint32_t *out_bits,
                 int *out_tag, uint32_t *out_nco, uint32_t *out_frame, int *out_status) {
  fd_symbol_block_t in;
  fd_symbol_block_t out;
  fd_tag_t tag;
  fd_tag_t tag_out;
  fd_nco_tag_t nco;
  fd_nco_tag_t nco_out;
  fd_frame_tag_t frame;
  fd_fs_cfg_t fs_cfg;
  fd_frame_cfg_t frame_cfg;
  int leaves;
  fd_symbol_block_unpack(block_bits, &in);
  fd_tag_unpack((uint32_t)tag_bits, &tag);
  fd_nco_tag_unpack(nco_bits, &nco);
  fd_fs_cfg_unpack(fs_cfg_bits, &fs_cfg);
  fd_frame_cfg_unpack(frame_cfg_bits, &frame_cfg);
  memset(&frame, 0, sizeof(frame));
  leaves = fd_framesync_block(&fs_state, &in, &tag, &nco, &fs_cfg, &frame_cfg, &out, &tag_out,
                              &nco_out, &frame);
  if (!leaves) return 0;
  fd_symbol_block_pack(&out, out_bits);
  *out_tag = (int)fd_tag_pack(&tag_out);
  fd_nco_tag_pack(&nco_out, out_nco);
  fd_frame_tag_pack(&frame, out_frame);
  *out_status = (int)fd_fs_status_pack(&fs_state.status);
  return 1;
}

/* Carrier recovery */
void fdb_cpr_reset(const uint32_t *cfg_bits) {
  fd_frame_cfg_t cfg;
  fd_frame_cfg_unpack(cfg_bits, &cfg);
  fd_carrier_reset(&cpr_state, &cfg);
}

/* Returns 1 when a block leaves; freq_bits holds the front's frequency error on every call */
int fdb_cpr_block(const uint32_t *block_bits, int tag_bits, const uint32_t *nco_bits,
                  const uint32_t *frame_bits, const uint32_t *cfg_bits, uint32_t *out_bits,
                  int *out_tag, uint32_t *out_frame, uint32_t *error_bits, uint32_t *freq_bits) {
  static fd_symbol_block_t in;
  static fd_symbol_block_t out;
  static fd_error_fb_t error;
  fd_tag_t tag;
  fd_tag_t tag_out;
  fd_nco_tag_t nco;
  fd_frame_tag_t frame;
  fd_frame_tag_t frame_out;
  fd_frame_cfg_t cfg;
  fd_freq_fb_t freq;
  int leaves;
  fd_symbol_block_unpack(block_bits, &in);
  fd_tag_unpack((uint32_t)tag_bits, &tag);
  fd_nco_tag_unpack(nco_bits, &nco);
  fd_frame_tag_unpack(frame_bits, &frame);
  fd_frame_cfg_unpack(cfg_bits, &cfg);
  memset(&error, 0, sizeof(error));
  leaves = fd_carrier_block(&cpr_state, &in, &tag, &nco, &frame, &cfg, &out, &tag_out, &frame_out,
                            &error, &freq);
  fd_freq_fb_pack(&freq, freq_bits);
  if (!leaves) return 0;
  fd_symbol_block_pack(&out, out_bits);
  *out_tag = (int)fd_tag_pack(&tag_out);
  fd_frame_tag_pack(&frame_out, out_frame);
  fd_error_fb_pack(&error, error_bits);
  return 1;
}

/* Slip status of the last block that left, packed as cpr_status_t {slip_x, slip_y} */
int fdb_cpr_status(void) { return (cpr_state.status.slip_x << 1) | cpr_state.status.slip_y; }

/* Demapper */
void fdb_dm_reset(const uint32_t *cfg_bits) {
  fd_frame_cfg_t cfg;
  fd_frame_cfg_unpack(cfg_bits, &cfg);
  fd_demapper_reset(&dm_state, &cfg);
}

/* Returns 1 with a word; counts are the block's payload, pilot and header lanes */
int fdb_dm_block(const uint32_t *block_bits, int tag_bits, const uint32_t *frame_bits,
                 const uint32_t *cfg_bits, uint32_t *llr_bits, uint32_t *mask_bits,
                 int *frame_start, int *start_lane, int *damaged, int *commit_done, int *payload,
                 int *pilots, int *headers) {
  static fd_symbol_block_t in;
  static fd_dm_word_t word;
  fd_tag_t tag;
  fd_frame_tag_t frame;
  fd_frame_cfg_t cfg;
  int has_word;
  fd_symbol_block_unpack(block_bits, &in);
  fd_tag_unpack((uint32_t)tag_bits, &tag);
  fd_frame_tag_unpack(frame_bits, &frame);
  fd_frame_cfg_unpack(cfg_bits, &cfg);
  has_word = fd_demapper_block(&dm_state, &in, &tag, &frame, &cfg, &word, commit_done, payload,
                               pilots, headers);
  fd_dm_word_pack_llr(&word, llr_bits);
  for (int l = 0; l < fd_lanes; l++) fd_bits_put(mask_bits, l, 1, word.lane_mask[l]);
  *frame_start = word.frame_start;
  *start_lane = (int)word.start_lane;
  *damaged = word.damaged;
  return has_word;
}

/* Noise power of a polarization, for the testbench's reports */
int fdb_dm_noise(int pol) { return (int)dm_state.noise[pol & 1]; }
