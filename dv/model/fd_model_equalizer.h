/* Equalizer model */
#ifndef FD_MODEL_EQUALIZER_H
#define FD_MODEL_EQUALIZER_H

#include "fd_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FD_EQ_TAPS 15
#define FD_EQ_CENTRE 7
#define FD_EQ_FILTERS 4 /* XX, XY, YX, YY */
#define FD_EQ_HISTORY 13
#define FD_EQ_HISTORY_KEPT 15 /* a centering step of +1 reaches two samples further back */
#define FD_EQ_ACC_W 24
#define FD_EQ_REDUCED_W 8
#define FD_EQ_ERROR_W 10
#define FD_EQ_GRADIENT_W 18
#define FD_EQ_WINDOW_MAX (FD_SPB_MAX + FD_EQ_HISTORY)
#define FD_EQ_POWER_NOMINAL (1 << 19)
#define FD_EQ_POWER_AVERAGE_SHIFT 10 /* running average over 1024 blocks */
#define FD_EQ_POWER_LAG 16          /* RDE thresholds use the average of block seq - 16 */

enum { FD_EQ_XX = 0, FD_EQ_XY = 1, FD_EQ_YX = 2, FD_EQ_YY = 3 };

typedef struct {
  int valid;
  uint32_t mode; /* source block mode, selects the step shift */
  fd_cplx64_t gradient[FD_EQ_FILTERS][FD_EQ_TAPS];
} fd_eq_gradient_t;

typedef struct {
  int written;
  int dd;
  int8_t rx_re[FD_EQ_WINDOW_MAX];
  int8_t rx_im[FD_EQ_WINDOW_MAX];
  int8_t ry_re[FD_EQ_WINDOW_MAX];
  int8_t ry_im[FD_EQ_WINDOW_MAX];
} fd_eq_delay_entry_t;

#define FD_EQ_GUARD_HISTORY 14
#define FD_EQ_GUARD_LAG 7

typedef struct {
  fd_eq_cfg_t cfg;
  fd_cplx64_t taps[FD_EQ_FILTERS][FD_EQ_TAPS];
  /* Singularity guard */
  fd_cplx_t guard_x[FD_EQ_GUARD_HISTORY];
  fd_cplx_t guard_y[FD_EQ_GUARD_HISTORY];
  uint32_t guard_count;
  int reload_due[FD_SEQ_MOD];
  int reload_mirror[FD_SEQ_MOD];
  int singularity;
  fd_cplx_t history_x[FD_EQ_HISTORY_KEPT];
  fd_cplx_t history_y[FD_EQ_HISTORY_KEPT];
  int step_at[FD_SEQ_MOD]; /* centering step carried by the last block of each seq */
  int main_tap_at[FD_SEQ_MOD][2]; /* main taps of the X and Y rows used for the last block of each seq */
  int dd_at[FD_SEQ_MOD];   /* the last block of each seq was in DD mode */
  /* Output power averages of X and Y, running and after the last block of each seq */
  int64_t power_average[2];
  int64_t power_at[FD_SEQ_MOD][2];
  uint32_t blocks_since_reset;
  fd_eq_delay_entry_t delay_line[FD_SEQ_MOD];
  fd_eq_gradient_t short_queue[FD_SEQ_MOD];
  fd_eq_gradient_t long_queue[FD_SEQ_MOD];
  fd_eq_status_t status;
  /* Counters for the testbench's coverage report */
  uint32_t short_steps;
  uint32_t long_steps;
  uint32_t errors_ignored;
  uint32_t guard_triggers;
  uint32_t reloads;
  uint32_t header_reloads;
  uint32_t header_reload_seq; /* marked block of the last same-header reload */
  uint32_t commands;
  uint32_t centre_steps;
  uint32_t steps_discarded; /* gradient steps zeroed because they span a centering step */
  uint32_t reloads_moved;   /* reloads whose mirror index moved with a centering step */
  uint32_t long_discarded;  /* DD gradients discarded because the mode left DD before they landed */
  uint32_t x_row_shifts;    /* Y-row shifts that moved the X row instead */
} fd_eq_state_t;

void fd_eq_reset(fd_eq_state_t *state, const fd_eq_cfg_t *active_cfg);
/* centre may be NULL for a block without a centering step */
void fd_eq_block(fd_eq_state_t *state, const fd_eq_cfg_t *active_cfg, const fd_sample_block_t *in,
                 const fd_tag_t *in_tag, const fd_centre_shift_t *centre, fd_symbol_block_t *out,
                 fd_tag_t *out_tag, fd_centroid_fb_t *centroid);
/* Decision error of an earlier output block, in the order it reaches the unit */
void fd_eq_error(fd_eq_state_t *state, const fd_error_fb_t *error);
int32_t fd_eq_dispersion_constant(uint32_t format);
/* Ring of a symbol of power p against the thresholds scaled to the output power average */
int32_t fd_eq_ring(uint32_t format, int64_t power, int64_t average);
int32_t fd_eq_centroid(const fd_eq_state_t *state);

#ifdef __cplusplus
}
#endif

#endif
