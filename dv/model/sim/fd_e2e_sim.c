/* End-to-end run of the chained model on the seeded channel, without a simulator */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fd_channel.h"
#include "fd_model.h"
#include "fd_model_ctrl.h"
#include "fd_model_equalizer.h"
#include "fd_model_perfmon.h"
#include "fd_model_timing.h"
#include "fd_model_top.h"
#include "fd_model_units_b.h"

typedef struct {
  int lanes;
  int format;
  int seed;
  int frames;
  int acquire_frames;
  double snr_db;
  double beta;
  double frequency;
  double ppm;
  double idle_ppm;
  double linewidth;
  double theta;
  double phi;
  double dgd;
  double dgd_axis;
  double rolloff;
  double adc_rms;
  int noise;
  int64_t eq_mu;
  int64_t tr_gain;
  int64_t frame_cpr;
  int64_t tr_track;
  int64_t eq_final;
  int64_t foe_control;
  int writes;
  uint32_t write_address[16];
  uint32_t write_data[16];
  int cma_only;
  int correct;
  int start_symbol;
  int software_reload;
  int verbose;
  int trace;
  int rde;
  int overflow;
  int settle_frames;
  int lagged;
  int lagged_frames[3];
  int lagged_delay;
  int no_reload;
  int dd_frames;
  int spacing;
  int move_taps;
  int frame_report;
  int64_t dwell_control;
  int64_t centre_control;
  int reconfig;
  int reconfig_only;
  int reconfig_long;
  int reconfig_cd;
  int no_held;
  double cdc_beta;
  int cd_step;
  int blind;
} options_t;

static options_t options;
static int64_t cycles;
static int commit_due;
static int64_t commit_done_at = -1;
static int reload_marker_due;
static int64_t reload_commits;
static int monitor;
static int64_t lock_losses;
static int last_lock;
static int64_t drops_seen;
static uint64_t steps_up_seen;
static uint64_t steps_down_seen;
static int64_t pairs_seen;
static int64_t same_headers_seen;
static double source_share = 1.0;
static int64_t corrections;
static int64_t integrator_min = INT64_MAX;
static int64_t integrator_max = INT64_MIN;

/* With --reconfig every call into the chain is recorded for the held-configuration reference */
static void chain_block(const fd_adc_block_t *block, int commit) {
  if (options.reconfig) fd_top_held_adc_block(block, commit);
  else fd_top_adc_block(block, commit);
}

static void chain_timing(int valid) {
  if (options.reconfig) fd_top_held_timing_cycle(valid);
  else fd_top_timing_cycle(valid);
}

static const fd_framesync_state_t *framesync(void) {
  fd_top_units_t units;
  fd_top_units(&units);
  return (const fd_framesync_state_t *)units.fs;
}

static const fd_tr_state_t *timing(void) {
  fd_top_units_t units;
  fd_top_units(&units);
  return (const fd_tr_state_t *)units.tr;
}

static const fd_eq_state_t *equalizer(void) {
  fd_top_units_t units;
  fd_top_units(&units);
  return (const fd_eq_state_t *)units.eq;
}

/* FEC word from the packed boundary value to the checker */
static void check_fec(const uint32_t *words) {
  static uint32_t llr[FD_LANES_MAX * 2 * FD_LLR_FIELDS * FD_LLR_W / 32 + 2];
  static uint32_t mask[FD_LANES_MAX / 32 + 1];
  int lsb = 0;
  int damaged;
  int start_lane;
  int frame_start;
  int lane;
  int bit;
  int llr_bits = fd_llr_block_bits();
  memset(llr, 0, sizeof(llr));
  memset(mask, 0, sizeof(mask));
  damaged = (int)fd_bits_get(words, lsb, 1);
  lsb += 1;
  start_lane = (int)fd_bits_get(words, lsb, fd_lane_w);
  lsb += fd_lane_w;
  frame_start = (int)fd_bits_get(words, lsb, 1);
  lsb += 1;
  for (lane = 0; lane < fd_lanes; lane++) fd_bits_put(mask, lane, 1, fd_bits_get(words, lsb + lane, 1));
  lsb += fd_lanes;
  for (bit = 0; bit < llr_bits; bit += 32) {
    int chunk = llr_bits - bit < 32 ? llr_bits - bit : 32;
    fd_bits_put(llr, bit, chunk, fd_bits_get(words, lsb + bit, chunk));
  }
  fd_fec_check_word(1, llr, mask, frame_start, start_lane, damaged);
}

/* Quarter-frame statistics for --trace. At the known symbols of the carrier output we keep the
 * correlation with the known value, whose angle and size show a turned or shrunk output, and on
 * the data symbols the decision SNR. The equalizer output gives the RMS and the ratio
 * E|z|^4 / (E|z|^2)^2. */
typedef struct {
  double known_re;
  double known_im;
  double known_power;
  double decision_error;
  double decision_power;
  double equalizer_power;
  double equalizer_fourth;
  int64_t equalizer_count;
} trace_sums_t;

static fd_cplx_t known_symbol[2][FD_FRAME_LEN];
static int known_ready;
static trace_sums_t trace_sums[2];

static void known_table(void) {
  fd_frame_cfg_t cfg;
  uint32_t seed[2];
  fd_ctrl_frame_cfg(&fd_top_ctrl, &cfg);
  seed[0] = cfg.seed_x;
  seed[1] = cfg.seed_y;
  for (int pol = 0; pol < 2; pol++) {
    fd_prbs_t prbs;
    fd_prbs_init(&prbs, seed[pol]);
    for (int i = 0; i < FD_FRAME_LEN; i++) {
      int bit_re = fd_prbs_step(&prbs);
      int bit_im = fd_prbs_step(&prbs);
      known_symbol[pol][i].re = bit_re ? -FD_UNIT_QPSK : FD_UNIT_QPSK;
      known_symbol[pol][i].im = bit_im ? -FD_UNIT_QPSK : FD_UNIT_QPSK;
    }
  }
  known_ready = 1;
}

