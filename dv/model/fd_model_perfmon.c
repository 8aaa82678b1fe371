/* Performance monitor model and its DPI-C entry points */
#include "fd_model_perfmon.h"

#include <string.h>

#include "fd_model_units_b.h"
#include "svdpi.h"

#define SIGNAL_MAX ((UINT64_C(1) << 48) - 1u)
#define COUNT_MAX UINT32_C(0xFFFFFFFF)
#define SLIP_MAX UINT32_C(0xFFFF)

/* Chain side ---------------------------------------------------------------- */

#define BLOCK_QUEUE 4096
static fd_pm_block_t block_queue[BLOCK_QUEUE];
static int block_head;
static int block_count;

typedef struct {
  uint32_t freq;
  uint32_t integrator;
} estimator_record_t;

#define ESTIMATOR_QUEUE 4096
static estimator_record_t estimator_queue[ESTIMATOR_QUEUE];
static int estimator_head;
static int estimator_count;

int fd_pm_capture_lanes(void) {
  return fd_lanes < FD_PM_CAPTURE_LANES_MAX ? fd_lanes : FD_PM_CAPTURE_LANES_MAX;
}

void fd_pm_datapath_reset(void) {
  block_head = 0;
  block_count = 0;
  estimator_head = 0;
  estimator_count = 0;
}

void fd_pm_discard(void) {
  block_count = 0;
  estimator_count = 0;
}

void fd_pm_measure(const fd_symbol_block_t *block, const fd_frame_tag_t *frame,
                   const fd_pilot_refs_t *pilots, fd_pm_values_t *increment) {
  int lane;
  memset(increment, 0, sizeof(*increment));
  if (!frame->lock) return;
  for (lane = 0; lane < fd_lanes; lane++) {
    int pol;
    if (!pilots->pilot[lane]) continue;
    for (pol = 0; pol < 2; pol++) {
      fd_cplx_t z = pol == 0 ? block->x[lane] : block->y[lane];
      uint32_t bits = pilots->bits[pol][lane];
      int bit_re = (int)((bits >> 1) & 1u);
      int bit_im = (int)(bits & 1u);
      int64_t error_re = (int64_t)z.re - (bit_re ? -FD_UNIT_QPSK : FD_UNIT_QPSK);
      int64_t error_im = (int64_t)z.im - (bit_im ? -FD_UNIT_QPSK : FD_UNIT_QPSK);
      increment->signal[pol] += (uint64_t)((int64_t)z.re * z.re + (int64_t)z.im * z.im);
      increment->error[pol] += (uint64_t)(error_re * error_re + error_im * error_im);
      increment->pilots[pol]++;
      if ((z.re < 0) != bit_re || (z.im < 0) != bit_im) increment->decisions[pol]++;
    }
  }
}

void fd_pm_tap(const fd_symbol_block_t *block, const fd_tag_t *tag, const fd_frame_tag_t *frame,
               const fd_pilot_refs_t *pilots, int slip_x, int slip_y) {
  fd_pm_block_t *record;
  int lane;
  if (block_count == BLOCK_QUEUE) {
    fd_model_error("perfmon: block queue overflows");
    return;
  }
  record = &block_queue[(block_head + block_count) % BLOCK_QUEUE];
  block_count++;
  fd_pm_measure(block, frame, pilots, &record->increment);
  record->increment.slips[0] = slip_x ? 1u : 0u;
  record->increment.slips[1] = slip_y ? 1u : 0u;
  record->slip = slip_x || slip_y;
  record->lock = frame->lock;
  record->index = frame->index;
  record->commit = tag->commit;
  for (lane = 0; lane < fd_pm_capture_lanes(); lane++) {
    record->lane[0][lane] = block->x[lane];
    record->lane[1][lane] = block->y[lane];
  }
}

void fd_pm_estimator(uint32_t freq, uint32_t integrator) {
  estimator_record_t *record;
  if (estimator_count == ESTIMATOR_QUEUE) {
    fd_model_error("perfmon: estimator queue overflows");
    return;
  }
  record = &estimator_queue[(estimator_head + estimator_count) % ESTIMATOR_QUEUE];
  estimator_count++;
  record->freq = freq;
  record->integrator = integrator;
}

