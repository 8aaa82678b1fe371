/* Control model */
#include "fd_model_ctrl.h"

#include <string.h>

#include "fd_model_perfmon.h"
#include "fd_model_units_b.h"

#define RO FD_ACCESS_RO
#define RW FD_ACCESS_RW

const fd_reg_info_t fd_reg_table[FD_CTRL_REGS] = {
    {0x000, "ID", RO, 0x46440100u, 0xFFFFFFFFu, 0, 0},
    {0x004, "LANES", RO, 0, 0x0000FFFFu, 0, 0},
    {0x008, "CONTROL", RW, 0, 0x00000001u, 0, 0},
    {0x00C, "COMMIT", FD_ACCESS_WO, 0, 0x00000001u, 0, 0},
    {0x040, "STATUS", RO, 0x00000105u, 0x00000FFFu, 0, 0},
    {0x044, "IRQ_STATUS", FD_ACCESS_W1C, 0, FD_IRQ_MASK, 0, 0},
    {0x048, "IRQ_ENABLE", RW, 0, FD_IRQ_MASK, 0, 0},
    {0x04C, "LOS_THRESHOLD", RW, 0x40u, 0x0000FFFFu, 0, 0},
    {0x050, "LOS_COUNT", RW, 0x40u, 0x0000FFFFu, 0, 0},
    {0x080, "ACQ_CONTROL", RW, 0, 0x00000001u, 0, 0},
    {0x084, "ACQ_STATUS", RO, 0x1u, 0xFFFFFF0Fu, 0, 0},
    {0x088, "ACQ_RESTARTS", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x0A0, "ACQ_LIMIT_DETECT", RW, 0, 0x00FFFFFFu, 0, 0},
    {0x0A4, "ACQ_LIMIT_SCAN", RW, 0x1000u, 0x00FFFFFFu, 0, 0},
    {0x0A8, "ACQ_LIMIT_TIMING", RW, 0, 0x00FFFFFFu, 0, 0},
    {0x0AC, "ACQ_LIMIT_CMA", RW, 0, 0x00FFFFFFu, 0, 0},
    {0x0B0, "ACQ_LIMIT_SEARCH", RW, 0, 0x00FFFFFFu, 0, 0},
    {0x0B4, "ACQ_LIMIT_FRAME", RW, 0, 0x00FFFFFFu, 0, 0},
    {0x0B8, "ACQ_LIMIT_PILOT", RW, 0, 0x00FFFFFFu, 0, 0},
    {0x0BC, "ACQ_LIMIT_RDE", RW, 0, 0x00FFFFFFu, 0, 0},
    {0x100, "FE_CONTROL", RW, 0x00088807u, 0x000FFF07u, 1, 0},
    {0x104, "FE_SKEW_INT", RW, 0, 0x07070707u, 1, 0},
    {0x108, "FE_SKEW_FRAC", RW, 0, 0x3F3F3F3Fu, 1, 0},
    {0x10C, "FE_POWER_TARGET", RW, 0x00040000u, 0x00FFFFFFu, 1, 0},
    {0x140, "CDC_BETA", RW, 0, 0xFFFFFFFFu, 1, 0},
    {0x144, "CDC_SCAN_BLOCKS", RW, 0x10u, 0x0000FFFFu, 1, 0},
    {0x148, "CDC_COMMAND", RW, 0, 0x00000001u, 1, 0x00000001u},
    {0x14C, "CDC_SCAN_MIN", RW, 0, 0xFFFFFFFFu, 1, 0},
    {0x150, "CDC_SCAN_MAX", RW, 0, 0xFFFFFFFFu, 1, 0},
    {0x154, "CDC_SCAN_COARSE", RW, 0, 0x00FFFFFFu, 1, 0},
    {0x158, "CDC_SCAN_FINE", RW, 0, 0x00FFFFFFu, 1, 0},
    {0x180, "TR_CONTROL", RW, 0x1u, 0x00000007u, 1, 0},
    {0x184, "TR_GAIN", RW, 0x0C050803u, 0x1F1F1F1Fu, 1, 0},
    {0x1C0, "EQ_CONTROL", RW, 0x60u, 0x00000073u, 1, 0},
    {0x1C4, "EQ_MU", RW, 0x000B0808u, 0x001F1F1Fu, 1, 0},
    {0x1C8, "EQ_GUARD", RW, 0x00408000u, 0x00FFFFFFu, 1, 0},
    {0x1CC, "EQ_COMMAND", RW, 0, 0x000000F7u, 1, 0x000000F7u},
    {0x200, "FOE_FREQ_BASE", RW, 0, 0xFFFFFFFFu, 1, 0},
    {0x204, "FOE_CONTROL", RW, 0x801u, 0x00001F01u, 1, 0},
    {0x208, "FOE_SEARCH_COARSE", RW, 0x00451EB5u, 0x00FFFFFFu, 1, 0},
    {0x20C, "FOE_SEARCH_FINE", RW, 0x0006E978u, 0x00FFFFFFu, 1, 0},
    {0x210, "FOE_COMMAND", RW, 0, 0x00000001u, 1, 0x00000001u},
    {0x240, "FS_LOCK", RW, 0x00400302u, 0x00FF0F0Fu, 1, 0},
    {0x244, "FRAME_FORMAT", RW, 0x2000u, 0x0001FF03u, 1, 0},
    {0x248, "FRAME_SEED_X", RW, 0x6EDDu, 0x00007FFFu, 1, 0},
    {0x24C, "FRAME_SEED_Y", RW, 0x521Du, 0x00007FFFu, 1, 0},
    {0x250, "FRAME_CPR", RW, 0x71u, 0x000033F3u, 1, 0},
    {0x254, "FRAME_DEMAP", RW, 0x44u, 0x000000FFu, 1, 0},
    {0x300, "FE_POWER", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x304, "CDC_STATUS", RO, 0, 0x00000001u, 0, 0},
    {0x308, "CDC_SCAN_BETA", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x30C, "TR_CLOCK_OFFSET", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x310, "TR_OVERFLOW_COUNT", RO, 0, 0x0000FFFFu, 0, 0},
    {0x314, "EQ_CENTROID", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x318, "EQ_SINGULARITY_COUNT", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x31C, "FOE_FREQ", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x320, "FS_STATUS", RO, 0, 0x0000FFF7u, 0, 0},
    {0x324, "CPR_SLIP_COUNT", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x400, "PM_CONTROL", FD_ACCESS_WO, 0, 0x00000003u, 0, 0},
    {0x404, "PM_SLIP_COUNT", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x408, "PM_FOE_FREQ", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x40C, "PM_FOE_INTEGRATOR", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x410, "PM_CDC_BETA", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x414, "PM_CDC_SCAN_BETA", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x420, "PM_PILOTS_X", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x424, "PM_DECISION_ERRORS_X", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x428, "PM_SIGNAL_X_LO", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x42C, "PM_SIGNAL_X_HI", RO, 0, 0x0000FFFFu, 0, 0},
    {0x430, "PM_ERROR_X_LO", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x434, "PM_ERROR_X_HI", RO, 0, 0x0000FFFFu, 0, 0},
    {0x440, "PM_PILOTS_Y", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x444, "PM_DECISION_ERRORS_Y", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x448, "PM_SIGNAL_Y_LO", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x44C, "PM_SIGNAL_Y_HI", RO, 0, 0x0000FFFFu, 0, 0},
    {0x450, "PM_ERROR_Y_LO", RO, 0, 0xFFFFFFFFu, 0, 0},
    {0x454, "PM_ERROR_Y_HI", RO, 0, 0x0000FFFFu, 0, 0},
    {0x480, "CAPTURE_CONTROL", RW, 0, 0x00000003u, 0, 0},
    {0x484, "CAPTURE_STATUS", RO, 0, 0x1FFF001Fu, 0, 0},
    {0x488, "CAPTURE_FIRST", RO, 0, 0x00013FFFu, 0, 0},
    {0x48C, "CAPTURE_INDEX", RW, 0, 0x00001FFFu, 0, 0},
    {0x490, "CAPTURE_DATA", RO, 0, 0xFFFFFFFFu, 0, 0},
};

