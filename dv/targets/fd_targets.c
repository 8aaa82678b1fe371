/* Carrier recovery and demapper of the C model on the symbol-rate channel, for make targets */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fd_channel.h"
#include "fd_model.h"
#include "fd_model_top.h"
#include "fd_model_units_b.h"

#define PI 3.14159265358979323846
#define WINDOW 16
#define QUEUE 128

/* The channel's unit-energy constellations land on the carrier input units at this scale */
#define INPUT_SCALE (FD_UNIT_QPSK * 1.4142135623730951)

typedef struct {
  int lanes;
  int format;
  int spacing;
  int avg_m;
  int window_n;
  int ml_stages;
  int bps_16;
  int triangular;
  int blind;
  double linewidth;
  double snr_db;
  int64_t symbols;
  int seed;
  const char *dump;
} options_t;

/* Transmitted symbols of the blocks still inside carrier recovery */
typedef struct {
  double tx[2][FD_LANES_MAX][2];
  uint32_t index;
} sent_block_t;

/* Quarter-turn runs of one polarization, from a sliding sum of z times conj(tx) */
typedef struct {
  double window[WINDOW][2];
  int64_t symbol;
  int64_t run_start;
  int run_turn;
  int64_t runs;
  int64_t longest;
  int64_t over_pilot;
  int64_t pilot_in_run;
} run_state_t;

static options_t options = {128, 2, 32, 1, 10, 2, 1, 0, 0, 2.34e-6, 18.0, 1 << 20, 1, NULL};
static fd_carrier_state_t carrier;
static fd_demapper_state_t demapper;
static sent_block_t sent[QUEUE];
static run_state_t runs[2];
static int64_t pilot_history[2][WINDOW];

static void usage(void) {
  fprintf(stderr,
          "usage: fd_targets [--lanes L] [--format F] [--spacing S] [--avg-m M] [--window-n N]\n"
          "  [--ml-stages K] [--bps-16 0|1] [--triangular 0|1] [--blind 0|1] [--linewidth DT]\n"
          "  [--snr DB] [--symbols COUNT] [--seed SEED] [--dump FILE]\n");
  exit(2);
}

static void parse(int argc, char **argv) {
  for (int i = 1; i < argc; i++) {
    const char *name = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (!value) usage();
    i++;
    if (!strcmp(name, "--lanes")) options.lanes = atoi(value);
    else if (!strcmp(name, "--format")) options.format = atoi(value);
    else if (!strcmp(name, "--spacing")) options.spacing = atoi(value);
    else if (!strcmp(name, "--avg-m")) options.avg_m = atoi(value);
    else if (!strcmp(name, "--window-n")) options.window_n = atoi(value);
    else if (!strcmp(name, "--ml-stages")) options.ml_stages = atoi(value);
    else if (!strcmp(name, "--bps-16")) options.bps_16 = atoi(value);
    else if (!strcmp(name, "--triangular")) options.triangular = atoi(value);
    else if (!strcmp(name, "--blind")) options.blind = atoi(value);
    else if (!strcmp(name, "--linewidth")) options.linewidth = atof(value);
    else if (!strcmp(name, "--snr")) options.snr_db = atof(value);
    else if (!strcmp(name, "--symbols")) options.symbols = atoll(value);
    else if (!strcmp(name, "--seed")) options.seed = atoi(value);
    else if (!strcmp(name, "--dump")) options.dump = value;
    else usage();
  }
}

static int is_pilot(uint32_t index) {
  return index >= FD_HEADER_LEN && (index - FD_HEADER_LEN) % (uint32_t)options.spacing == 0;
}

/* The quadrant of the window ending at this symbol belongs to its centre symbol */
static void run_step(run_state_t *run, int64_t *pilots, double re, double im, int pilot) {
  double sum_re = 0.0;
  double sum_im = 0.0;
  int slot = (int)(run->symbol % WINDOW);
  int turn;
  run->window[slot][0] = re;
  run->window[slot][1] = im;
  pilots[slot] = pilot;
  run->symbol++;
  if (run->symbol < WINDOW) return;
  for (int k = 0; k < WINDOW; k++) {
    sum_re += run->window[k][0];
    sum_im += run->window[k][1];
  }
  turn = (int)lround(atan2(sum_im, sum_re) / (PI / 2.0)) & 3;
  int64_t centre = run->symbol - WINDOW / 2;
  int centre_pilot = (int)pilots[(centre) % WINDOW];
  if (turn != 0 && run->run_turn == 0) {
    run->run_start = centre;
    run->pilot_in_run = 0;
  }
  if (turn != 0 && centre_pilot) run->pilot_in_run++;
  if (turn == 0 && run->run_turn != 0) {
    int64_t length = centre - run->run_start;
    run->runs++;
    if (length > run->longest) run->longest = length;
    if (run->pilot_in_run > 0) run->over_pilot++;
  }
  run->run_turn = turn;
}

/* Hard decisions on the grid and labels of the channel, for the bit error ratio without the
 * differential code. turned[t][label] is the label of the point turned by t quarter turns. */
static int label_of_level[8][8];
static int turned_label[4][64];

static int grid_levels(void) { return options.format == 2 ? 8 : options.format == 1 ? 4 : 2; }

static void labels_prepare(void) {
  int bits = fd_channel_label_bits(options.format);
  double unit = options.format == 2 ? sqrt(42.0) : options.format == 1 ? sqrt(10.0) : sqrt(2.0);
  int levels = grid_levels();
  int position[64][2];
  for (int label = 0; label < (1 << bits); label++) {
    double re;
    double im;
    fd_channel_map(options.format, label, &re, &im);
    position[label][0] = (int)lround((re * unit - 1.0) / 2.0) + levels / 2;
    position[label][1] = (int)lround((im * unit - 1.0) / 2.0) + levels / 2;
    label_of_level[position[label][0]][position[label][1]] = label;
  }
  for (int label = 0; label < (1 << bits); label++) {
    int re = position[label][0];
    int im = position[label][1];
    for (int t = 0; t < 4; t++) {
      int next_re = levels - 1 - im;
      turned_label[t][label] = label_of_level[re][im];
      im = re;
      re = next_re;
    }
  }
}

