/* Timing recovery model */
#ifndef FD_MODEL_TIMING_H
#define FD_MODEL_TIMING_H

#include "fd_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FD_TR_HISTORY 6
#define FD_TR_CENTROID_LAG 16
#define FD_TR_CENTRE_FIRST 24
#define FD_TR_CENTRE_ONWARD 15
#define FD_TR_STREAM_MAX (3 * FD_SPB_MAX + 8)

typedef struct {
  fd_sample_block_t block;
  fd_tag_t tag;
  fd_centre_shift_t centre;
  int insert; /* emitted on an idle cycle */
} fd_tr_output_t;

typedef struct {
  fd_tr_cfg_t cfg;

  /* Tone path, in arrival order */
  int64_t tone_average[8]; /* T, 32 + K bits */
  uint32_t last_phase;
  int64_t unwrapped;
  int64_t tone_u[FD_SEQ_MOD];
  int tone_valid[FD_SEQ_MOD];

  /* Centroids by output seq */
  int32_t centroid[FD_SEQ_MOD];
  int centroid_valid[FD_SEQ_MOD];
  int warm;

  /* Loop */
  uint64_t blocks_in;
  int64_t accumulator;
  int64_t integrator;
  int hold;                           /* H, blocks until the next centering step may be taken */
  int last_step;                      /* L, the last centering step taken (-1, 0 or +1) */
  int step;                           /* sigma of the last block */
  int64_t reference_used[FD_SEQ_MOD]; /* B = wrap(A, 16) by input block */
  int64_t whole_symbols;
  uint64_t contributed[FD_SEQ_MOD]; /* P by input block */
  uint64_t drops_at[FD_SEQ_MOD];    /* D by input block */
  uint64_t samples_contributed;     /* interpolator samples, without centering steps */
  uint64_t positions;               /* P */

  /* Interpolator history */
  fd_cplx_t history_x[FD_TR_HISTORY];
  fd_cplx_t history_y[FD_TR_HISTORY];

  /* Repacker */
  fd_cplx_t stream_x[FD_TR_STREAM_MAX];
  fd_cplx_t stream_y[FD_TR_STREAM_MAX];
  int held;
  int marker_pending;
  int marker_position;
  int drop_pending;
  int step_pending;   /* pi */
  int step_announced; /* alpha */
  fd_cplx_t pair_x[2];
  fd_cplx_t pair_y[2];
  uint32_t seq_out;
  uint64_t blocks_out;
  uint64_t drops;
  uint64_t inserts;
  uint64_t skips;
  uint64_t marker_moves;
  uint64_t symbol_steps_up;
  uint64_t symbol_steps_down;
  uint64_t centre_steps_up;   /* loop steps of +1 and -1 */
  uint64_t centre_steps_down;
  uint64_t centre_repeats;    /* repacker acts of each */
  uint64_t centre_removals;
  uint64_t centre_held;       /* emits held back by a removal with R = SPB */
  uint64_t centre_waits;      /* cycles a repeat waited for R */
  int overflow;
  fd_tr_status_t status;
} fd_tr_state_t;

void fd_tr_reset(fd_tr_state_t *state, const fd_tr_cfg_t *active_cfg);
void fd_tr_tone(fd_tr_state_t *state, const fd_tone_fb_t *tone);
void fd_tr_centroid(fd_tr_state_t *state, const fd_centroid_fb_t *centroid);
/* First idle cycle after a valid block, returns 1 with an insert */
int fd_tr_idle(fd_tr_state_t *state, fd_tr_output_t *out);
/* One valid block, returns the number of output blocks (0 or 1) */
int fd_tr_block(fd_tr_state_t *state, const fd_tr_cfg_t *active_cfg, const fd_sample_block_t *in,
                const fd_tag_t *in_tag, fd_tr_output_t *out);
int32_t fd_tr_farrow(int tap, int mu);

#ifdef __cplusplus
}
#endif

#endif
