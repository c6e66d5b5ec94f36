// ============================================================================
// azr_regs.h : Azumaya-RDC register map for software
// ============================================================================

#ifndef AZR_REGS_H
#define AZR_REGS_H

// ----------------------------------------------------------------------------
// Offsets
// ----------------------------------------------------------------------------

#define AZR_CTRL                 0x000u
#define AZR_STATUS               0x004u
#define AZR_IRQ_STATUS           0x008u
#define AZR_IRQ_ENABLE           0x00Cu
#define AZR_ERROR                0x010u
#define AZR_FIR0                 0x020u
#define AZR_FIR1                 0x024u
#define AZR_FIR2                 0x028u
#define AZR_TARGET               0x030u
#define AZR_NP(p)                (0x040u + 4u * (unsigned)(p))
#define AZR_LDPC                 0x060u
#define AZR_BUDGET               0x064u
#define AZR_ERASURE              0x068u
#define AZR_ADAPT                0x06Cu
#define AZR_SCALE                0x070u
#define AZR_CNT_IN               0x080u
#define AZR_CNT_OUT              0x084u
#define AZR_CNT_CLEAN            0x088u
#define AZR_CNT_CORRECTED        0x08Cu
#define AZR_CNT_FAILED           0x090u
#define AZR_CNT_TRUNCATED        0x094u
#define AZR_CNT_OVERRUN          0x098u
#define AZR_CNT_LOST             0x09Cu
#define AZR_ID                   0x0FCu

#define AZR_NP_COUNT             8u

// ----------------------------------------------------------------------------
// Reset values
// ----------------------------------------------------------------------------

#define AZR_CTRL_RESET           0x00000002u
#define AZR_STATUS_RESET         0x00000001u
#define AZR_IRQ_STATUS_RESET     0x00000000u
#define AZR_IRQ_ENABLE_RESET     0x00000000u
#define AZR_ERROR_RESET          0x00000000u
#define AZR_FIR0_RESET           0x00000040u
#define AZR_FIR1_RESET           0x00000000u
#define AZR_FIR2_RESET           0x00000000u
#define AZR_TARGET_RESET         0x00102010u
#define AZR_NP_RESET             0x00400000u
#define AZR_LDPC_RESET           0x00008986u
#define AZR_BUDGET_RESET_LARGE   0x1B300004u
#define AZR_BUDGET_RESET_SMALL   0x36600004u
#define AZR_ERASURE_RESET        0x00000000u
#define AZR_ADAPT_RESET          0x0004C000u
#define AZR_SCALE_RESET          0x00000808u
#define AZR_CNT_RESET            0x00000000u
#define AZR_ID_RESET_LARGE       0x415A5200u
#define AZR_ID_RESET_SMALL       0x415A5201u

// ----------------------------------------------------------------------------
// Fields
// ----------------------------------------------------------------------------

// CTRL
#define AZR_CTRL_ENABLE_SHIFT    0u
#define AZR_CTRL_ENABLE_MASK     0x00000001u
#define AZR_CTRL_LLR_MODE_SHIFT  1u
#define AZR_CTRL_LLR_MODE_MASK   0x00000006u
#define AZR_LLR_MODE_NONE        0u
#define AZR_LLR_MODE_FAILED      1u
#define AZR_LLR_MODE_ALL         2u

// STATUS
#define AZR_STATUS_IDLE_SHIFT      0u
#define AZR_STATUS_IDLE_MASK       0x00000001u
#define AZR_STATUS_RECEIVING_SHIFT 1u
#define AZR_STATUS_RECEIVING_MASK  0x00000002u
#define AZR_STATUS_HELD_SHIFT      2u
#define AZR_STATUS_HELD_MASK       0x0000003Cu

// IRQ_STATUS and IRQ_ENABLE
#define AZR_IRQ_FAILED           0x00000001u
#define AZR_IRQ_LOST             0x00000002u
#define AZR_IRQ_OVERRUN          0x00000004u
#define AZR_IRQ_TRUNCATED        0x00000008u
#define AZR_IRQ_FRAME            0x00000010u
#define AZR_IRQ_ALL              0x0000001Fu

// ERROR
#define AZR_ERROR_LOST           0x00000001u

// FIR0 to FIR2, tap t in register AZR_FIR0 + 4 * (t / 4)
#define AZR_FIR_TAP_REG(t)       (AZR_FIR0 + 4u * ((unsigned)(t) / 4u))
#define AZR_FIR_TAP_SHIFT(t)     (8u * ((unsigned)(t) % 4u))
#define AZR_FIR_TAP_MASK(t)      (0xFFu << AZR_FIR_TAP_SHIFT(t))
#define AZR_FIR_TAPS             10u