static int plain_decision(const fd_cplx_t *z) {
  int64_t unit = options.format == 2 ? FD_UNIT_64QAM : options.format == 1 ? FD_UNIT_16QAM : FD_UNIT_QPSK;
  int levels = grid_levels();
  int64_t component[2] = {z->re, z->im};
  int position[2];
  for (int d = 0; d < 2; d++) {
    int64_t k = component[d] >= 0 ? component[d] / (2 * unit) : -((-component[d] - 1) / (2 * unit)) - 1;
    if (k < -levels / 2) k = -levels / 2;
    if (k > levels / 2 - 1) k = levels / 2 - 1;
    position[d] = (int)k + levels / 2;
  }
  return label_of_level[position[0]][position[1]];
}

static int popcount(unsigned x) {
  int n = 0;
  for (; x; x &= x - 1) n++;
  return n;
}

static void frame_cfg(fd_frame_cfg_t *cfg) {
  memset(cfg, 0, sizeof(*cfg));
  cfg->format = (uint32_t)options.format;
  cfg->spacing = (uint32_t)options.spacing;
  cfg->seed_x = FD_SEED_X_DEFAULT;
  cfg->seed_y = FD_SEED_Y_DEFAULT;
  cfg->avg_m = (uint32_t)options.avg_m;
  cfg->window_n = (uint32_t)options.window_n;
  cfg->ml_stages = (uint32_t)options.ml_stages;
  cfg->bps_16 = options.bps_16;
  cfg->triangular = options.triangular;
  cfg->blind = options.blind;
  cfg->noise_shift = 4;
  cfg->llr_shift = 4;
}

/* Acquisition from reset through the chained model ------------------------------
 * fd_targets --acquire [--lanes L] [--seed S] [--symbols COUNT] [--snr DB] [--beta B]
 *   [--freq TURNS] [--theta RAD] [--dgd SYMBOLS] [--ppm PPM] [--noise 0|1]
 *   [--los 0|1]
 * prints the symbols sent at the first frame lock, at the lock that ends FRAME, at DD and at
 * ACQ_DONE, the restarts and the FEC words. With noise the input is uniform noise of about the
 * channel's level, and nothing may lock. With --los the run locks, the input then turns to zeros
 * until the sequencer has gone back to DETECT, and the channel returns. The figures of the second
 * lock then count from the first symbol after the return. */

typedef struct {
  int lanes;
  int seed;
  int64_t symbols;
  double snr_db;
  double beta;
  double freq;
  double theta;
  double dgd;
  double ppm;
  int noise;
  int los;
} acquire_options_t;

/* Zero blocks that follow a lock in a run from loss of signal, after the sequencer is back in
 * DETECT */
#define LOS_QUIET_BLOCKS 1024