static double decide(double x, int unit, int levels) {
  int k = (int)floor(x / (2.0 * unit));
  if (k < -levels / 2) k = -levels / 2;
  if (k > levels / 2 - 1) k = levels / 2 - 1;
  return (2.0 * k + 1.0) * unit;
}

/* Field of a packed boundary value into its own words */
static void extract(const uint32_t *words, int lsb, int width, uint32_t *part) {
  for (int bit = 0; bit < width; bit += 32) {
    int chunk = width - bit < 32 ? width - bit : 32;
    fd_bits_put(part, bit, chunk, fd_bits_get(words, lsb + bit, chunk));
  }
}

/* Pilot SNR at the carrier output while monitoring, (signal - error) / error per polarization,
 * against the known symbols of the transmitted frame */
static double pilot_signal[2];
static double pilot_error[2];
static int64_t pilot_count[2];

static void measure_pilots(const uint32_t *words) {
  static uint32_t frame_part[64];
  static uint32_t block_part[FD_LANES_MAX * 2];
  fd_frame_tag_t frame;
  fd_symbol_block_t block;
  int lsb = FD_SEQ_W + 2;

  if (!known_ready) known_table();
  extract(words, lsb, fd_frame_tag_bits(), frame_part);
  fd_frame_tag_unpack(frame_part, &frame);
  lsb += fd_frame_tag_bits();
  extract(words, lsb, fd_symbol_block_bits(), block_part);
  fd_symbol_block_unpack(block_part, &block);
  if (!frame.lock) return;
  for (int lane = 0; lane < fd_lanes; lane++) {
    uint32_t index = (frame.index + (uint32_t)lane) % FD_FRAME_LEN;
    const fd_cplx_t *z[2] = {&block.x[lane], &block.y[lane]};
    if (fd_frame_role(index, (uint32_t)options.spacing) != 2) continue;
    for (int pol = 0; pol < 2; pol++) {
      const fd_cplx_t *known = &known_symbol[pol][index];
      double error_re = (double)z[pol]->re - known->re;
      double error_im = (double)z[pol]->im - known->im;
      pilot_signal[pol] += (double)z[pol]->re * z[pol]->re + (double)z[pol]->im * z[pol]->im;
      pilot_error[pol] += error_re * error_re + error_im * error_im;
      pilot_count[pol]++;
    }
  }
}

static void trace_equalizer(const uint32_t *words) {
  static uint32_t part[FD_LANES_MAX * 2];
  fd_symbol_block_t block;
  extract(words, FD_SEQ_W + 2, fd_symbol_block_bits(), part);
  fd_symbol_block_unpack(part, &block);
  for (int lane = 0; lane < fd_lanes; lane++) {
    const fd_cplx_t *z[2] = {&block.x[lane], &block.y[lane]};
    for (int pol = 0; pol < 2; pol++) {
      double power = (double)z[pol]->re * z[pol]->re + (double)z[pol]->im * z[pol]->im;
      trace_sums[pol].equalizer_power += power;
      trace_sums[pol].equalizer_fourth += power * power;
      trace_sums[pol].equalizer_count++;
    }
  }
}

static void trace_carrier(const uint32_t *words) {
  static uint32_t frame_part[64];
  static uint32_t block_part[FD_LANES_MAX * 2];
  fd_frame_tag_t frame;
  fd_symbol_block_t block;
  fd_frame_cfg_t cfg;
  int lsb = FD_SEQ_W + 2;
  int unit;
  int levels;

  if (!known_ready) known_table();
  extract(words, lsb, fd_frame_tag_bits(), frame_part);
  fd_frame_tag_unpack(frame_part, &frame);
  lsb += fd_frame_tag_bits();
  extract(words, lsb, fd_symbol_block_bits(), block_part);
  fd_symbol_block_unpack(block_part, &block);
  if (!frame.lock) return;

  fd_ctrl_frame_cfg(&fd_top_ctrl, &cfg);
  unit = cfg.format == 1 ? FD_UNIT_16QAM : cfg.format == 2 ? FD_UNIT_64QAM : FD_UNIT_QPSK;
  levels = cfg.format == 1 ? 4 : cfg.format == 2 ? 8 : 2;
  for (int lane = 0; lane < fd_lanes; lane++) {
    uint32_t index = (frame.index + (uint32_t)lane) % FD_FRAME_LEN;
    const fd_cplx_t *z[2] = {&block.x[lane], &block.y[lane]};
    for (int pol = 0; pol < 2; pol++) {
      trace_sums_t *sums = &trace_sums[pol];
      if (fd_frame_role(index, cfg.spacing)) {
        const fd_cplx_t *known = &known_symbol[pol][index];
        sums->known_re += (double)z[pol]->re * known->re + (double)z[pol]->im * known->im;
        sums->known_im += (double)z[pol]->im * known->re - (double)z[pol]->re * known->im;
        sums->known_power += (double)known->re * known->re + (double)known->im * known->im;
      } else {
        double re = decide(z[pol]->re, unit, levels);
        double im = decide(z[pol]->im, unit, levels);
        sums->decision_error += (z[pol]->re - re) * (z[pol]->re - re) + (z[pol]->im - im) * (z[pol]->im - im);
        sums->decision_power += re * re + im * im;
      }
    }
  }
}

