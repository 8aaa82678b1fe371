/* Fulton-DSP slice register map */
#ifndef FD_REGS_H
#define FD_REGS_H

/* Offsets */
#define FD_ID_OFFSET                   0x000u
#define FD_LANES_OFFSET                0x004u
#define FD_CONTROL_OFFSET              0x008u
#define FD_COMMIT_OFFSET               0x00Cu
#define FD_STATUS_OFFSET               0x040u
#define FD_IRQ_STATUS_OFFSET           0x044u
#define FD_IRQ_ENABLE_OFFSET           0x048u
#define FD_LOS_THRESHOLD_OFFSET        0x04Cu
#define FD_LOS_COUNT_OFFSET            0x050u
#define FD_ACQ_CONTROL_OFFSET          0x080u
#define FD_ACQ_STATUS_OFFSET           0x084u
#define FD_ACQ_RESTARTS_OFFSET         0x088u
#define FD_ACQ_LIMIT_DETECT_OFFSET     0x0A0u
#define FD_ACQ_LIMIT_SCAN_OFFSET       0x0A4u
#define FD_ACQ_LIMIT_TIMING_OFFSET     0x0A8u
#define FD_ACQ_LIMIT_CMA_OFFSET        0x0ACu
#define FD_ACQ_LIMIT_SEARCH_OFFSET     0x0B0u
#define FD_ACQ_LIMIT_FRAME_OFFSET      0x0B4u
#define FD_ACQ_LIMIT_PILOT_OFFSET      0x0B8u
#define FD_ACQ_LIMIT_RDE_OFFSET        0x0BCu
#define FD_FE_CONTROL_OFFSET           0x100u
#define FD_FE_SKEW_INT_OFFSET          0x104u
#define FD_FE_SKEW_FRAC_OFFSET         0x108u
#define FD_FE_POWER_TARGET_OFFSET      0x10Cu
#define FD_CDC_BETA_OFFSET             0x140u
#define FD_CDC_SCAN_BLOCKS_OFFSET      0x144u
#define FD_CDC_COMMAND_OFFSET          0x148u
#define FD_CDC_SCAN_MIN_OFFSET         0x14Cu
#define FD_CDC_SCAN_MAX_OFFSET         0x150u
#define FD_CDC_SCAN_COARSE_OFFSET      0x154u
#define FD_CDC_SCAN_FINE_OFFSET        0x158u
#define FD_TR_CONTROL_OFFSET           0x180u
#define FD_TR_GAIN_OFFSET              0x184u
#define FD_EQ_CONTROL_OFFSET           0x1C0u
#define FD_EQ_MU_OFFSET                0x1C4u
#define FD_EQ_GUARD_OFFSET             0x1C8u
#define FD_EQ_COMMAND_OFFSET           0x1CCu
#define FD_FOE_FREQ_BASE_OFFSET        0x200u
#define FD_FOE_CONTROL_OFFSET          0x204u
#define FD_FOE_SEARCH_COARSE_OFFSET    0x208u
#define FD_FOE_SEARCH_FINE_OFFSET      0x20Cu
#define FD_FOE_COMMAND_OFFSET          0x210u
#define FD_FS_LOCK_OFFSET              0x240u
#define FD_FRAME_FORMAT_OFFSET         0x244u
#define FD_FRAME_SEED_X_OFFSET         0x248u
#define FD_FRAME_SEED_Y_OFFSET         0x24Cu
#define FD_FRAME_CPR_OFFSET            0x250u
#define FD_FRAME_DEMAP_OFFSET          0x254u
#define FD_FE_POWER_OFFSET             0x300u
#define FD_CDC_STATUS_OFFSET           0x304u
#define FD_CDC_SCAN_BETA_OFFSET        0x308u
#define FD_TR_CLOCK_OFFSET_OFFSET      0x30Cu
#define FD_TR_OVERFLOW_COUNT_OFFSET    0x310u
#define FD_EQ_CENTROID_OFFSET          0x314u
#define FD_EQ_SINGULARITY_COUNT_OFFSET 0x318u
#define FD_FOE_FREQ_OFFSET             0x31Cu
#define FD_FS_STATUS_OFFSET            0x320u
#define FD_CPR_SLIP_COUNT_OFFSET       0x324u
#define FD_PM_CONTROL_OFFSET           0x400u
#define FD_PM_SLIP_COUNT_OFFSET        0x404u
#define FD_PM_FOE_FREQ_OFFSET          0x408u
#define FD_PM_FOE_INTEGRATOR_OFFSET    0x40Cu
#define FD_PM_CDC_BETA_OFFSET          0x410u
#define FD_PM_CDC_SCAN_BETA_OFFSET     0x414u
#define FD_PM_PILOTS_X_OFFSET          0x420u
#define FD_PM_DECISION_ERRORS_X_OFFSET 0x424u
#define FD_PM_SIGNAL_X_LO_OFFSET       0x428u
#define FD_PM_SIGNAL_X_HI_OFFSET       0x42Cu
#define FD_PM_ERROR_X_LO_OFFSET        0x430u
#define FD_PM_ERROR_X_HI_OFFSET        0x434u
#define FD_PM_PILOTS_Y_OFFSET          0x440u
#define FD_PM_DECISION_ERRORS_Y_OFFSET 0x444u
#define FD_PM_SIGNAL_Y_LO_OFFSET       0x448u
#define FD_PM_SIGNAL_Y_HI_OFFSET       0x44Cu
#define FD_PM_ERROR_Y_LO_OFFSET        0x450u
#define FD_PM_ERROR_Y_HI_OFFSET        0x454u
#define FD_CAPTURE_CONTROL_OFFSET      0x480u
#define FD_CAPTURE_STATUS_OFFSET       0x484u
#define FD_CAPTURE_FIRST_OFFSET        0x488u
#define FD_CAPTURE_INDEX_OFFSET        0x48Cu
#define FD_CAPTURE_DATA_OFFSET         0x490u