#undef RO
#undef RW

int fd_reg_index(uint32_t address) {
  uint32_t offset = address & 0xFFCu;
  int i;
  for (i = 0; i < FD_CTRL_REGS; i++)
    if (fd_reg_table[i].offset == offset) return i;
  return -1;
}

uint32_t fd_reg_reset(int index) {
  int32_t fft_n = 4 * fd_lanes;
  uint32_t lanes = (uint32_t)fd_lanes;
  switch (fd_reg_table[index].offset) {
    case 0x004: return (uint32_t)fd_lanes;
    case 0x0A8: return 0x10000u / lanes;
    case 0x0AC: return 0x40000u / lanes;
    case 0x0B0: return 2u * (uint32_t)fd_freq_search_blocks();
    case 0x0B4: return 8u * 16384u / lanes;
    case 0x0B8: return 16384u / lanes;
    case 0x0BC: return 0x10000u / lanes;
    case 0x14C: return (uint32_t)(-(INT32_C(1) << 30) / fft_n);
    case 0x150: return (uint32_t)(31 * ((INT32_C(1) << 25) / fft_n));
    case 0x154: return (uint32_t)((INT32_C(1) << 25) / fft_n);
    case 0x158: return (uint32_t)((INT32_C(1) << 22) / fft_n);
    default: break;
  }
  return fd_reg_table[index].reset;
}

void fd_ctrl_reset(fd_ctrl_state_t *state) {
  int i;
  memset(state, 0, sizeof(*state));
  for (i = 0; i < FD_CTRL_REGS; i++) {
    state->shadow[i] = fd_reg_reset(i);
    state->active[i] = fd_reg_reset(i);
  }
  state->los = 1;
  state->status = 1;
  state->acq_step = FD_ACQ_DETECT;
  state->acq_finished = 1;
  state->commit_state = FD_COMMIT_START;
}

static uint32_t clamp_field(uint32_t value, int lsb, int width, uint32_t low, uint32_t high) {
  uint32_t mask = ((1u << width) - 1u) << lsb;
  uint32_t field = (value & mask) >> lsb;
  if (field < low) field = low;
  if (field > high) field = high;
  return (value & ~mask) | (field << lsb);
}

