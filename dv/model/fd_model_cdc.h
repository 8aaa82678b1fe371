/* Chromatic dispersion compensator model */
#ifndef FD_MODEL_CDC_H
#define FD_MODEL_CDC_H

#include "fd_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FD_CDC_FFT_W 16
#define FD_CDC_TWIDDLE_FRAC 14

typedef struct {
  int16_t re;
  int16_t im;
} fd_cdc_coef_t;

#define FD_CDC_SCAN_WAIT 384
#define FD_CDC_SCAN_COARSE_MAX 64
#define FD_CDC_SCAN_FINE_HALF 4
#define FD_CDC_SCAN_BINS_MAX (FD_LANES_MAX / 2)

/* Scan accumulation order of the polarization pairs */
enum { FD_CDC_PAIR_XX = 0, FD_CDC_PAIR_XY, FD_CDC_PAIR_YX, FD_CDC_PAIR_YY, FD_CDC_PAIRS };

typedef struct {
  int running;
  int block;
  uint32_t blocks;
  int32_t low;
  int32_t high;
  uint32_t coarse;
  uint32_t fine;
  fd_cplx64_t accumulation[FD_CDC_PAIRS][FD_CDC_SCAN_BINS_MAX];
  int32_t coarse_winner;
  int32_t result;
  /* status after the last block */
  int started;
  int done;
  int32_t beta;
  int starts;
  int reports;
} fd_cdc_scan_t;

typedef struct {
  fd_cplx_t previous_x[FD_SPB_MAX];
  fd_cplx_t previous_y[FD_SPB_MAX];
  fd_cdc_coef_t bank[2][FD_FFT_N_MAX];
  int active_bank;
  fd_cdc_scan_t scan;
} fd_cdc_state_t;

typedef struct {
  fd_cplx64_t x[FD_FFT_N_MAX];
  fd_cplx64_t y[FD_FFT_N_MAX];
} fd_cdc_bins_t;

void fd_cdc_reset(fd_cdc_state_t *state);
void fd_cdc_table(int32_t beta, fd_cdc_coef_t *table);
void fd_cdc_prepare(fd_cdc_state_t *state, int32_t beta);
void fd_cdc_fft(fd_cplx64_t *values, int inverse);
/* One valid block in, one block out with its tag and tone sums */
void fd_cdc_block(fd_cdc_state_t *state, const fd_sample_block_t *in, const fd_tag_t *in_tag,
                  fd_sample_block_t *out, fd_tag_t *out_tag, fd_tone_fb_t *tone,
                  fd_cdc_bins_t *bins);

/* Scan step of one valid block, after fd_cdc_block with that block's forward bins */
void fd_cdc_scan_block(fd_cdc_state_t *state, const fd_cdc_cfg_t *cfg, const fd_tag_t *tag,
                       const fd_cdc_bins_t *bins);
/* Normalized accumulation and the scan's candidates on it */
void fd_cdc_scan_normalize(const fd_cplx64_t accumulation[FD_CDC_PAIRS][FD_CDC_SCAN_BINS_MAX],
                           fd_cplx64_t normalized[FD_CDC_PAIRS][FD_CDC_SCAN_BINS_MAX]);
/* Score S of one candidate as its high and low 64 bits, and the reduced sums t */
void fd_cdc_scan_score(const fd_cplx64_t normalized[FD_CDC_PAIRS][FD_CDC_SCAN_BINS_MAX],
                       int32_t beta, uint64_t *score_high, uint64_t *score_low,
                       fd_cplx64_t reduced[FD_CDC_PAIRS]);
int32_t fd_cdc_scan_search(const fd_cplx64_t normalized[FD_CDC_PAIRS][FD_CDC_SCAN_BINS_MAX],
                           int32_t low, int32_t high, uint32_t coarse, uint32_t fine,
                           int32_t *coarse_winner);

#ifdef __cplusplus
}
#endif

#endif