/* Reset values. LANES resets to the build's LANES. */
#define FD_ID_RESET                    0x46440100u
#define FD_CONTROL_RESET               0x00000000u
#define FD_COMMIT_RESET                0x00000000u
#define FD_STATUS_RESET                0x00000105u
#define FD_IRQ_STATUS_RESET            0x00000000u
#define FD_IRQ_ENABLE_RESET            0x00000000u
#define FD_LOS_THRESHOLD_RESET         0x00000040u
#define FD_LOS_COUNT_RESET             0x00000040u
#define FD_ACQ_CONTROL_RESET           0x00000000u
#define FD_ACQ_STATUS_RESET            0x00000001u
#define FD_ACQ_RESTARTS_RESET          0x00000000u
#define FD_ACQ_LIMIT_DETECT_RESET      0x00000000u
#define FD_ACQ_LIMIT_SCAN_RESET        0x00001000u
/* Sequencer limits that scale with the build */
#define FD_SEARCH_BLOCKS(lanes)              (128u / (lanes) + 134u * 512u / (lanes) + 64u)
#define FD_ACQ_LIMIT_TIMING_RESET(lanes)     (0x10000u / (lanes))
#define FD_ACQ_LIMIT_CMA_RESET(lanes)        (0x40000u / (lanes))
#define FD_ACQ_LIMIT_SEARCH_RESET(lanes)     (2u * FD_SEARCH_BLOCKS(lanes))
#define FD_ACQ_LIMIT_FRAME_RESET(lanes)      (8u * 16384u / (lanes))
#define FD_ACQ_LIMIT_PILOT_RESET(lanes)      (16384u / (lanes))
#define FD_ACQ_LIMIT_RDE_RESET(lanes)        (0x10000u / (lanes))
#define FD_FE_CONTROL_RESET            0x00088807u
#define FD_FE_SKEW_INT_RESET           0x00000000u
#define FD_FE_SKEW_FRAC_RESET          0x00000000u
#define FD_FE_POWER_TARGET_RESET       0x00040000u
#define FD_CDC_BETA_RESET              0x00000000u
#define FD_CDC_SCAN_BLOCKS_RESET       0x00000010u
#define FD_CDC_COMMAND_RESET           0x00000000u
/* The scan range resets scale with the FFT size, 4 * LANES */
#define FD_CDC_SCAN_MIN_RESET(lanes)    ((unsigned)(-(0x40000000 / (4 * (lanes)))))
#define FD_CDC_SCAN_MAX_RESET(lanes)    ((unsigned)(31 * (0x2000000 / (4 * (lanes)))))
#define FD_CDC_SCAN_COARSE_RESET(lanes) ((unsigned)(0x2000000 / (4 * (lanes))))
#define FD_CDC_SCAN_FINE_RESET(lanes)   ((unsigned)(0x400000 / (4 * (lanes))))
#define FD_TR_CONTROL_RESET            0x00000001u
#define FD_TR_GAIN_RESET               0x0C050803u
#define FD_EQ_CONTROL_RESET            0x00000060u
#define FD_EQ_MU_RESET                 0x000B0808u
#define FD_EQ_GUARD_RESET              0x00408000u
#define FD_EQ_COMMAND_RESET            0x00000000u
#define FD_FOE_FREQ_BASE_RESET         0x00000000u
#define FD_FOE_CONTROL_RESET           0x00000801u
#define FD_FOE_SEARCH_COARSE_RESET     0x00451EB5u
#define FD_FOE_SEARCH_FINE_RESET       0x0006E978u
#define FD_FOE_COMMAND_RESET           0x00000000u
#define FD_FS_LOCK_RESET               0x00400302u
#define FD_FRAME_FORMAT_RESET          0x00002000u
#define FD_FRAME_SEED_X_RESET          0x00006EDDu
#define FD_FRAME_SEED_Y_RESET          0x0000521Du
#define FD_FRAME_CPR_RESET             0x00000071u
#define FD_FRAME_DEMAP_RESET           0x00000044u
#define FD_FE_POWER_RESET              0x00000000u
#define FD_CDC_STATUS_RESET            0x00000000u
#define FD_CDC_SCAN_BETA_RESET         0x00000000u
#define FD_TR_CLOCK_OFFSET_RESET       0x00000000u
#define FD_TR_OVERFLOW_COUNT_RESET     0x00000000u
#define FD_EQ_CENTROID_RESET           0x00000000u
#define FD_EQ_SINGULARITY_COUNT_RESET  0x00000000u
#define FD_FOE_FREQ_RESET              0x00000000u
#define FD_FS_STATUS_RESET             0x00000000u
#define FD_CPR_SLIP_COUNT_RESET        0x00000000u
/* Every performance monitor register resets to 0 */
#define FD_PM_RESET                    0x00000000u