static int acquire(int argc, char **argv) {
  acquire_options_t opt = {128, 1, INT64_C(1) << 21, 12.0, 62500.0, 0.02, 0.4, 0.0, 20.0, 0, 0};
  static int xi[FD_SPB_MAX], xq[FD_SPB_MAX], yi[FD_SPB_MAX], yq[FD_SPB_MAX];
  static fd_adc_block_t block;
  fd_top_standalone_t out;
  int64_t lock_symbols = -1;
  int64_t first_lock_symbols = -1;
  int64_t dd_symbols = -1;
  int64_t done_symbols = -1;
  int64_t sent = 0;
  int64_t cycles = 0;
  int64_t lock_cycles = 0;
  int last_step = -1;
  int previous_lock = 0;
  uint32_t noise_state;
  fd_top_units_t units;
  int64_t first_search_word = INT64_MIN;
  int64_t first_search_coarse = INT64_MIN;
  int los_phase = 0;
  int64_t quiet_blocks = 0;
  int64_t origin = 0;
  int landings_at_return = 0;
  int64_t step_entry = 0;
  int64_t step_symbols[10] = {0};
  int64_t lock_step_symbols[10] = {0};

  for (int i = 1; i < argc; i++) {
    const char *name = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (!value) usage();
    i++;
    if (!strcmp(name, "--lanes")) opt.lanes = atoi(value);
    else if (!strcmp(name, "--seed")) opt.seed = atoi(value);
    else if (!strcmp(name, "--symbols")) opt.symbols = atoll(value);
    else if (!strcmp(name, "--snr")) opt.snr_db = atof(value);
    else if (!strcmp(name, "--beta")) opt.beta = atof(value);
    else if (!strcmp(name, "--freq")) opt.freq = atof(value);
    else if (!strcmp(name, "--theta")) opt.theta = atof(value);
    else if (!strcmp(name, "--dgd")) opt.dgd = atof(value);
    else if (!strcmp(name, "--ppm")) opt.ppm = atof(value);
    else if (!strcmp(name, "--noise")) opt.noise = atoi(value);
    else if (!strcmp(name, "--los")) opt.los = atoi(value);
    else usage();
  }
  if (fd_set_lanes(opt.lanes) != 0) return 2;

  fd_channel_defaults();
  fd_channel_set_format(0);
  fd_channel_set_start_symbol(opt.seed * 1237 % FD_FRAME_LEN);
  fd_channel_set_snr_db(opt.snr_db);
  fd_channel_set_clock_ppm(opt.ppm);
  fd_channel_set_cd_beta(opt.beta);
  fd_channel_set_freq_offset(opt.freq);
  fd_channel_set_linewidth(1.0e-5, 1.0e-5);
  fd_channel_set_jones(opt.theta, 0.3, 0.0);
  if (opt.dgd != 0.0) fd_channel_set_dgd(opt.dgd, 0.0);
  fd_channel_set_idle_ppm(400.0);
  if (fd_channel_init(opt.lanes, opt.seed) != 0) return 2;
  noise_state = 0x9E3779B9u ^ (uint32_t)opt.seed;

  fd_top_standalone_reset();
  fd_top_units(&units);
  while (sent < opt.symbols) {
    int valid = fd_channel_next_block(xi, xq, yi, yq);
    if (valid && los_phase == 1) {
      /* Signal lost: zeros until the sequencer waits in DETECT, then the channel again */
      memset(xi, 0, sizeof(xi));
      memset(xq, 0, sizeof(xq));
      memset(yi, 0, sizeof(yi));
      memset(yq, 0, sizeof(yq));
      if (last_step == 1 && ++quiet_blocks >= LOS_QUIET_BLOCKS) {
        los_phase = 2;
        origin = sent + opt.lanes;
        landings_at_return = ((const fd_freq_state_t *)units.foe)->search_landings;
        first_lock_symbols = lock_symbols = dd_symbols = done_symbols = -1;
        lock_cycles = 0;
        first_search_word = first_search_coarse = INT64_MIN;
      }
    }
    if (valid) {
      for (int i = 0; i < 2 * opt.lanes; i++) {
        if (opt.noise) {
          /* Uniform noise of about the channel's RMS level */
          int *sample[4] = {&xi[i], &xq[i], &yi[i], &yq[i]};
          for (int c = 0; c < 4; c++) {
            noise_state = noise_state * 1664525u + 1013904223u;
            *sample[c] = (int)(noise_state >> 26) - 32;
          }
        }
        block.xi[i] = xi[i];
        block.xq[i] = xq[i];
        block.yi[i] = yi[i];
        block.yq[i] = yq[i];
      }
      sent += opt.lanes;
    }
    fd_top_standalone_cycle(valid ? &block : NULL, &out);
    cycles++;
    if (((const fd_freq_state_t *)units.foe)->search_landings > landings_at_return &&
        first_search_word == INT64_MIN) {
      first_search_word = ((const fd_freq_state_t *)units.foe)->search_result;
      first_search_coarse = ((const fd_freq_state_t *)units.foe)->search_coarse_word;
    }
    /* Lock counts once the sequencer has taken it, which is FRAME's exit */
    if (los_phase != 1) {
      if (out.frame_lock && !previous_lock && first_lock_symbols < 0) first_lock_symbols = sent - origin;
      if (out.step == 7 && lock_symbols < 0) {
        lock_symbols = sent - origin;
        lock_cycles = cycles;
      }
      if (out.step == 9 && dd_symbols < 0) dd_symbols = sent - origin;
      if ((out.irq_status & (1u << FD_IRQ_ACQ_DONE)) && done_symbols < 0) {
        done_symbols = sent - origin;
        fd_ctrl_write(&fd_top_ctrl, 0x044, 1u << FD_IRQ_ACQ_DONE, 0xFu);
      }
    }
    previous_lock = out.frame_lock;
    /* Symbols spent in each step of the pass that reaches PILOT */
    if (out.step != last_step) {
      if (last_step >= 0 && last_step < 10) step_symbols[last_step] = sent - step_entry;
      if (out.step == 1)
        for (int k = 0; k < 10; k++) step_symbols[k] = 0;
      if (out.step == 7 && los_phase != 1) memcpy(lock_step_symbols, step_symbols, sizeof(step_symbols));
      step_entry = sent;
    }
    if (out.step != last_step && getenv("FD_ACQ_TRACE") != NULL)
      printf("step %d at %lld symbols: CDC_BETA %d FOE_FREQ_BASE %d (offset %d) EQ_CONTROL 0x%x\n",
             out.step, (long long)sent, (int32_t)fd_top_ctrl.active[fd_reg_index(0x140)],
             (int32_t)fd_top_ctrl.active[fd_reg_index(0x200)],
             (int32_t)llround(opt.freq * 4294967296.0), fd_top_ctrl.active[fd_reg_index(0x1C0)]);
    last_step = out.step;
    if (done_symbols >= 0 && !opt.noise && sent - origin > done_symbols + 4 * FD_FRAME_LEN) {
      if (!opt.los || los_phase == 2) break;
      los_phase = 1;
    }
  }
  printf("lanes=%d seed=%d noise=%d first_lock_symbols=%lld lock_symbols=%lld lock_cycles=%lld "
         "dd_symbols=%lld done_symbols=%lld timeouts=%d los_restarts=%d fec_words=%lld step=%d "
         "symbols=%lld inserts=%lld offset_word=%lld first_search_coarse=%lld "
         "first_search_word=%lld los_return_symbols=%lld step_symbols=%lld/%lld/%lld/%lld/%lld/%lld "
         "model_errors=%d\n",
         opt.lanes, opt.seed, opt.noise, (long long)first_lock_symbols, (long long)lock_symbols,
         (long long)lock_cycles,
         (long long)dd_symbols, (long long)done_symbols, out.timeouts, out.los_restarts,
         (long long)out.fec_words, out.step, (long long)sent, fd_top_dpi_inserts(),
         llround(opt.freq * 4294967296.0),
         first_search_coarse == INT64_MIN ? -1LL : (long long)first_search_coarse,
         first_search_word == INT64_MIN ? -1LL : (long long)first_search_word,
         opt.los ? (long long)origin : -1LL, (long long)lock_step_symbols[1],
         (long long)lock_step_symbols[2], (long long)lock_step_symbols[3],
         (long long)lock_step_symbols[4], (long long)lock_step_symbols[5],
         (long long)lock_step_symbols[6], fd_model_errors);
  return fd_model_errors != 0;
}

/* Frequency search on random captures ------------------------------------------
 * fd_targets --search [--lanes L] [--captures N] [--snr DB] [--seed S] [--first K]
 *   [--range TURNS] [--pull-in WORD] [--coarse C] [--fine F]
 * runs the estimator's search on N captures of random QPSK, each with its own offset drawn
 * evenly from -range to +range turns per symbol, a start phase drawn over the full turn and
 * complex AWGN at the given Es/N0. Capture k draws from seed S and index K + k, so one capture
 * can be run again alone. A capture fails when neither coarse trial around its offset won or the
 * result misses the pull-in range. Prints a line per failing capture and a summary. */

typedef struct {
  uint64_t state;
} sweep_rng_t;

