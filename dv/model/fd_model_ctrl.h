/* Control model: register file, commit copies, loss of signal and interrupts */
#ifndef FD_MODEL_CTRL_H
#define FD_MODEL_CTRL_H

#include <stdint.h>

#include "fd_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FD_CTRL_REGS 81

/* Access types of the register map */
enum { FD_ACCESS_RW = 0, FD_ACCESS_RO = 1, FD_ACCESS_W1C = 2, FD_ACCESS_WO = 3 };

/* Interrupt status bits */
enum {
  FD_IRQ_LOS_SET = 0,
  FD_IRQ_LOS_CLEAR = 1,
  FD_IRQ_FRAME_LOCK = 2,
  FD_IRQ_FRAME_UNLOCK = 3,
  FD_IRQ_TR_OVERFLOW = 4,
  FD_IRQ_EQ_SINGULARITY = 5,
  FD_IRQ_COMMIT_DONE = 6,
  FD_IRQ_CPR_SLIP = 7,
  FD_IRQ_CDC_SCAN_DONE = 8,
  FD_IRQ_FOE_SEARCH_DONE = 9,
  FD_IRQ_ACQ_DONE = 10,
  FD_IRQ_ACQ_TIMEOUT = 11,
  FD_IRQ_EQ_HEADER = 12
};
#define FD_IRQ_MASK 0x1FFFu

/* Acquisition sequencer steps */
enum {
  FD_ACQ_OFF = 0,
  FD_ACQ_DETECT = 1,
  FD_ACQ_SCAN = 2,
  FD_ACQ_TIMING = 3,
  FD_ACQ_CMA = 4,
  FD_ACQ_SEARCH = 5,
  FD_ACQ_FRAME = 6,
  FD_ACQ_PILOT = 7,
  FD_ACQ_RDE = 8,
  FD_ACQ_DD = 9
};

/* What control sees in one cycle, for the acquisition sequencer */
typedef struct {
  int block;         /* a valid fe_ctrl_status */
  int los;           /* STATUS.LOS in this cycle */
  int los_set;       /* LOS changes from 0 to 1 at the end of this cycle */
  int commit_done;   /* a commit ends at the end of this cycle */
  int frame_lock;    /* fs_ctrl_status.lock */
  int header_found;  /* fs_ctrl_status.header_found */
  int swap;          /* fs_ctrl_status.swap */
  int lane_distance; /* fs_ctrl_status.lane_distance, signed */
  int scan_started;  /* cdc_ctrl_status.scan_started */
  int scan_done;     /* cdc_ctrl_status.scan_done */
  int search_started; /* foe_ctrl_status.search_started */
  int search_done;   /* foe_ctrl_status.search_done */
} fd_acq_inputs_t;

/* Commit sequencer states */
enum {
  FD_COMMIT_START = 0,
  FD_COMMIT_IDLE = 1,
  FD_COMMIT_PREPARE = 2,
  FD_COMMIT_ARMED = 3,
  FD_COMMIT_MARKED = 4,
  FD_COMMIT_HOLD = 5
};

/* What control sees in one cycle when it is modelled cycle by cycle */
typedef struct {
  int accepted;      /* the front end accepts a block in this cycle */
  int block;         /* a valid fe_ctrl_status */
  int los;           /* STATUS.LOS in this cycle */
  int los_set;       /* LOS changes from 0 to 1 at the end of this cycle */
  int commit_done;   /* dm_ctrl_status.commit_done */
  int scan_started;  /* cdc_ctrl_status.scan_started */
  int scan_done;     /* cdc_ctrl_status.scan_done, with scan_beta */
  uint32_t scan_beta;
  int search_busy;   /* foe_ctrl_search_busy */
  int search_started; /* foe_ctrl_status.search_started */
  int search_done;   /* foe_ctrl_status.search_done, with freq */
  uint32_t freq;
  int same_header;   /* fs_ctrl_status.same_header */
  int frame_lock;    /* fs_ctrl_status.lock */
  int header_found;  /* fs_ctrl_status.header_found, with swap and lane_distance */
  int swap;
  int lane_distance;
  uint32_t power;     /* fe_ctrl_status.power, with block */
  int locked_event;   /* fs_ctrl_status.locked_event */
  int unlocked_event; /* fs_ctrl_status.unlocked_event */
  int slip_x;         /* cpr_ctrl_status.slip_x */
  int slip_y;
} fd_ctrl_inputs_t;