static void trace_report(void) {
  fd_top_units_t units;
  const fd_demapper_state_t *demapper;
  fd_top_units(&units);
  demapper = (const fd_demapper_state_t *)units.dm;
  printf("trace cycle %lld lock %d quadrants %u/%u", (long long)cycles, framesync()->lock,
         framesync()->status.quadrant_x, framesync()->status.quadrant_y);
  for (int pol = 0; pol < 2; pol++) {
    const trace_sums_t *sums = &trace_sums[pol];
    double angle = atan2(sums->known_im, sums->known_re) * 180.0 / M_PI;
    double gain = sums->known_power > 0 ? hypot(sums->known_re, sums->known_im) / sums->known_power : 0.0;
    double snr = sums->decision_error > 0 ? 10.0 * log10(sums->decision_power / sums->decision_error) : 99.0;
    double power = sums->equalizer_count ? sums->equalizer_power / (double)sums->equalizer_count : 0.0;
    double ratio = power > 0 ? sums->equalizer_fourth / (double)sums->equalizer_count / (power * power) : 0.0;
    printf(" | %c known %6.1f deg x%.2f decision %5.1f dB equalizer rms %5.0f ratio %.2f gain %u", pol ? 'Y' : 'X',
           angle, gain, snr, sqrt(power), ratio, demapper->gain[0][pol]);
  }
  printf("\n");
  memset(trace_sums, 0, sizeof(trace_sums));
}

/* Lagged single source at the ADC: X = (x + s y) / n and Y = (x - s y) / n delayed by whole
 * symbols, with n = sqrt(1 + s^2). At s = 0 both tributary pairs carry the X source, at s = 1 the
 * channel is a 45 degree rotation with a delay on the Y pair. */
static void lagged_source(int *xi, int *xq, int *yi, int *yq) {
  enum { HISTORY = 64 };
  static int history_i[HISTORY], history_q[HISTORY];
  static int64_t written;
  double norm = sqrt(1.0 + source_share * source_share);
  int delay = 2 * options.lagged_delay;
  for (int i = 0; i < fd_spb; i++) {
    double x_re = xi[i], x_im = xq[i], y_re = yi[i], y_im = yq[i];
    int slot = (int)(written & (HISTORY - 1));
    int old = (int)((written - delay) & (HISTORY - 1));
    xi[i] = (int)lround((x_re + source_share * y_re) / norm);
    xq[i] = (int)lround((x_im + source_share * y_im) / norm);
    history_i[slot] = (int)lround((x_re - source_share * y_re) / norm);
    history_q[slot] = (int)lround((x_im - source_share * y_im) / norm);
    yi[i] = written >= delay ? history_i[old] : 0;
    yq[i] = written >= delay ? history_q[old] : 0;
    written++;
  }
  for (int i = 0; i < fd_spb; i++) {
    int *tributary[4] = {&xi[i], &xq[i], &yi[i], &yq[i]};
    for (int t = 0; t < 4; t++) *tributary[t] = *tributary[t] < -128 ? -128 : *tributary[t] > 127 ? 127 : *tributary[t];
  }
}

/* One ADC cycle through the chain */
static void step(void) {
  static int xi[FD_SPB_MAX], xq[FD_SPB_MAX], yi[FD_SPB_MAX], yq[FD_SPB_MAX];
  static fd_adc_block_t block;
  static uint32_t words[4096];
  int valid = fd_channel_next_block(xi, xq, yi, yq);
  int b;
  int i;
  if (valid && options.lagged) lagged_source(xi, xq, yi, yq);

  /* Control starts a commit of its own for a pending same-header reload once no commit is busy,
   * and the model serves the reload when the marker arrives */
  if (fd_top_ctrl.reload_pending && !options.no_reload && !commit_due && cycles > commit_done_at) {
    reload_commits++;
    commit_done_at = cycles + 400;
    reload_marker_due = 1;
  }

  if (valid) {
    for (i = 0; i < fd_spb; i++) {
      block.xi[i] = (int8_t)xi[i];
      block.xq[i] = (int8_t)xq[i];
      block.yi[i] = (int8_t)yi[i];
      block.yq[i] = (int8_t)yq[i];
    }
    chain_block(&block, commit_due || reload_marker_due);
    if (commit_due) commit_done_at = cycles + 400;
    commit_due = 0;
    reload_marker_due = 0;
  }
  chain_timing(valid);
  if (cycles == commit_done_at) fd_ctrl_commit_done(&fd_top_ctrl);
  for (b = 0; b < FD_TOP_BOUNDARIES; b++) {
    int keep = b == FD_TOP_FEC || b == FD_TOP_CPR || (options.trace && b == FD_TOP_EQ);
    while (fd_top_pop(b, keep ? words : NULL)) {
      if (b == FD_TOP_FEC && monitor) check_fec(words);
      if (b == FD_TOP_CPR && monitor) measure_pilots(words);
      if (b == FD_TOP_CPR && options.trace) trace_carrier(words);
      if (b == FD_TOP_EQ && options.trace) trace_equalizer(words);
    }
  }
  /* No cycle side here, so the monitor's records are dropped */
  fd_pm_discard();
  if (monitor && last_lock && !framesync()->lock) lock_losses++;
  if (monitor) {
    int64_t integrator = timing()->integrator;
    if (integrator < integrator_min) integrator_min = integrator;
    if (integrator > integrator_max) integrator_max = integrator;
  }
  last_lock = framesync()->lock;
  if (framesync()->status.header_found) pairs_seen++;
  if (framesync()->status.same_header) {
    same_headers_seen++;
    if (options.verbose) printf("cycle %lld same-header report\n", (long long)cycles);
  }
  if (options.trace && cycles % (FD_FRAME_LEN / fd_lanes / 4) == 0) trace_report();
  if (options.verbose && cycles % (FD_FRAME_LEN / fd_lanes / 4) == 0)
    printf("cycle %lld lock %d hits %u misses %u swap %d lane distance %d clock %.1f ppm accumulator %lld "
           "centroid %d drops %llu guard %u reloads %u\n",
           (long long)cycles, framesync()->lock, framesync()->hits, framesync()->misses,
           framesync()->status.swap, framesync()->status.lane_distance,
           (double)timing()->integrator * 1e6 / (33554432.0 * options.lanes), (long long)timing()->accumulator,
           (int)equalizer()->status.centroid, (unsigned long long)timing()->drops, equalizer()->guard_triggers,
           equalizer()->reloads);
  cycles++;
}

