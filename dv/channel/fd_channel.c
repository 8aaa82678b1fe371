/* Seeded channel generator: framed transmitter, fiber, receiver front end and ADC gearbox */
#include "fd_channel.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* The simulator may build this file as C++, so complex arithmetic goes through a few names */
#ifdef __cplusplus
#include <complex>
typedef std::complex<double> cplx;
#define I cplx(0.0, 1.0)
#define cexp std::exp
#define conj std::conj
#define creal std::real
#define cimag std::imag
#else
#include <complex.h>
typedef double complex cplx;
#endif

#define PI 3.14159265358979323846
#define FRAME_LEN 16384
#define HEADER_LEN 64
#define RRC_SPAN 16
#define RRC_TAPS (4 * RRC_SPAN + 1)
#define HISTORY 64
#define INTERP_HALF 16
#define FIFO_SIZE (1 << 17)
#define FRAME_RING 4096
#define PATTERN_MAX 65536

/* Settings */
struct channel_config {
  int format;
  int blind;
  int spacing;
  int seed_x;
  int seed_y;
  double rolloff;
  int start_symbol;
  int step_index;
  double step_turns;
  double tx_linewidth;
  double lo_linewidth;
  double freq_offset;
  double cd_beta;
  double theta;
  double phi;
  double rotation_rate;
  double dgd;
  double dgd_axis;
  int noise_on;
  double snr_db;
  double adc_rms;
  double skew[4];
  double clock_ppm;
  double idle_ppm;
  int idle_random;
  int pattern_length;
  unsigned char pattern[PATTERN_MAX];
};

static struct channel_config config;
static int config_ready;

/* Random streams */
struct rng {
  uint64_t s[4];
};