static uint64_t sweep_next(sweep_rng_t *rng) {
  uint64_t z = (rng->state += 0x9E3779B97F4A7C15u);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9u;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBu;
  return z ^ (z >> 31);
}

static double sweep_uniform(sweep_rng_t *rng) {
  return (double)(sweep_next(rng) >> 11) / 9007199254740992.0;
}

static double sweep_gauss(sweep_rng_t *rng) {
  double u = sweep_uniform(rng);
  double v = sweep_uniform(rng);
  if (u < 1e-300) u = 1e-300;
  return sqrt(-2.0 * log(u)) * cos(2.0 * PI * v);
}

/* One component of a point of the format at the nominal power 2^19, one draw per component */
static double sweep_point(sweep_rng_t *rng, int format) {
  uint64_t draw = sweep_next(rng);
  if (format == FD_FMT_16QAM) return (double)(2 * (int)(draw & 3u) - 3) * sqrt(524288.0 / 10.0);
  if (format == FD_FMT_64QAM) return (double)(2 * (int)(draw & 7u) - 7) * sqrt(524288.0 / 42.0);
  return (draw & 1u) ? FD_UNIT_QPSK : -FD_UNIT_QPSK;
}

static int32_t sweep_quantize(double value) {
  long rounded = lround(value);
  if (rounded > 2047) rounded = 2047;
  if (rounded < -2048) rounded = -2048;
  return (int32_t)rounded;
}

static int search_sweep(int argc, char **argv) {
  int lanes = 128;
  int captures = 1024;
  int first = 0;
  int seed = 1;
  double snr_db = 12.0;
  double range = 0.09375;
  int64_t pull_in = -1;
  uint32_t coarse = 0x451EB5u;
  uint32_t fine = 0x06E978u;
  static fd_cplx_t capture[FD_SEARCH_SYMBOLS];
  int64_t worst = -1;
  int64_t worst_coarse = -1;
  int worst_index = -1;
  int worst_coarse_index = -1;
  int64_t worst_offset = 0;
  int64_t worst_result = 0;
  double sum_square = 0.0;
  int outside = 0;
  int wrong_coarse = 0;
  int format = FD_FMT_QPSK;
  double gain = 1.0;

  for (int i = 1; i < argc; i++) {
    const char *name = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (!value) usage();
    i++;
    if (!strcmp(name, "--lanes")) lanes = atoi(value);
    else if (!strcmp(name, "--captures")) captures = atoi(value);
    else if (!strcmp(name, "--first")) first = atoi(value);
    else if (!strcmp(name, "--seed")) seed = atoi(value);
    else if (!strcmp(name, "--snr")) snr_db = atof(value);
    else if (!strcmp(name, "--range")) range = atof(value);
    else if (!strcmp(name, "--pull-in")) pull_in = atoll(value);
    else if (!strcmp(name, "--coarse")) coarse = (uint32_t)strtoul(value, NULL, 0);
    else if (!strcmp(name, "--fine")) fine = (uint32_t)strtoul(value, NULL, 0);
    else if (!strcmp(name, "--format")) format = atoi(value);
    else if (!strcmp(name, "--gain")) gain = atof(value);
    else usage();
  }
  if (fd_set_lanes(lanes) != 0) return 2;
  if (pull_in <= 0 || captures <= 0 || coarse == 0 || fine == 0) {
    fprintf(stderr, "fd_targets --search: needs --pull-in, captures and steps above 0\n");
    return 2;
  }

  for (int k = 0; k < captures; k++) {
    int index = first + k;
    sweep_rng_t rng = {(uint64_t)seed * 0x100000001B3u + (uint64_t)index};
    double sigma = FD_UNIT_QPSK / sqrt(pow(10.0, snr_db / 10.0));
    double offset = (2.0 * sweep_uniform(&rng) - 1.0) * range;
    double phase = sweep_uniform(&rng);
    int64_t offset_word = llround(offset * 4294967296.0);
    int32_t coarse_word;
    int64_t result;
    int64_t error;
    int64_t coarse_error;

    /* Points of the format at the nominal power 2^19 (QPSK 512 (+-1 +-j)), turned by the offset
     * from the start phase, with noise, both scaled by the gain that CMA leaves */
    for (int n = 0; n < FD_SEARCH_SYMBOLS; n++) {
      double angle = 2.0 * PI * (offset * n + phase);
      double re = sweep_point(&rng, format);
      double im = sweep_point(&rng, format);
      capture[n].re = sweep_quantize(gain * (re * cos(angle) - im * sin(angle) + sigma * sweep_gauss(&rng)));
      capture[n].im = sweep_quantize(gain * (re * sin(angle) + im * cos(angle) + sigma * sweep_gauss(&rng)));
    }

    result = fd_freq_search(capture, coarse, fine, (uint32_t)format, &coarse_word);
    error = llabs(result - offset_word);
    coarse_error = llabs((int64_t)coarse_word - offset_word);
    sum_square += (double)error * (double)error;
    if (coarse_error >= (int64_t)coarse) wrong_coarse++;
    if (error >= pull_in) outside++;
    if (error >= pull_in || coarse_error >= (int64_t)coarse)
      printf("capture %d: offset %lld coarse %d result %lld\n", index, (long long)offset_word,
             coarse_word, (long long)result);
    if (error > worst) {
      worst = error;
      worst_index = index;
      worst_offset = offset_word;
      worst_result = result;
    }
    if (coarse_error > worst_coarse) {
      worst_coarse = coarse_error;
      worst_coarse_index = index;
    }
  }

  printf("search lanes=%d format=%d gain=%.2f captures=%d snr_db=%.1f seed=%d first=%d range_turns=%.6f coarse=%u "
         "fine=%u pull_in=%lld outside=%d wrong_coarse=%d rms_error=%.0f worst_error=%lld "
         "worst_fine_steps=%.3f worst_capture=%d worst_offset=%lld worst_result=%lld "
         "worst_coarse_error=%lld worst_coarse_steps=%.3f worst_coarse_capture=%d model_errors=%d\n",
         lanes, format, gain, captures, snr_db, seed, first, range, coarse, fine, (long long)pull_in, outside,
         wrong_coarse, sqrt(sum_square / captures), (long long)worst, (double)worst / fine,
         worst_index, (long long)worst_offset, (long long)worst_result, (long long)worst_coarse,
         (double)worst_coarse / coarse, worst_coarse_index, fd_model_errors);
  return fd_model_errors != 0;
}