static void run_cycles(int64_t count) {
  int64_t i;
  for (i = 0; i < count; i++) step();
}

static void write_register(uint32_t address, uint32_t data) {
  if (options.reconfig) fd_top_held_write(address, data);
  else fd_ctrl_write(&fd_top_ctrl, address, data, 0xF);
}

/* Commit of the shadows, the next valid block carries the marker */
static void commit(void) {
  if (options.reconfig) fd_top_held_commit_copy();
  else fd_top_commit_copy(0);
  commit_due = 1;
  run_cycles(8);
}

/* Software steps of acquisition: a swapped pair takes a row exchange, a skewed one a Y-row shift.
 * Each correction waits for a pair reported after it. */
static int wait_lock(int frames) {
  int64_t limit = (int64_t)frames * FD_FRAME_LEN / fd_lanes;
  int64_t i;
  int64_t pairs_used = 0;
  for (i = 0; i < limit; i += 16) {
    if (framesync()->lock) return 1;
    if (options.correct && pairs_seen > pairs_used) {
      const fd_fs_status_t *status = &framesync()->status;
      uint32_t command = 0;
      if (status->swap) command = 0x2;
      else if (status->lane_distance != 0 && status->lane_distance >= -8 && status->lane_distance <= 7)
        command = ((uint32_t)status->lane_distance & 0xFu) << 4;
      pairs_used = pairs_seen + 1;
      if (command != 0) {
        if (options.verbose)
          printf("cycle %lld correction EQ_COMMAND 0x%02x (swap %d, lane distance %d)\n", (long long)cycles, command,
                 status->swap, status->lane_distance);
        write_register(0x1CC, command);
        commit();
        corrections++;
      }
    }
    run_cycles(16);
  }
  return framesync()->lock;
}

/* Commits in traffic as the testbench's short reconfiguration test makes them, one of each kind,
 * then the held-configuration reference */
typedef struct {
  int format;
  int spacing;
  uint32_t cpr;
  int beta;
  int blind;
  int step;
} reconfig_t;

static uint32_t reconfig_word(const reconfig_t *r) {
  return (uint32_t)r->format | ((uint32_t)r->spacing << 8) | ((uint32_t)r->blind << 16);
}

/* The testbench's two sequences. The dispersion steps by --cd-step in both directions. */
static int reconfig_steps(reconfig_t *steps, uint32_t cpr) {
  int beta = (int)options.beta;
  int high = beta + options.cd_step;
  int low = beta - options.cd_step;
  int count = 0;
  if (options.reconfig_cd) {
    /* 64QAM at the accuracy target's carrier setting, then the dispersion steps alone */
    reconfig_t cd_steps[5] = {
        {2, 32, cpr, beta, 0, 0}, {2, 32, cpr, high, 0, 0}, {2, 32, cpr, beta, 0, 0},
        {2, 32, cpr, low, 0, 0},  {2, 32, cpr, beta, 0, 0},
    };
    memcpy(steps, cd_steps, sizeof(cd_steps));
    return 5;
  }
  if (!options.reconfig_long) {
    reconfig_t short_steps[5] = {
        {2, 16, cpr, beta, 0, 0},    {2, 16, 0x3131, high, 0, 0}, {0, 16, 0x3131, high, 1, 0},
        {0, 16, 0x3131, high, 0, 0}, {2, 16, 0x3131, high, 0, 1},
    };
    memcpy(steps, short_steps, sizeof(short_steps));
    return 5;
  }
  {
    static const int formats[6] = {1, 2, 0, 2, 1, 0};
    static const int spacings[3] = {16, 128, 32};
    static const uint32_t settings[5] = {0x10F1, 0x11F1, 0x1231, 0x32F1, 0x12F1};
    reconfig_t now = {0, 32, cpr, beta, 0, 0};
    for (int k = 0; k < 6; k++) {
      now.format = formats[k];
      steps[count++] = now;
    }
    for (int k = 0; k < 3; k++) {
      now.format = 1;
      now.spacing = spacings[k];
      steps[count++] = now;
    }
    for (int k = 0; k < 5; k++) {
      now.format = k < 2 ? 1 : 2;
      now.cpr = settings[k];
      steps[count++] = now;
    }
    now.beta = high;
    steps[count++] = now;
    now.beta = beta;
    steps[count++] = now;
    now.beta = low;
    steps[count++] = now;
    now.beta = beta;
    steps[count++] = now;
    now.format = 0;
    steps[count++] = now;
    now.blind = 1;
    steps[count++] = now;
    now.blind = 0;
    steps[count++] = now;
    now.format = 2;
    now.step = 1;
    steps[count++] = now;
  }
  return count;
}

