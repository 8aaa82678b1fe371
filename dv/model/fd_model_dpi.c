/* DPI-C entry points of the reference model, one model instance per testbench */
#include <string.h>

#include "svdpi.h"
#include "fd_model.h"
#include "fd_model_cdc.h"
#include "fd_model_equalizer.h"
#include "fd_model_frontend.h"
#include "fd_model_timing.h"

static void clear_words(svBitVecVal *words, int bits) {
  memset(words, 0, sizeof(svBitVecVal) * (size_t)((bits + 31) / 32));
}

int fd_dpi_init(int lanes) { return fd_set_lanes(lanes); }

int fd_dpi_errors(void) { return fd_model_errors; }

/* Widths of the packed types as the C side lays them out */
int fd_dpi_bits(int type) {
  switch (type) {
    case 0: return fd_sample_block_bits();
    case 1: return fd_symbol_block_bits();
    case 2: return fd_fe_cfg_bits();
    case 3: return fd_cdc_cfg_bits();
    case 4: return fd_tr_cfg_bits();
    case 5: return fd_eq_cfg_bits();
    case 6: return fd_tone_fb_bits();
    case 7: return fd_centroid_fb_bits();
    case 8: return fd_error_fb_bits();
    case 9: return fd_freq_fb_bits();
    case 10: return fd_frame_cfg_bits();
    case 11: return fd_frame_tag_bits();
    case 12: return fd_nco_tag_bits();
    case 13: return fd_foe_cfg_bits();
    case 14: return fd_fs_cfg_bits();
    case 15: return fd_centre_shift_bits();
    default: return -1;
  }
}

int fd_dpi_delay(int which) {
  switch (which) {
    case 0: return FD_DELAY_TONE;
    case 1: return FD_DELAY_CENTROID;
    case 2: return FD_DELAY_EQ_SHORT;
    case 3: return fd_delay_eq_long();
    case 4: return fd_delay_freq();
    default: return -1;
  }
}

int fd_dpi_trig(int phase) {
  int32_t c;
  int32_t s;
  fd_trig((uint32_t)phase, &c, &s);
  return (int)(((uint32_t)c & 0xFFFF) << 16 | ((uint32_t)s & 0xFFFF));
}

/* Dispersion compensator */
static fd_cdc_state_t cdc_state;
static fd_cdc_cfg_t cdc_cfg;

void fd_dpi_cdc_reset(void) { fd_cdc_reset(&cdc_state); }

void fd_dpi_cdc_prepare(int beta) { fd_cdc_prepare(&cdc_state, (int32_t)beta); }

int fd_dpi_cdc_active_bank(void) { return cdc_state.active_bank; }

/* Configuration seen by the following blocks, for the scan */
void fd_dpi_cdc_cfg(const svBitVecVal *active_cfg) { fd_cdc_cfg_unpack(active_cfg, &cdc_cfg); }

/* Scan status after the last block */
void fd_dpi_cdc_scan(int *started, int *done, int *beta) {
  *started = cdc_state.scan.started;
  *done = cdc_state.scan.done;
  *beta = (int)cdc_state.scan.beta;
}

void fd_dpi_cdc_block(const svBitVecVal *in_block, int in_tag, svBitVecVal *out_block,
                      int *out_tag, svBitVecVal *out_tone) {
  static fd_sample_block_t in;
  static fd_sample_block_t out;
  fd_tag_t tag;
  fd_tag_t tag_out;
  fd_tone_fb_t tone;
  fd_sample_block_unpack(in_block, &in);
  fd_tag_unpack((uint32_t)in_tag, &tag);
  static fd_cdc_bins_t bins;
  fd_cdc_block(&cdc_state, &in, &tag, &out, &tag_out, &tone, &bins);
  fd_cdc_scan_block(&cdc_state, &cdc_cfg, &tag, &bins);
  clear_words(out_block, fd_sample_block_bits());
  fd_sample_block_pack(&out, out_block);
  *out_tag = (int)fd_tag_pack(&tag_out);
  clear_words(out_tone, fd_tone_fb_bits());
  fd_tone_fb_pack(&tone, out_tone);
}

/* Equalizer */
static fd_eq_state_t eq_state;

void fd_dpi_eq_reset(const svBitVecVal *active_cfg) {
  fd_eq_cfg_t cfg;
  fd_eq_cfg_unpack(active_cfg, &cfg);
  fd_eq_reset(&eq_state, &cfg);
}