/* Range rules of the frame and equalizer fields */
uint32_t fd_ctrl_clamp(uint32_t offset, uint32_t value) {
  switch (offset) {
    case 0x1C0: return clamp_field(value, 0, 2, 0, 2);
    case 0x240:
      value = clamp_field(value, 0, 4, 1, 15);
      return clamp_field(value, 8, 4, 1, 15);
    case 0x244:
      value = clamp_field(value, 0, 2, 0, 2);
      return clamp_field(value, 8, 8, FD_SPACING_MIN, FD_SPACING_MAX);
    case 0x250:
      value = clamp_field(value, 0, 2, 0, FD_AVG_M_MAX);
      return clamp_field(value, 8, 2, 0, FD_ML_STAGES_MAX);
    default: return value;
  }
}

uint32_t fd_ctrl_read(const fd_ctrl_state_t *state, uint32_t address, int *error) {
  int index = fd_reg_index(address);
  *error = 0;
  if (index < 0) {
    *error = 1;
    return 0;
  }
  /* The monitor's registers follow the slice cycle by cycle in their own model */
  if (fd_reg_table[index].offset >= 0x400u) return fd_pm_read(fd_reg_table[index].offset, error);
  switch (fd_reg_table[index].access) {
    case FD_ACCESS_WO: return 0;
    case FD_ACCESS_W1C: return state->irq_status;
    default: break;
  }
  switch (fd_reg_table[index].offset) {
    case 0x040:
      return (state->status & 0xBu) | (state->los ? 4u : 0u) | ((state->shadow[2] & 1u) << 4) |
             (state->reload_pending ? 0x20u : 0u) | (state->search_busy ? 0x40u : 0u) |
             (state->scan_pending ? 0x80u : 0u) | ((uint32_t)state->acq_step << 8);
    case 0x084: return fd_ctrl_acq_status(state);
    case 0x300: return state->fe_power;
    case 0x324: return state->slip_count;
    case 0x088: return fd_ctrl_acq_restarts(state);
    default: break;
  }
  return state->shadow[index];
}

int fd_ctrl_write(fd_ctrl_state_t *state, uint32_t address, uint32_t data, uint32_t strobe) {
  int index = fd_reg_index(address);
  const fd_reg_info_t *info;
  uint32_t bytes = 0;
  int held;
  int soft_reset;
  int b;
  if (index < 0) return 1;
  info = &fd_reg_table[index];
  if (info->access == FD_ACCESS_RO) return 1;
  for (b = 0; b < 4; b++)
    if (strobe & (1u << b)) bytes |= 0xFFu << (8 * b);
  if (info->access == FD_ACCESS_W1C) {
    state->irq_status &= ~(data & bytes & FD_IRQ_MASK);
    return 0;
  }
  fd_pm_write(info->offset, data, bytes, state->active[fd_reg_index(0x140)]);
  if (info->access == FD_ACCESS_WO) return 0;
  if (bytes == 0) return 0;
  held = (int)(state->shadow[fd_reg_index(0x080)] & 1u);
  soft_reset = (int)(state->shadow[fd_reg_index(0x008)] & 1u);
  state->shadow[index] =
      fd_ctrl_clamp(info->offset, ((state->shadow[index] & ~bytes) | (data & bytes)) & info->mask);
  /* Registers outside the shadowed range act at once */
  if (!info->shadowed) state->active[index] = state->shadow[index];
  if (info->offset == 0x008 && soft_reset && !(state->shadow[index] & 1u)) state->acq_release = 1;
  if (info->offset == 0x008 && (state->shadow[index] & 1u)) {
    state->reload_pending = 0;
    state->scan_pending = 0;
    state->search_busy = 0;
  }
  /* HOLD sends the sequencer to OFF at the end of the write, and its release to DETECT */
  if (info->offset == 0x080) {
    int hold = (int)(state->shadow[index] & 1u);
    if (hold && state->acq_step != FD_ACQ_OFF) {
      state->acq_step = FD_ACQ_OFF;
      state->acq_blocks = 0;
      state->acq_timeout_blocks = 0;
    } else if (!hold && held) {
      state->acq_step = FD_ACQ_DETECT;
      state->acq_blocks = 0;
      state->acq_timeout_blocks = 0;
      state->acq_requested = 0;
      state->acq_copied = 0;
      state->acq_finished = 1;
      state->acq_correcting = 0;
      state->acq_done_pending = 0;
      state->acq_release = 1;
    }
  }
  return 0;
}

/* A commit that starts with the request flag set also serves the same-header reload */
static void serve_reload(fd_ctrl_state_t *state) {
  if (!state->reload_pending) return;
  state->active[fd_reg_index(0x1CC)] |= 0x4u;
  state->reload_pending = 0;
  state->header_reloads = (state->header_reloads + 1u) & 0xFFFFu;
  state->irq_status |= 1u << FD_IRQ_EQ_HEADER;
}

/* The scan result wins over the copied shadow in both copies of CDC_BETA */
static void serve_scan(fd_ctrl_state_t *state) {
  int index = fd_reg_index(0x140);
  if (!state->scan_pending) return;
  state->shadow[index] = state->scan_request;
  state->active[index] = state->scan_request;
  state->scan_pending = 0;
}