static int reconfig_run(void) {
  int64_t frame_cycles = FD_FRAME_LEN / fd_lanes;
  uint32_t cpr = options.frame_cpr >= 0 ? (uint32_t)options.frame_cpr : 0x71;
  reconfig_t now = {options.format, 32, cpr, (int)options.beta, 0, 0};
  reconfig_t steps[32];
  int count = reconfig_steps(steps, cpr);
  long long hits;
  long long failures;
  /* With --reconfig-only the second commit of the short sequence changes the window alone (1) or
   * the dispersion alone (2) */
  if (!options.reconfig_long && options.reconfig_only == 1) steps[1].beta = (int)options.beta;
  if (!options.reconfig_long && options.reconfig_only == 2) steps[1].cpr = cpr;
  fd_top_dpi_held_sequence();
  fd_top_dpi_held_landing(-1, (int)reconfig_word(&now), (int)now.cpr, now.beta);
  fd_fec_check_init(options.lanes);
  fd_top_dpi_held_main(1);
  monitor = 1;
  run_cycles(2 * frame_cycles);
  for (int k = 0; k < count; k++) {
    const reconfig_t *next = &steps[k];
    int64_t frame;
    int64_t errors = fd_fec_check_count(FD_FEC_BIT_ERRORS_X) + fd_fec_check_count(FD_FEC_BIT_ERRORS_Y);
    while (!(fd_channel_tx_index() >= FD_FRAME_LEN / 4 && fd_channel_tx_index() < FD_FRAME_LEN / 2)) run_cycles(1);
    frame = fd_channel_tx_frames() + 1;
    fd_top_dpi_held_landing(frame, (int)reconfig_word(next), (int)next->cpr, next->beta);
    write_register(0x244, reconfig_word(next));
    write_register(0x250, next->cpr);
    write_register(0x140, (uint32_t)next->beta);
    fd_channel_set_format(next->format);
    fd_channel_set_spacing(next->spacing);
    fd_channel_set_blind(next->blind);
    if (next->step) fd_channel_set_phase_step(FD_FRAME_LEN - 24, 0.25);
    commit();
    while (fd_channel_tx_frames() < frame + 2) run_cycles(16);
    run_cycles(frame_cycles / 2);
    printf("reconfig: commit %d to FRAME_FORMAT 0x%05x FRAME_CPR 0x%04x beta %d from frame %lld, %lld bit errors\n", k,
           reconfig_word(next), next->cpr, next->beta, (long long)frame,
           (long long)(fd_fec_check_count(FD_FEC_BIT_ERRORS_X) + fd_fec_check_count(FD_FEC_BIT_ERRORS_Y) - errors));
    now = *next;
  }
  run_cycles(frame_cycles);
  monitor = 0;
  fd_top_dpi_held_main(0);
  printf("reconfig: syncs %lld accounting %lld clean %lld damaged %lld flushes %lld losses %lld bits %lld errors %lld\n",
         (long long)fd_fec_check_count(FD_FEC_SYNCS), (long long)fd_fec_check_count(FD_FEC_ACCOUNTING_ERRORS),
         (long long)fd_fec_check_count(FD_FEC_FRAMES_CLEAN), (long long)fd_fec_check_count(FD_FEC_FRAMES_DAMAGED),
         (long long)fd_fec_check_count(FD_FEC_FLUSHES), (long long)lock_losses,
         (long long)(fd_fec_check_count(FD_FEC_BITS_X) + fd_fec_check_count(FD_FEC_BITS_Y)),
         (long long)(fd_fec_check_count(FD_FEC_BIT_ERRORS_X) + fd_fec_check_count(FD_FEC_BIT_ERRORS_Y)));
  hits = fd_top_dpi_held_hits(512, 40);
  failures = options.no_held ? 0 : fd_top_dpi_held_check(512, 40);
  printf("RESULT %s (%lld hits, %lld failures of the unchanged replay, model errors %d)\n",
         hits == 0 && failures == 0 && fd_model_errors == 0 ? "pass" : "fail", hits, failures, fd_model_errors);
  return 0;
}

static void usage(void) {
  fprintf(stderr,
          "usage: fd_e2e_sim [--lanes N] [--format F] [--snr DB] [--frames N] [--seed S] [--spacing S]\n"
          "  [--beta B] [--freq F] [--ppm P] [--idle-ppm P] [--linewidth L] [--theta T]\n"
          "  [--phi P] [--dgd D] [--dgd-axis A] [--rolloff R] [--adc-rms R] [--no-noise]\n"
          "  [--eq-mu HEX] [--tr-gain HEX] [--frame-cpr HEX] [--tr-control HEX] [--eq-control HEX]\n"
          "  [--foe-control HEX] [--reg ADDRESS=VALUE]..."
          "  [--cma-only] [--correct] [--software-reload] [--rde] [--overflow] [--frame-report] [--reconfig]"
          "  [--acquire-frames N] [--dd-frames N] [--move-taps S] [--centre-control HEX] [--dwell-control HEX]\n"
          "  [--settle-frames N] [--lagged-source F1,F2,F3,D] [--start-symbol N] [--held-lead FRAMES]\n"
          "  [--reconfig-only 1|2] [--reconfig-long] [--reconfig-cd] [--no-held]\n  [--cd-step B] [--cdc-beta B] [--blind]\n"
          "  [--verbose] [--trace]\n");
  exit(2);
}

