/* Seeded channel generator and FEC output checker for the slice testbenches */
#ifndef FD_CHANNEL_H
#define FD_CHANNEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/*
 * Units used by the channel settings:
 *
 *   symbol time T          one transmitted symbol, two ADC samples
 *   linewidth              linewidth times T, per laser (Wiener variance 2*pi*value per symbol)
 *   frequency offset       turns per symbol, as the frequency word divided by 2^32
 *   dispersion beta        CDC_BETA units, a turn per squared bin of the slice's FFT
 *                          (FFT_N = 4*LANES points at two samples per symbol) times 2^32.
 *                          The channel applies exp(-j*2*pi*beta*k^2/2^32) to signed bin k,
 *                          so writing the same value to CDC_BETA compensates it.
 *   DGD                    symbols
 *   polarization rotation  radians per symbol
 *   SNR                    Es/N0 per symbol and polarization, dB
 *   ADC level              RMS per tributary in ADC LSB, before clipping
 *   skew                   delay of one tributary in samples, fractional allowed
 *   clock offset           ppm, positive when the transmitter is fast
 *   idle rate              idle ADC cycles per million
 *
 * Every impairment is off after fd_channel_defaults(). The settings are kept
 * by fd_channel_init(), which restarts the stream. Format, blind mode, spacing and seeds
 * may also change while running and apply from the next transmitted frame.
 */

/* Setup */
void fd_channel_defaults(void);
int fd_channel_init(int lanes, int seed);

/* Transmitter */
void fd_channel_set_format(int format);
/* Blind mode: the quadrant of every payload symbol is differentially coded (demapper section) */
void fd_channel_set_blind(int blind);
void fd_channel_set_spacing(int spacing);
void fd_channel_set_seeds(int seed_x, int seed_y);
void fd_channel_set_rolloff(double rolloff);
void fd_channel_set_start_symbol(int symbol);

/* Impairments. A phase step turns both polarizations once, from the next transmitted symbol
 * with the given frame index on. */
void fd_channel_set_phase_step(int index, double turns);
void fd_channel_set_linewidth(double tx_linewidth, double lo_linewidth);
void fd_channel_set_freq_offset(double turns_per_symbol);
void fd_channel_set_cd_beta(double beta);
void fd_channel_set_jones(double theta, double phi, double rotation_rate);
void fd_channel_set_dgd(double dgd_symbols, double axis_angle);
void fd_channel_set_snr_db(double snr_db);
void fd_channel_set_noise_off(void);
void fd_channel_set_adc_rms(double rms_lsb);
void fd_channel_set_skew(int tributary, double samples);
void fd_channel_set_clock_ppm(double ppm);

/* ADC gearbox idle cycles. A pattern, when set, repeats and overrides the rate. */
void fd_channel_set_idle_ppm(double ppm);
void fd_channel_set_idle_random(int enable);
void fd_channel_set_idle_pattern_length(int length);
void fd_channel_set_idle_pattern_bit(int index, int idle);

/* Helpers. The theory BER is Gray-mapped square QAM on AWGN at Es/N0 in dB. */
double fd_channel_theory_ber(int format, double snr_db);
double fd_channel_beta_from_physical(double ps_per_nm, double baud, double wavelength_nm,
                                     int lanes);

/*
 * Next ADC cycle. Fills four arrays of 2*LANES samples (XI, XQ, YI, YQ, two's
 * complement -128 to 127) and returns the valid bit. An idle cycle leaves the
 * arrays at zero and consumes no sample. Any pointer may be null, in which
 * case fd_channel_sample() reads the last cycle.
 */
int fd_channel_next_block(int *xi, int *xq, int *yi, int *yq);
int fd_channel_sample(int tributary, int index);

/*
 * Symbol-rate stream, an alternative to fd_channel_next_block() on the same
 * transmitter. Each call sends LANES symbols per polarization with both lasers
 * (Wiener variance 2*pi*linewidth per symbol each), the frequency offset and
 * AWGN at the set SNR, but no pulse shaping, dispersion, Jones matrix or ADC.
 * Each component is scaled by scale and rounded to 12 bits (-2048 to 2047).
 * Returns the frame index of lane 0, or -1 before fd_channel_init(). The
 * transmitted symbols and the injected phase in turns of the last call can be
 * read per lane.
 */