/* Cycle side ----------------------------------------------------------------
 * The chain computes each block's increments when carrier recovery releases it, well ahead of
 * the slice. The testbench hands them back in the cycle in which the slice presents that block
 * and steps the edges once per cycle, so the registers follow the slice cycle by cycle. */

/* What the registers show */
typedef struct {
  fd_pm_values_t snapshot;
  uint32_t freq;
  uint32_t integrator;
  uint32_t beta;
  uint32_t scan_beta;
  uint32_t trigger_field;
  int state;
  int done;
  int aborted;
  int marked;
  uint32_t count;
  uint32_t first;
  uint32_t index;
} registers_t;

static registers_t now;
static registers_t before; /* during the cycle before the last edge processed */
static fd_pm_values_t live;
static int trigger;
static uint32_t ram[2][FD_PM_CAPTURE_ENTRIES];
static int soft_reset;

/* Readbacks as control holds them: estimator status of the last output block */
static uint32_t readback_freq;
static uint32_t readback_integrator;
static uint32_t readback_scan_beta;

/* Scan result on its way from the compensator's status register */
static int scan_owed;
static uint32_t scan_owed_beta;
static int64_t scan_owed_cycle;

/* Blocks presented by the slice and not yet through the tap pipeline */
typedef struct {
  int64_t cycle;
  fd_pm_block_t block;
} flight_t;

#define FLIGHT 32
static flight_t flight[FLIGHT];
static int flight_head;
static int flight_count;

typedef struct {
  int64_t cycle;
  estimator_record_t record;
} estimator_flight_t;

static estimator_flight_t estimator_flight[4];
static int estimator_flight_count;

/* Slip bits of the last block presented, and slip bits the testbench drives at the tap */
static int presented_slips;
static int forced_slips;

/* Writes that act at the next edge */
static struct {
  int snapshot;
  int clear;
  int start;
  int abort;
  int start_trigger;
  int index_write;
  uint32_t index;
  int trigger_write;
  uint32_t trigger_field;
  int soft_reset_write;
  int soft_reset_value;
  uint32_t beta;
} pending;

void fd_pm_reset(void) {
  memset(&now, 0, sizeof(now));
  memset(&before, 0, sizeof(before));
  memset(&live, 0, sizeof(live));
  memset(&pending, 0, sizeof(pending));
  memset(ram, 0, sizeof(ram));
  trigger = 0;
  soft_reset = 0;
  readback_freq = 0;
  readback_integrator = 0;
  readback_scan_beta = 0;
  scan_owed = 0;
  flight_head = 0;
  flight_count = 0;
  estimator_flight_count = 0;
}

void fd_pm_scan_result(uint32_t beta, int64_t cycle) {
  scan_owed = 1;
  scan_owed_beta = beta;
  scan_owed_cycle = cycle;
}

void fd_pm_write(uint32_t offset, uint32_t data, uint32_t bytes, uint32_t active_beta) {
  uint32_t strobed = data & bytes;
  switch (offset) {
    case 0x008:
      if (bytes & 1u) {
        pending.soft_reset_write = 1;
        pending.soft_reset_value = (int)(data & 1u);
      }
      break;
    case 0x400:
      pending.snapshot |= (int)(strobed & 1u);
      pending.clear |= (int)((strobed >> 1) & 1u);
      pending.beta = active_beta;
      break;
    case 0x480:
      if (bytes & 1u) {
        uint32_t field = data & 3u;
        pending.trigger_write = 1;
        pending.trigger_field = field == 3u ? 2u : field;
        pending.start = (int)((data >> 4) & 1u);
        pending.abort = (int)((data >> 5) & 1u);
        pending.start_trigger = (int)pending.trigger_field;
      }
      break;
    case 0x48C:
      if (bytes != 0) {
        pending.index_write = 1;
        pending.index = ((now.index & ~bytes) | (data & bytes)) & 0x1FFFu;
      }
      break;
    default: break;
  }
}

