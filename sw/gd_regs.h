#ifndef GD_REGS_H
#define GD_REGS_H

/* global registers */
#define GD_ID                   0x000u
#define GD_CONFIG               0x004u
#define GD_COMMIT               0x008u
#define GD_COMMIT_STATUS        0x00Cu
#define GD_CFR_THR1             0x010u
#define GD_CFR_THR2             0x014u
#define GD_CFR_WIN              0x018u
#define GD_CLIP_LEVEL           0x01Cu
#define GD_OBS_CTRL             0x020u
#define GD_OBS_SETTLE           0x024u
#define GD_OBS_CDELAY           0x028u
#define GD_SOLVE_CTRL           0x030u
#define GD_SOLVE_MIN_DRIVE      0x034u
#define GD_SOLVE_COEF_BOUND     0x038u
#define GD_GUARD_MARGIN         0x040u
#define GD_GUARD_PWR_LIMIT      0x044u
#define GD_GUARD_SAT_LIMIT      0x048u
#define GD_GUARD_CLIP_LIMIT     0x04Cu
#define GD_TEMP_GRID            0x050u
#define GD_TEMP_HYST            0x054u
#define GD_CFR_SHAPE            0x058u
#define GD_DMA_ADDR             0x060u
#define GD_DMA_LEN              0x064u
#define GD_DMA_CMD              0x068u
#define GD_DMA_STATUS           0x06Cu
#define GD_IRQ_STATUS           0x070u
#define GD_IRQ_ENABLE           0x074u
#define GD_IRQ_RAW              0x078u
#define GD_FAULT_LO             0x080u
#define GD_FAULT_HI             0x084u

/* pulse tables, k = 0..32 */
#define GD_PULSE_TAPS           33u
#define GD_PULSE1(k)            (0x400u + 4u * (unsigned)(k))
#define GD_PULSE2(k)            (0x500u + 4u * (unsigned)(k))

/* carriers, k = 0..3 */
#define GD_NUM_CARRIERS         4u
#define GD_CAR_CTRL(k)          (0x0A0u + 0x10u * (unsigned)(k))
#define GD_CAR_FREQ(k)          (0x0A4u + 0x10u * (unsigned)(k))
#define GD_CAR_WEIGHT(k)        (0x0A8u + 0x10u * (unsigned)(k))

/* shadow complex pulse tables, read only, k = 0..32 */
#define GD_CPULSE1(k)           (0x600u + 4u * (unsigned)(k))
#define GD_CPULSE2(k)           (0x700u + 4u * (unsigned)(k))

/* chain blocks */
#define GD_CH_BASE(c)           (0x1000u + 0x40u * (unsigned)(c))
#define GD_CH_CTRL(c)           (GD_CH_BASE(c) + 0x00u)
#define GD_CH_ENV(c)            (GD_CH_BASE(c) + 0x04u)
#define GD_CH_CMD(c)            (GD_CH_BASE(c) + 0x08u)
#define GD_CH_STATUS(c)         (GD_CH_BASE(c) + 0x0Cu)
#define GD_CH_ERR(c)            (GD_CH_BASE(c) + 0x10u)
#define GD_CH_CLIP(c)           (GD_CH_BASE(c) + 0x14u)
#define GD_CH_SAT(c)            (GD_CH_BASE(c) + 0x18u)
#define GD_CH_OVF(c)            (GD_CH_BASE(c) + 0x1Cu)
#define GD_CH_POWER(c)          (GD_CH_BASE(c) + 0x20u)
#define GD_CH_UPDATES(c)        (GD_CH_BASE(c) + 0x24u)
#define GD_CH_OBS(c)            (GD_CH_BASE(c) + 0x28u)
#define GD_CH_TEMP(c)           (GD_CH_BASE(c) + 0x2Cu)
#define GD_CH_TSTAT(c)          (GD_CH_BASE(c) + 0x30u)
#define GD_CH_CANCEL1(c)        (GD_CH_BASE(c) + 0x34u)
#define GD_CH_CANCEL2(c)        (GD_CH_BASE(c) + 0x38u)