void fd_dpi_eq_block(const svBitVecVal *active_cfg, const svBitVecVal *in_block, int in_tag,
                     const svBitVecVal *in_centre, svBitVecVal *out_block, int *out_tag,
                     svBitVecVal *out_centroid) {
  static fd_sample_block_t in;
  static fd_symbol_block_t out;
  fd_eq_cfg_t cfg;
  fd_tag_t tag;
  fd_tag_t tag_out;
  fd_centre_shift_t centre;
  fd_centroid_fb_t centroid;
  fd_eq_cfg_unpack(active_cfg, &cfg);
  fd_sample_block_unpack(in_block, &in);
  fd_tag_unpack((uint32_t)in_tag, &tag);
  fd_centre_shift_unpack(in_centre, &centre);
  fd_eq_block(&eq_state, &cfg, &in, &tag, &centre, &out, &tag_out, &centroid);
  clear_words(out_block, fd_symbol_block_bits());
  fd_symbol_block_pack(&out, out_block);
  *out_tag = (int)fd_tag_pack(&tag_out);
  clear_words(out_centroid, fd_centroid_fb_bits());
  fd_centroid_fb_pack(&centroid, out_centroid);
}

void fd_dpi_eq_error(const svBitVecVal *error_fb) {
  static fd_error_fb_t error;
  fd_error_fb_unpack(error_fb, &error);
  fd_eq_error(&eq_state, &error);
}

/* Counters: 0 short steps, 1 long steps, 2 ignored errors, 3 singularity of the last block,
   4 guard triggers, 5 reloads, 6 blocks that took commands */
int fd_dpi_eq_count(int which) {
  switch (which) {
    case 0: return (int)eq_state.short_steps;
    case 1: return (int)eq_state.long_steps;
    case 2: return (int)eq_state.errors_ignored;
    case 3: return eq_state.singularity;
    case 4: return (int)eq_state.guard_triggers;
    case 5: return (int)eq_state.reloads;
    case 6: return (int)eq_state.commands;
    case 7: return (int)eq_state.centre_steps;
    case 8: return (int)eq_state.steps_discarded;
    case 9: return (int)eq_state.reloads_moved;
    case 10: return (int)eq_state.long_discarded;
    case 11: return (int)eq_state.x_row_shifts;
    default: return -1;
  }
}

/* Tap accumulator component, filter f, tap j, part 0 re 1 im */
int fd_dpi_eq_tap(int filter, int tap, int part) {
  const fd_cplx64_t *value = &eq_state.taps[filter & 3][tap % FD_EQ_TAPS];
  return (int)(part ? value->im : value->re);
}

/* Front end */
static fd_fe_state_t fe_state;

void fd_dpi_fe_reset(const svBitVecVal *active_cfg) {
  fd_fe_cfg_t cfg;
  fd_fe_cfg_unpack(active_cfg, &cfg);
  fd_fe_reset(&fe_state, &cfg);
}

/* fe_status_t is {valid, power} */
void fd_dpi_fe_block(const svBitVecVal *active_cfg, const svBitVecVal *xi, const svBitVecVal *xq,
                     const svBitVecVal *yi, const svBitVecVal *yq, int commit, svBitVecVal *out_block,
                     int *out_tag, svBitVecVal *out_status) {
  static fd_adc_block_t in;
  static fd_sample_block_t out;
  fd_fe_cfg_t cfg;
  fd_tag_t tag;
  fd_fe_cfg_unpack(active_cfg, &cfg);
  fd_adc_vec_unpack(xi, in.xi);
  fd_adc_vec_unpack(xq, in.xq);
  fd_adc_vec_unpack(yi, in.yi);
  fd_adc_vec_unpack(yq, in.yq);
  fd_fe_block(&fe_state, &cfg, &in, commit, &out, &tag);
  clear_words(out_block, fd_sample_block_bits());
  fd_sample_block_pack(&out, out_block);
  *out_tag = (int)fd_tag_pack(&tag);
  clear_words(out_status, 1 + FD_POWER_W);
  fd_bits_put(out_status, 0, FD_POWER_W, fe_state.status.power);
  fd_bits_put(out_status, FD_POWER_W, 1, (uint64_t)(fe_state.status.valid != 0));
}

/* Loop state: 0..3 dc, 4..7 gain, 8..9 rho */
int fd_dpi_fe_state(int which) {
  if (which >= 0 && which < 4) return (int)fe_state.dc[which];
  if (which >= 4 && which < 8) return (int)fe_state.gain[which - 4];
  if (which >= 8 && which < 10) return (int)fe_state.rho[which - 8];
  return 0;
}

/* Timing recovery */
static fd_tr_state_t tr_state;
static fd_tr_output_t tr_output;

void fd_dpi_tr_reset(const svBitVecVal *active_cfg) {
  fd_tr_cfg_t cfg;
  fd_tr_cfg_unpack(active_cfg, &cfg);
  fd_tr_reset(&tr_state, &cfg);
}

