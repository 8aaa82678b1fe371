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
} options_t;

static options_t options;
static int64_t cycles;
static int commit_due;
static int64_t commit_done_at = -1;
static int monitor;
static int64_t lock_losses;
static int last_lock;
static int64_t drops_seen;
static int64_t pairs_seen;
static int64_t corrections;
static int64_t integrator_min = INT64_MAX;
static int64_t integrator_max = INT64_MIN;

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

/* One ADC cycle through the chain */
static void step(void) {
  static int xi[FD_SPB_MAX], xq[FD_SPB_MAX], yi[FD_SPB_MAX], yq[FD_SPB_MAX];
  static fd_adc_block_t block;
  static uint32_t words[4096];
  int valid = fd_channel_next_block(xi, xq, yi, yq);
  int b;
  int i;
  if (valid) {
    for (i = 0; i < fd_spb; i++) {
      block.xi[i] = (int8_t)xi[i];
      block.xq[i] = (int8_t)xq[i];
      block.yi[i] = (int8_t)yi[i];
      block.yq[i] = (int8_t)yq[i];
    }
    fd_top_adc_block(&block, commit_due);
    if (commit_due) commit_done_at = cycles + 400;
    commit_due = 0;
  }
  fd_top_timing_cycle(valid);
  if (cycles == commit_done_at) fd_ctrl_commit_done(&fd_top_ctrl);
  for (b = 0; b < FD_TOP_BOUNDARIES; b++) {
    while (fd_top_pop(b, b == FD_TOP_FEC ? words : NULL))
      if (b == FD_TOP_FEC && monitor) check_fec(words);
  }
  if (monitor && last_lock && !framesync()->lock) lock_losses++;
  if (monitor) {
    int64_t integrator = timing()->integrator;
    if (integrator < integrator_min) integrator_min = integrator;
    if (integrator > integrator_max) integrator_max = integrator;
  }
  last_lock = framesync()->lock;
  if (framesync()->status.header_found) pairs_seen++;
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
  fd_ctrl_write(&fd_top_ctrl, address, data, 0xF);
}

/* Commit of the shadows, the next valid block carries the marker */
static void commit(void) {
  fd_top_commit_copy(0);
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

static void usage(void) {
  fprintf(stderr,
          "usage: fd_e2e_sim [--lanes N] [--format F] [--snr DB] [--frames N] [--seed S]\n"
          "  [--beta B] [--freq F] [--ppm P] [--idle-ppm P] [--linewidth L] [--theta T]\n"
          "  [--phi P] [--dgd D] [--dgd-axis A] [--rolloff R] [--adc-rms R] [--no-noise]\n"
          "  [--eq-mu HEX] [--tr-gain HEX] [--frame-cpr HEX] [--tr-control HEX] [--eq-control HEX]\n"
          "  [--foe-control HEX] [--reg ADDRESS=VALUE]..."
          "  [--cma-only] [--correct] [--software-reload]"
          "  [--acquire-frames N] [--start-symbol N] [--verbose]\n");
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
  options.tr_track = 7;
  options.start_symbol = -1;
  options.eq_final = 0x62;
  options.foe_control = -1;
  for (i = 1; i < argc; i++) {
    const char *name = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (!strcmp(name, "--no-noise")) options.noise = 0;
    else if (!strcmp(name, "--cma-only")) options.cma_only = 1;
    else if (!strcmp(name, "--correct")) options.correct = 1;
    else if (!strcmp(name, "--software-reload")) options.software_reload = 1;
    else if (!strcmp(name, "--verbose")) options.verbose = 1;
    else if (value == NULL) usage();
    else {
      i++;
      if (!strcmp(name, "--lanes")) options.lanes = atoi(value);
      else if (!strcmp(name, "--format")) options.format = atoi(value);
      else if (!strcmp(name, "--snr")) options.snr_db = atof(value);
      else if (!strcmp(name, "--frames")) options.frames = atoi(value);
      else if (!strcmp(name, "--acquire-frames")) options.acquire_frames = atoi(value);
      else if (!strcmp(name, "--seed")) options.seed = atoi(value);
      else if (!strcmp(name, "--start-symbol")) options.start_symbol = atoi(value);
      else if (!strcmp(name, "--beta")) options.beta = atof(value);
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
  if (fd_set_lanes(options.lanes) != 0) usage();

  /* Channel */
  fd_channel_defaults();
  fd_channel_set_format(options.format);
  fd_channel_set_spacing(32);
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
  fd_top_ctrl_reset();
  fd_top_datapath_reset();
  fd_top_commit_copy(1);
  commit_due = 1;
  run_cycles(16);

  /* Software-stepped acquisition as the end-to-end tests do it */
  frame_cycles = FD_FRAME_LEN / fd_lanes;
  write_register(0x140, (uint32_t)(int32_t)options.beta);
  write_register(0x200, (uint32_t)(int64_t)llround(options.frequency * 4294967296.0));
  write_register(0x1C0, 0x60);
  if (options.eq_mu >= 0) write_register(0x1C4, (uint32_t)options.eq_mu);
  if (options.tr_gain >= 0) write_register(0x184, (uint32_t)options.tr_gain);
  if (options.frame_cpr >= 0) write_register(0x250, (uint32_t)options.frame_cpr);
  if (options.foe_control >= 0) write_register(0x204, (uint32_t)options.foe_control);
  for (int w = 0; w < options.writes; w++) write_register(options.write_address[w], options.write_data[w]);
  write_register(0x244, (32u << 8) | (uint32_t)options.format);
  commit();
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
  if (!options.cma_only) {
    if (options.format == 1) {
      write_register(0x1C0, 0x61);
      commit();
      run_cycles(2 * frame_cycles);
    }
    write_register(0x1C0, 0x62);
    write_register(0x180, (uint32_t)options.tr_track);
    commit();
    run_cycles(2 * frame_cycles);
    if (options.eq_final != 0x62) {
      write_register(0x1C0, (uint32_t)options.eq_final);
      commit();
      run_cycles(frame_cycles / 4);
    }
  }

  /* Tracking */
  fd_fec_check_init(options.lanes);
  monitor = 1;
  drops_seen = (int64_t)timing()->drops;
  run_cycles((int64_t)(options.frames + 1) * frame_cycles);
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
  printf("clock range %.1f to %.1f ppm\n", (double)integrator_min * 1e6 / (33554432.0 * options.lanes),
         (double)integrator_max * 1e6 / (33554432.0 * options.lanes));
  printf("clock %.1f ppm, BER X %.3e Y %.3e, theory %.3e, bound %.3e, model errors %d\n",
         ppm_reading, ber[0], ber[1], fd_channel_theory_ber(options.format, options.snr_db), bound,
         fd_model_errors);
  printf("RESULT %s\n", ber[0] <= bound && ber[1] <= bound && fd_fec_check_count(FD_FEC_SYNCS) == 1 &&
                                fd_fec_check_count(FD_FEC_ACCOUNTING_ERRORS) == 0 && lock_losses == 0
                            ? "pass"
                            : "fail");
  return 0;
}