/* Whole slice from reset through the chained model -----------------------------
 * fd_targets --chain [--lanes L] [--seed S] [--format F] [--linewidth DT] [--frame-cpr HEX]
 *   [--snrs A,B,...] [--settle-frames N] [--step-frames N] [--frames N] [--off NAME]...
 * runs the seeded channel (dispersion, rotation with DGD, lane skew, ADC quantization, 20 ppm of
 * clock offset, a frequency offset and the two lasers, each with half the linewidth-symbol-time
 * product DT) into the chained model with the sequencer in charge from reset. Acquisition runs
 * at the first SNR of the list. From ACQ_DONE the bit error ratio is printed per frame for the
 * settling time, then the SNR steps through the list, each point settling for step frames and
 * measured over the given frames. The required SNR at the target bit error ratio is
 * interpolated in log BER between the two points around it. --off switches one contributor off:
 * laser, clock, dispersion, dgd, rotation, skew, offset or quantization (an ADC level four
 * times finer). */

#define CHAIN_POINTS 32
#define CHAIN_TRACE 1024
#define CHAIN_TARGET_BER 2e-2

typedef struct {
  int lanes;
  int seed;
  int format;
  double linewidth;
  uint32_t frame_cpr;
  double snr[CHAIN_POINTS];
  int points;
  int settle_frames;
  int step_frames;
  int frames;
  int64_t acquire_limit;
  const char *off[8];
  int offs;
} chain_options_t;

static int chain_monitor;

static void chain_fec(const uint32_t *words) {
  static uint32_t llr[FD_LANES_MAX * 2 * FD_LLR_FIELDS * FD_LLR_W / 32 + 2];
  static uint32_t mask[FD_LANES_MAX / 32 + 1];
  int lsb = 0;
  int damaged;
  int start_lane;
  int frame_start;
  int llr_bits = fd_llr_block_bits();
  if (!chain_monitor) return;
  memset(llr, 0, sizeof(llr));
  memset(mask, 0, sizeof(mask));
  damaged = (int)fd_bits_get(words, lsb, 1);
  lsb += 1;
  start_lane = (int)fd_bits_get(words, lsb, fd_lane_w);
  lsb += fd_lane_w;
  frame_start = (int)fd_bits_get(words, lsb, 1);
  lsb += 1;
  for (int lane = 0; lane < fd_lanes; lane++) fd_bits_put(mask, lane, 1, fd_bits_get(words, lsb + lane, 1));
  lsb += fd_lanes;
  for (int bit = 0; bit < llr_bits; bit += 32) {
    int chunk = llr_bits - bit < 32 ? llr_bits - bit : 32;
    fd_bits_put(llr, bit, chunk, fd_bits_get(words, lsb + bit, chunk));
  }
  fd_fec_check_word(1, llr, mask, frame_start, start_lane, damaged);
}

static int chain_off(const chain_options_t *opt, const char *name) {
  for (int k = 0; k < opt->offs; k++)
    if (!strcmp(opt->off[k], name)) return 1;
  return 0;
}

/* Es/N0 at which the AWGN theory gives the target bit error ratio */
static double chain_theory_snr(int format, double ber) {
  double low = 0.0;
  double high = 40.0;
  for (int k = 0; k < 60; k++) {
    double mid = 0.5 * (low + high);
    if (fd_channel_theory_ber(format, mid) > ber) low = mid;
    else high = mid;
  }
  return 0.5 * (low + high);
}

static int64_t chain_errors(void) {
  return fd_fec_check_count(FD_FEC_BIT_ERRORS_X) + fd_fec_check_count(FD_FEC_BIT_ERRORS_Y);
}

static int64_t chain_bits(void) { return fd_fec_check_count(FD_FEC_BITS_X) + fd_fec_check_count(FD_FEC_BITS_Y); }