int fd_pm_present(int64_t cycle) {
  flight_t *entry;
  if (block_count == 0) return 1;
  if (flight_count == FLIGHT) {
    fd_model_error("perfmon: tap pipeline model overflows");
    return 1;
  }
  entry = &flight[(flight_head + flight_count) % FLIGHT];
  flight_count++;
  entry->cycle = cycle;
  entry->block = block_queue[block_head];
  presented_slips = (int)((entry->block.increment.slips[0] << 1) | entry->block.increment.slips[1]);
  if (forced_slips) {
    entry->block.increment.slips[0] = (uint32_t)((forced_slips >> 1) & 1);
    entry->block.increment.slips[1] = (uint32_t)(forced_slips & 1);
    entry->block.slip = 1;
  }
  block_head = (block_head + 1) % BLOCK_QUEUE;
  block_count--;
  return 0;
}

int fd_pm_estimator_present(int64_t cycle) {
  if (estimator_count == 0) return 1;
  if (estimator_flight_count == 4) {
    fd_model_error("perfmon: estimator readback model overflows");
    return 1;
  }
  estimator_flight[estimator_flight_count].cycle = cycle;
  estimator_flight[estimator_flight_count].record = estimator_queue[estimator_head];
  estimator_flight_count++;
  estimator_head = (estimator_head + 1) % ESTIMATOR_QUEUE;
  estimator_count--;
  return 0;
}

static uint64_t add_saturating(uint64_t value, uint64_t increment, uint64_t limit) {
  return value + increment > limit ? limit : value + increment;
}

static void live_add(const fd_pm_values_t *increment) {
  int pol;
  for (pol = 0; pol < 2; pol++) {
    live.signal[pol] = add_saturating(live.signal[pol], increment->signal[pol], SIGNAL_MAX);
    live.error[pol] = add_saturating(live.error[pol], increment->error[pol], SIGNAL_MAX);
    live.pilots[pol] = (uint32_t)add_saturating(live.pilots[pol], increment->pilots[pol], COUNT_MAX);
    live.decisions[pol] =
        (uint32_t)add_saturating(live.decisions[pol], increment->decisions[pol], COUNT_MAX);
    live.slips[pol] = (uint32_t)add_saturating(live.slips[pol], increment->slips[pol], SLIP_MAX);
  }
}

static int trigger_met(const fd_pm_block_t *block) {
  switch (trigger) {
    case 0: return 1;
    case 1: return block->lock && (FD_FRAME_LEN - block->index) % FD_FRAME_LEN < (uint32_t)fd_lanes;
    default: return block->slip;
  }
}

static void capture_write(const fd_pm_block_t *block) {
  int lanes = fd_pm_capture_lanes();
  int lane;
  if (now.count == 0) now.first = block->index | (block->lock ? 0x10000u : 0u);
  for (lane = 0; lane < lanes; lane++) {
    uint32_t k = now.count + (uint32_t)lane;
    int pol;
    for (pol = 0; pol < 2; pol++) {
      fd_cplx_t z = block->lane[pol][lane];
      ram[pol][k] = ((uint32_t)(z.im & 0xFFFF) << 16) | (uint32_t)(z.re & 0xFFFF);
    }
  }
  if (block->commit) now.marked = 1;
  now.count += (uint32_t)lanes;
  if (now.count >= FD_PM_CAPTURE_ENTRIES) {
    now.state = FD_PM_IDLE;
    now.done = 1;
  }
}