void fd_ctrl_commit_copy(fd_ctrl_state_t *state) {
  int i;
  for (i = 0; i < FD_CTRL_REGS; i++) {
    if (!fd_reg_table[i].shadowed) continue;
    state->active[i] = state->shadow[i];
    state->shadow[i] &= ~fd_reg_table[i].one_shot;
  }
  serve_reload(state);
  serve_scan(state);
}

void fd_ctrl_reload_copy(fd_ctrl_state_t *state) { serve_reload(state); }

void fd_ctrl_scan_copy(fd_ctrl_state_t *state) { serve_scan(state); }

void fd_ctrl_scan_done(fd_ctrl_state_t *state, uint32_t beta) {
  if (state->shadow[fd_reg_index(0x008)] & 1u) return;
  state->scan_pending = 1;
  state->scan_request = beta;
}

void fd_ctrl_search_done(fd_ctrl_state_t *state, uint32_t freq) {
  int index = fd_reg_index(0x200);
  state->shadow[index] = freq;
  state->active[index] = freq;
  state->search_busy = 0;
}

void fd_ctrl_same_header(fd_ctrl_state_t *state) {
  if (state->shadow[fd_reg_index(0x008)] & 1u) return;
  state->reload_pending = 1;
}

void fd_ctrl_commit_done(fd_ctrl_state_t *state) {
  int i;
  for (i = 0; i < FD_CTRL_REGS; i++)
    if (fd_reg_table[i].shadowed) state->active[i] &= ~fd_reg_table[i].one_shot;
}

static uint32_t active_of(const fd_ctrl_state_t *state, uint32_t offset) {
  return state->active[fd_reg_index(offset)];
}

static int los_step(fd_ctrl_state_t *state, int weak) {
  uint32_t count = active_of(state, 0x050) & 0xFFFFu;
  if ((weak && state->los) || (!weak && !state->los)) {
    state->los_run = 0;
    return 0;
  }
  if (state->los_run + 1 >= count) {
    state->los = !state->los;
    state->los_run = 0;
    state->irq_status |= 1u << (state->los ? FD_IRQ_LOS_SET : FD_IRQ_LOS_CLEAR);
    return state->los ? 1 : -1;
  }
  state->los_run = (state->los_run + 1) & 0xFFFFu;
  return 0;
}

int fd_ctrl_los_block(fd_ctrl_state_t *state, uint32_t power) {
  uint64_t threshold = (uint64_t)(active_of(state, 0x04C) & 0xFFFFu) * 8u * (uint64_t)fd_lanes;
  state->los_idle = 0;
  return los_step(state, (uint64_t)power < threshold);
}

int fd_ctrl_los_idle(fd_ctrl_state_t *state) {
  state->los_idle++;
  if (state->los_idle < 4096) return 0;
  state->los_idle = 0;
  return los_step(state, 1);
}

/* Active configuration */
void fd_ctrl_fe_cfg(const fd_ctrl_state_t *state, fd_fe_cfg_t *cfg) {
  uint32_t control = active_of(state, 0x100);
  uint32_t skew_int = active_of(state, 0x104);
  uint32_t skew_frac = active_of(state, 0x108);
  int t;
  for (t = 0; t < 4; t++) {
    cfg->skew_int[t] = (skew_int >> (8 * t)) & 7u;
    cfg->skew_frac[t] = (skew_frac >> (8 * t)) & 0x3Fu;
  }
  cfg->dc_enable = (int)(control & 1u);
  cfg->gain_enable = (int)((control >> 1) & 1u);
  cfg->orth_enable = (int)((control >> 2) & 1u);
  cfg->dc_shift = (control >> 8) & 0xFu;
  cfg->gain_shift = (control >> 12) & 0xFu;
  cfg->orth_shift = (control >> 16) & 0xFu;
  cfg->power_target = active_of(state, 0x10C) & 0xFFFFFFu;
}

void fd_ctrl_cdc_cfg(const fd_ctrl_state_t *state, fd_cdc_cfg_t *cfg) {
  cfg->beta = (int32_t)active_of(state, 0x140);
  cfg->scan_blocks = active_of(state, 0x144) & 0xFFFFu;
  cfg->scan_start = (int)(active_of(state, 0x148) & 1u);
  cfg->scan_min = (int32_t)active_of(state, 0x14C);
  cfg->scan_max = (int32_t)active_of(state, 0x150);
  cfg->scan_coarse = active_of(state, 0x154) & 0xFFFFFFu;
  cfg->scan_fine = active_of(state, 0x158) & 0xFFFFFFu;
}

void fd_ctrl_tr_cfg(const fd_ctrl_state_t *state, fd_tr_cfg_t *cfg) {
  uint32_t control = active_of(state, 0x180);
  uint32_t gain = active_of(state, 0x184);
  cfg->loop_enable = (int)(control & 1u);
  cfg->track = (int)((control >> 1) & 1u);
  cfg->centroid_enable = (int)((control >> 2) & 1u);
  cfg->kp_shift_acq = gain & 0x1Fu;
  cfg->ki_shift_acq = (gain >> 8) & 0x1Fu;
  cfg->kp_shift_trk = (gain >> 16) & 0x1Fu;
  cfg->ki_shift_trk = (gain >> 24) & 0x1Fu;
}