static int chain(int argc, char **argv) {
  chain_options_t opt;
  static int xi[FD_SPB_MAX], xq[FD_SPB_MAX], yi[FD_SPB_MAX], yq[FD_SPB_MAX];
  static fd_adc_block_t block;
  static double trace_ber[CHAIN_TRACE];
  fd_top_standalone_t out;
  int64_t sent = 0;
  int64_t lock_symbols = -1;
  int64_t dd_symbols = -1;
  int64_t done_symbols = -1;
  int64_t losses = 0;
  int previous_lock = 0;
  int64_t frame_symbols = FD_FRAME_LEN;
  double point_ber[CHAIN_POINTS];
  double point_ci[CHAIN_POINTS];
  int64_t point_errors[CHAIN_POINTS];
  int converged_frame = -1;
  double required = -1.0;
  double theory;
  double half_width = -1.0;
  int syncs_ok = 1;

  memset(&opt, 0, sizeof(opt));
  opt.lanes = 128;
  opt.seed = 1;
  opt.format = 2;
  opt.linewidth = 2 * 2.34e-6;
  opt.frame_cpr = 0x12F1;
  opt.settle_frames = 64;
  opt.step_frames = 8;
  opt.frames = 16;
  opt.acquire_limit = INT64_C(1) << 22;
  for (int i = 1; i < argc; i++) {
    const char *name = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (!value) usage();
    i++;
    if (!strcmp(name, "--lanes")) opt.lanes = atoi(value);
    else if (!strcmp(name, "--seed")) opt.seed = atoi(value);
    else if (!strcmp(name, "--format")) opt.format = atoi(value);
    else if (!strcmp(name, "--linewidth")) opt.linewidth = atof(value);
    else if (!strcmp(name, "--frame-cpr")) opt.frame_cpr = (uint32_t)strtoul(value, NULL, 0);
    else if (!strcmp(name, "--settle-frames")) opt.settle_frames = atoi(value);
    else if (!strcmp(name, "--step-frames")) opt.step_frames = atoi(value);
    else if (!strcmp(name, "--frames")) opt.frames = atoi(value);
    else if (!strcmp(name, "--off") && opt.offs < 8) opt.off[opt.offs++] = value;
    else if (!strcmp(name, "--snrs")) {
      const char *p = value;
      opt.points = 0;
      while (*p && opt.points < CHAIN_POINTS) {
        char *end;
        opt.snr[opt.points++] = strtod(p, &end);
        if (*end != ',') break;
        p = end + 1;
      }
    } else usage();
  }
  if (opt.points == 0 || opt.settle_frames > CHAIN_TRACE) usage();
  if (fd_set_lanes(opt.lanes) != 0) return 2;

  /* The seeded channel. Dispersion and the frequency offset are those of the acquisition
   * cases at LANES = 128. */
  fd_channel_defaults();
  fd_channel_set_format(opt.format);
  fd_channel_set_spacing(32);
  fd_channel_set_start_symbol(opt.seed * 1237 % FD_FRAME_LEN);
  fd_channel_set_snr_db(opt.snr[0]);
  fd_channel_set_clock_ppm(chain_off(&opt, "clock") ? 0.0 : 20.0);
  fd_channel_set_cd_beta(chain_off(&opt, "dispersion") ? 0.0 : 62500.0);
  fd_channel_set_freq_offset(chain_off(&opt, "offset") ? 0.0 : 0.02);
  if (chain_off(&opt, "laser")) fd_channel_set_linewidth(0.0, 0.0);
  else fd_channel_set_linewidth(opt.linewidth / 2.0, opt.linewidth / 2.0);
  if (chain_off(&opt, "rotation")) fd_channel_set_jones(0.0, 0.0, 0.0);
  else fd_channel_set_jones(0.4, 0.3, 0.0);
  if (!chain_off(&opt, "dgd")) fd_channel_set_dgd(0.25, 0.3);
  if (!chain_off(&opt, "skew")) {
    fd_channel_set_skew(1, 0.1);
    fd_channel_set_skew(2, -0.15);
    fd_channel_set_skew(3, 0.05);
  }
  if (chain_off(&opt, "quantization")) fd_channel_set_adc_rms(128.0);
  fd_channel_set_idle_ppm(400.0);
  if (fd_channel_init(opt.lanes, opt.seed) != 0) return 2;

  /* Reset, then the format and carrier settings go with the sequencer's first commit */
  fd_top_standalone_reset();
  fd_top_standalone_fec(chain_fec);
  fd_ctrl_write(&fd_top_ctrl, 0x244, (32u << 8) | (uint32_t)opt.format, 0xF);
  fd_ctrl_write(&fd_top_ctrl, 0x250, opt.frame_cpr, 0xF);

  /* Acquisition */
  while (done_symbols < 0 && sent < opt.acquire_limit) {
    int valid = fd_channel_next_block(xi, xq, yi, yq);
    if (valid) {
      for (int i = 0; i < fd_spb; i++) {
        block.xi[i] = (int8_t)xi[i];
        block.xq[i] = (int8_t)xq[i];
        block.yi[i] = (int8_t)yi[i];
        block.yq[i] = (int8_t)yq[i];
      }
      sent += opt.lanes;
    }
    fd_top_standalone_cycle(valid ? &block : NULL, &out);
    if (out.step == 7 && lock_symbols < 0) lock_symbols = sent;
    if (out.step == 9 && dd_symbols < 0) dd_symbols = sent;
    if (out.irq_status & (1u << FD_IRQ_ACQ_DONE)) done_symbols = sent;
  }
  printf("acquisition: FRAME left at %lld symbols, DD at %lld, ACQ_DONE at %lld, timeouts %d\n",
         (long long)lock_symbols, (long long)dd_symbols, (long long)done_symbols, out.timeouts);
  if (done_symbols < 0) {
    printf("chain format=%d acquired=0 model_errors=%d\n", opt.format, fd_model_errors);
    return 1;
  }
  previous_lock = out.frame_lock;

  /* One stretch of whole frames at the current SNR, bit errors counted from the first frame
   * start the checker finds */
#define CHAIN_RUN(symbols)                                                             \
  do {                                                                                 \
    int64_t until = sent + (symbols);                                                  \
    while (sent < until) {                                                             \
      int valid = fd_channel_next_block(xi, xq, yi, yq);                               \
      if (valid) {                                                                     \
        for (int i = 0; i < fd_spb; i++) {                                             \
          block.xi[i] = (int8_t)xi[i];                                                 \
          block.xq[i] = (int8_t)xq[i];                                                 \
          block.yi[i] = (int8_t)yi[i];                                                 \
          block.yq[i] = (int8_t)yq[i];                                                 \
        }                                                                              \
        sent += opt.lanes;                                                             \
      }                                                                                \
      fd_top_standalone_cycle(valid ? &block : NULL, &out);                            \
      if (previous_lock && !out.frame_lock) losses++;                                  \
      previous_lock = out.frame_lock;                                                  \
    }                                                                                  \
  } while (0)

  /* Settling after DD, traced frame by frame at the first SNR */
  fd_fec_check_init(opt.lanes);
  chain_monitor = 1;
  for (int f = 0; f < opt.settle_frames; f++) {
    int64_t errors = chain_errors();
    int64_t bits = chain_bits();
    CHAIN_RUN(frame_symbols);
    trace_ber[f] = chain_bits() > bits ? (double)(chain_errors() - errors) / (double)(chain_bits() - bits) : 1.0;
    printf("settle frame %d at %lld symbols after ACQ_DONE: BER %.4e\n", f + 1,
           (long long)(sent - done_symbols), trace_ber[f]);
  }
  if (fd_fec_check_count(FD_FEC_SYNCS) != 1) syncs_ok = 0;

  /* Converged from the first frame after which every stretch of four frames stays within 10%
   * of the last quarter's mean */
  {
    int quarter = opt.settle_frames / 4;
    double final = 0.0;
    for (int f = opt.settle_frames - quarter; f < opt.settle_frames; f++) final += trace_ber[f];
    final /= quarter > 0 ? quarter : 1;
    for (int start = 0; start + 4 <= opt.settle_frames && converged_frame < 0; start++) {
      int ok = 1;
      for (int f = start; f + 4 <= opt.settle_frames && ok; f++) {
        double mean = (trace_ber[f] + trace_ber[f + 1] + trace_ber[f + 2] + trace_ber[f + 3]) / 4.0;
        if (mean > 1.1 * final) ok = 0;
      }
      if (ok) converged_frame = start;
    }
  }

  /* Points of the sweep */
  for (int k = 0; k < opt.points; k++) {
    int64_t errors;
    int64_t bits;
    fd_channel_set_snr_db(opt.snr[k]);
    CHAIN_RUN((int64_t)opt.step_frames * frame_symbols);
    errors = chain_errors();
    bits = chain_bits();
    CHAIN_RUN((int64_t)opt.frames * frame_symbols);
    point_errors[k] = chain_errors() - errors;
    point_ber[k] = chain_bits() > bits ? (double)point_errors[k] / (double)(chain_bits() - bits) : 1.0;
    point_ci[k] = point_errors[k] > 0 ? 1.96 / sqrt((double)point_errors[k]) : 1.0;
    printf("point snr %.3f dB: BER %.4e (%lld errors in %lld bits, +-%.1f%% at 95%%), theory %.4e\n",
           opt.snr[k], point_ber[k], (long long)point_errors[k], (long long)(chain_bits() - bits),
           100.0 * point_ci[k], fd_channel_theory_ber(opt.format, opt.snr[k]));
  }
  if (fd_fec_check_count(FD_FEC_SYNCS) != 1) syncs_ok = 0;

  for (int k = 0; k + 1 < opt.points && required < 0; k++) {
    double a = log(point_ber[k]);
    double b = log(point_ber[k + 1]);
    double t = log(CHAIN_TARGET_BER);
    if ((a - t) * (b - t) <= 0.0 && a != b) {
      required = opt.snr[k] + (opt.snr[k + 1] - opt.snr[k]) * (t - a) / (b - a);
      half_width = point_ci[k] > point_ci[k + 1] ? point_ci[k] : point_ci[k + 1];
    }
  }
  theory = chain_theory_snr(opt.format, CHAIN_TARGET_BER);
  printf("chain format=%d acquired=1 lock_symbols=%lld dd_symbols=%lld done_symbols=%lld "
         "converged_symbols=%lld required_snr=%.3f theory_snr=%.3f penalty=%.3f confidence=%.4f "
         "syncs_ok=%d losses=%lld accounting=%lld flushes=%lld model_errors=%d\n",
         opt.format, (long long)lock_symbols, (long long)dd_symbols, (long long)done_symbols,
         converged_frame < 0 ? -1LL : (long long)(converged_frame * frame_symbols), required, theory,
         required < 0 ? 99.0 : required - theory, half_width, syncs_ok, (long long)losses,
         (long long)fd_fec_check_count(FD_FEC_ACCOUNTING_ERRORS),
         (long long)fd_fec_check_count(FD_FEC_FLUSHES), fd_model_errors);
  return fd_model_errors != 0;
#undef CHAIN_RUN
}

