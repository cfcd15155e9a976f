// =============================================================================
// vp_regs.h : Violet-PWM register offsets, fields and resets
// =============================================================================

#ifndef VP_REGS_H
#define VP_REGS_H

#include <stdint.h>

// Values that depend on the build take the phase count (nph) or the fine code
// width (fine_w) as an argument, because the header is shared by every build.

// =============================================================================
// Access
// =============================================================================

#define VP_REG(base, offset) (*(volatile uint32_t *)((uintptr_t)(base) + (offset)))

#define VP_FIELD_GET(value, mask, shift) (((uint32_t)(value) & (mask)) >> (shift))
#define VP_FIELD_PUT(field, mask, shift) (((uint32_t)(field) << (shift)) & (mask))

// =============================================================================
// Offsets
// =============================================================================

#define VP_ID_OFFSET           0x000u
#define VP_CTRL_OFFSET         0x004u
#define VP_STATUS_OFFSET       0x008u
#define VP_CMD_STATUS_OFFSET   0x00Cu
#define VP_P_NOM_FRAC_OFFSET   0x010u
#define VP_P_NOM_INT_OFFSET    0x014u
#define VP_FRAME_OFFSET        0x018u
#define VP_WIN_OFFSET          0x01Cu
#define VP_WIN_GROW_OFFSET     0x020u
#define VP_GUARD_OFFSET        0x024u
#define VP_HOLDOVER_OFFSET     0x028u
#define VP_LOCK_OFFSET         0x02Cu
#define VP_KP_ACQ_OFFSET       0x030u
#define VP_KI_ACQ_OFFSET       0x034u
#define VP_KP_TRK_OFFSET       0x038u
#define VP_KI_TRK_OFFSET       0x03Cu
#define VP_I_MAX_OFFSET        0x040u
#define VP_RECIP_OFFSET        0x044u
#define VP_PHASE_CFG_OFFSET    0x048u
#define VP_DEADTIME_OFFSET     0x04Cu
#define VP_MIN_PULSE_OFFSET    0x050u
#define VP_CAL_CTRL_OFFSET     0x054u
#define VP_HOP_DEFAULT_OFFSET  0x058u
#define VP_HOP_DELAY_OFFSET    0x05Cu
#define VP_PHASE_ERR_OFFSET    0x080u
#define VP_PERIOD_INT_OFFSET   0x084u
#define VP_PERIOD_FRAC_OFFSET  0x088u
#define VP_INTEG_OFFSET        0x08Cu
#define VP_FREQ_EST_OFFSET     0x090u
#define VP_ARRIVAL_OFFSET      0x094u
#define VP_PHASE_STATUS_OFFSET 0x098u
#define VP_FAULT_OFFSET        0x09Cu
#define VP_MISS_CNT_OFFSET     0x0A0u
#define VP_CRC_CNT_OFFSET      0x0A4u
#define VP_CODE_CNT_OFFSET     0x0A8u
#define VP_WINREJ_CNT_OFFSET   0x0ACu
#define VP_SEQJUMP_CNT_OFFSET  0x0B0u
#define VP_TDCMISS_CNT_OFFSET  0x0B4u
#define VP_CAP_TS_OFFSET       0x0C0u
#define VP_CAP_SEQ_OFFSET      0x0C4u
#define VP_CAP_ERR_OFFSET      0x0C8u
#define VP_EVENT_OFFSET        0x0E0u
#define VP_EVENT_EN_OFFSET     0x0E4u
#define VP_VERSION_OFFSET      0x0FCu

// =============================================================================
// Build-dependent widths
// =============================================================================

#define VP_PERIOD_INT_W(fine_w) (13u + (uint32_t)(fine_w))
#define VP_PERIOD_FRAC_W        24u

// =============================================================================
// Fields
// =============================================================================

// ID
#define VP_ID_FINE_W_SHIFT 0u
#define VP_ID_FINE_W_MASK  0x000000FFu
#define VP_ID_NPH_SHIFT    8u
#define VP_ID_NPH_MASK     0x0000FF00u
#define VP_ID_MAGIC_SHIFT  16u
#define VP_ID_MAGIC_MASK   0xFFFF0000u
#define VP_ID_MAGIC        0x5650u