void fd_ctrl_eq_cfg(const fd_ctrl_state_t *state, fd_eq_cfg_t *cfg) {
  uint32_t control = active_of(state, 0x1C0);
  uint32_t mu = active_of(state, 0x1C4);
  uint32_t guard = active_of(state, 0x1C8);
  uint32_t command = active_of(state, 0x1CC);
  cfg->mode = control & 3u;
  cfg->format = active_of(state, 0x244) & 3u;
  cfg->freeze = (int)((control >> 4) & 1u);
  cfg->tap_init = (int)(command & 1u);
  cfg->row_exchange = (int)((command >> 1) & 1u);
  cfg->y_shift = (int32_t)fd_wrap((command >> 4) & 0xFu, 4);
  cfg->y_reload = (int)((command >> 2) & 1u);
  cfg->mu_shift_cma = mu & 0x1Fu;
  cfg->mu_shift_rde = (mu >> 8) & 0x1Fu;
  cfg->mu_shift_dd = (mu >> 16) & 0x1Fu;
  cfg->guard_enable = (int)((control >> 5) & 1u);
  cfg->guard_threshold = guard & 0xFFFFu;
  cfg->guard_blocks = (guard >> 16) & 0xFFu;
  cfg->center_enable = (int)((control >> 6) & 1u);
}

void fd_ctrl_foe_cfg(const fd_ctrl_state_t *state, fd_foe_cfg_t *cfg) {
  uint32_t control = active_of(state, 0x204);
  cfg->freq_base = (int32_t)active_of(state, 0x200);
  cfg->track_enable = (int)(control & 1u);
  cfg->ki_shift = (control >> 8) & 0x1Fu;
  cfg->search_start = (int)(active_of(state, 0x210) & 1u);
  cfg->search_coarse = active_of(state, 0x208) & 0xFFFFFFu;
  cfg->search_fine = active_of(state, 0x20C) & 0xFFFFFFu;
  cfg->format = active_of(state, 0x244) & 3u;
}

void fd_ctrl_fs_cfg(const fd_ctrl_state_t *state, fd_fs_cfg_t *cfg) {
  uint32_t lock = active_of(state, 0x240);
  cfg->lock_hits = lock & 0xFu;
  cfg->unlock_misses = (lock >> 8) & 0xFu;
  cfg->threshold = (lock >> 16) & 0xFFu;
}

void fd_ctrl_frame_cfg(const fd_ctrl_state_t *state, fd_frame_cfg_t *cfg) {
  uint32_t format = active_of(state, 0x244);
  uint32_t cpr = active_of(state, 0x250);
  uint32_t demap = active_of(state, 0x254);
  cfg->format = format & 3u;
  cfg->spacing = (format >> 8) & 0xFFu;
  cfg->blind = (int)((format >> 16) & 1u);
  cfg->seed_x = active_of(state, 0x248) & 0x7FFFu;
  cfg->seed_y = active_of(state, 0x24C) & 0x7FFFu;
  cfg->avg_m = cpr & 3u;
  cfg->window_n = (cpr >> 4) & 0xFu;
  cfg->ml_stages = (cpr >> 8) & 3u;
  cfg->bps_16 = (int)((cpr >> 12) & 1u);
  cfg->triangular = (int)((cpr >> 13) & 1u);
  cfg->noise_shift = demap & 0xFu;
  cfg->llr_shift = (demap >> 4) & 0xFu;
}

/* Acquisition sequencer --------------------------------------------------- */

#define ACQ_BLOCKS_MAX 0xFFFFFFu

uint32_t fd_ctrl_acq_status(const fd_ctrl_state_t *state) {
  uint32_t blocks = state->acq_blocks > ACQ_BLOCKS_MAX ? ACQ_BLOCKS_MAX : state->acq_blocks;
  return (uint32_t)state->acq_step | (blocks << 8);
}

uint32_t fd_ctrl_acq_restarts(const fd_ctrl_state_t *state) {
  return (state->acq_timeouts & 0xFFFFu) | ((state->acq_los_restarts & 0xFFFFu) << 16);
}

static uint32_t acq_limit(const fd_ctrl_state_t *state, int step) {
  static const uint32_t offsets[] = {0, 0x0A0, 0x0A4, 0x0A8, 0x0AC, 0x0B0, 0x0B4, 0x0B8, 0x0BC};
  if (step <= FD_ACQ_OFF || step >= FD_ACQ_DD) return 0;
  return state->shadow[fd_reg_index(offsets[step])] & ACQ_BLOCKS_MAX;
}

/* Shadow field write of the sequencer, which wins over an APB write of the same edge */
static void acq_field(fd_ctrl_state_t *state, uint32_t offset, uint32_t mask, uint32_t value) {
  int index = fd_reg_index(offset);
  state->shadow[index] = fd_ctrl_clamp(offset, (state->shadow[index] & ~mask) | (value & mask));
}

static void acq_request(fd_ctrl_state_t *state) {
  state->status |= 2u;
  state->acq_requested = 1;
  state->acq_copied = 0;
  state->acq_finished = 0;
}

/* The step changes at the end of a cycle, and its fields are written at the end of the next,
 * its entry cycle, which is the first cycle that shows it */