/* What control does at the end of the cycle */
typedef struct {
  int copy;      /* a commit copies, ctrl_cdc_prepare is high in the next cycle */
  int automatic; /* the automatic commit, which copies no shadow */
  int shadows;   /* the copy takes every shadow */
  int marked;    /* the block accepted in this cycle is the marked block */
  int done;      /* a commit ends */
} fd_ctrl_outputs_t;

typedef struct {
  uint32_t offset;
  const char *name;
  int access;
  uint32_t reset;
  uint32_t mask; /* bits that hold state */
  int shadowed;
  uint32_t one_shot; /* one-shot bits of a shadowed register */
} fd_reg_info_t;

typedef struct {
  uint32_t shadow[FD_CTRL_REGS];
  uint32_t active[FD_CTRL_REGS];
  uint32_t irq_status;
  uint32_t status; /* STATUS bits other than LOS and SOFT_RESET, kept by the testbench */
  int los;
  uint32_t los_run;
  uint32_t los_idle;
  int reload_pending;      /* same-header request flag */
  uint32_t header_reloads; /* EQ_SINGULARITY_COUNT.HEADER */
  int search_busy;         /* STATUS.SEARCH_BUSY */
  int scan_pending;        /* scan request flag, STATUS.SCAN_PENDING */
  uint32_t scan_request;   /* scan result waiting for its commit */

  /* Acquisition sequencer */
  int acq_step;
  uint32_t acq_blocks;
  uint32_t acq_timeout_blocks; /* blocks seen while the step waits for no commit of its own */
  uint32_t acq_timeouts;
  uint32_t acq_los_restarts;
  int acq_requested;     /* the step's fields wait for a commit copy */
  int acq_copied;        /* the running commit carries the step's fields */
  int acq_finished;      /* the step's commit has finished, or it has none */
  int acq_scan_started;  /* scan start flag, scan_started seen in this step */
  int acq_scan_own;      /* the step's own scan result waits for the commit that applies it */
  int acq_scan_serving;  /* the running commit applies the step's own scan result */
  int acq_scan_reported; /* the step's own scan_done was seen in an earlier cycle of the step */
  int acq_search_started; /* search start flag, search_started seen in this step */
  int acq_search_seen;   /* the step's own search result has been copied in this step */
  int acq_correcting;    /* a FRAME correction commit is requested or running */
  int acq_done_pending;  /* DD's commit sets ACQ_DONE when it finishes */
  int acq_release;       /* a write released HOLD or the soft reset at the end of this cycle */
  int acq_entered;       /* the step was entered at the end of the last cycle, its writes are due */

  /* Commit sequencer, when control is modelled cycle by cycle */
  int commit_state;
  uint32_t commit_count; /* cycles in START or PREPARE, or in ARMED */
  int write_held;        /* an APB write waits for the cycle of its access phase */
  uint32_t write_address;
  uint32_t write_data;
  uint32_t write_strobe;

  /* Readbacks and counters that control keeps itself, when modelled cycle by cycle */
  uint32_t fe_power;
  uint32_t slip_count; /* CPR_SLIP_COUNT, Y in 31:16 */
} fd_ctrl_state_t;

/* Register table, index by fd_reg_index */
extern const fd_reg_info_t fd_reg_table[FD_CTRL_REGS];
/* Index of the register at a byte address (bits 1:0 ignored), or -1 when unmapped */
int fd_reg_index(uint32_t address);
uint32_t fd_reg_reset(int index);

