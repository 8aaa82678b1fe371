/* Front end model */
#ifndef FD_MODEL_FRONTEND_H
#define FD_MODEL_FRONTEND_H

#include "fd_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FD_FE_LOOP_DELAY 16
#define FD_FE_HISTORY 7
#define FD_FE_TRIBUTARIES 4 /* XI, XQ, YI, YQ */

typedef struct {
  int64_t sum_i;
  int64_t sum_q;
  int64_t power_i;
  int64_t power_q;
  int64_t cross;
} fd_fe_sums_t;

typedef struct {
  fd_fe_cfg_t cfg;
  uint32_t blocks;
  int8_t history[FD_FE_TRIBUTARIES][FD_FE_HISTORY];
  int64_t dc[FD_FE_TRIBUTARIES];
  int64_t gain[FD_FE_TRIBUTARIES];
  int64_t rho[2];
  fd_fe_sums_t sums[FD_FE_LOOP_DELAY][2];
  fd_fe_status_t status;
} fd_fe_state_t;

void fd_fe_reset(fd_fe_state_t *state, const fd_fe_cfg_t *active_cfg);
/* One accepted ADC block, commit set when it is the marked block */
void fd_fe_block(fd_fe_state_t *state, const fd_fe_cfg_t *active_cfg, const fd_adc_block_t *in,
                 int commit, fd_sample_block_t *out, fd_tag_t *out_tag);
int32_t fd_fe_deskew_tap(int tap, int fraction);

#ifdef __cplusplus
}
#endif

#endif