void fd_dpi_tr_tone(const svBitVecVal *tone_bits) {
  fd_tone_fb_t tone;
  fd_tone_fb_unpack(tone_bits, &tone);
  fd_tr_tone(&tr_state, &tone);
}

void fd_dpi_tr_centroid(const svBitVecVal *centroid_bits) {
  fd_centroid_fb_t centroid;
  fd_centroid_fb_unpack(centroid_bits, &centroid);
  fd_tr_centroid(&tr_state, &centroid);
}

int fd_dpi_tr_block(const svBitVecVal *active_cfg, const svBitVecVal *in_block, int in_tag) {
  static fd_sample_block_t in;
  fd_tr_cfg_t cfg;
  fd_tag_t tag;
  fd_tr_cfg_unpack(active_cfg, &cfg);
  fd_sample_block_unpack(in_block, &in);
  fd_tag_unpack((uint32_t)in_tag, &tag);
  return fd_tr_block(&tr_state, &cfg, &in, &tag, &tr_output);
}

int fd_dpi_tr_idle(void) { return fd_tr_idle(&tr_state, &tr_output); }

void fd_dpi_tr_output(svBitVecVal *out_block, int *out_tag, svBitVecVal *out_centre) {
  clear_words(out_block, fd_sample_block_bits());
  fd_sample_block_pack(&tr_output.block, out_block);
  *out_tag = (int)fd_tag_pack(&tr_output.tag);
  clear_words(out_centre, fd_centre_shift_bits());
  fd_centre_shift_pack(&tr_output.centre, out_centre);
}

/* tr_status_t is {overflow, clock_offset} */
void fd_dpi_tr_status(svBitVecVal *status) {
  clear_words(status, 33);
  fd_bits_put(status, 0, 32, (uint64_t)(int64_t)tr_state.status.clock_offset);
  fd_bits_put(status, 32, 1, (uint64_t)(tr_state.overflow != 0));
}

/* Counters and loop state for the testbench */
long long fd_dpi_tr_count(int which) {
  switch (which) {
    case 0: return (long long)tr_state.drops;
    case 1: return (long long)tr_state.inserts;
    case 2: return (long long)tr_state.skips;
    case 3: return (long long)tr_state.marker_moves;
    case 4: return (long long)tr_state.symbol_steps_up;
    case 5: return (long long)tr_state.symbol_steps_down;
    case 6: return (long long)tr_state.accumulator;
    case 7: return (long long)tr_state.integrator;
    case 8: return (long long)tr_state.held;
    case 9: return (long long)tr_state.blocks_out;
    case 10: return (long long)tr_state.marker_pending;
    case 11: return (long long)tr_state.overflow;
    case 12: return (long long)tr_state.unwrapped;
    case 13: return (long long)tr_state.samples_contributed;
    case 14: return (long long)tr_state.blocks_in;
    case 15: return (long long)tr_state.warm;
    case 16: return (long long)tr_state.centre_steps_up;
    case 17: return (long long)tr_state.centre_steps_down;
    case 18: return (long long)tr_state.centre_repeats;
    case 19: return (long long)tr_state.centre_removals;
    case 20: return (long long)tr_state.centre_held;
    case 21: return (long long)tr_state.centre_waits;
    case 22: return (long long)tr_state.hold;
    case 23: return (long long)tr_state.step_pending;
    default: return -1;
  }
}

/* Symbol step the next block would take, found on a copy of the state */
int fd_dpi_tr_peek_step(const svBitVecVal *active_cfg) {
  static fd_tr_state_t copy;
  static fd_sample_block_t zero;
  static fd_tr_output_t discard;
  fd_tr_cfg_t cfg;
  fd_tag_t tag = {0, 0, 0};
  int errors = fd_model_errors;
  int64_t before;
  fd_tr_cfg_unpack(active_cfg, &cfg);
  copy = tr_state;
  before = copy.whole_symbols;
  fd_tr_block(&copy, &cfg, &zero, &tag, &discard);
  fd_model_errors = errors;
  return (int)fd_wrap(copy.whole_symbols - before, 15);
}

/* Centering step the next block would take, found on a copy of the state */
int fd_dpi_tr_peek_centre(const svBitVecVal *active_cfg) {
  static fd_tr_state_t copy;
  static fd_sample_block_t zero;
  static fd_tr_output_t discard;
  fd_tr_cfg_t cfg;
  fd_tag_t tag = {0, 0, 0};
  int errors = fd_model_errors;
  fd_tr_cfg_unpack(active_cfg, &cfg);
  copy = tr_state;
  fd_tr_block(&copy, &cfg, &zero, &tag, &discard);
  fd_model_errors = errors;
  return copy.step;
}