void fd_ctrl_reset(fd_ctrl_state_t *state);
/* Expected read data of a plain register, *error set for an unmapped address */
uint32_t fd_ctrl_read(const fd_ctrl_state_t *state, uint32_t address, int *error);
/* A write with strobes, returns the expected pslverr */
int fd_ctrl_write(fd_ctrl_state_t *state, uint32_t address, uint32_t data, uint32_t strobe);
/* Value a shadowed field stores after the range rules, for a merged register value */
uint32_t fd_ctrl_clamp(uint32_t offset, uint32_t value);
/* Commit copy cycle: shadows to active, one-shot fields of the shadows clear */
void fd_ctrl_commit_copy(fd_ctrl_state_t *state);
/* Commit end: one-shot fields of the active copy clear */
void fd_ctrl_commit_done(fd_ctrl_state_t *state);
/* Same-header pulse from the frame synchronizer, held off during a soft reset */
void fd_ctrl_same_header(fd_ctrl_state_t *state);
/* Copy cycle of a commit started by the request flag alone: only y_reload is loaded */
void fd_ctrl_reload_copy(fd_ctrl_state_t *state);

/* Search result copied into FOE_FREQ_BASE, shadow and active, when search_done is seen */
void fd_ctrl_search_done(fd_ctrl_state_t *state, uint32_t freq);
/* Scan result seen: sets the request flag, held off during a soft reset */
void fd_ctrl_scan_done(fd_ctrl_state_t *state, uint32_t beta);
/* Copy cycle of a commit started by the scan flag alone: only CDC_BETA is loaded */
void fd_ctrl_scan_copy(fd_ctrl_state_t *state);

/* Acquisition sequencer: one control cycle with its inputs, acting at the end of the cycle */
void fd_ctrl_acq_cycle(fd_ctrl_state_t *state, const fd_acq_inputs_t *in);
/* A commit copies at the end of this cycle, before the sequencer acts; scan tells whether it
 * serves the scan flag, and it applies the step's own scan result when that has been seen in an
 * earlier cycle */
void fd_ctrl_acq_copy(fd_ctrl_state_t *state, int scan);
/* A commit ends in MARKED at the end of this cycle */
void fd_ctrl_acq_commit_done(fd_ctrl_state_t *state);
uint32_t fd_ctrl_acq_status(const fd_ctrl_state_t *state);
uint32_t fd_ctrl_acq_restarts(const fd_ctrl_state_t *state);

/* Control cycle by cycle. An APB write is held until the cycle of its access phase, where it
 * acts after the copy of a commit starting in that cycle and before the sequencer's writes. */
int fd_ctrl_write_error(uint32_t address);
void fd_ctrl_write_hold(fd_ctrl_state_t *state, uint32_t address, uint32_t data, uint32_t strobe);
void fd_ctrl_cycle(fd_ctrl_state_t *state, const fd_ctrl_inputs_t *in, fd_ctrl_outputs_t *out);

/* Loss of signal, one block power or a run of 4,096 idle cycles; returns the LOS change, 0 none */
int fd_ctrl_los_block(fd_ctrl_state_t *state, uint32_t power);
int fd_ctrl_los_idle(fd_ctrl_state_t *state);

/* Active configuration of each unit */
void fd_ctrl_fe_cfg(const fd_ctrl_state_t *state, fd_fe_cfg_t *cfg);
void fd_ctrl_cdc_cfg(const fd_ctrl_state_t *state, fd_cdc_cfg_t *cfg);
void fd_ctrl_tr_cfg(const fd_ctrl_state_t *state, fd_tr_cfg_t *cfg);
void fd_ctrl_eq_cfg(const fd_ctrl_state_t *state, fd_eq_cfg_t *cfg);
void fd_ctrl_foe_cfg(const fd_ctrl_state_t *state, fd_foe_cfg_t *cfg);
void fd_ctrl_fs_cfg(const fd_ctrl_state_t *state, fd_fs_cfg_t *cfg);
void fd_ctrl_frame_cfg(const fd_ctrl_state_t *state, fd_frame_cfg_t *cfg);

#ifdef __cplusplus
}
#endif

#endif