static void acq_enter(fd_ctrl_state_t *state, int step) {
  state->acq_step = step;
  state->acq_blocks = 0;
  state->acq_timeout_blocks = 0;
  state->acq_requested = 0;
  state->acq_copied = 0;
  state->acq_finished = 1;
  state->acq_scan_started = 0;
  state->acq_scan_own = 0;
  state->acq_scan_serving = 0;
  state->acq_scan_reported = 0;
  state->acq_search_started = 0;
  state->acq_search_seen = 0;
  state->acq_correcting = 0;
  state->acq_done_pending = 0;
  state->acq_entered = 1;
}

static void acq_entry_writes(fd_ctrl_state_t *state) {
  state->acq_entered = 0;
  switch (state->acq_step) {
    case FD_ACQ_SCAN:
      acq_field(state, 0x148, 0x1u, 0x1u);
      acq_field(state, 0x180, 0x1u, 0x0u);
      acq_field(state, 0x204, 0x1u, 0x0u);
      acq_request(state);
      break;
    case FD_ACQ_TIMING:
      acq_field(state, 0x180, 0x3u, 0x1u);
      acq_field(state, 0x1C0, 0x10u, 0x10u);
      acq_field(state, 0x1CC, 0x1u, 0x1u);
      acq_request(state);
      break;
    case FD_ACQ_CMA:
      acq_field(state, 0x1C0, 0x13u, 0x0u);
      acq_request(state);
      break;
    case FD_ACQ_SEARCH:
      acq_field(state, 0x204, 0x1u, 0x0u);
      acq_field(state, 0x210, 0x1u, 0x1u);
      acq_request(state);
      break;
    case FD_ACQ_PILOT:
      acq_field(state, 0x204, 0x1u, 0x1u);
      acq_request(state);
      break;
    case FD_ACQ_RDE:
      acq_field(state, 0x1C0, 0x3u, 0x1u);
      acq_request(state);
      break;
    case FD_ACQ_DD:
      acq_field(state, 0x1C0, 0x3u, 0x2u);
      acq_field(state, 0x180, 0x2u, 0x2u);
      acq_request(state);
      state->acq_done_pending = 1;
      break;
    default: break;
  }
}

/* The first commit that serves the scan flag after the step's own result was seen applies it */
static void acq_scan_serve(fd_ctrl_state_t *state, int scan) {
  state->acq_scan_serving = scan && state->acq_scan_own;
  if (state->acq_scan_serving) state->acq_scan_own = 0;
}

void fd_ctrl_acq_copy(fd_ctrl_state_t *state, int scan) {
  state->status &= ~2u;
  acq_scan_serve(state, scan);
  if (state->acq_requested) {
    state->acq_requested = 0;
    state->acq_copied = 1;
  }
}

void fd_ctrl_acq_commit_done(fd_ctrl_state_t *state) {
  state->acq_scan_serving = 0;
  if (!state->acq_copied) return;
  state->acq_copied = 0;
  state->acq_finished = 1;
  if (state->acq_step == FD_ACQ_FRAME) state->acq_correcting = 0;
  if (state->acq_done_pending) {
    state->acq_done_pending = 0;
    state->irq_status |= 1u << FD_IRQ_ACQ_DONE;
  }
}

/* FRAME: one correction per header report while unlocked */
static void acq_correct(fd_ctrl_state_t *state, const fd_acq_inputs_t *in) {
  if (!in->header_found || in->frame_lock || state->acq_correcting) return;
  if (in->swap) {
    acq_field(state, 0x1CC, 0x2u, 0x2u);
  } else if (in->lane_distance != 0 && in->lane_distance >= -7 && in->lane_distance <= 7) {
    acq_field(state, 0x1CC, 0xF0u, ((uint32_t)in->lane_distance & 0xFu) << 4);
  } else {
    return;
  }
  acq_request(state);
  state->acq_correcting = 1;
}