static void parse(int argc, char **argv) {
  int i;
  options.lanes = 16;
  options.seed = 1;
  options.frames = 3;
  options.acquire_frames = 12;
  options.snr_db = 9.0;
  options.beta = 4000000.0;
  options.frequency = 0.002;
  options.ppm = 20.0;
  options.idle_ppm = 400.0;
  options.linewidth = 1.0e-5;
  options.theta = 0.4;
  options.phi = 0.3;
  options.rolloff = 0.2;
  options.adc_rms = 32.0;
  options.noise = 1;
  options.eq_mu = -1;
  options.tr_gain = -1;
  options.frame_cpr = -1;
  options.tr_track = 3;
  options.start_symbol = -1;
  options.eq_final = 0x62;
  options.foe_control = -1;
  options.dd_frames = 2;
  options.spacing = 32;
  options.centre_control = -1;
  options.dwell_control = 0x61;
  options.cdc_beta = -1.0;
  options.cd_step = -1;
  for (i = 1; i < argc; i++) {
    const char *name = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (!strcmp(name, "--no-noise")) options.noise = 0;
    else if (!strcmp(name, "--cma-only")) options.cma_only = 1;
    else if (!strcmp(name, "--correct")) options.correct = 1;
    else if (!strcmp(name, "--software-reload")) options.software_reload = 1;
    else if (!strcmp(name, "--verbose")) options.verbose = 1;
    else if (!strcmp(name, "--trace")) options.trace = 1;
    else if (!strcmp(name, "--rde")) options.rde = 1;
    else if (!strcmp(name, "--overflow")) options.overflow = 1;
    else if (!strcmp(name, "--frame-report")) options.frame_report = 1;
    else if (!strcmp(name, "--no-reload")) options.no_reload = 1;
    else if (!strcmp(name, "--reconfig")) options.reconfig = 1;
    else if (!strcmp(name, "--reconfig-long")) options.reconfig = options.reconfig_long = 1;
    else if (!strcmp(name, "--blind")) options.blind = 1;
    else if (!strcmp(name, "--reconfig-cd")) options.reconfig = options.reconfig_cd = 1;
    else if (!strcmp(name, "--no-held")) options.no_held = 1;
    else if (value == NULL) usage();
    else {
      i++;
      if (!strcmp(name, "--lanes")) options.lanes = atoi(value);
      else if (!strcmp(name, "--format")) options.format = atoi(value);
      else if (!strcmp(name, "--snr")) options.snr_db = atof(value);
      else if (!strcmp(name, "--frames")) options.frames = atoi(value);
      else if (!strcmp(name, "--spacing")) options.spacing = atoi(value);
      else if (!strcmp(name, "--acquire-frames")) options.acquire_frames = atoi(value);
      else if (!strcmp(name, "--dd-frames")) options.dd_frames = atoi(value);
      else if (!strcmp(name, "--move-taps")) options.move_taps = atoi(value);
      else if (!strcmp(name, "--centre-control")) options.centre_control = strtoll(value, NULL, 0);
      else if (!strcmp(name, "--dwell-control")) options.dwell_control = strtoll(value, NULL, 0);
      else if (!strcmp(name, "--settle-frames")) options.settle_frames = atoi(value);
      else if (!strcmp(name, "--held-lead")) fd_top_dpi_held_lead(atoi(value));
      else if (!strcmp(name, "--reconfig-only")) options.reconfig_only = atoi(value);
      else if (!strcmp(name, "--lagged-source")) {
        options.lagged = 1;
        sscanf(value, "%d,%d,%d,%d", &options.lagged_frames[0], &options.lagged_frames[1], &options.lagged_frames[2],
               &options.lagged_delay);
      }
      else if (!strcmp(name, "--seed")) options.seed = atoi(value);
      else if (!strcmp(name, "--start-symbol")) options.start_symbol = atoi(value);
      else if (!strcmp(name, "--beta")) options.beta = atof(value);
      else if (!strcmp(name, "--cdc-beta")) options.cdc_beta = atof(value);
      else if (!strcmp(name, "--cd-step")) options.cd_step = atoi(value);
      else if (!strcmp(name, "--freq")) options.frequency = atof(value);
      else if (!strcmp(name, "--ppm")) options.ppm = atof(value);
      else if (!strcmp(name, "--idle-ppm")) options.idle_ppm = atof(value);
      else if (!strcmp(name, "--linewidth")) options.linewidth = atof(value);
      else if (!strcmp(name, "--theta")) options.theta = atof(value);
      else if (!strcmp(name, "--phi")) options.phi = atof(value);
      else if (!strcmp(name, "--dgd")) options.dgd = atof(value);
      else if (!strcmp(name, "--dgd-axis")) options.dgd_axis = atof(value);
      else if (!strcmp(name, "--rolloff")) options.rolloff = atof(value);
      else if (!strcmp(name, "--adc-rms")) options.adc_rms = atof(value);
      else if (!strcmp(name, "--eq-mu")) options.eq_mu = strtoll(value, NULL, 0);
      else if (!strcmp(name, "--tr-gain")) options.tr_gain = strtoll(value, NULL, 0);
      else if (!strcmp(name, "--frame-cpr")) options.frame_cpr = strtoll(value, NULL, 0);
      else if (!strcmp(name, "--tr-control")) options.tr_track = strtoll(value, NULL, 0);
      else if (!strcmp(name, "--reg") && options.writes < 16) {
        char *end;
        options.write_address[options.writes] = (uint32_t)strtoul(value, &end, 0);
        options.write_data[options.writes++] = (uint32_t)strtoul(end + 1, NULL, 0);
      } else if (!strcmp(name, "--foe-control")) options.foe_control = strtoll(value, NULL, 0);
      else if (!strcmp(name, "--eq-control")) options.eq_final = strtoll(value, NULL, 0);
      else usage();
    }
  }
}