/* reset values */
#define GD_ID_VALUE                 0x47440001u
#define GD_CFR_THR1_RESET           0x00007FFFu
#define GD_CFR_THR2_RESET           0x00007FFFu
#define GD_CFR_WIN_RESET            0x00000005u
#define GD_CLIP_LEVEL_RESET         0x00007FFFu
#define GD_OBS_CTRL_RESET           0x00041000u
#define GD_OBS_SETTLE_RESET         0x00000400u
#define GD_SOLVE_CTRL_RESET         0x02181001u
#define GD_SOLVE_MIN_DRIVE_RESET    0x00100000u
#define GD_SOLVE_COEF_BOUND_RESET   0x08000000u
#define GD_GUARD_MARGIN_RESET       0x00000060u
#define GD_GUARD_PWR_LIMIT_RESET    0xFFFFFFFFu
#define GD_GUARD_SAT_LIMIT_RESET    0x0000FFFFu
#define GD_GUARD_CLIP_LIMIT_RESET   0x0000FFFFu
#define GD_TEMP_GRID_RESET          0x00070EC0u
#define GD_TEMP_HYST_RESET          0x00000010u
#define GD_CAR_WEIGHT_RESET         0x80008000u
#define GD_CH_CTRL_RESET            0x00000001u
#define GD_CH_ENV_RESET             0x001F0100u
#define GD_CH_TEMP_RESET            0x00800800u

/* CONFIG */
#define GD_CONFIG_NUM_CHAINS_SHIFT  0
#define GD_CONFIG_NUM_CHAINS_MASK   0x000000FFu
#define GD_CONFIG_NUM_OBS_SHIFT     8
#define GD_CONFIG_NUM_OBS_MASK      0x00000300u

/* COMMIT and COMMIT_STATUS */
#define GD_COMMIT_GEN_SHIFT         0
#define GD_COMMIT_GEN_MASK          0x0000FFFFu
#define GD_COMMIT_STATUS_ACTIVE_GEN_SHIFT 0
#define GD_COMMIT_STATUS_ACTIVE_GEN_MASK  0x0000FFFFu
#define GD_COMMIT_STATUS_PENDING_SHIFT    16
#define GD_COMMIT_STATUS_PENDING_MASK     0x00010000u
#define GD_COMMIT_STATUS_PULSE_STALE_SHIFT 17
#define GD_COMMIT_STATUS_PULSE_STALE_MASK  0x00020000u

/* longest hold of a COMMIT write behind a pulse synthesis, in cycles */
#define GD_PULSE_SYNTH_CYCLES       272u

/* CFR thresholds and clip level, unsigned Q1.15 */
#define GD_CFR_THR_SHIFT            0
#define GD_CFR_THR_MASK             0x0000FFFFu
#define GD_CLIP_LEVEL_SHIFT         0
#define GD_CLIP_LEVEL_MASK          0x0000FFFFu

/* CFR_WIN, field value 3 is refused */
#define GD_CFR_WIN_STAGE1_SHIFT     0
#define GD_CFR_WIN_STAGE1_MASK      0x00000003u
#define GD_CFR_WIN_STAGE2_SHIFT     2
#define GD_CFR_WIN_STAGE2_MASK      0x0000000Cu
#define GD_CFR_WIN_1                0u
#define GD_CFR_WIN_3                1u
#define GD_CFR_WIN_5                2u

/* OBS_CTRL */
#define GD_OBS_CTRL_ENABLE_SHIFT    0
#define GD_OBS_CTRL_ENABLE_MASK     0x00000001u
#define GD_OBS_CTRL_SHARE_SHIFT     8
#define GD_OBS_CTRL_SHARE_MASK      0x00001F00u
#define GD_OBS_CTRL_OVR_LIMIT_SHIFT 16
#define GD_OBS_CTRL_OVR_LIMIT_MASK  0x000F0000u