static uint64_t splitmix(uint64_t *x) {
  uint64_t z = (*x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static void rng_seed(struct rng *r, uint64_t seed) {
  uint64_t x = seed;
  for (int i = 0; i < 4; i++) r->s[i] = splitmix(&x);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

static uint64_t rng_next(struct rng *r) {
  uint64_t *s = r->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

static double rng_uniform(struct rng *r) { return (double)(rng_next(r) >> 11) * 0x1.0p-53; }

static double rng_gauss(struct rng *r) {
  double u1 = rng_uniform(r);
  double u2 = rng_uniform(r);
  if (u1 < 1e-300) u1 = 1e-300;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * PI * u2);
}

/* Stream state */
struct frame_state {
  int format;
  int blind;
  int spacing;
  int seed[2];
};

struct channel_state {
  int lanes;
  int spb;
  int fft_n;
  struct rng payload_rng;
  struct rng noise_rng;
  struct rng phase_rng;
  struct rng idle_rng;

  /* transmitter */
  struct frame_state frame;
  int64_t frame_number;
  int symbol_index;
  unsigned prbs[2];
  double step_phase;
  int step_armed;
  int64_t tx_symbols;
  int64_t payload_count;
  uint8_t *record_label[2];
  uint8_t *record_line[2];
  int quadrant[2];
  uint8_t *record_format;
  uint8_t *record_first;
  int32_t *record_frame;
  int64_t frame_first[FRAME_RING];

  /* pulse shaping */
  double rrc[RRC_TAPS];
  cplx history[2][HISTORY];
  int64_t symbols_shaped;
  int64_t samples_shaped;
  double tx_phase;

  /* dispersion and DGD, overlap-save */
  int fd_on;
  int fd_size;
  int fd_hop;
  cplx *fd_in[2];
  cplx *fd_work[2];
  cplx *fd_h[4];
  int fd_fill;

  /* time-varying part and output FIFO */
  int64_t fifo_head;
  cplx *fifo[2];
  double lo_phase;
  double carrier_phase;

  /* ADC */
  int64_t adc_base;
  double adc_frac;
  double gain;
  double sigma;
  int64_t cycles;
  int64_t valid_blocks;
  double idle_accumulator;
  int clips;
  int *last[4];

  /* symbol-rate stream */
  cplx symbol_tx[2][1024];
  double symbol_phase[1024];
};

static struct channel_state state;

/* Settings */
void fd_channel_defaults(void) {
  memset(&config, 0, sizeof(config));
  config.format = 0;
  config.spacing = 32;
  config.seed_x = 0x6EDD;
  config.seed_y = 0x521D;
  config.rolloff = 0.2;
  config.noise_on = 0;
  config.snr_db = 100.0;
  config.adc_rms = 32.0;
  config.idle_ppm = 200.0;
  config_ready = 1;
}

static void ensure_config(void) {
  if (!config_ready) fd_channel_defaults();
}

static int clamp_int(int value, int low, int high) {
  return value < low ? low : value > high ? high : value;
}

void fd_channel_set_format(int format) {
  ensure_config();
  config.format = clamp_int(format, 0, 2);
}

void fd_channel_set_blind(int blind) {
  ensure_config();
  config.blind = blind != 0;
}

void fd_channel_set_spacing(int spacing) {
  ensure_config();
  config.spacing = clamp_int(spacing, 16, 128);
}

void fd_channel_set_seeds(int seed_x, int seed_y) {
  ensure_config();
  config.seed_x = seed_x & 0x7FFF;
  config.seed_y = seed_y & 0x7FFF;
}

void fd_channel_set_rolloff(double rolloff) {
  ensure_config();
  config.rolloff = rolloff < 0.0 ? 0.0 : rolloff > 1.0 ? 1.0 : rolloff;
}

void fd_channel_set_start_symbol(int symbol) {
  ensure_config();
  config.start_symbol = clamp_int(symbol, 0, FRAME_LEN - 1);
}

void fd_channel_set_phase_step(int index, double turns) {
  ensure_config();
  config.step_index = clamp_int(index, 0, FRAME_LEN - 1);
  config.step_turns = turns;
  state.step_armed = 1;
}

void fd_channel_set_linewidth(double tx_linewidth, double lo_linewidth) {
  ensure_config();
  config.tx_linewidth = tx_linewidth;
  config.lo_linewidth = lo_linewidth;
}

void fd_channel_set_freq_offset(double turns_per_symbol) {
  ensure_config();
  config.freq_offset = turns_per_symbol;
}

void fd_channel_set_cd_beta(double beta) {
  ensure_config();
  config.cd_beta = beta;
}

void fd_channel_set_jones(double theta, double phi, double rotation_rate) {
  ensure_config();
  config.theta = theta;
  config.phi = phi;
  config.rotation_rate = rotation_rate;
}

void fd_channel_set_dgd(double dgd_symbols, double axis_angle) {
  ensure_config();
  config.dgd = dgd_symbols;
  config.dgd_axis = axis_angle;
}

void fd_channel_set_snr_db(double snr_db) {
  ensure_config();
  config.noise_on = 1;
  config.snr_db = snr_db;
  if (state.lanes) state.sigma = sqrt(pow(10.0, -snr_db / 10.0));
}

void fd_channel_set_noise_off(void) {
  ensure_config();
  config.noise_on = 0;
  state.sigma = 0.0;
}

void fd_channel_set_adc_rms(double rms_lsb) {
  ensure_config();
  config.adc_rms = rms_lsb;
}

void fd_channel_set_skew(int tributary, double samples) {
  ensure_config();
  if (tributary < 0 || tributary > 3) return;
  config.skew[tributary] = samples < 0.0 ? 0.0 : samples > 8.0 ? 8.0 : samples;
}

void fd_channel_set_clock_ppm(double ppm) {
  ensure_config();
  config.clock_ppm = ppm;
}

void fd_channel_set_idle_ppm(double ppm) {
  ensure_config();
  config.idle_ppm = ppm < 0.0 ? 0.0 : ppm;
  config.pattern_length = 0;
}

void fd_channel_set_idle_random(int enable) {
  ensure_config();
  config.idle_random = enable != 0;
}

void fd_channel_set_idle_pattern_length(int length) {
  ensure_config();
  config.pattern_length = clamp_int(length, 0, PATTERN_MAX);
  memset(config.pattern, 0, sizeof(config.pattern));
}

void fd_channel_set_idle_pattern_bit(int index, int idle) {
  ensure_config();
  if (index >= 0 && index < PATTERN_MAX) config.pattern[index] = (unsigned char)(idle != 0);
}

double fd_channel_beta_from_physical(double ps_per_nm, double baud, double wavelength_nm,
                                     int lanes) {
  const double c = 299792458.0;
  double accumulated = ps_per_nm * 1e-12 / 1e-9;
  double lambda = wavelength_nm * 1e-9;
  double bin = 2.0 * baud / (4.0 * lanes);
  return lambda * lambda * accumulated * bin * bin / (2.0 * c) * 4294967296.0;
}

double fd_channel_theory_ber(int format, double snr_db) {
  double snr = pow(10.0, snr_db / 10.0);
  int levels = format == 1 ? 4 : format == 2 ? 8 : 2;
  double bits = log2((double)levels);
  double d2 = 3.0 * snr / (2.0 * ((double)levels * levels - 1.0));
  return (1.0 - 1.0 / levels) / bits * erfc(sqrt(d2));
}

/* Labels and levels */
int fd_channel_label_bits(int format) { return format == 1 ? 4 : format == 2 ? 6 : 2; }

static int level_of(int format, int bits) {
  if (format == 0) return (bits & 1) ? -1 : 1;
  if (format == 1) {
    int magnitude = (bits & 2) ? 3 : 1;
    return (bits & 1) ? -magnitude : magnitude;
  }
  static const int gray64[4] = {1, 3, 7, 5};
  int magnitude = gray64[(bits >> 1) & 3];
  return (bits & 1) ? -magnitude : magnitude;
}

static double unit_of(int format) {
  if (format == 1) return 1.0 / sqrt(10.0);
  if (format == 2) return 1.0 / sqrt(42.0);
  return 1.0 / sqrt(2.0);
}

void fd_channel_map(int format, int label, double *re, double *im) {
  int half = fd_channel_label_bits(format) / 2;
  int mask = (1 << half) - 1;
  double unit = unit_of(format);
  *re = unit * level_of(format, label & mask);
  *im = unit * level_of(format, (label >> half) & mask);
}

int fd_channel_payload_per_frame(int spacing) {
  int pilots = (FRAME_LEN - HEADER_LEN + spacing - 1) / spacing;
  return FRAME_LEN - HEADER_LEN - pilots;
}

/* Differential code of blind mode. The sign bits of the label add their quadrant to the
 * polarization's running quadrant, and the magnitude bits name the point in quadrant 0, which is
 * then turned by the running quadrant. Returns the label of the point sent. */
static const int quadrant_signs[4][2] = {{0, 0}, {1, 0}, {1, 1}, {0, 1}};

static int quadrant_of(int sign_re, int sign_im) {
  for (int q = 0; q < 4; q++)
    if (quadrant_signs[q][0] == sign_re && quadrant_signs[q][1] == sign_im) return q;
  return 0;
}

static int differential_encode(int pol, int format, int label) {
  int half = fd_channel_label_bits(format) / 2;
  int mask = (1 << half) - 1;
  int re = label & mask;
  int im = (label >> half) & mask;
  int q = (state.quadrant[pol] + quadrant_of(re & 1, im & 1)) & 3;
  int magnitude_re = (q & 1) ? im >> 1 : re >> 1;
  int magnitude_im = (q & 1) ? re >> 1 : im >> 1;
  state.quadrant[pol] = q;
  re = quadrant_signs[q][0] | (magnitude_re << 1);
  im = quadrant_signs[q][1] | (magnitude_im << 1);
  return re | (im << half);
}

/* Transmitter */
static int prbs_bit(unsigned *s) {
  int b = (int)(((*s >> 14) ^ (*s >> 13)) & 1u);
  *s = ((*s << 1) | (unsigned)b) & 0x7FFFu;
  return b;
}

static void start_frame(void) {
  state.frame.format = config.format;
  state.frame.blind = config.blind;
  state.quadrant[0] = 0;
  state.quadrant[1] = 0;
  state.frame.spacing = config.spacing;
  state.frame.seed[0] = config.seed_x;
  state.frame.seed[1] = config.seed_y;
  state.prbs[0] = (unsigned)config.seed_x;
  state.prbs[1] = (unsigned)config.seed_y;
}

static void record_payload(int pol, int label, int line) {
  int64_t n = state.payload_count;
  int slot = (int)(n & (FD_CHANNEL_RECORD - 1));
  state.record_label[pol][slot] = (uint8_t)label;
  state.record_line[pol][slot] = (uint8_t)line;
  if (pol == 1) {
    state.record_format[slot] = (uint8_t)state.frame.format;
    state.record_first[slot] = (uint8_t)(state.symbol_index == HEADER_LEN + 1);
    state.record_frame[slot] = (int32_t)state.frame_number;
    if (state.symbol_index == HEADER_LEN + 1)
      state.frame_first[state.frame_number & (FRAME_RING - 1)] = n;
    state.payload_count++;
  }
}

static void transmit_symbol(cplx out[2]) {
  int i = state.symbol_index;
  if (state.step_armed && i == config.step_index) {
    state.step_phase += 2.0 * PI * config.step_turns;
    state.step_armed = 0;
  }
  int known = i < HEADER_LEN || (i - HEADER_LEN) % state.frame.spacing == 0;
  for (int pol = 0; pol < 2; pol++) {
    int bit_re = prbs_bit(&state.prbs[pol]);
    int bit_im = prbs_bit(&state.prbs[pol]);
    double re, im;
    if (known) {
      fd_channel_map(0, bit_re | (bit_im << 1), &re, &im);
    } else {
      int bits = fd_channel_label_bits(state.frame.format);
      int label = (int)(rng_next(&state.payload_rng) >> 40) & ((1 << bits) - 1);
      int line = state.frame.blind ? differential_encode(pol, state.frame.format, label) : label;
      fd_channel_map(state.frame.format, line, &re, &im);
      record_payload(pol, label, line);
    }
    out[pol] = (re + I * im) * cexp(I * state.step_phase);
  }
  state.tx_symbols++;
  state.symbol_index++;
  if (state.symbol_index == FRAME_LEN) {
    state.symbol_index = 0;
    state.frame_number++;
    start_frame();
  }
}

/* Pulse shaping at two samples per symbol */
static double rrc_value(double t, double beta) {
  if (fabs(t) < 1e-12) return 1.0 - beta + 4.0 * beta / PI;
  if (beta > 0.0 && fabs(fabs(t) - 1.0 / (4.0 * beta)) < 1e-9)
    return beta / sqrt(2.0) *
           ((1.0 + 2.0 / PI) * sin(PI / (4.0 * beta)) + (1.0 - 2.0 / PI) * cos(PI / (4.0 * beta)));
  double x = 4.0 * beta * t;
  return (sin(PI * t * (1.0 - beta)) + 4.0 * beta * t * cos(PI * t * (1.0 + beta))) /
         (PI * t * (1.0 - x * x));
}

static void build_rrc(void) {
  double energy = 0.0;
  for (int n = 0; n < RRC_TAPS; n++) {
    state.rrc[n] = rrc_value((n - 2 * RRC_SPAN) / 2.0, config.rolloff);
    energy += state.rrc[n] * state.rrc[n];
  }
  for (int n = 0; n < RRC_TAPS; n++) state.rrc[n] /= sqrt(energy);
}

/* Sample m uses symbols k with |m - 2k| <= 2*RRC_SPAN, so it waits for symbol (m/2) + RRC_SPAN. */
static void shape_sample(cplx out[2]) {
  int64_t m = state.samples_shaped;
  int64_t needed = m / 2 + RRC_SPAN;
  while (state.symbols_shaped <= needed) {
    cplx symbol[2];
    transmit_symbol(symbol);
    for (int pol = 0; pol < 2; pol++)
      state.history[pol][state.symbols_shaped & (HISTORY - 1)] = symbol[pol];
    state.symbols_shaped++;
  }
  for (int pol = 0; pol < 2; pol++) {
    cplx sum = 0.0;
    for (int64_t k = needed - 2 * RRC_SPAN; k <= needed; k++) {
      int64_t offset = m - 2 * k + 2 * RRC_SPAN;
      if (k < 0 || offset < 0 || offset >= RRC_TAPS) continue;
      sum += state.history[pol][k & (HISTORY - 1)] * state.rrc[offset];
    }
    out[pol] = sum;
  }
  state.samples_shaped++;

  /* transmitter laser, common to both polarizations */
  if (config.tx_linewidth > 0.0)
    state.tx_phase += sqrt(PI * config.tx_linewidth) * rng_gauss(&state.phase_rng);
  cplx rotation = cexp(I * state.tx_phase);
  out[0] *= rotation;
  out[1] *= rotation;
}

/* FFT */
static void fft(cplx *data, int n, int inverse) {
  for (int i = 1, j = 0; i < n; i++) {
    int bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) {
      cplx t = data[i];
      data[i] = data[j];
      data[j] = t;
    }
  }
  for (int len = 2; len <= n; len <<= 1) {
    double angle = (inverse ? 2.0 : -2.0) * PI / len;
    for (int i = 0; i < n; i += len) {
      for (int k = 0; k < len / 2; k++) {
        cplx w = cexp(I * (angle * k));
        cplx u = data[i + k];
        cplx v = data[i + k + len / 2] * w;
        data[i + k] = u + v;
        data[i + k + len / 2] = u - v;
      }
    }
  }
  if (inverse)
    for (int i = 0; i < n; i++) data[i] /= n;
}

/* Dispersion and DGD as one 2x2 filter per bin */
static void free_filter(void) {
  for (int p = 0; p < 2; p++) {
    free(state.fd_in[p]);
    free(state.fd_work[p]);
    state.fd_in[p] = NULL;
    state.fd_work[p] = NULL;
  }
  for (int e = 0; e < 4; e++) {
    free(state.fd_h[e]);
    state.fd_h[e] = NULL;
  }
}

static void build_filter(void) {
  free_filter();
  state.fd_on = config.cd_beta != 0.0 || config.dgd != 0.0;
  if (!state.fd_on) return;
  double beta = config.cd_beta / 4294967296.0;
  double spread = 2.0 * fabs(beta) * state.fft_n * (double)state.fft_n + 2.0 * fabs(config.dgd);
  int overlap = (int)ceil(spread) + 64;
  int size = 1024;
  while (size < 4 * overlap) size <<= 1;
  state.fd_size = size;
  state.fd_hop = size - overlap;
  for (int p = 0; p < 2; p++) {
    state.fd_in[p] = (cplx *)calloc((size_t)size, sizeof(cplx));
    state.fd_work[p] = (cplx *)calloc((size_t)size, sizeof(cplx));
  }
  for (int e = 0; e < 4; e++) state.fd_h[e] = (cplx *)calloc((size_t)size, sizeof(cplx));
  double delay = overlap / 2.0;
  double c = cos(config.dgd_axis);
  double s = sin(config.dgd_axis);
  for (int m = 0; m < size; m++) {
    double f = (m < size / 2 ? m : m - size) / (double)size;
    double k = f * state.fft_n;
    cplx common = cexp(-I * 2.0 * PI * (beta * k * k + f * delay));
    cplx fast = cexp(I * PI * f * 2.0 * config.dgd);
    cplx slow = cexp(-I * PI * f * 2.0 * config.dgd);
    /* R(-a) diag(fast, slow) R(a) with R(a) = [c -s; s c] */
    state.fd_h[0][m] = common * (c * c * fast + s * s * slow);
    state.fd_h[1][m] = common * (c * s * (slow - fast));
    state.fd_h[2][m] = common * (c * s * (slow - fast));
    state.fd_h[3][m] = common * (s * s * fast + c * c * slow);
  }
  state.fd_fill = overlap;
}

/* Time-varying part: Jones rotation, frequency offset and local oscillator */
static void push_output(cplx x, cplx y) {
  double t = state.fifo_head / 2.0;
  double theta = config.theta + config.rotation_rate * t;
  cplx a = cos(theta) * cexp(I * config.phi);
  double b = sin(theta);
  cplx rx = a * x - b * y;
  cplx ry = b * x + conj(a) * y;
  if (config.lo_linewidth > 0.0)
    state.lo_phase += sqrt(PI * config.lo_linewidth) * rng_gauss(&state.phase_rng);
  cplx carrier = cexp(I * (state.carrier_phase + state.lo_phase));
  state.carrier_phase = fmod(state.carrier_phase + PI * config.freq_offset, 2.0 * PI);
  int slot = (int)(state.fifo_head & (FIFO_SIZE - 1));
  state.fifo[0][slot] = rx * carrier;
  state.fifo[1][slot] = ry * carrier;
  state.fifo_head++;
}

static void produce_samples(void) {
  if (!state.fd_on) {
    cplx sample[2];
    shape_sample(sample);
    push_output(sample[0], sample[1]);
    return;
  }
  int size = state.fd_size;
  int overlap = size - state.fd_hop;
  for (int n = overlap; n < size; n++) {
    cplx sample[2];
    shape_sample(sample);
    state.fd_in[0][n] = sample[0];
    state.fd_in[1][n] = sample[1];
  }
  for (int p = 0; p < 2; p++) {
    memcpy(state.fd_work[p], state.fd_in[p], (size_t)size * sizeof(cplx));
    fft(state.fd_work[p], size, 0);
  }
  for (int m = 0; m < size; m++) {
    cplx x = state.fd_work[0][m];
    cplx y = state.fd_work[1][m];
    state.fd_work[0][m] = state.fd_h[0][m] * x + state.fd_h[1][m] * y;
    state.fd_work[1][m] = state.fd_h[2][m] * x + state.fd_h[3][m] * y;
  }
  for (int p = 0; p < 2; p++) fft(state.fd_work[p], size, 1);
  for (int n = overlap; n < size; n++) push_output(state.fd_work[0][n], state.fd_work[1][n]);
  for (int p = 0; p < 2; p++)
    memmove(state.fd_in[p], state.fd_in[p] + state.fd_hop, (size_t)overlap * sizeof(cplx));
}

/* Windowed sinc interpolation of the FIFO at a fractional position */
static double interpolate(int pol, int imaginary, int64_t base, double frac) {
  if (frac == 0.0) {
    cplx v = state.fifo[pol][base & (FIFO_SIZE - 1)];
    return imaginary ? cimag(v) : creal(v);
  }
  double sum = 0.0;
  for (int j = -INTERP_HALF + 1; j <= INTERP_HALF; j++) {
    double x = j - frac;
    double window = 0.5 + 0.5 * cos(PI * x / INTERP_HALF);
    double weight = sin(PI * x) / (PI * x) * window;
    cplx v = state.fifo[pol][(base + j) & (FIFO_SIZE - 1)];
    sum += weight * (imaginary ? cimag(v) : creal(v));
  }
  return sum;
}

/* Setup */
static void free_record(void) {
  for (int p = 0; p < 2; p++) {
    free(state.record_label[p]);
    free(state.record_line[p]);
    state.record_label[p] = NULL;
    state.record_line[p] = NULL;
  }
  free(state.record_format);
  free(state.record_first);
  free(state.record_frame);
  state.record_format = NULL;
  state.record_first = NULL;
  state.record_frame = NULL;
  for (int p = 0; p < 2; p++) {
    free(state.fifo[p]);
    state.fifo[p] = NULL;
  }
  for (int t = 0; t < 4; t++) {
    free(state.last[t]);
    state.last[t] = NULL;
  }
}

int fd_channel_init(int lanes, int seed) {
  ensure_config();
  if (lanes < 1 || lanes > 1024) return -1;
  free_record();
  free_filter();
  memset((void *)&state, 0, sizeof(state));
  state.lanes = lanes;
  state.spb = 2 * lanes;
  state.fft_n = 4 * lanes;
  uint64_t base = (uint64_t)(uint32_t)seed;
  rng_seed(&state.payload_rng, base * 4 + 1);
  rng_seed(&state.noise_rng, base * 4 + 2);
  rng_seed(&state.phase_rng, base * 4 + 3);
  rng_seed(&state.idle_rng, base * 4 + 4);
  for (int p = 0; p < 2; p++) {
    state.record_label[p] = (uint8_t *)calloc(FD_CHANNEL_RECORD, 1);
    state.record_line[p] = (uint8_t *)calloc(FD_CHANNEL_RECORD, 1);
    state.fifo[p] = (cplx *)calloc(FIFO_SIZE, sizeof(cplx));
  }
  state.record_format = (uint8_t *)calloc(FD_CHANNEL_RECORD, 1);
  state.record_first = (uint8_t *)calloc(FD_CHANNEL_RECORD, 1);
  state.record_frame = (int32_t *)calloc(FD_CHANNEL_RECORD, sizeof(int32_t));
  for (int t = 0; t < 4; t++) state.last[t] = (int *)calloc((size_t)state.spb, sizeof(int));
  for (int f = 0; f < FRAME_RING; f++) state.frame_first[f] = -1;

  start_frame();
  for (int i = 0; i < config.start_symbol; i++) {
    prbs_bit(&state.prbs[0]);
    prbs_bit(&state.prbs[0]);
    prbs_bit(&state.prbs[1]);
    prbs_bit(&state.prbs[1]);
  }
  state.symbol_index = config.start_symbol;

  build_rrc();
  build_filter();
  state.sigma = config.noise_on ? sqrt(pow(10.0, -config.snr_db / 10.0)) : 0.0;
  state.adc_base = 0;
  return 0;
}

/* ADC gearbox */
static int idle_cycle(void) {
  if (config.pattern_length > 0)
    return config.pattern[state.cycles % config.pattern_length];
  if (config.idle_random) return rng_uniform(&state.idle_rng) < config.idle_ppm * 1e-6;
  state.idle_accumulator += config.idle_ppm;
  if (state.idle_accumulator >= 1e6) {
    state.idle_accumulator -= 1e6;
    return 1;
  }
  return 0;
}

static int quantize(double value) {
  double r = floor(value + 0.5);
  if (r > 127.0) {
    state.clips++;
    return 127;
  }
  if (r < -128.0) {
    state.clips++;
    return -128;
  }
  return (int)r;
}

int fd_channel_next_block(int *xi, int *xq, int *yi, int *yq) {
  int *out[4] = {xi, xq, yi, yq};
  if (!state.lanes) return 0;
  int idle = idle_cycle();
  state.cycles++;
  for (int t = 0; t < 4; t++) {
    memset(state.last[t], 0, (size_t)state.spb * sizeof(int));
    if (out[t]) memset(out[t], 0, (size_t)state.spb * sizeof(int));
  }
  if (idle) return 0;

  double signal_power = 0.5 + state.sigma * state.sigma;
  state.gain = config.adc_rms / sqrt(signal_power / 2.0);
  double step = config.clock_ppm * 1e-6;
  double noise_scale = state.sigma / sqrt(2.0);

  for (int n = 0; n < state.spb; n++) {
    int64_t base = state.adc_base;
    double frac = state.adc_frac;
    while (state.fifo_head <= base + INTERP_HALF + 1) produce_samples();
    for (int t = 0; t < 4; t++) {
      double position = frac - config.skew[t];
      double whole = floor(position);
      double value = interpolate(t / 2, t & 1, base + (int64_t)whole, position - whole);
      if (config.noise_on) value += noise_scale * rng_gauss(&state.noise_rng);
      state.last[t][n] = quantize(value * state.gain);
      if (out[t]) out[t][n] = state.last[t][n];
    }
    state.adc_frac += 1.0 + step;
    double carry = floor(state.adc_frac);
    state.adc_base += (int64_t)carry;
    state.adc_frac -= carry;
  }
  state.valid_blocks++;
  return 1;
}

/* Symbol-rate stream: the payload and frame of the transmitter with the lasers, frequency
 * offset and noise, as the equalizer output would carry them */
static int quantize_symbol(double value) {
  double r = floor(value + 0.5);
  if (r > 2047.0) {
    state.clips++;
    return 2047;
  }
  if (r < -2048.0) {
    state.clips++;
    return -2048;
  }
  return (int)r;
}

int fd_channel_next_symbols(int *x_re, int *x_im, int *y_re, int *y_im, double scale) {
  int *out[2][2] = {{x_re, x_im}, {y_re, y_im}};
  if (!state.lanes) return -1;
  int index = state.symbol_index;
  double noise_scale = state.sigma / sqrt(2.0);
  for (int l = 0; l < state.lanes; l++) {
    cplx symbol[2];
    transmit_symbol(symbol);
    if (config.tx_linewidth > 0.0)
      state.tx_phase += sqrt(2.0 * PI * config.tx_linewidth) * rng_gauss(&state.phase_rng);
    if (config.lo_linewidth > 0.0)
      state.lo_phase += sqrt(2.0 * PI * config.lo_linewidth) * rng_gauss(&state.phase_rng);
    double phase = state.tx_phase + state.lo_phase + state.carrier_phase;
    state.carrier_phase = fmod(state.carrier_phase + 2.0 * PI * config.freq_offset, 2.0 * PI);
    state.symbol_phase[l] = phase / (2.0 * PI);
    cplx rotation = cexp(I * phase);
    for (int pol = 0; pol < 2; pol++) {
      state.symbol_tx[pol][l] = symbol[pol];
      cplx value = symbol[pol] * rotation;
      double re = creal(value);
      double im = cimag(value);
      if (config.noise_on) {
        re += noise_scale * rng_gauss(&state.noise_rng);
        im += noise_scale * rng_gauss(&state.noise_rng);
      }
      out[pol][0][l] = quantize_symbol(re * scale);
      out[pol][1][l] = quantize_symbol(im * scale);
    }
  }
  state.valid_blocks++;
  return index;
}

double fd_channel_symbol_tx(int pol, int lane, int imaginary) {
  if (!state.lanes || pol < 0 || pol > 1 || lane < 0 || lane >= state.lanes) return 0.0;
  cplx v = state.symbol_tx[pol][lane];
  return imaginary ? cimag(v) : creal(v);
}

double fd_channel_symbol_phase(int lane) {
  if (!state.lanes || lane < 0 || lane >= state.lanes) return 0.0;
  return state.symbol_phase[lane];
}

int fd_channel_sample(int tributary, int index) {
  if (!state.lanes || tributary < 0 || tributary > 3 || index < 0 || index >= state.spb) return 0;
  return state.last[tributary][index];
}

/* Counters and record */
int64_t fd_channel_cycles(void) { return state.cycles; }
int64_t fd_channel_valid_blocks(void) { return state.valid_blocks; }
int64_t fd_channel_tx_symbols(void) { return state.tx_symbols; }
int64_t fd_channel_tx_frames(void) { return state.frame_number; }
int fd_channel_tx_index(void) { return state.symbol_index; }
int fd_channel_clip_count(void) { return state.clips; }
int64_t fd_channel_tx_payload_count(void) { return state.payload_count; }

int fd_channel_tx_payload(int pol, int64_t n, int *label, int *format, int64_t *frame,
                          int *first) {
  if (!state.lanes || pol < 0 || pol > 1 || n < 0 || n >= state.payload_count ||
      n < state.payload_count - FD_CHANNEL_RECORD)
    return 0;
  int slot = (int)(n & (FD_CHANNEL_RECORD - 1));
  if (label) *label = state.record_label[pol][slot];
  if (format) *format = state.record_format[slot];
  if (frame) *frame = state.record_frame[slot];
  if (first) *first = state.record_first[slot];
  return 1;
}

int fd_channel_tx_payload_line(int pol, int64_t n, int *label) {
  if (!state.lanes || pol < 0 || pol > 1 || n < 0 || n >= state.payload_count ||
      n < state.payload_count - FD_CHANNEL_RECORD)
    return 0;
  if (label) *label = state.record_line[pol][(int)(n & (FD_CHANNEL_RECORD - 1))];
  return 1;
}

int64_t fd_channel_frame_first_payload(int64_t frame) {
  if (frame < 0 || frame > state.frame_number || frame <= state.frame_number - FRAME_RING)
    return -1;
  return state.frame_first[frame & (FRAME_RING - 1)];
}