int main(int argc, char **argv) {
  double bound;
  double ber[2];
  int locked;
  int64_t frame_cycles;
  double ppm_reading;

  parse(argc, argv);
  if (options.cdc_beta < 0.0) options.cdc_beta = options.beta;
  if (options.cd_step < 0) options.cd_step = (int)options.beta / 20;
  if (fd_set_lanes(options.lanes) != 0) usage();

  /* Channel */
  fd_channel_defaults();
  fd_channel_set_format(options.format);
  fd_channel_set_spacing(options.spacing);
  fd_channel_set_blind(options.blind);
  srand((unsigned)options.seed);
  fd_channel_set_start_symbol(options.start_symbol >= 0 ? options.start_symbol : rand() % FD_FRAME_LEN);
  if (options.noise) fd_channel_set_snr_db(options.snr_db);
  fd_channel_set_clock_ppm(options.ppm);
  fd_channel_set_cd_beta(options.beta);
  fd_channel_set_freq_offset(options.frequency);
  fd_channel_set_linewidth(options.linewidth, options.linewidth);
  fd_channel_set_jones(options.theta, options.phi, 0.0);
  if (options.dgd != 0.0) fd_channel_set_dgd(options.dgd, options.dgd_axis);
  fd_channel_set_rolloff(options.rolloff);
  fd_channel_set_adc_rms(options.adc_rms);
  fd_channel_set_idle_ppm(options.idle_ppm);
  fd_channel_init(options.lanes, options.seed);

  /* Reset and the automatic commit */
  if (options.reconfig) {
    fd_top_dpi_held_record(1);
    fd_top_held_reset();
  } else {
    fd_top_ctrl_reset();
    fd_top_datapath_reset();
    fd_top_commit_copy(1);
  }
  commit_due = 1;
  run_cycles(16);

  /* Software-stepped acquisition as the end-to-end tests do it */
  frame_cycles = FD_FRAME_LEN / fd_lanes;
  write_register(0x140, (uint32_t)(int32_t)options.cdc_beta);
  write_register(0x200, (uint32_t)(int64_t)llround(options.frequency * 4294967296.0));
  write_register(0x1C0, 0x60);
  if (options.eq_mu >= 0) write_register(0x1C4, (uint32_t)options.eq_mu);
  if (options.tr_gain >= 0) write_register(0x184, (uint32_t)options.tr_gain);
  if (options.frame_cpr >= 0) write_register(0x250, (uint32_t)options.frame_cpr);
  if (options.foe_control >= 0) write_register(0x204, (uint32_t)options.foe_control);
  for (int w = 0; w < options.writes; w++) write_register(options.write_address[w], options.write_data[w]);
  write_register(0x244, ((uint32_t)options.blind << 16) | ((uint32_t)options.spacing << 8) | (uint32_t)options.format);
  if (options.lagged) {
    /* Headers hidden while CMA learns one source on both outputs and the second fades in */
    fd_channel_set_seeds(0x1234, 0x4321);
    source_share = 0.0;
  }
  commit();
  if (options.lagged) {
    int64_t ramp = (int64_t)options.lagged_frames[1] * frame_cycles;
    run_cycles((int64_t)options.lagged_frames[0] * frame_cycles);
    for (int64_t c = 0; c < ramp; c++) {
      source_share = (double)(c + 1) / (double)ramp;
      run_cycles(1);
    }
    source_share = 1.0;
    run_cycles((int64_t)options.lagged_frames[2] * frame_cycles);
    printf("lagged source in place at cycle %lld: same-header reports %lld, guard %u\n", (long long)cycles,
           (long long)same_headers_seen, equalizer()->guard_triggers);
    fd_channel_set_seeds(0x6EDD, 0x521D);
  }
  if (options.move_taps != 0) {
    /* Both rows move by whole symbols: exchange, shift the Y row, exchange back, shift the Y row */
    for (int pass = 0; pass < 2; pass++) {
      write_register(0x1CC, 0x2);
      commit();
      run_cycles(100);
      write_register(0x1CC, ((uint32_t)options.move_taps & 0xFu) << 4);
      commit();
      run_cycles(100);
    }
    printf("taps moved by %d symbols, centroid %d\n", options.move_taps, (int)equalizer()->status.centroid);
  }
  if (options.settle_frames > 0) {
    /* The reload test's first frames: CMA with no software correction */
    run_cycles((int64_t)options.settle_frames * frame_cycles);
    printf("after %d frames: same-header reports %lld, reload commits %lld, header reloads %u, guard %u\n",
           options.settle_frames, (long long)same_headers_seen, (long long)reload_commits,
           fd_top_ctrl.header_reloads, equalizer()->guard_triggers);
  }
  locked = wait_lock(options.acquire_frames);
  printf("lock after CMA: %d at cycle %lld (%.2f frames) corrections %lld\n", locked, (long long)cycles,
         (double)cycles / (double)frame_cycles, (long long)corrections);
  if (!locked) {
    printf("RESULT nolock\n");
    return 1;
  }
  if (options.software_reload) {
    write_register(0x1CC, 0x4);
    commit();
    run_cycles(4 * frame_cycles);
    locked = wait_lock(options.acquire_frames);
    printf("lock after a software reload: %d at cycle %lld, corrections %lld, header reloads %u\n", locked,
           (long long)cycles, (long long)corrections, equalizer()->header_reloads);
  }
  if (reload_commits > 0 || same_headers_seen > 0) {
    printf("same-header reports %lld, ", (long long)same_headers_seen);
    printf("same-header reload commits %lld, header reloads %u\n", (long long)reload_commits,
           equalizer()->header_reloads);
  }
  if (!options.cma_only) {
    if ((options.format == 1 || options.format == 2) && options.rde) {
      /* RDE for the sequencer's dwell, as the channel tests run it */
      int error;
      uint32_t dwell = fd_ctrl_read(&fd_top_ctrl, 0x0BC, &error) & 0x00FFFFFFu;
      write_register(0x1C0, (uint32_t)options.dwell_control);
      commit();
      run_cycles((int64_t)dwell);
    }
    write_register(0x1C0, 0x62);
    write_register(0x180, (uint32_t)options.tr_track);
    commit();
    run_cycles((int64_t)options.dd_frames * frame_cycles);
    if (options.eq_final != 0x62) {
      write_register(0x1C0, (uint32_t)options.eq_final);
      commit();
      run_cycles(frame_cycles / 4);
    }
  }

  if (options.reconfig) return reconfig_run();

  /* Tracking */
  fd_fec_check_init(options.lanes);
  monitor = 1;
  drops_seen = (int64_t)timing()->drops;
  if (options.centre_control >= 0) {
    printf("centroid %d before the measured frames\n", (int)equalizer()->status.centroid);
    write_register(0x180, (uint32_t)options.centre_control);
    commit();
  }
  steps_up_seen = timing()->centre_steps_up;
  steps_down_seen = timing()->centre_steps_down;
  if (options.overflow) {
    /* The test's overflow step: two frames, then no idle cycles until the repacker drops */
    int64_t limit = cycles + 24 * frame_cycles;
    run_cycles(2 * frame_cycles);
    printf("before the drop: clean %lld BER X %.3e Y %.3e\n", (long long)fd_fec_check_count(FD_FEC_FRAMES_CLEAN),
           fd_fec_check_ber(0), fd_fec_check_ber(1));
    fd_channel_set_idle_ppm(0.0);
    while ((int64_t)timing()->drops == drops_seen && cycles < limit) run_cycles(64);
    fd_channel_set_idle_ppm(options.idle_ppm);
    printf("drop at cycle %lld\n", (long long)cycles);
  }
  if (options.frame_report) {
    /* Bit error ratio of every frame, from the checker's running counts */
    int64_t bits[2] = {0, 0};
    int64_t errors[2] = {0, 0};
    for (int frame = 0; frame <= options.frames; frame++) {
      int64_t now_bits[2];
      int64_t now_errors[2];
      run_cycles(frame_cycles);
      now_bits[0] = fd_fec_check_count(FD_FEC_BITS_X);
      now_bits[1] = fd_fec_check_count(FD_FEC_BITS_Y);
      now_errors[0] = fd_fec_check_count(FD_FEC_BIT_ERRORS_X);
      now_errors[1] = fd_fec_check_count(FD_FEC_BIT_ERRORS_Y);
      printf("frame %d: BER X %.3e Y %.3e\n", frame,
             now_bits[0] > bits[0] ? (double)(now_errors[0] - errors[0]) / (double)(now_bits[0] - bits[0]) : 0.0,
             now_bits[1] > bits[1] ? (double)(now_errors[1] - errors[1]) / (double)(now_bits[1] - bits[1]) : 0.0);
      for (int pol = 0; pol < 2; pol++) {
        bits[pol] = now_bits[pol];
        errors[pol] = now_errors[pol];
      }
    }
  } else {
    run_cycles((int64_t)(options.frames + 1) * frame_cycles);
  }
  monitor = 0;
  if (options.verbose) fd_fec_check_report();

  bound = fd_channel_theory_ber(options.format, options.snr_db - 1.0);
  ber[0] = fd_fec_check_ber(0);
  ber[1] = fd_fec_check_ber(1);
  ppm_reading = (double)timing()->integrator * 1e6 / (33554432.0 * options.lanes);
  printf("syncs %lld accounting %lld clean %lld damaged %lld flushes %lld format %d lock %d "
         "losses %lld drops %lld singularities %u\n",
         (long long)fd_fec_check_count(FD_FEC_SYNCS),
         (long long)fd_fec_check_count(FD_FEC_ACCOUNTING_ERRORS),
         (long long)fd_fec_check_count(FD_FEC_FRAMES_CLEAN),
         (long long)fd_fec_check_count(FD_FEC_FRAMES_DAMAGED),
         (long long)fd_fec_check_count(FD_FEC_FLUSHES), fd_fec_check_errors(), framesync()->lock,
         (long long)lock_losses, (long long)((int64_t)timing()->drops - drops_seen),
         equalizer()->guard_triggers);
  {
    fd_top_units_t units;
    const fd_demapper_state_t *demapper;
    fd_top_units(&units);
    demapper = (const fd_demapper_state_t *)units.dm;
    printf("demapper gain X %u Y %u (copy 0), X %u Y %u (copy 1), zero LLRs %lld\n", demapper->gain[0][0],
           demapper->gain[0][1], demapper->gain[1][0], demapper->gain[1][1],
           (long long)fd_fec_check_count(FD_FEC_ZERO_LLRS));
  }
  for (int pol = 0; pol < 2; pol++) {
    double error = pilot_error[pol];
    printf("pilot SNR %c: %lld pilots, %.2f dB\n", pol == 0 ? 'X' : 'Y', (long long)pilot_count[pol],
           error > 0.0 ? 10.0 * log10((pilot_signal[pol] - error) / error) : 0.0);
  }
  printf("centering steps +1 %llu -1 %llu, %llu and %llu while measured, centroid %d\n",
         (unsigned long long)timing()->centre_steps_up, (unsigned long long)timing()->centre_steps_down,
         (unsigned long long)(timing()->centre_steps_up - steps_up_seen),
         (unsigned long long)(timing()->centre_steps_down - steps_down_seen), (int)equalizer()->status.centroid);
  printf("clock range %.1f to %.1f ppm\n", (double)integrator_min * 1e6 / (33554432.0 * options.lanes),
         (double)integrator_max * 1e6 / (33554432.0 * options.lanes));
  printf("bits %lld, bit errors X %lld Y %lld\n",
         (long long)(fd_fec_check_count(FD_FEC_BITS_X) + fd_fec_check_count(FD_FEC_BITS_Y)),
         (long long)fd_fec_check_count(FD_FEC_BIT_ERRORS_X), (long long)fd_fec_check_count(FD_FEC_BIT_ERRORS_Y));
  printf("clock %.1f ppm, BER X %.3e Y %.3e, theory %.3e, bound %.3e, model errors %d\n",
         ppm_reading, ber[0], ber[1], fd_channel_theory_ber(options.format, options.snr_db), bound,
         fd_model_errors);
  printf("RESULT %s\n", ber[0] <= bound && ber[1] <= bound && fd_fec_check_count(FD_FEC_SYNCS) == 1 &&
                                fd_fec_check_count(FD_FEC_ACCOUNTING_ERRORS) == 0 && lock_losses == 0
                            ? "pass"
                            : "fail");
  return 0;
}