void fd_ctrl_acq_cycle(fd_ctrl_state_t *state, const fd_acq_inputs_t *in) {
  int step = state->acq_step;
  uint32_t limit = acq_limit(state, step);
  int leave = 0;
  int waiting;

  if (step == FD_ACQ_OFF) return;
  /* Held until the end of the write that releases HOLD or the soft reset */
  if (state->acq_release) {
    state->acq_entered = 0;
    state->acq_release = 0;
    return;
  }
  if (state->shadow[fd_reg_index(0x008)] & 1u) {
    if (step != FD_ACQ_DETECT || state->acq_blocks != 0 || state->acq_timeout_blocks != 0)
      acq_enter(state, FD_ACQ_DETECT);
    return;
  }
  if (in->los_set && step > FD_ACQ_DETECT) {
    state->acq_los_restarts = (state->acq_los_restarts + 1u) & 0xFFFFu;
    acq_enter(state, FD_ACQ_DETECT);
    return;
  }
  if (state->acq_entered) acq_entry_writes(state);

  /* The step waits for a commit of its own from its entry write, or a FRAME correction, to the
   * cycle in which that commit ends, and SCAN from the cycle after its own scan_done on */
  waiting = !state->acq_finished || (step == FD_ACQ_SCAN && state->acq_scan_reported);

  switch (step) {
    case FD_ACQ_DETECT: leave = !in->los; break;
    case FD_ACQ_SCAN:
      leave = in->commit_done && state->acq_scan_serving && state->acq_finished;
      break;
    case FD_ACQ_SEARCH: leave = state->acq_search_seen && state->acq_finished; break;
    case FD_ACQ_FRAME: leave = in->frame_lock && state->acq_finished; break;
    case FD_ACQ_TIMING:
    case FD_ACQ_CMA:
    case FD_ACQ_PILOT:
    case FD_ACQ_RDE: leave = state->acq_blocks >= limit && state->acq_finished; break;
    default: break;
  }
  if (leave) {
    acq_enter(state, step + 1);
    return;
  }

  /* Timeout of a step that waits for an event */
  if ((step == FD_ACQ_DETECT || step == FD_ACQ_SCAN || step == FD_ACQ_SEARCH ||
       step == FD_ACQ_FRAME) &&
      limit != 0 && !waiting && state->acq_timeout_blocks == limit) {
    state->acq_timeouts = (state->acq_timeouts + 1u) & 0xFFFFu;
    state->irq_status |= 1u << FD_IRQ_ACQ_TIMEOUT;
    acq_enter(state, FD_ACQ_DETECT);
    return;
  }

  /* A result seen before the step's own start report, or with it, belongs to an earlier run */
  if (step == FD_ACQ_SCAN && in->scan_done && state->acq_scan_started) {
    state->acq_scan_own = 1;
    state->acq_scan_reported = 1;
  }
  if (step == FD_ACQ_SCAN && in->scan_started) state->acq_scan_started = 1;
  if (step == FD_ACQ_SEARCH && in->search_done && state->acq_search_started)
    state->acq_search_seen = 1;
  if (step == FD_ACQ_SEARCH && in->search_started) state->acq_search_started = 1;
  if (step == FD_ACQ_FRAME) acq_correct(state, in);
  if (in->block && state->acq_blocks < 0xFFFFFFFFu) state->acq_blocks++;
  if (in->block && !waiting && state->acq_timeout_blocks < ACQ_BLOCKS_MAX) state->acq_timeout_blocks++;
}

/* Control cycle by cycle ---------------------------------------------------- */

int fd_ctrl_write_error(uint32_t address) {
  int index = fd_reg_index(address);
  return index < 0 || fd_reg_table[index].access == FD_ACCESS_RO;
}

void fd_ctrl_write_hold(fd_ctrl_state_t *state, uint32_t address, uint32_t data, uint32_t strobe) {
  int index = fd_reg_index(address);
  /* A monitor write acts at the end of its access cycle, at the monitor's edge of that cycle.
   * The testbench steps that edge in the same time slot as control's cycle, so the write goes to
   * the monitor now, when the testbench reports it, and control never holds it. */
  /* The soft reset bit reaches the monitor's edge of the same cycle for the same reason. Control
   * passes the write on again when it acts, which changes nothing then. */
  if (index >= 0 && fd_reg_table[index].offset == 0x008u && (strobe & 1u))
    fd_pm_write(0x008u, data, 0xFFu, 0);
  if (index >= 0 && fd_reg_table[index].offset >= 0x400u) {
    (void)fd_ctrl_write(state, address, data, strobe);
    return;
  }
  if (state->write_held) fd_model_error("ctrl: two APB writes wait for one cycle");
  state->write_held = 1;
  state->write_address = address;
  state->write_data = data;
  state->write_strobe = strobe;
}

/* Whether SOFT_RESET is set at the end of the cycle, after its APB write */
static int soft_reset_next(const fd_ctrl_state_t *state) {
  if (state->write_held && (state->write_address & 0xFFCu) == 0x008u && (state->write_strobe & 1u))
    return (int)(state->write_data & 1u);
  return (int)(state->shadow[fd_reg_index(0x008)] & 1u);
}

static int commit_busy(const fd_ctrl_state_t *state) {
  return state->commit_state != FD_COMMIT_IDLE && state->commit_state != FD_COMMIT_HOLD;
}

/* Copy cycle of a commit: every shadow for COMMIT.GO or COMMIT_PENDING, none for the automatic
 * commit or one that control starts for its request flags alone */
static void commit_start(fd_ctrl_state_t *state, int automatic, int shadows,
                         fd_ctrl_outputs_t *out) {
  int i;
  out->copy = 1;
  out->automatic = automatic;
  out->shadows = shadows;
  if (shadows) {
    for (i = 0; i < FD_CTRL_REGS; i++) {
      if (!fd_reg_table[i].shadowed) continue;
      state->active[i] = state->shadow[i];
      state->shadow[i] &= ~fd_reg_table[i].one_shot;
    }
    state->status &= ~2u;
    if (state->acq_requested) {
      state->acq_requested = 0;
      state->acq_copied = 1;
    }
  }
  acq_scan_serve(state, state->scan_pending);
  state->commit_state = FD_COMMIT_PREPARE;
  state->commit_count = 0;
}