/* Fields, masks in place */
#define FD_ID_REVISION_SHIFT           0u
#define FD_ID_REVISION_MASK            0x000000FFu
#define FD_ID_RELEASE_SHIFT            8u
#define FD_ID_RELEASE_MASK             0x0000FF00u
#define FD_ID_NAME_SHIFT               16u
#define FD_ID_NAME_MASK                0xFFFF0000u

#define FD_LANES_LANES_SHIFT           0u
#define FD_LANES_LANES_MASK            0x0000FFFFu

#define FD_CONTROL_SOFT_RESET_SHIFT    0u
#define FD_CONTROL_SOFT_RESET_MASK     0x00000001u

#define FD_COMMIT_GO_SHIFT             0u
#define FD_COMMIT_GO_MASK              0x00000001u

#define FD_ACQ_CONTROL_HOLD_SHIFT      0u
#define FD_ACQ_CONTROL_HOLD_MASK       0x00000001u
#define FD_ACQ_STATUS_STEP_SHIFT       0u
#define FD_ACQ_STATUS_STEP_MASK        0x0000000Fu
#define FD_ACQ_STATUS_BLOCKS_SHIFT     8u
#define FD_ACQ_STATUS_BLOCKS_MASK      0xFFFFFF00u
#define FD_ACQ_RESTARTS_TIMEOUTS_SHIFT 0u
#define FD_ACQ_RESTARTS_TIMEOUTS_MASK  0x0000FFFFu
#define FD_ACQ_RESTARTS_LOS_SHIFT      16u
#define FD_ACQ_RESTARTS_LOS_MASK       0xFFFF0000u
#define FD_ACQ_LIMIT_SHIFT             0u
#define FD_ACQ_LIMIT_MASK              0x00FFFFFFu
#define FD_ACQ_STEP_OFF                0u
#define FD_ACQ_STEP_DETECT             1u
#define FD_ACQ_STEP_SCAN               2u
#define FD_ACQ_STEP_TIMING             3u
#define FD_ACQ_STEP_CMA                4u
#define FD_ACQ_STEP_SEARCH             5u
#define FD_ACQ_STEP_FRAME              6u
#define FD_ACQ_STEP_PILOT              7u
#define FD_ACQ_STEP_RDE                8u
#define FD_ACQ_STEP_DD                 9u