// CTRL
#define VP_CTRL_EN_SHIFT      0u
#define VP_CTRL_EN_MASK       0x00000001u
#define VP_CTRL_GATE_EN_SHIFT 1u
#define VP_CTRL_GATE_EN_MASK  0x00000002u

// STATUS
#define VP_STATUS_STATE_SHIFT        0u
#define VP_STATUS_STATE_MASK         0x00000007u
#define VP_STATUS_LOCKED_SHIFT       3u
#define VP_STATUS_LOCKED_MASK        0x00000008u
#define VP_STATUS_STEPPED_SHIFT      4u
#define VP_STATUS_STEPPED_MASK       0x00000010u
#define VP_STATUS_FREQ_SETTLED_SHIFT 5u
#define VP_STATUS_FREQ_SETTLED_MASK  0x00000020u
#define VP_STATUS_CAL_DONE_SHIFT     6u
#define VP_STATUS_CAL_DONE_MASK      0x00000040u
#define VP_STATUS_CAL_BUSY_SHIFT     7u
#define VP_STATUS_CAL_BUSY_MASK      0x00000080u
#define VP_STATUS_N_SHIFT            8u
#define VP_STATUS_N_MASK             0x00003F00u
#define VP_STATUS_SEQ_SHIFT          16u
#define VP_STATUS_SEQ_MASK           0x00FF0000u
#define VP_STATUS_PERIOD_IDX_SHIFT   24u
#define VP_STATUS_PERIOD_IDX_MASK    0xFF000000u

// STATUS.STATE values
#define VP_STATE_OFF      0u
#define VP_STATE_ACQUIRE  1u
#define VP_STATE_TRACK    2u
#define VP_STATE_HOLDOVER 3u
#define VP_STATE_LOS      4u

// CMD_STATUS
#define VP_CMD_STATUS_PENDING_SHIFT   0u
#define VP_CMD_STATUS_PENDING_MASK    0x00000001u
#define VP_CMD_STATUS_N_NEW_SHIFT     8u
#define VP_CMD_STATUS_N_NEW_MASK      0x00003F00u
#define VP_CMD_STATUS_APPLY_SEQ_SHIFT 16u
#define VP_CMD_STATUS_APPLY_SEQ_MASK  0x00FF0000u

// P_NOM_FRAC and P_NOM_INT
#define VP_P_NOM_FRAC_SHIFT       0u
#define VP_P_NOM_FRAC_MASK        0x00FFFFFFu
#define VP_P_NOM_INT_SHIFT        0u
#define VP_P_NOM_INT_MASK(fine_w) ((1u << VP_PERIOD_INT_W(fine_w)) - 1u)

// FRAME
#define VP_FRAME_M_SHIFT 0u
#define VP_FRAME_M_MASK  0x000000FFu

// WIN and WIN_GROW
#define VP_WIN_W_SHIFT      0u
#define VP_WIN_W_MASK       0x000FFFFFu
#define VP_WIN_GROW_W_SHIFT 0u
#define VP_WIN_GROW_W_MASK  0x000FFFFFu

// GUARD
#define VP_GUARD_CYCLES_SHIFT 0u
#define VP_GUARD_CYCLES_MASK  0x0000FFFFu

// HOLDOVER
#define VP_HOLDOVER_LIMIT_SHIFT 0u
#define VP_HOLDOVER_LIMIT_MASK  0x000000FFu

// LOCK
#define VP_LOCK_THRESH_SHIFT 0u
#define VP_LOCK_THRESH_MASK  0x0000FFFFu
#define VP_LOCK_COUNT_SHIFT  16u
#define VP_LOCK_COUNT_MASK   0x000F0000u