void fd_ctrl_cycle(fd_ctrl_state_t *state, const fd_ctrl_inputs_t *in, fd_ctrl_outputs_t *out) {
  fd_acq_inputs_t acq;
  int go = 0;
  int reload = 0;
  int scan = 0;
  int soft_reset_write;
  uint32_t bank_wait = (uint32_t)fd_lanes + 4u;

  memset(out, 0, sizeof(*out));
  if (state->write_held && (state->write_address & 0xFFCu) == 0x00Cu &&
      (state->write_data & 1u) && (state->write_strobe & 1u))
    go = 1;

  /* Commit sequencer, from the state at the start of the cycle. The compensator's bank is
   * ready again LANES + 3 cycles after the prepare pulse, so PREPARE ends LANES + 4 cycles after
   * it, and the front end marks the first block accepted after the cycle of ctrl_fe_commit. A
   * commit due in the cycle of the write that sets SOFT_RESET does not start, and its request
   * stays pending. */
  soft_reset_write = soft_reset_next(state) && !(state->shadow[fd_reg_index(0x008)] & 1u);
  switch (state->commit_state) {
    case FD_COMMIT_START:
      if (soft_reset_write) break;
      if (state->commit_count == 7) {
        reload = state->reload_pending;
        scan = state->scan_pending;
        commit_start(state, 1, 0, out);
      } else {
        state->commit_count++;
      }
      break;
    case FD_COMMIT_IDLE:
      if (!soft_reset_write &&
          (go || (state->status & 2u) || state->reload_pending || state->scan_pending)) {
        reload = state->reload_pending;
        scan = state->scan_pending;
        commit_start(state, 0, go || (state->status & 2u), out);
      }
      break;
    case FD_COMMIT_PREPARE:
      if (state->commit_count == bank_wait) {
        state->commit_state = FD_COMMIT_ARMED;
        state->commit_count = 0;
      } else {
        state->commit_count++;
      }
      break;
    case FD_COMMIT_ARMED:
      if (state->commit_count >= 1 && in->accepted) {
        out->marked = 1;
        state->commit_state = FD_COMMIT_MARKED;
      }
      state->commit_count++;
      break;
    case FD_COMMIT_MARKED:
      if (in->commit_done) out->done = 1;
      break;
    default: break;
  }

  /* The APB write of the cycle, after the copy */
  if (state->write_held) {
    int soft_before = (int)(state->shadow[fd_reg_index(0x008)] & 1u);
    int soft_after;
    state->write_held = 0;
    if (go && !out->shadows) state->status |= 2u;
    (void)fd_ctrl_write(state, state->write_address, state->write_data, state->write_strobe);
    soft_after = (int)(state->shadow[fd_reg_index(0x008)] & 1u);
    if (soft_after && !soft_before) state->commit_state = FD_COMMIT_HOLD;
    if (!soft_after && soft_before) {
      state->commit_state = FD_COMMIT_START;
      state->commit_count = 0;
    }
  }
  if (state->commit_state == FD_COMMIT_HOLD) {
    out->marked = 0;
    out->done = 0;
  }

  /* Request flags served by a commit that started in this cycle */
  if (out->copy) {
    if (reload) serve_reload(state);
    if (scan) serve_scan(state);
  }

  /* Unit status seen in this cycle */
  if (in->scan_done) {
    state->irq_status |= 1u << FD_IRQ_CDC_SCAN_DONE;
    fd_ctrl_scan_done(state, in->scan_beta);
  }
  if (in->search_busy && !(state->shadow[fd_reg_index(0x008)] & 1u)) state->search_busy = 1;
  if (in->search_done) {
    state->irq_status |= 1u << FD_IRQ_FOE_SEARCH_DONE;
    fd_ctrl_search_done(state, in->freq);
  }
  if (in->same_header) fd_ctrl_same_header(state);
  if (in->block) state->fe_power = in->power;
  if (in->locked_event) state->irq_status |= 1u << FD_IRQ_FRAME_LOCK;
  if (in->unlocked_event) state->irq_status |= 1u << FD_IRQ_FRAME_UNLOCK;
  if (in->slip_x || in->slip_y) {
    uint32_t x = (state->slip_count + (uint32_t)(in->slip_x != 0)) & 0xFFFFu;
    uint32_t y = ((state->slip_count >> 16) + (uint32_t)(in->slip_y != 0)) & 0xFFFFu;
    state->slip_count = (y << 16) | x;
    state->irq_status |= 1u << FD_IRQ_CPR_SLIP;
  }

  /* Acquisition sequencer, whose writes come last */
  memset(&acq, 0, sizeof(acq));
  acq.block = in->block;
  acq.los = in->los;
  acq.los_set = in->los_set;
  acq.commit_done = out->done;
  acq.frame_lock = in->frame_lock;
  acq.header_found = in->header_found;
  acq.swap = in->swap;
  acq.lane_distance = in->lane_distance;
  acq.scan_started = in->scan_started;
  acq.scan_done = in->scan_done;
  acq.search_started = in->search_started;
  acq.search_done = in->search_done;
  fd_ctrl_acq_cycle(state, &acq);

  /* End of a commit */
  if (out->done) {
    fd_ctrl_commit_done(state);
    fd_ctrl_acq_commit_done(state);
    state->irq_status |= 1u << FD_IRQ_COMMIT_DONE;
    state->commit_state = FD_COMMIT_IDLE;
  }

  state->status = (state->status & ~9u) | (commit_busy(state) ? 1u : 0u) | (in->frame_lock ? 8u : 0u);
}
