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

typedef struct {
  fd_cplx_t previous_x[FD_SPB_MAX];
  fd_cplx_t previous_y[FD_SPB_MAX];
  fd_cdc_coef_t bank[2][FD_FFT_N_MAX];
  int active_bank;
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

#ifdef __cplusplus
}
#endif

#endif