// KP_ACQ, KI_ACQ, KP_TRK, KI_TRK and RECIP
#define VP_GAIN_MANT_SHIFT  0u
#define VP_GAIN_MANT_MASK   0x0003FFFFu
#define VP_GAIN_SHIFT_SHIFT 24u
#define VP_GAIN_SHIFT_MASK  0x3F000000u

// I_MAX
#define VP_I_MAX_SHIFT 0u
#define VP_I_MAX_MASK  0x7FFFFFFFu

// PHASE_CFG
#define VP_PHASE_CFG_BASE_SHIFT 0u
#define VP_PHASE_CFG_BASE_MASK  0x0000001Fu
#define VP_PHASE_CFG_MODE_SHIFT 8u
#define VP_PHASE_CFG_MODE_MASK  0x0000FF00u

// DEADTIME
#define VP_DEADTIME_DT_H_SHIFT 0u
#define VP_DEADTIME_DT_H_MASK  0x0000FFFFu
#define VP_DEADTIME_DT_L_SHIFT 16u
#define VP_DEADTIME_DT_L_MASK  0xFFFF0000u

// MIN_PULSE
#define VP_MIN_PULSE_SHIFT 0u
#define VP_MIN_PULSE_MASK  0x0000FFFFu

// CAL_CTRL
#define VP_CAL_CTRL_START_SHIFT   0u
#define VP_CAL_CTRL_START_MASK    0x00000001u
#define VP_CAL_CTRL_LOG2_SHIFT    1u
#define VP_CAL_CTRL_LOG2_MASK     0x0000000Eu
#define VP_CAL_CTRL_RETRY_SHIFT   4u
#define VP_CAL_CTRL_RETRY_MASK    0x000000F0u
#define VP_CAL_CTRL_TIMEOUT_SHIFT 16u
#define VP_CAL_CTRL_TIMEOUT_MASK  0xFFFF0000u

// HOP_DEFAULT and HOP_DELAY
#define VP_HOP_SHIFT 0u
#define VP_HOP_MASK  0x00FFFFFFu

// PERIOD_INT and PERIOD_FRAC
#define VP_PERIOD_INT_SHIFT        0u
#define VP_PERIOD_INT_MASK(fine_w) ((1u << VP_PERIOD_INT_W(fine_w)) - 1u)
#define VP_PERIOD_FRAC_SHIFT       0u
#define VP_PERIOD_FRAC_MASK        0x00FFFFFFu

// FREQ_EST
#define VP_FREQ_EST_SHIFT 0u
#define VP_FREQ_EST_MASK  0x0003FFFFu

// PHASE_STATUS
#define VP_PHASE_STATUS_ACTIVE_SHIFT   0u
#define VP_PHASE_STATUS_ACTIVE_MASK    0x000000FFu
#define VP_PHASE_STATUS_RUNNING_SHIFT  8u
#define VP_PHASE_STATUS_RUNNING_MASK   0x0000FF00u
#define VP_PHASE_STATUS_FAULT_IN_SHIFT 16u
#define VP_PHASE_STATUS_FAULT_IN_MASK  0x00FF0000u

// FAULT
#define VP_FAULT_SHIFT     0u
#define VP_FAULT_MASK(nph) ((1u << (uint32_t)(nph)) - 1u)

// Counters
#define VP_CNT_SHIFT 0u
#define VP_CNT_MASK  0x0000FFFFu
#define VP_CNT_MAX   0xFFFFu

// CAP_SEQ
#define VP_CAP_SEQ_SEQ_SHIFT        0u
#define VP_CAP_SEQ_SEQ_MASK         0x000000FFu
#define VP_CAP_SEQ_CORR_VALID_SHIFT 8u
#define VP_CAP_SEQ_CORR_VALID_MASK  0x00000100u

// VERSION
#define VP_VERSION_MINOR_SHIFT 0u
#define VP_VERSION_MINOR_MASK  0x000000FFu
#define VP_VERSION_MAJOR_SHIFT 8u
#define VP_VERSION_MAJOR_MASK  0x0000FF00u

// =============================================================================
// Events (EVENT and EVENT_EN)
// =============================================================================