void fd_pm_edge(int64_t cycle, int los) {
  const fd_pm_block_t *capture_block = NULL;
  const fd_pm_block_t *update_block = NULL;
  int state_during = now.state;
  int i;

  before = now;
  for (i = 0; i < flight_count; i++) {
    flight_t *entry = &flight[(flight_head + i) % FLIGHT];
    if (entry->cycle + 1 == cycle) capture_block = &entry->block;
    if (entry->cycle + FD_PM_UPDATE_DELAY == cycle) update_block = &entry->block;
  }

  /* Snapshot and clear */
  if (pending.snapshot) {
    now.snapshot = live;
    now.freq = readback_freq;
    now.integrator = readback_integrator;
    now.beta = pending.beta;
    now.scan_beta = readback_scan_beta;
  }
  if (pending.clear) memset(&live, 0, sizeof(live));
  /* The soft reset bit, not the datapath reset, decides which block the live values take */
  if (update_block != NULL && !soft_reset) live_add(&update_block->increment);

  /* Estimator status, seen by control one cycle after the block leaves the estimator */
  for (i = 0; i < estimator_flight_count; i++) {
    if (estimator_flight[i].cycle == cycle) {
      readback_freq = estimator_flight[i].record.freq;
      readback_integrator = estimator_flight[i].record.integrator;
    }
  }
  while (estimator_flight_count > 0 && estimator_flight[0].cycle <= cycle) {
    memmove(&estimator_flight[0], &estimator_flight[1],
            sizeof(estimator_flight[0]) * (size_t)(estimator_flight_count - 1));
    estimator_flight_count--;
  }
  if (scan_owed && scan_owed_cycle <= cycle) {
    readback_scan_beta = scan_owed_beta;
    scan_owed = 0;
  }

  /* The units' reset status while SOFT_RESET reads 1, whatever the datapath reset has cleared */
  if (soft_reset) {
    readback_freq = 0;
    readback_integrator = 0;
    readback_scan_beta = 0;
  }

  /* Capture: an abort wins over a write on the same edge */
  if (state_during != FD_PM_IDLE && ((pending.trigger_write && pending.abort) || soft_reset || los)) {
    now.state = FD_PM_IDLE;
    now.aborted = 1;
  } else if (capture_block != NULL && !soft_reset) {
    if (state_during == FD_PM_ARMED && trigger_met(capture_block)) now.state = FD_PM_RUNNING;
    if (now.state == FD_PM_RUNNING) capture_write(capture_block);
  }
  if (pending.trigger_write) now.trigger_field = pending.trigger_field;
  if (pending.trigger_write && pending.start && !pending.abort && state_during == FD_PM_IDLE &&
      !soft_reset && !los) {
    now.state = FD_PM_ARMED;
    trigger = pending.start_trigger;
    now.count = 0;
    now.done = 0;
    now.aborted = 0;
    now.marked = 0;
    now.first = 0;
  }
  if (pending.index_write) now.index = pending.index;

  /* Soft reset: the tap pipeline loses the blocks still in it */
  if (pending.soft_reset_write) {
    if (pending.soft_reset_value && !soft_reset) {
      flight_count = 0;
      estimator_flight_count = 0;
      scan_owed = 0;
    }
    soft_reset = pending.soft_reset_value;
  }

  while (flight_count > 0 && flight[flight_head].cycle + FD_PM_UPDATE_DELAY <= cycle) {
    flight_head = (flight_head + 1) % FLIGHT;
    flight_count--;
  }
  memset(&pending, 0, sizeof(pending));
}

static uint32_t entry_word(const registers_t *regs, uint32_t index) {
  uint32_t k = index >> 1;
  uint32_t word;
  if (k >= regs->count) return 0;
  word = ram[index & 1u][k];
  /* Sign extension of both 12-bit components */
  if (word & 0x800u) word |= 0xF000u;
  else word &= ~0xF000u;
  if (word & 0x08000000u) word |= 0xF0000000u;
  else word &= ~0xF0000000u;
  return word;
}

fd_cplx_t fd_pm_entry(int k, int pol) {
  fd_cplx_t z;
  uint32_t word = ram[pol & 1][k & (FD_PM_CAPTURE_ENTRIES - 1)];
  z.re = (int32_t)fd_wrap((int64_t)(word & 0xFFFFu), 12);
  z.im = (int32_t)fd_wrap((int64_t)(word >> 16), 12);
  return z;
}

static uint32_t status_word(const registers_t *regs) {
  return (regs->state != FD_PM_IDLE ? 1u : 0u) | (regs->state == FD_PM_RUNNING ? 2u : 0u) |
         (regs->done ? 4u : 0u) | (regs->aborted ? 8u : 0u) | (regs->marked ? 16u : 0u) |
         (regs->count << 16);
}