int fd_channel_next_symbols(int *x_re, int *x_im, int *y_re, int *y_im, double scale);
double fd_channel_symbol_tx(int pol, int lane, int imaginary);
double fd_channel_symbol_phase(int lane);

/* Counters of the stream */
int64_t fd_channel_cycles(void);
int64_t fd_channel_valid_blocks(void);
int64_t fd_channel_tx_symbols(void);
int64_t fd_channel_tx_frames(void);
int fd_channel_tx_index(void);
int fd_channel_clip_count(void);

/*
 * Transmitted-symbol record. Payload symbols are numbered from 0 per
 * polarization in transmission order (headers and pilots skipped). The record
 * keeps the last FD_CHANNEL_RECORD payload symbols. Returns 1 and fills the
 * outputs when payload symbol n is still held, 0 otherwise. first is 1 on
 * the first payload symbol of a frame (frame index 65).
 */
#define FD_CHANNEL_RECORD (1 << 21)
int fd_channel_tx_payload(int pol, int64_t n, int *label, int *format, int64_t *frame,
                          int *first);
/* Label of the point sent for payload symbol n, which differs from the recorded label in blind
 * mode */
int fd_channel_tx_payload_line(int pol, int64_t n, int *label);
int64_t fd_channel_tx_payload_count(void);
int64_t fd_channel_frame_first_payload(int64_t frame);
int fd_channel_payload_per_frame(int spacing);

/* Constellation labels, as the demapper section gives them */
int fd_channel_label_bits(int format);
void fd_channel_map(int format, int label, double *re, double *im);

/*
 * FEC checker. One call per cycle with the FEC port values. llr holds
 * fec_llr as packed (X in the upper half, lane l field j of a polarization
 * at bits 36*l + 6*j). lane_mask holds fec_lane_mask, LSB first. The int
 * form takes llr_ints[pol][lane][field] flattened (pol 0 is X) and
 * mask_ints[lane].
 */
void fd_fec_check_init(int lanes);
void fd_fec_check_set_ambiguity(int allow);
int fd_fec_check_word(int valid, const uint32_t *llr, const uint32_t *lane_mask,
                      int frame_start, int start_lane, int damaged);
int fd_fec_check_word_ints(int valid, const int *llr_ints, const int *mask_ints,
                           int frame_start, int start_lane, int damaged);

enum fd_fec_count {
  FD_FEC_WORDS = 0,
  FD_FEC_SYMBOLS,
  FD_FEC_SYMBOLS_CHECKED,
  FD_FEC_FRAME_STARTS,
  FD_FEC_FRAMES_CLEAN,
  FD_FEC_FRAMES_DAMAGED,
  FD_FEC_DAMAGED_WORDS,
  FD_FEC_FLUSHES,
  FD_FEC_SYNCS,
  FD_FEC_ACCOUNTING_ERRORS,
  FD_FEC_FORMAT_ERRORS,
  FD_FEC_BITS_X,
  FD_FEC_BITS_Y,
  FD_FEC_BIT_ERRORS_X,
  FD_FEC_BIT_ERRORS_Y,
  FD_FEC_ZERO_LLRS,
  FD_FEC_LOST_SYMBOLS,
  FD_FEC_COUNTS
};
int64_t fd_fec_check_count(int which);
double fd_fec_check_ber(int pol);
int fd_fec_check_errors(void);
int fd_fec_check_best_hypothesis(void);
void fd_fec_check_report(void);
/* Called for every checked payload symbol n of a polarization with its bit error mask */
typedef void (*fd_fec_symbol_hook_t)(int64_t n, int pol, unsigned errors);
void fd_fec_check_set_symbol_hook(fd_fec_symbol_hook_t hook);

/*
 * Plain decisions of the carrier recovery output in blind mode, one call per output block with
 * its lock bit and the frame index of lane 0, against the points sent. Uses the lanes of
 * fd_fec_check_init().
 */
enum fd_plain_count { FD_PLAIN_SYMBOLS = 0, FD_PLAIN_BITS, FD_PLAIN_ERRORS, FD_PLAIN_FAILURES };
void fd_plain_check_init(void);
void fd_plain_check_block(int lock, int index0, int spacing, const int *x_re, const int *x_im,
                          const int *y_re, const int *y_im);
int64_t fd_plain_check_count(int which);

#ifdef __cplusplus
}
#endif

#endif