#define FD_STATUS_COMMIT_BUSY_SHIFT    0u
#define FD_STATUS_COMMIT_BUSY_MASK     0x00000001u
#define FD_STATUS_COMMIT_PENDING_SHIFT 1u
#define FD_STATUS_COMMIT_PENDING_MASK  0x00000002u
#define FD_STATUS_LOS_SHIFT            2u
#define FD_STATUS_LOS_MASK             0x00000004u
#define FD_STATUS_FRAME_LOCK_SHIFT     3u
#define FD_STATUS_FRAME_LOCK_MASK      0x00000008u
#define FD_STATUS_SOFT_RESET_SHIFT     4u
#define FD_STATUS_SOFT_RESET_MASK      0x00000010u
#define FD_STATUS_RELOAD_PENDING_SHIFT 5u
#define FD_STATUS_RELOAD_PENDING_MASK  0x00000020u
#define FD_STATUS_SEARCH_BUSY_SHIFT    6u
#define FD_STATUS_SEARCH_BUSY_MASK     0x00000040u
#define FD_STATUS_SCAN_PENDING_SHIFT   7u
#define FD_STATUS_SCAN_PENDING_MASK    0x00000080u
#define FD_STATUS_ACQ_STEP_SHIFT       8u
#define FD_STATUS_ACQ_STEP_MASK        0x00000F00u

/* IRQ_STATUS and IRQ_ENABLE */
#define FD_IRQ_LOS_SET_SHIFT           0u
#define FD_IRQ_LOS_SET_MASK            0x00000001u
#define FD_IRQ_LOS_CLEAR_SHIFT         1u
#define FD_IRQ_LOS_CLEAR_MASK          0x00000002u
#define FD_IRQ_FRAME_LOCK_SHIFT        2u
#define FD_IRQ_FRAME_LOCK_MASK         0x00000004u
#define FD_IRQ_FRAME_UNLOCK_SHIFT      3u
#define FD_IRQ_FRAME_UNLOCK_MASK       0x00000008u
#define FD_IRQ_TR_OVERFLOW_SHIFT       4u
#define FD_IRQ_TR_OVERFLOW_MASK        0x00000010u
#define FD_IRQ_EQ_SINGULARITY_SHIFT    5u
#define FD_IRQ_EQ_SINGULARITY_MASK     0x00000020u
#define FD_IRQ_COMMIT_DONE_SHIFT       6u
#define FD_IRQ_COMMIT_DONE_MASK        0x00000040u
#define FD_IRQ_CPR_SLIP_SHIFT          7u
#define FD_IRQ_CPR_SLIP_MASK           0x00000080u
#define FD_IRQ_CDC_SCAN_DONE_SHIFT     8u
#define FD_IRQ_CDC_SCAN_DONE_MASK      0x00000100u
#define FD_IRQ_FOE_SEARCH_DONE_SHIFT   9u
#define FD_IRQ_FOE_SEARCH_DONE_MASK    0x00000200u
#define FD_IRQ_ACQ_DONE_SHIFT          10u
#define FD_IRQ_ACQ_DONE_MASK           0x00000400u
#define FD_IRQ_ACQ_TIMEOUT_SHIFT       11u
#define FD_IRQ_ACQ_TIMEOUT_MASK        0x00000800u
#define FD_IRQ_EQ_HEADER_SHIFT         12u
#define FD_IRQ_EQ_HEADER_MASK          0x00001000u
#define FD_IRQ_ALL_MASK                0x000013FFu