uint32_t fd_pm_read(uint32_t offset, int *error) {
  const registers_t *regs = &before;
  const fd_pm_values_t *values = &regs->snapshot;
  *error = 0;
  switch (offset & 0xFFCu) {
    case 0x400: return 0;
    case 0x404: return values->slips[0] | (values->slips[1] << 16);
    case 0x408: return regs->freq;
    case 0x40C: return regs->integrator;
    case 0x410: return regs->beta;
    case 0x414: return regs->scan_beta;
    case 0x420: return values->pilots[0];
    case 0x424: return values->decisions[0];
    case 0x428: return (uint32_t)values->signal[0];
    case 0x42C: return (uint32_t)(values->signal[0] >> 32);
    case 0x430: return (uint32_t)values->error[0];
    case 0x434: return (uint32_t)(values->error[0] >> 32);
    case 0x440: return values->pilots[1];
    case 0x444: return values->decisions[1];
    case 0x448: return (uint32_t)values->signal[1];
    case 0x44C: return (uint32_t)(values->signal[1] >> 32);
    case 0x450: return (uint32_t)values->error[1];
    case 0x454: return (uint32_t)(values->error[1] >> 32);
    case 0x480: return regs->trigger_field;
    case 0x484: return status_word(regs);
    case 0x488: return regs->first;
    case 0x48C: return regs->index;
    case 0x490:
      if (regs->state != FD_PM_IDLE) {
        *error = 1;
        return 0;
      }
      return entry_word(regs, regs->index);
    default: break;
  }
  *error = 1;
  return 0;
}

uint32_t fd_pm_data_read(int *error, int *wait_states) {
  uint32_t data = fd_pm_read(0x490, error);
  *wait_states = *error ? 0 : 3;
  if (!*error) now.index = (before.index + 1u) & 0x1FFFu;
  return data;
}

const fd_pm_values_t *fd_pm_live(void) { return &live; }

const fd_pm_values_t *fd_pm_snapshot(void) { return &now.snapshot; }

int fd_pm_capture_state(void) { return now.state; }

int fd_pm_capture_count(void) { return (int)now.count; }

int fd_pm_pending(void) { return block_count; }

/* DPI-C entry points -------------------------------------------------------- */

int fd_pm_dpi_present(long long cycle) { return fd_pm_present((int64_t)cycle); }

int fd_pm_dpi_estimator(long long cycle) { return fd_pm_estimator_present((int64_t)cycle); }

void fd_pm_dpi_edge(long long cycle, int los) { fd_pm_edge((int64_t)cycle, los); }

int fd_pm_dpi_data_read(int *error, int *wait_states) {
  return (int)fd_pm_data_read(error, wait_states);
}

int fd_pm_dpi_entry(int k, int pol) {
  fd_cplx_t z = fd_pm_entry(k, pol);
  return (int)(((uint32_t)(z.im & 0xFFFF) << 16) | (uint32_t)(z.re & 0xFFFF));
}

int fd_pm_dpi_slips(void) { return presented_slips; }

void fd_pm_dpi_force_slips(int slips) { forced_slips = slips & 3; }

int fd_pm_dpi_capture_state(void) { return fd_pm_capture_state(); }

int fd_pm_dpi_capture_count(void) { return fd_pm_capture_count(); }

int fd_pm_dpi_pending(void) { return fd_pm_pending(); }

/* Live and snapshot values by register offset of the snapshot, for messages and checks */
long long fd_pm_dpi_live(int pol, int which) {
  const fd_pm_values_t *values = &live;
  pol &= 1;
  switch (which) {
    case 0: return (long long)values->signal[pol];
    case 1: return (long long)values->error[pol];
    case 2: return (long long)values->pilots[pol];
    case 3: return (long long)values->decisions[pol];
    default: return (long long)values->slips[pol];
  }
}

/* Blocks from the chain not yet presented */
int fd_pm_dpi_queued(void) { return block_count; }
