/* Chained slice model: every unit in order with its feedback, commit markers and control */
#ifndef FD_MODEL_TOP_H
#define FD_MODEL_TOP_H

#include <stdint.h>

#include "fd_model.h"
#include "fd_model_ctrl.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Unit boundaries the testbench compares, in datapath order */
enum {
  FD_TOP_FE = 0,       /* fe_cdc: tag, block */
  FD_TOP_CDC = 1,      /* cdc_tr: tag, block */
  FD_TOP_TONE = 2,     /* cdc_tr_tone */
  FD_TOP_TR = 3,       /* tr_eq: tag, block, centering step */
  FD_TOP_EQ = 4,       /* eq_foe: tag, block */
  FD_TOP_CENTROID = 5, /* eq_tr_centroid */
  FD_TOP_FOE = 6,      /* foe_fs: tag, nco, block */
  FD_TOP_FS = 7,       /* fs_cpr: tag, nco, frame, block */
  FD_TOP_CPR = 8,      /* cpr_dm: tag, frame, block */
  FD_TOP_ERROR = 9,    /* cpr_eq_error */
  FD_TOP_FREQ = 10,    /* cpr_foe_freq */
  FD_TOP_FEC = 11,     /* damaged, start lane, frame start, lane mask, LLRs */
  FD_TOP_BOUNDARIES = 12
};

extern const char *const fd_top_boundary_name[FD_TOP_BOUNDARIES];

/* Width in bits of the packed value the testbench hands over for a boundary */
int fd_top_width(int boundary);

/* Control model shared by the chain */
extern fd_ctrl_state_t fd_top_ctrl;

void fd_top_ctrl_reset(void);
/* Datapath reset: every unit loads its copies from the active registers */
void fd_top_datapath_reset(void);
/* Commit copy cycle, the compensator fills its idle bank from the new beta */
void fd_top_commit_copy(int automatic);

/* One block accepted by the front end (commit set on the marked block) */
void fd_top_adc_block(const fd_adc_block_t *block, int commit);
/* One cycle at the timing recovery input, valid or idle */
void fd_top_timing_cycle(int valid);

/* Compare a packed boundary value with the oldest expectation and drop it.
 * Returns 0 on a match, 1 on a mismatch and 2 when nothing was expected. */
int fd_top_compare(int boundary, const uint32_t *words);
int fd_top_pending(int boundary);
uint64_t fd_top_compared(int boundary);

/* Standalone runs without a simulator: take the oldest expectation of a boundary (words may be
 * null to discard it), returns 0 when none is held */
int fd_top_pop(int boundary, uint32_t *words);

/* Unit states for standalone runs, read only */
typedef struct {
  const void *tr;
  const void *eq;
  const void *foe;
  const void *fs;
  const void *cpr;
  const void *dm;
} fd_top_units_t;
void fd_top_units(fd_top_units_t *units);

/* Standalone acquisition from reset with control emulated per cycle */
typedef struct {
  int step;
  int frame_lock;
  int64_t fec_words;
  int timeouts;
  int los_restarts;
  uint32_t irq_status;
} fd_top_standalone_t;

void fd_top_standalone_reset(void);
/* One cycle, block null when the input is idle */
void fd_top_standalone_cycle(const fd_adc_block_t *block, fd_top_standalone_t *out);
void fd_top_dpi_acq_copy(int automatic);
/* Packed FEC boundary values of standalone runs go to the hook instead of being dropped */
typedef void (*fd_top_fec_hook_t)(const uint32_t *words);
void fd_top_standalone_fec(fd_top_fec_hook_t hook);
/* Repacker inserts so far, and those whose block held a pilot with the frame locked */
long long fd_top_dpi_inserts(void);
long long fd_top_dpi_inserts_pilot(void);

/* Held-configuration reference: a run recorded from a reset, then replayed once per
 * configuration with that configuration held. The DPI entry points record themselves, and these
 * record the same calls for drivers without a simulator. */
void fd_top_held_reset(void);
void fd_top_held_adc_block(const fd_adc_block_t *block, int commit);
void fd_top_held_timing_cycle(int valid);
void fd_top_held_write(uint32_t address, uint32_t data);
void fd_top_held_commit_copy(void);
void fd_top_dpi_held_record(int on);
void fd_top_dpi_held_sequence(void);
void fd_top_dpi_held_lead(int frames);
void fd_top_dpi_held_landing(long long frame, int format, int cpr, int beta);
void fd_top_dpi_held_main(int on);
long long fd_top_dpi_held_hits(int guard, int report_limit);
long long fd_top_dpi_held_check(int guard, int report_limit);

#ifdef __cplusplus
}
#endif

#endif