/* OBS_SETTLE and OBS_CDELAY */
#define GD_OBS_SETTLE_SHIFT         0
#define GD_OBS_SETTLE_MASK          0x0000FFFFu
#define GD_OBS_CDELAY_SHIFT         0
#define GD_OBS_CDELAY_MASK          0x000000FFu

/* SOLVE_CTRL, MU 0 is refused */
#define GD_SOLVE_CTRL_MU_SHIFT      0
#define GD_SOLVE_CTRL_MU_MASK       0x00000003u
#define GD_SOLVE_CTRL_TIKH_SHIFT    8
#define GD_SOLVE_CTRL_TIKH_MASK     0x00001F00u
#define GD_SOLVE_CTRL_PIVOT_SHIFT   16
#define GD_SOLVE_CTRL_PIVOT_MASK    0x001F0000u
#define GD_SOLVE_CTRL_ACQ_SHIFT     24
#define GD_SOLVE_CTRL_ACQ_MASK      0x07000000u
#define GD_SOLVE_MU_HALF            1u
#define GD_SOLVE_MU_QUARTER         2u
#define GD_SOLVE_MU_EIGHTH          3u

/* guard limits */
#define GD_GUARD_MARGIN_SHIFT       0
#define GD_GUARD_MARGIN_MASK        0x000000FFu
#define GD_GUARD_FLOOR_SHIFT        8
#define GD_GUARD_FLOOR_MASK         0x00001F00u
#define GD_GUARD_SAT_LIMIT_SHIFT    0
#define GD_GUARD_SAT_LIMIT_MASK     0x0000FFFFu
#define GD_GUARD_CLIP_LIMIT_SHIFT   0
#define GD_GUARD_CLIP_LIMIT_MASK    0x0000FFFFu

/* TEMP_GRID, a step above 8 is refused; grid point k is BASE + (k << STEP) */
#define GD_TEMP_GRID_BASE_SHIFT     0
#define GD_TEMP_GRID_BASE_MASK      0x00000FFFu
#define GD_TEMP_GRID_STEP_SHIFT     16
#define GD_TEMP_GRID_STEP_MASK      0x000F0000u
#define GD_TEMP_STEP_MAX            8u

/* TEMP_HYST, 0 is taken as 1 */
#define GD_TEMP_HYST_SHIFT          0
#define GD_TEMP_HYST_MASK           0x00000FFFu

/* temperatures, signed, 1/8 degree C per LSB */
#define GD_TEMP_NONE                0x800u
#define GD_TEMP_POINTS              8u

/* DMA_ADDR and DMA_LEN */
#define GD_DMA_ADDR_SHIFT           4
#define GD_DMA_ADDR_MASK            0xFFFFFFF0u
#define GD_DMA_LEN_SHIFT            4
#define GD_DMA_LEN_MASK             0x00FFFFF0u

/* DMA_CMD */
#define GD_DMA_CMD_KIND_SHIFT       0
#define GD_DMA_CMD_KIND_MASK        0x00000007u
#define GD_DMA_CMD_CHAIN_SHIFT      8
#define GD_DMA_CMD_CHAIN_MASK       0x00003F00u
#define GD_DMA_CMD_INPUT_SHIFT      8
#define GD_DMA_CMD_INPUT_MASK       0x00000100u
#define GD_DMA_CMD_POINT_SHIFT      16
#define GD_DMA_CMD_POINT_MASK       0x00070000u
#define GD_DMA_KIND_IMAGE           1u
#define GD_DMA_KIND_CAPTURE         2u
#define GD_DMA_KIND_METRICS         3u
#define GD_DMA_KIND_TABLE_LOAD      4u
#define GD_DMA_KIND_TABLE_EXPORT    5u
#define GD_DMA_QUEUE_DEPTH          4u