#define FD_LOS_THRESHOLD_SHIFT         0u
#define FD_LOS_THRESHOLD_MASK          0x0000FFFFu
#define FD_LOS_COUNT_SHIFT             0u
#define FD_LOS_COUNT_MASK              0x0000FFFFu

#define FD_FE_CONTROL_DC_ENABLE_SHIFT   0u
#define FD_FE_CONTROL_DC_ENABLE_MASK    0x00000001u
#define FD_FE_CONTROL_GAIN_ENABLE_SHIFT 1u
#define FD_FE_CONTROL_GAIN_ENABLE_MASK  0x00000002u
#define FD_FE_CONTROL_ORTH_ENABLE_SHIFT 2u
#define FD_FE_CONTROL_ORTH_ENABLE_MASK  0x00000004u
#define FD_FE_CONTROL_DC_SHIFT_SHIFT    8u
#define FD_FE_CONTROL_DC_SHIFT_MASK     0x00000F00u
#define FD_FE_CONTROL_GAIN_SHIFT_SHIFT  12u
#define FD_FE_CONTROL_GAIN_SHIFT_MASK   0x0000F000u
#define FD_FE_CONTROL_ORTH_SHIFT_SHIFT  16u
#define FD_FE_CONTROL_ORTH_SHIFT_MASK   0x000F0000u

/* Tributary t = 0 XI, 1 XQ, 2 YI, 3 YQ */
#define FD_FE_SKEW_INT_TRIB_SHIFT(t)    (8u * (t))
#define FD_FE_SKEW_INT_TRIB_MASK(t)     (0x00000007u << (8u * (t)))
#define FD_FE_SKEW_FRAC_TRIB_SHIFT(t)   (8u * (t))
#define FD_FE_SKEW_FRAC_TRIB_MASK(t)    (0x0000003Fu << (8u * (t)))
#define FD_FE_POWER_TARGET_SHIFT        0u
#define FD_FE_POWER_TARGET_MASK         0x00FFFFFFu

#define FD_CDC_BETA_SHIFT               0u
#define FD_CDC_BETA_MASK                0xFFFFFFFFu
#define FD_CDC_SCAN_BLOCKS_SHIFT        0u
#define FD_CDC_SCAN_BLOCKS_MASK         0x0000FFFFu
#define FD_CDC_COMMAND_SCAN_START_SHIFT 0u
#define FD_CDC_COMMAND_SCAN_START_MASK  0x00000001u
#define FD_CDC_SCAN_MIN_SHIFT           0u
#define FD_CDC_SCAN_MIN_MASK            0xFFFFFFFFu
#define FD_CDC_SCAN_MAX_SHIFT           0u
#define FD_CDC_SCAN_MAX_MASK            0xFFFFFFFFu
#define FD_CDC_SCAN_COARSE_SHIFT        0u
#define FD_CDC_SCAN_COARSE_MASK         0x00FFFFFFu
#define FD_CDC_SCAN_FINE_SHIFT          0u
#define FD_CDC_SCAN_FINE_MASK           0x00FFFFFFu

#define FD_TR_CONTROL_LOOP_ENABLE_SHIFT     0u
#define FD_TR_CONTROL_LOOP_ENABLE_MASK      0x00000001u
#define FD_TR_CONTROL_TRACK_SHIFT           1u
#define FD_TR_CONTROL_TRACK_MASK            0x00000002u
#define FD_TR_CONTROL_CENTROID_ENABLE_SHIFT 2u
#define FD_TR_CONTROL_CENTROID_ENABLE_MASK  0x00000004u
#define FD_TR_GAIN_KP_SHIFT_ACQ_SHIFT       0u
#define FD_TR_GAIN_KP_SHIFT_ACQ_MASK        0x0000001Fu
#define FD_TR_GAIN_KI_SHIFT_ACQ_SHIFT       8u
#define FD_TR_GAIN_KI_SHIFT_ACQ_MASK        0x00001F00u
#define FD_TR_GAIN_KP_SHIFT_TRK_SHIFT       16u
#define FD_TR_GAIN_KP_SHIFT_TRK_MASK        0x001F0000u
#define FD_TR_GAIN_KI_SHIFT_TRK_SHIFT       24u
#define FD_TR_GAIN_KI_SHIFT_TRK_MASK        0x1F000000u