int main(int argc, char **argv) {
  static fd_symbol_block_t in;
  static fd_symbol_block_t out;
  static fd_dm_word_t word;
  static int x_re[FD_LANES_MAX], x_im[FD_LANES_MAX], y_re[FD_LANES_MAX], y_im[FD_LANES_MAX];
  fd_frame_cfg_t cfg;
  FILE *dump = NULL;
  int64_t payload = 0;
  int64_t bits[2] = {0, 0};
  int64_t errors[2] = {0, 0};
  int64_t blocks;
  int64_t slips = 0;
  int64_t plain_payload = 0;
  int64_t plain_bits = 0;
  int64_t plain_errors = 0;
  uint32_t seq = 0;
  int bits_per_symbol;
  double level_scale;

  if (argc > 1 && !strcmp(argv[1], "--acquire")) return acquire(argc - 1, argv + 1);
  if (argc > 1 && !strcmp(argv[1], "--search")) return search_sweep(argc - 1, argv + 1);
  if (argc > 1 && !strcmp(argv[1], "--chain")) return chain(argc - 1, argv + 1);
  parse(argc, argv);
  if (fd_set_lanes(options.lanes) != 0) return 2;
  bits_per_symbol = fd_channel_label_bits(options.format);
  blocks = options.symbols / options.lanes;
  level_scale = sqrt(options.format == 2 ? 42.0 : options.format == 1 ? 10.0 : 2.0);

  fd_channel_defaults();
  fd_channel_set_format(options.format);
  fd_channel_set_blind(options.blind);
  fd_channel_set_spacing(options.spacing);
  labels_prepare();
  fd_channel_set_linewidth(options.linewidth / 2.0, options.linewidth / 2.0);
  fd_channel_set_snr_db(options.snr_db);
  if (fd_channel_init(options.lanes, options.seed) != 0) return 2;

  frame_cfg(&cfg);
  fd_carrier_reset(&carrier, &cfg);
  fd_demapper_reset(&demapper, &cfg);

  if (options.dump) {
    int header[4] = {options.lanes, options.format, options.spacing, 0};
    dump = fopen(options.dump, "wb");
    if (!dump) {
      fprintf(stderr, "fd_targets: cannot write %s\n", options.dump);
      return 2;
    }
    fwrite(header, sizeof(header), 1, dump);
  }

  for (int64_t b = 0; b < blocks; b++) {
    fd_tag_t tag = {seq, 0, 0};
    fd_nco_tag_t nco = {0, 0};
    fd_frame_tag_t frame;
    fd_tag_t out_tag;
    fd_frame_tag_t out_frame;
    fd_error_fb_t error;
    fd_freq_fb_t freq;
    sent_block_t *entry = &sent[seq % QUEUE];
    int index = fd_channel_next_symbols(x_re, x_im, y_re, y_im, INPUT_SCALE);

    memset(&frame, 0, sizeof(frame));
    frame.lock = 1;
    frame.index = (uint32_t)index;
    entry->index = (uint32_t)index;
    for (int l = 0; l < options.lanes; l++) {
      in.x[l].re = x_re[l];
      in.x[l].im = x_im[l];
      in.y[l].re = y_re[l];
      in.y[l].im = y_im[l];
      for (int p = 0; p < 2; p++) {
        entry->tx[p][l][0] = fd_channel_symbol_tx(p, l, 0);
        entry->tx[p][l][1] = fd_channel_symbol_tx(p, l, 1);
      }
      if (dump) {
        int16_t sample[4] = {(int16_t)x_re[l], (int16_t)x_im[l], (int16_t)y_re[l],
                             (int16_t)y_im[l]};
        int8_t level[4];
        uint32_t lane_index = ((uint32_t)index + (uint32_t)l) % FD_FRAME_LEN;
        double scale = lane_index < FD_HEADER_LEN || is_pilot(lane_index) ? sqrt(2.0) : level_scale;
        for (int k = 0; k < 4; k++) level[k] = (int8_t)lround(entry->tx[k / 2][l][k % 2] * scale);
        fwrite(sample, sizeof(sample), 1, dump);
        fwrite(level, sizeof(level), 1, dump);
      }
    }
    seq = fd_seq_add(seq, 1);

    if (!fd_carrier_block(&carrier, &in, &tag, &nco, &frame, &cfg, &out, &out_tag, &out_frame,
                          &error, &freq))
      continue;

    slips += carrier.status.slip_x + carrier.status.slip_y;

    /* quarter-turn runs against the transmitted symbols */
    entry = &sent[out_tag.seq % QUEUE];
    for (int l = 0; l < options.lanes; l++) {
      int pilot = is_pilot((entry->index + (uint32_t)l) % FD_FRAME_LEN);
      for (int p = 0; p < 2; p++) {
        const fd_cplx_t *z = p == 0 ? &out.x[l] : &out.y[l];
        double t_re = entry->tx[p][l][0];
        double t_im = entry->tx[p][l][1];
        run_step(&runs[p], pilot_history[p], z->re * t_re + z->im * t_im,
                 z->im * t_re - z->re * t_im, pilot);
      }
    }

    /* Plain hard decisions against the point sent, in the quadrant that fits each block best,
     * which is the bit error ratio of the same symbols without the differential code */
    {
      int64_t errors_turned[2][4] = {{0, 0, 0, 0}, {0, 0, 0, 0}};
      for (int l = 0; l < options.lanes; l++) {
        uint32_t index = (entry->index + (uint32_t)l) % FD_FRAME_LEN;
        if (index < FD_HEADER_LEN || is_pilot(index)) continue;
        for (int p = 0; p < 2; p++) {
          int line;
          int decision = plain_decision(p == 0 ? &out.x[l] : &out.y[l]);
          if (!fd_channel_tx_payload_line(p, plain_payload, &line)) {
            fprintf(stderr, "fd_targets: payload symbol %lld is no longer recorded\n",
                    (long long)plain_payload);
            return 1;
          }
          for (int t = 0; t < 4; t++)
            errors_turned[p][t] += popcount((unsigned)(decision ^ turned_label[t][line]));
          plain_bits += bits_per_symbol;
        }
        plain_payload++;
      }
      for (int p = 0; p < 2; p++) {
        int64_t least = errors_turned[p][0];
        for (int t = 1; t < 4; t++)
          if (errors_turned[p][t] < least) least = errors_turned[p][t];
        plain_errors += least;
      }
    }

    /* hard decisions of the LLR signs against the transmitted labels */
    {
      int commit_done;
      int payload_count;
      int pilot_count;
      int header_count;
      if (!fd_demapper_block(&demapper, &out, &out_tag, &out_frame, &cfg, &word, &commit_done,
                             &payload_count, &pilot_count, &header_count))
        continue;
    }
    for (int l = 0; l < options.lanes; l++, payload++) {
      if (!word.lane_mask[l]) break;
      for (int p = 0; p < 2; p++) {
        int label;
        int decision = 0;
        if (!fd_channel_tx_payload(p, payload, &label, NULL, NULL, NULL)) {
          fprintf(stderr, "fd_targets: payload symbol %lld is no longer recorded\n",
                  (long long)payload);
          return 1;
        }
        for (int j = 0; j < bits_per_symbol; j++)
          if (word.llr[p][l][j] <= 0) decision |= 1 << j;
        for (int j = 0; j < bits_per_symbol; j++) errors[p] += ((decision ^ label) >> j) & 1;
        bits[p] += bits_per_symbol;
      }
    }
  }
  if (dump) fclose(dump);

  {
    double ber = bits[0] + bits[1] > 0 ? (double)(errors[0] + errors[1]) / (bits[0] + bits[1]) : 1.0;
    printf("symbols=%lld snr_db=%.3f bits=%lld errors=%lld ber=%.6e ber_x=%.6e ber_y=%.6e",
           (long long)(blocks * options.lanes), options.snr_db, (long long)(bits[0] + bits[1]),
           (long long)(errors[0] + errors[1]), ber, bits[0] ? (double)errors[0] / bits[0] : 1.0,
           bits[1] ? (double)errors[1] / bits[1] : 1.0);
    printf(" slips=%lld fold_crossings=%lld", (long long)slips, (long long)carrier.corrections_fold);
    printf(" plain_bits=%lld plain_errors=%lld ber_plain=%.6e", (long long)plain_bits,
           (long long)plain_errors, plain_bits > 0 ? (double)plain_errors / plain_bits : 1.0);
    printf(" runs=%lld longest_run=%lld runs_over_pilot=%lld model_errors=%d\n",
           (long long)(runs[0].runs + runs[1].runs),
           (long long)(runs[0].longest > runs[1].longest ? runs[0].longest : runs[1].longest),
           (long long)(runs[0].over_pilot + runs[1].over_pilot), fd_model_errors);
  }
  return fd_model_errors != 0;
}