/* DMA_STATUS, LEVEL leaves out the command being served, DONE holds at 255 */
#define GD_DMA_STATUS_LEVEL_SHIFT   0
#define GD_DMA_STATUS_LEVEL_MASK    0x00000007u
#define GD_DMA_STATUS_BUSY_SHIFT    8
#define GD_DMA_STATUS_BUSY_MASK     0x00000100u
#define GD_DMA_STATUS_ERROR_SHIFT   16
#define GD_DMA_STATUS_ERROR_MASK    0x00010000u
#define GD_DMA_STATUS_DONE_SHIFT    24
#define GD_DMA_STATUS_DONE_MASK     0xFF000000u

/* capture export, in 16-byte beats from DMA_ADDR */
#define GD_EXPORT_REF_BEAT          0u
#define GD_EXPORT_OBS_BEAT          4096u
#define GD_EXPORT_CLIP_BEAT         5120u
#define GD_EXPORT_TRAILER_BEAT      5152u
#define GD_EXPORT_BEATS             5153u
#define GD_EXPORT_BYTES             (16u * GD_EXPORT_BEATS)

/* export trailer, 32-bit word 0 */
#define GD_TRAILER_CHAIN_SHIFT      0
#define GD_TRAILER_CHAIN_MASK       0x0000003Fu
#define GD_TRAILER_BANK_GEN_SHIFT   8
#define GD_TRAILER_BANK_GEN_MASK    0x0000FF00u
#define GD_TRAILER_LIVE_A_SHIFT     16
#define GD_TRAILER_LIVE_A_MASK      0x00010000u
#define GD_TRAILER_LIVE_B_SHIFT     17
#define GD_TRAILER_LIVE_B_MASK      0x00020000u
#define GD_TRAILER_COMPLETE_SHIFT   24
#define GD_TRAILER_COMPLETE_MASK    0x01000000u

/* export trailer, 32-bit word 1 */
#define GD_TRAILER_ENV_LIMIT_SHIFT  0
#define GD_TRAILER_ENV_LIMIT_MASK   0x7FFFFFFFu

/* table export, in 16-byte beats from DMA_ADDR: beat 20 k + m holds coefficients 2 m and
   2 m + 1 of point k, the last beat the valid bits and the chain */
#define GD_TABLE_POINT_BEATS        20u
#define GD_TABLE_TRAILER_BEAT       160u
#define GD_TABLE_EXPORT_BEATS       161u
#define GD_TABLE_EXPORT_BYTES       (16u * GD_TABLE_EXPORT_BEATS)
#define GD_TABLE_POINT_VALID_SHIFT  0
#define GD_TABLE_POINT_VALID_MASK   0x000000FFu
#define GD_TABLE_CHAIN_SHIFT        8
#define GD_TABLE_CHAIN_MASK         0x00003F00u

/* IRQ_STATUS, IRQ_ENABLE and IRQ_RAW */
#define GD_IRQ_FAULT                0x00000001u
#define GD_IRQ_DMA_DONE             0x00000002u
#define GD_IRQ_DMA_ERROR            0x00000004u
#define GD_IRQ_ROLLBACK             0x00000008u
#define GD_IRQ_COMMIT               0x00000010u
#define GD_IRQ_SWAP                 0x00000020u
#define GD_IRQ_WITHHELD             0x00000040u
#define GD_IRQ_RENEWED              0x00000080u
#define GD_IRQ_TEMP_HOLD            0x00000100u
#define GD_IRQ_ALL                  0x000001FFu

/* pulse taps, signed Q1.15 */
#define GD_PULSE_SHIFT              0
#define GD_PULSE_MASK               0x0000FFFFu