#define FD_EQ_CONTROL_MODE_SHIFT            0u
#define FD_EQ_CONTROL_MODE_MASK             0x00000003u
#define FD_EQ_CONTROL_FREEZE_SHIFT          4u
#define FD_EQ_CONTROL_FREEZE_MASK           0x00000010u
#define FD_EQ_CONTROL_GUARD_ENABLE_SHIFT    5u
#define FD_EQ_CONTROL_GUARD_ENABLE_MASK     0x00000020u
#define FD_EQ_CONTROL_CENTER_ENABLE_SHIFT   6u
#define FD_EQ_CONTROL_CENTER_ENABLE_MASK    0x00000040u
#define FD_EQ_MODE_CMA                      0u
#define FD_EQ_MODE_RDE                      1u
#define FD_EQ_MODE_DD                       2u
#define FD_EQ_MU_MU_SHIFT_CMA_SHIFT         0u
#define FD_EQ_MU_MU_SHIFT_CMA_MASK          0x0000001Fu
#define FD_EQ_MU_MU_SHIFT_RDE_SHIFT         8u
#define FD_EQ_MU_MU_SHIFT_RDE_MASK          0x00001F00u
#define FD_EQ_MU_MU_SHIFT_DD_SHIFT          16u
#define FD_EQ_MU_MU_SHIFT_DD_MASK           0x001F0000u
#define FD_EQ_GUARD_THRESHOLD_SHIFT         0u
#define FD_EQ_GUARD_THRESHOLD_MASK          0x0000FFFFu
#define FD_EQ_GUARD_BLOCKS_SHIFT            16u
#define FD_EQ_GUARD_BLOCKS_MASK             0x00FF0000u
#define FD_EQ_COMMAND_TAP_INIT_SHIFT        0u
#define FD_EQ_COMMAND_TAP_INIT_MASK         0x00000001u
#define FD_EQ_COMMAND_ROW_EXCHANGE_SHIFT    1u
#define FD_EQ_COMMAND_ROW_EXCHANGE_MASK     0x00000002u
#define FD_EQ_COMMAND_Y_RELOAD_SHIFT        2u
#define FD_EQ_COMMAND_Y_RELOAD_MASK         0x00000004u
#define FD_EQ_COMMAND_Y_SHIFT_SHIFT         4u
#define FD_EQ_COMMAND_Y_SHIFT_MASK          0x000000F0u

#define FD_FOE_FREQ_BASE_SHIFT              0u
#define FD_FOE_FREQ_BASE_MASK               0xFFFFFFFFu
#define FD_FOE_CONTROL_TRACK_ENABLE_SHIFT   0u
#define FD_FOE_CONTROL_TRACK_ENABLE_MASK    0x00000001u
#define FD_FOE_CONTROL_KI_SHIFT_SHIFT       8u
#define FD_FOE_CONTROL_KI_SHIFT_MASK        0x00001F00u
#define FD_FOE_SEARCH_COARSE_SHIFT          0u
#define FD_FOE_SEARCH_COARSE_MASK           0x00FFFFFFu
#define FD_FOE_SEARCH_FINE_SHIFT            0u
#define FD_FOE_SEARCH_FINE_MASK             0x00FFFFFFu
#define FD_FOE_COMMAND_SEARCH_START_SHIFT   0u
#define FD_FOE_COMMAND_SEARCH_START_MASK    0x00000001u

#define FD_FS_LOCK_LOCK_HITS_SHIFT          0u
#define FD_FS_LOCK_LOCK_HITS_MASK           0x0000000Fu
#define FD_FS_LOCK_UNLOCK_MISSES_SHIFT      8u
#define FD_FS_LOCK_UNLOCK_MISSES_MASK       0x00000F00u
#define FD_FS_LOCK_THRESHOLD_SHIFT          16u
#define FD_FS_LOCK_THRESHOLD_MASK           0x00FF0000u