#define VP_EVENT_LOCK      (1u << 0)
#define VP_EVENT_HOLDOVER  (1u << 1)
#define VP_EVENT_LOS       (1u << 2)
#define VP_EVENT_SEQ_JUMP  (1u << 3)
#define VP_EVENT_CMD_APPLY (1u << 4)
#define VP_EVENT_CMD_LATE  (1u << 5)
#define VP_EVENT_CMD_DROP  (1u << 6)
#define VP_EVENT_AXIS_ERR  (1u << 7)
#define VP_EVENT_FAULT     (1u << 8)
#define VP_EVENT_CRC_ERR   (1u << 9)
#define VP_EVENT_CODE_ERR  (1u << 10)
#define VP_EVENT_WIN_REJ   (1u << 11)
#define VP_EVENT_TDC_MISS  (1u << 12)
#define VP_EVENT_CAP       (1u << 13)
#define VP_EVENT_CAL_DONE  (1u << 14)
#define VP_EVENT_CAL_FAIL  (1u << 15)
#define VP_EVENT_ILOCK     (1u << 16)
#define VP_EVENT_MISS      (1u << 17)
#define VP_EVENT_MASK      0x0003FFFFu

// =============================================================================
// Release
// =============================================================================

#define VP_VERSION_MAJOR 0u
#define VP_VERSION_MINOR 9u

#define VP_VERSION_VALUE \
  ((VP_VERSION_MAJOR << VP_VERSION_MAJOR_SHIFT) | (VP_VERSION_MINOR << VP_VERSION_MINOR_SHIFT))

// =============================================================================
// Reset values
// =============================================================================

#define VP_ID_VALUE(nph, fine_w) \
  ((VP_ID_MAGIC << VP_ID_MAGIC_SHIFT) | ((uint32_t)(nph) << VP_ID_NPH_SHIFT) | (uint32_t)(fine_w))

#define VP_CTRL_RESET              0x00000000u
#define VP_P_NOM_FRAC_RESET        0x00000000u
#define VP_P_NOM_INT_RESET(fine_w) (480u << (fine_w))
#define VP_FRAME_RESET             16u
#define VP_WIN_RESET(fine_w)       (16u << (fine_w))
#define VP_WIN_GROW_RESET(fine_w)  (1u << (fine_w))
#define VP_GUARD_RESET             96u
#define VP_HOLDOVER_RESET          32u
#define VP_LOCK_RESET(fine_w)      ((4u << VP_LOCK_COUNT_SHIFT) | (1u << (fine_w)))
#define VP_KP_ACQ_RESET            ((17u << VP_GAIN_SHIFT_SHIFT) | 0x20000u)
#define VP_KI_ACQ_RESET            ((19u << VP_GAIN_SHIFT_SHIFT) | 0x20000u)
#define VP_KP_TRK_RESET            ((20u << VP_GAIN_SHIFT_SHIFT) | 0x31EB8u)
#define VP_KI_TRK_RESET            ((25u << VP_GAIN_SHIFT_SHIFT) | 0x28F5Cu)
#define VP_I_MAX_RESET             0x20000000u
#define VP_RECIP_RESET(fine_w)     (((8u + (fine_w)) << VP_GAIN_SHIFT_SHIFT) | 139810u)
#define VP_PHASE_CFG_RESET         0x00000000u
#define VP_DEADTIME_RESET(fine_w)  (((16u << (fine_w)) << VP_DEADTIME_DT_L_SHIFT) | (16u << (fine_w)))
#define VP_MIN_PULSE_RESET(fine_w) (4u << (fine_w))
#define VP_HOP_DEFAULT_RESET       0x00000000u
#define VP_EVENT_EN_RESET          0x00000000u

#define VP_CAL_CTRL_RESET \
  ((2048u << VP_CAL_CTRL_TIMEOUT_SHIFT) | (8u << VP_CAL_CTRL_RETRY_SHIFT) | (3u << VP_CAL_CTRL_LOG2_SHIFT))

#endif  // VP_REGS_H