/* CFR_SHAPE and carriers */
#define GD_CFR_SHAPE_EN             0x00000001u
#define GD_CAR_CTRL_ENABLE          0x00000001u
#define GD_CAR_CTRL_PROTO           0x00000010u
#define GD_CAR_FREQ_SHIFT           0
#define GD_CAR_FREQ_MASK            0x00FFFFFFu
#define GD_CAR_WEIGHT1_SHIFT        0
#define GD_CAR_WEIGHT1_MASK         0x0000FFFFu
#define GD_CAR_WEIGHT2_SHIFT        16
#define GD_CAR_WEIGHT2_MASK         0xFFFF0000u
#define GD_WEIGHT_ONE               0x8000u

/* complex taps, signed Q1.15 */
#define GD_CPULSE_RE_SHIFT          0
#define GD_CPULSE_RE_MASK           0x0000FFFFu
#define GD_CPULSE_IM_SHIFT          16
#define GD_CPULSE_IM_MASK           0xFFFF0000u

/* CH_CTRL */
#define GD_CH_CTRL_ENABLE           0x00000001u
#define GD_CH_CTRL_CFR_EN           0x00000002u
#define GD_CH_CTRL_DPD_EN           0x00000004u
#define GD_CH_CTRL_ADAPT_EN         0x00000008u
#define GD_CH_CTRL_TEMP_EN          0x00000010u

/* CH_ENV, offsets are signed -8..+8 and never 0 */
#define GD_CH_ENV_SHIFT_SHIFT       0
#define GD_CH_ENV_SHIFT_MASK        0x00000007u
#define GD_CH_ENV_NBR_A_SHIFT       8
#define GD_CH_ENV_NBR_A_MASK        0x00001F00u
#define GD_CH_ENV_NBR_B_SHIFT       16
#define GD_CH_ENV_NBR_B_MASK        0x001F0000u
#define GD_CH_ENV_NBR(ofs)          ((unsigned)(ofs) & 0x1Fu)

/* CH_CMD */
#define GD_CH_CMD_INIT              0x00000001u
#define GD_CH_CMD_ROLLBACK          0x00000002u
#define GD_CH_CMD_FORCE             0x00000004u
#define GD_CH_CMD_CLEAR_FAULT       0x00000008u
#define GD_CH_CMD_SAVE              0x00000010u
#define GD_CH_CMD_TEMP_CLEAR        0x00000020u
#define GD_CH_CMD_POINT_SHIFT       8
#define GD_CH_CMD_POINT_MASK        0x00000700u

/* CH_STATUS */
#define GD_CH_STATUS_DPD_LIVE       0x00000001u
#define GD_CH_STATUS_MUTED          0x00000002u
#define GD_CH_STATUS_FAULTED        0x00000004u
#define GD_CH_STATUS_PROBATION      0x00000008u
#define GD_CH_STATUS_IN_FLIGHT      0x00000010u
#define GD_CH_STATUS_RB_PENDING     0x00000020u
#define GD_CH_STATUS_SHADOW_SHIFT   6
#define GD_CH_STATUS_SHADOW_MASK    0x000000C0u
#define GD_CH_STATUS_ACTIVE_VALID   0x00000100u
#define GD_CH_STATUS_SHADOW_VALID   0x00000200u
#define GD_CH_STATUS_LG_VALID       0x00000400u
#define GD_CH_STATUS_JUDGED         0x00000800u
#define GD_CH_STATUS_ACTIVE_SHIFT   12
#define GD_CH_STATUS_ACTIVE_MASK    0x00003000u
#define GD_CH_STATUS_SHADOW_BANK_SHIFT 14
#define GD_CH_STATUS_SHADOW_BANK_MASK  0x0000C000u
#define GD_CH_STATUS_LG_BANK_SHIFT  16
#define GD_CH_STATUS_LG_BANK_MASK   0x00030000u
#define GD_CH_STATUS_RB_REFUSED     0x00040000u
#define GD_CH_STATUS_STALE          0x00080000u
#define GD_CH_STATUS_RESULT_SHIFT   20
#define GD_CH_STATUS_RESULT_MASK    0x00700000u
#define GD_CH_STATUS_RENEWED        0x00800000u
#define GD_CH_STATUS_BANK_GEN_SHIFT 24
#define GD_CH_STATUS_BANK_GEN_MASK  0xFF000000u

