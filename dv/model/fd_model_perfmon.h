/* Performance monitor model: pilot measurements, snapshot and capture buffer */
#ifndef FD_MODEL_PERFMON_H
#define FD_MODEL_PERFMON_H

#include <stdint.h>

#include "fd_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FD_PM_UPDATE_DELAY 7
#define FD_PM_CAPTURE_ENTRIES 4096
#define FD_PM_CAPTURE_LANES_MAX 16

/* Capture states */
enum { FD_PM_IDLE = 0, FD_PM_ARMED = 1, FD_PM_RUNNING = 2 };

/* Live values and their snapshot, per polarization */
typedef struct {
  uint64_t signal[2];
  uint64_t error[2];
  uint32_t pilots[2];
  uint32_t decisions[2];
  uint32_t slips[2];
} fd_pm_values_t;

/* One block on the carrier recovery output, as the tap sees it */
typedef struct {
  fd_pm_values_t increment;
  int lock;
  uint32_t index;
  int commit;
  int slip;
  fd_cplx_t lane[2][FD_PM_CAPTURE_LANES_MAX];
} fd_pm_block_t;

int fd_pm_capture_lanes(void);

/* Chain side, in the datapath's reset domain */
void fd_pm_datapath_reset(void);
void fd_pm_tap(const fd_symbol_block_t *block, const fd_tag_t *tag, const fd_frame_tag_t *frame,
               const fd_pilot_refs_t *pilots, int slip_x, int slip_y);
void fd_pm_estimator(uint32_t freq, uint32_t integrator);
/* Drops what the chain queued, for standalone runs that have no cycle side */
void fd_pm_discard(void);

/* Pilot measurement of one block against carrier recovery's pilot flags and known bits */
void fd_pm_measure(const fd_symbol_block_t *block, const fd_frame_tag_t *frame,
                   const fd_pilot_refs_t *pilots, fd_pm_values_t *increment);

/* Cycle side, in control's reset domain */
void fd_pm_reset(void);
/* Register write acting at the end of the current cycle (called by the control model) */
void fd_pm_write(uint32_t offset, uint32_t data, uint32_t bytes, uint32_t active_beta);
/* Scan result that CDC_SCAN_BETA shows, registered at the edge at the end of cycle c */
void fd_pm_scan_result(uint32_t beta, int64_t cycle);
/* The slice presented the next block on the carrier recovery output, or the estimator's next
 * output block, in cycle t; returns 1 when the chain holds none */
int fd_pm_present(int64_t cycle);
int fd_pm_estimator_present(int64_t cycle);
/* Edge at the end of cycle c, with STATUS.LOS as it is during c */
void fd_pm_edge(int64_t cycle, int los);
/* Read of a monitor register whose setup phase was the cycle before the last edge processed */
uint32_t fd_pm_read(uint32_t offset, int *error);
/* Read of CAPTURE_DATA: expected data and error, and the index advances as the slice's does */
uint32_t fd_pm_data_read(int *error, int *wait_states);
/* Model's live values, snapshot and capture state */
const fd_pm_values_t *fd_pm_live(void);
const fd_pm_values_t *fd_pm_snapshot(void);
int fd_pm_capture_state(void);
int fd_pm_capture_count(void);
/* Entry k of polarization pol as the model's RAM holds it, written or not */
fd_cplx_t fd_pm_entry(int k, int pol);
/* Blocks presented whose records are still queued, for the closing check */
int fd_pm_pending(void);

#ifdef __cplusplus
}
#endif

#endif