#define FD_FRAME_FORMAT_FORMAT_SHIFT        0u
#define FD_FRAME_FORMAT_FORMAT_MASK         0x00000003u
#define FD_FRAME_FORMAT_SPACING_SHIFT       8u
#define FD_FRAME_FORMAT_SPACING_MASK        0x0000FF00u
#define FD_FRAME_FORMAT_BLIND_SHIFT         16u
#define FD_FRAME_FORMAT_BLIND_MASK          0x00010000u
#define FD_FORMAT_QPSK                      0u
#define FD_FORMAT_16QAM                     1u
#define FD_FORMAT_64QAM                     2u
#define FD_FRAME_SEED_X_SHIFT               0u
#define FD_FRAME_SEED_X_MASK                0x00007FFFu
#define FD_FRAME_SEED_Y_SHIFT               0u
#define FD_FRAME_SEED_Y_MASK                0x00007FFFu
#define FD_FRAME_CPR_AVG_M_SHIFT            0u
#define FD_FRAME_CPR_AVG_M_MASK             0x00000003u
#define FD_FRAME_CPR_WINDOW_N_SHIFT         4u
#define FD_FRAME_CPR_WINDOW_N_MASK          0x000000F0u
#define FD_FRAME_CPR_ML_STAGES_SHIFT        8u
#define FD_FRAME_CPR_ML_STAGES_MASK         0x00000300u
#define FD_FRAME_CPR_BPS_16_SHIFT           12u
#define FD_FRAME_CPR_BPS_16_MASK            0x00001000u
#define FD_FRAME_CPR_TRIANGULAR_SHIFT       13u
#define FD_FRAME_CPR_TRIANGULAR_MASK        0x00002000u
#define FD_FRAME_DEMAP_NOISE_SHIFT_SHIFT    0u
#define FD_FRAME_DEMAP_NOISE_SHIFT_MASK     0x0000000Fu
#define FD_FRAME_DEMAP_LLR_SHIFT_SHIFT      4u
#define FD_FRAME_DEMAP_LLR_SHIFT_MASK       0x000000F0u

#define FD_FE_POWER_SHIFT                   0u
#define FD_FE_POWER_MASK                    0xFFFFFFFFu
#define FD_CDC_STATUS_BANK_READY_SHIFT      0u
#define FD_CDC_STATUS_BANK_READY_MASK       0x00000001u
#define FD_CDC_SCAN_BETA_SHIFT              0u
#define FD_CDC_SCAN_BETA_MASK               0xFFFFFFFFu
#define FD_TR_CLOCK_OFFSET_SHIFT            0u
#define FD_TR_CLOCK_OFFSET_MASK             0xFFFFFFFFu
#define FD_TR_OVERFLOW_COUNT_SHIFT          0u
#define FD_TR_OVERFLOW_COUNT_MASK           0x0000FFFFu
#define FD_EQ_CENTROID_SHIFT                0u
#define FD_EQ_CENTROID_MASK                 0xFFFFFFFFu
#define FD_EQ_SINGULARITY_COUNT_GUARD_SHIFT 0u
#define FD_EQ_SINGULARITY_COUNT_GUARD_MASK  0x0000FFFFu
#define FD_EQ_SINGULARITY_COUNT_HEADER_SHIFT 16u
#define FD_EQ_SINGULARITY_COUNT_HEADER_MASK 0xFFFF0000u
#define FD_FOE_FREQ_SHIFT                   0u
#define FD_FOE_FREQ_MASK                    0xFFFFFFFFu
#define FD_FS_STATUS_LOCK_SHIFT             0u
#define FD_FS_STATUS_LOCK_MASK              0x00000001u
#define FD_FS_STATUS_HEADER_FOUND_SHIFT     1u
#define FD_FS_STATUS_HEADER_FOUND_MASK      0x00000002u
#define FD_FS_STATUS_SWAP_SHIFT             2u
#define FD_FS_STATUS_SWAP_MASK              0x00000004u
#define FD_FS_STATUS_QUADRANT_X_SHIFT       4u
#define FD_FS_STATUS_QUADRANT_X_MASK        0x00000030u
#define FD_FS_STATUS_QUADRANT_Y_SHIFT       6u
#define FD_FS_STATUS_QUADRANT_Y_MASK        0x000000C0u
#define FD_FS_STATUS_LANE_DISTANCE_SHIFT    8u
#define FD_FS_STATUS_LANE_DISTANCE_MASK     0x0000FF00u
#define FD_CPR_SLIP_COUNT_X_SHIFT           0u
#define FD_CPR_SLIP_COUNT_X_MASK            0x0000FFFFu
#define FD_CPR_SLIP_COUNT_Y_SHIFT           16u
#define FD_CPR_SLIP_COUNT_Y_MASK            0xFFFF0000u