/* shadow states */
#define GD_SHADOW_EMPTY             0u
#define GD_SHADOW_BUILDING          1u
#define GD_SHADOW_READY             2u

/* result codes */
#define GD_RESULT_NONE              0u
#define GD_RESULT_UPDATED           1u
#define GD_RESULT_LOW_DRIVE         2u
#define GD_RESULT_RANK              3u
#define GD_RESULT_BOUND             4u
#define GD_RESULT_STALE             5u
#define GD_RESULT_SKIPPED           6u
#define GD_RESULT_SUPERSEDED        7u

/* CH_ERR, two error codes, value (2048 + FRAC) * 2^(EXP - 43) */
#define GD_CH_ERR_STORED_SHIFT      0
#define GD_CH_ERR_STORED_MASK       0x0000FFFFu
#define GD_CH_ERR_LAST_SHIFT        16
#define GD_CH_ERR_LAST_MASK         0xFFFF0000u
#define GD_ERR_CODE_FRAC_SHIFT      0
#define GD_ERR_CODE_FRAC_MASK       0x07FFu
#define GD_ERR_CODE_EXP_SHIFT       11
#define GD_ERR_CODE_EXP_MASK        0xF800u
#define GD_ERR_CODE_EXP_BIAS        43

/* CH_UPDATES and CH_OBS */
#define GD_CH_UPDATES_SWAPS_SHIFT   0
#define GD_CH_UPDATES_SWAPS_MASK    0x0000FFFFu
#define GD_CH_UPDATES_ROLLBACKS_SHIFT 16
#define GD_CH_UPDATES_ROLLBACKS_MASK  0xFFFF0000u
#define GD_CH_OBS_DONE_SHIFT        0
#define GD_CH_OBS_DONE_MASK         0x0000FFFFu
#define GD_CH_OBS_ABORTS_SHIFT      16
#define GD_CH_OBS_ABORTS_MASK       0xFFFF0000u

/* CH_TEMP, T and T_SET read GD_TEMP_NONE for none */
#define GD_CH_TEMP_T_SHIFT          0
#define GD_CH_TEMP_T_MASK           0x00000FFFu
#define GD_CH_TEMP_T_SET_SHIFT      12
#define GD_CH_TEMP_T_SET_MASK       0x00FFF000u
#define GD_CH_TEMP_POINT_VALID_SHIFT 24
#define GD_CH_TEMP_POINT_VALID_MASK 0xFF000000u

/* CH_TSTAT, HELD is sticky and cleared by CH_CMD.TEMP_CLEAR */
#define GD_CH_TSTAT_DUE             0x00000001u
#define GD_CH_TSTAT_STEP_QUEUED     0x00000002u
#define GD_CH_TSTAT_STEP_STARTED    0x00000004u
#define GD_CH_TSTAT_HOLD            0x00000008u
#define GD_CH_TSTAT_HELD            0x00000010u
#define GD_CH_TSTAT_STEP_RESULT_SHIFT 5
#define GD_CH_TSTAT_STEP_RESULT_MASK  0x000000E0u
#define GD_CH_TSTAT_HOLD_T_SHIFT    8
#define GD_CH_TSTAT_HOLD_T_MASK     0x000FFF00u

/* step results */
#define GD_STEP_NONE                0u
#define GD_STEP_BUILT               1u
#define GD_STEP_BOUND               2u
#define GD_STEP_STALE               3u
#define GD_STEP_DROPPED             4u
#define GD_STEP_ABORTED             5u

/* field access */
#define GD_FIELD_GET(reg, name)     (((reg) & name##_MASK) >> name##_SHIFT)
#define GD_FIELD_SET(name, value)   (((unsigned)(value) << name##_SHIFT) & name##_MASK)

#endif