// TARGET
#define AZR_TARGET_G0_SHIFT      0u
#define AZR_TARGET_G0_MASK       0x000000FFu
#define AZR_TARGET_G1_SHIFT      8u
#define AZR_TARGET_G1_MASK       0x0000FF00u
#define AZR_TARGET_G2_SHIFT      16u
#define AZR_TARGET_G2_MASK       0x00FF0000u

// NP0 to NP7
#define AZR_NP_A1_SHIFT          0u
#define AZR_NP_A1_MASK           0x000000FFu
#define AZR_NP_A2_SHIFT          8u
#define AZR_NP_A2_MASK           0x0000FF00u
#define AZR_NP_WEIGHT_SHIFT      16u
#define AZR_NP_WEIGHT_MASK       0x00FF0000u
#define AZR_NP_OFFSET_SHIFT      24u
#define AZR_NP_OFFSET_MASK       0xFF000000u

// LDPC
#define AZR_LDPC_NORM_SHIFT      0u
#define AZR_LDPC_NORM_MASK       0x0000000Fu
#define AZR_LDPC_CAP_FIRST_SHIFT 4u
#define AZR_LDPC_CAP_FIRST_MASK  0x000000F0u
#define AZR_LDPC_CAP_LATER_SHIFT 8u
#define AZR_LDPC_CAP_LATER_MASK  0x00000F00u
#define AZR_LDPC_GI_LIMIT_SHIFT  12u
#define AZR_LDPC_GI_LIMIT_MASK   0x0000F000u
#define AZR_LDPC_NO_EARLY_STOP_SHIFT 16u
#define AZR_LDPC_NO_EARLY_STOP_MASK  0x00010000u

// BUDGET
#define AZR_BUDGET_POOL_SECTORS_SHIFT  0u
#define AZR_BUDGET_POOL_SECTORS_MASK   0x0000000Fu
#define AZR_BUDGET_LATENCY_ALLOW_SHIFT 16u
#define AZR_BUDGET_LATENCY_ALLOW_MASK  0xFFFF0000u

// ERASURE
#define AZR_ERASURE_TA_THRESHOLD_SHIFT      0u
#define AZR_ERASURE_TA_THRESHOLD_MASK       0x000000FFu
#define AZR_ERASURE_DROPOUT_THRESHOLD_SHIFT 8u
#define AZR_ERASURE_DROPOUT_THRESHOLD_MASK  0x0000FF00u
#define AZR_ERASURE_GUARD_BEFORE_SHIFT      16u
#define AZR_ERASURE_GUARD_BEFORE_MASK       0x00FF0000u
#define AZR_ERASURE_GUARD_AFTER_SHIFT       24u
#define AZR_ERASURE_GUARD_AFTER_MASK        0xFF000000u

// ADAPT
#define AZR_ADAPT_LMS_STEP_SHIFT 0u
#define AZR_ADAPT_LMS_STEP_MASK  0x0000000Fu
#define AZR_ADAPT_BCH_BIAS_SHIFT 8u
#define AZR_ADAPT_BCH_BIAS_MASK  0x0000FF00u
#define AZR_ADAPT_CHECK_LIMIT_SHIFT 16u
#define AZR_ADAPT_CHECK_LIMIT_MASK  0x00FF0000u

// SCALE, a field value k from 1 to 8 is the factor k/8, 0 and above 8 act as 8
#define AZR_SCALE_DET_SCALE_SHIFT  0u
#define AZR_SCALE_DET_SCALE_MASK   0x0000000Fu
#define AZR_SCALE_LDPC_SCALE_SHIFT 8u
#define AZR_SCALE_LDPC_SCALE_MASK  0x00000F00u
#define AZR_SCALE_ONE              8u

// ID
#define AZR_ID_SMALL_MASK        0x00000001u

// Writable bits of each register; the others read as zero
#define AZR_CTRL_WMASK           0x00000007u
#define AZR_IRQ_WMASK            0x0000001Fu
#define AZR_ERROR_WMASK          0x00000001u
#define AZR_FIR2_WMASK           0x0000FFFFu
#define AZR_TARGET_WMASK         0x00FFFFFFu
#define AZR_LDPC_WMASK           0x0001FFFFu
#define AZR_BUDGET_WMASK         0xFFFF000Fu
#define AZR_ADAPT_WMASK          0x00FFFF0Fu
#define AZR_SCALE_WMASK          0x00000F0Fu

#endif