/* Performance monitor */
#define FD_PM_CONTROL_SNAPSHOT_SHIFT        0u
#define FD_PM_CONTROL_SNAPSHOT_MASK         0x00000001u
#define FD_PM_CONTROL_CLEAR_SHIFT           1u
#define FD_PM_CONTROL_CLEAR_MASK            0x00000002u
#define FD_PM_SLIP_COUNT_X_SHIFT            0u
#define FD_PM_SLIP_COUNT_X_MASK             0x0000FFFFu
#define FD_PM_SLIP_COUNT_Y_SHIFT            16u
#define FD_PM_SLIP_COUNT_Y_MASK             0xFFFF0000u
#define FD_PM_HI_SHIFT                      0u
#define FD_PM_HI_MASK                       0x0000FFFFu
#define FD_CAPTURE_CONTROL_TRIGGER_SHIFT    0u
#define FD_CAPTURE_CONTROL_TRIGGER_MASK     0x00000003u
#define FD_CAPTURE_TRIGGER_IMMEDIATE        0u
#define FD_CAPTURE_TRIGGER_FRAME_START      1u
#define FD_CAPTURE_TRIGGER_SLIP             2u
#define FD_CAPTURE_CONTROL_START_SHIFT      4u
#define FD_CAPTURE_CONTROL_START_MASK       0x00000010u
#define FD_CAPTURE_CONTROL_ABORT_SHIFT      5u
#define FD_CAPTURE_CONTROL_ABORT_MASK       0x00000020u
#define FD_CAPTURE_STATUS_BUSY_SHIFT        0u
#define FD_CAPTURE_STATUS_BUSY_MASK         0x00000001u
#define FD_CAPTURE_STATUS_RUNNING_SHIFT     1u
#define FD_CAPTURE_STATUS_RUNNING_MASK      0x00000002u
#define FD_CAPTURE_STATUS_DONE_SHIFT        2u
#define FD_CAPTURE_STATUS_DONE_MASK         0x00000004u
#define FD_CAPTURE_STATUS_ABORTED_SHIFT     3u
#define FD_CAPTURE_STATUS_ABORTED_MASK      0x00000008u
#define FD_CAPTURE_STATUS_MARKED_SHIFT      4u
#define FD_CAPTURE_STATUS_MARKED_MASK       0x00000010u
#define FD_CAPTURE_STATUS_COUNT_SHIFT       16u
#define FD_CAPTURE_STATUS_COUNT_MASK        0x1FFF0000u
#define FD_CAPTURE_FIRST_INDEX_SHIFT        0u
#define FD_CAPTURE_FIRST_INDEX_MASK         0x00003FFFu
#define FD_CAPTURE_FIRST_LOCK_SHIFT         16u
#define FD_CAPTURE_FIRST_LOCK_MASK          0x00010000u
#define FD_CAPTURE_INDEX_SHIFT              0u
#define FD_CAPTURE_INDEX_MASK               0x00001FFFu
#define FD_CAPTURE_DATA_RE_SHIFT            0u
#define FD_CAPTURE_DATA_RE_MASK             0x0000FFFFu
#define FD_CAPTURE_DATA_IM_SHIFT            16u
#define FD_CAPTURE_DATA_IM_MASK             0xFFFF0000u
/* Entries per polarization and the lanes of a block that a capture keeps */
#define FD_CAPTURE_ENTRIES                  4096u
#define FD_CAPTURE_LANES(lanes)             ((lanes) < 16u ? (lanes) : 16u)

#endif /* FD_REGS_H */
