#ifndef CTDC_REGS_H
#define CTDC_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define CTDC_ID_OFFSET              0x000u
#define CTDC_CONFIG_OFFSET          0x004u
#define CTDC_CTRL_OFFSET            0x008u
#define CTDC_TRIG_EN_OFFSET         0x00Cu
#define CTDC_CAL_EN_OFFSET          0x010u
#define CTDC_HOLDOFF_OFFSET         0x014u
#define CTDC_CAL_M_OFFSET           0x018u
#define CTDC_CAL_TIMEOUT_OFFSET     0x01Cu
#define CTDC_BIN_SHIFT_OFFSET       0x020u
#define CTDC_SPAN_MIN_OFFSET        0x024u
#define CTDC_SPAN_MAX_OFFSET        0x028u
#define CTDC_STATUS_OFFSET          0x02Cu
#define CTDC_IRQ_STATUS_OFFSET      0x030u
#define CTDC_IRQ_ENABLE_OFFSET      0x034u
#define CTDC_ERR_AGE_OFFSET         0x038u
#define CTDC_ERR_PEND_OFFSET        0x03Cu
#define CTDC_CAL_STRAY_OFFSET       0x040u
#define CTDC_CAL_EXCESS_OFFSET      0x044u
#define CTDC_DROP_EVENTS_OFFSET     0x048u
#define CTDC_OFFSET_FRAC_OFFSET     0x050u
#define CTDC_OFFSET_LO_OFFSET       0x054u
#define CTDC_OFFSET_HI_OFFSET       0x058u
#define CTDC_CNT_LOAD_LO_OFFSET     0x05Cu
#define CTDC_CNT_LOAD_HI_OFFSET     0x060u
#define CTDC_REBASE_OFFSET          0x064u
#define CTDC_CNT_LO_OFFSET          0x068u
#define CTDC_CNT_HI_OFFSET          0x06Cu
#define CTDC_ACT_OFFSET_FRAC_OFFSET 0x070u
#define CTDC_ACT_OFFSET_LO_OFFSET   0x074u
#define CTDC_ACT_OFFSET_HI_OFFSET   0x078u
#define CTDC_SWAP_OFFSET            0x080u
#define CTDC_SHADOW_LOADED_OFFSET   0x084u
#define CTDC_LUT_SEL_OFFSET         0x0C0u
#define CTDC_LUT_INDEX_OFFSET       0x0C4u
#define CTDC_LUT_DATA_OFFSET        0x0C8u
#define CTDC_EDGE_KLO_OFFSET        0x0D0u
#define CTDC_EDGE_KHI_OFFSET        0x0D4u
#define CTDC_EDGE_LLO_OFFSET        0x0D8u
#define CTDC_EDGE_LHI_OFFSET        0x0DCu
#define CTDC_EDGE_STEP_OFFSET       0x0E0u
#define CTDC_EDGE_VREF_OFFSET       0x0E4u

/* CHANNEL BLOCKS */
#define CTDC_CH_BASE                0x100u
#define CTDC_CH_STRIDE              0x010u
#define CTDC_CH_STATUS_OFFSET(ch)   (CTDC_CH_BASE + CTDC_CH_STRIDE * (uint32_t)(ch) + 0x0u)
#define CTDC_CH_GAIN_OFFSET(ch)     (CTDC_CH_BASE + CTDC_CH_STRIDE * (uint32_t)(ch) + 0x4u)

/* Per-channel registers (TRIG_EN, CAL_EN, SWAP, SHADOW_LOADED) use bit ch. */
#define CTDC_CH_BIT(ch)             (1u << (ch))

/* RESET AND BUILD VALUES */
#define CTDC_ID_VALUE               0x43540100u
#define CTDC_CTRL_RESET             0x3u
#define CTDC_HOLDOFF_RESET          64u
#define CTDC_CAL_M_RESET            22u
#define CTDC_CAL_TIMEOUT_RESET      16u
#define CTDC_BIN_SHIFT_RESET        6u
#define CTDC_SPAN_MIN_RESET         400u
#define CTDC_SPAN_MAX_RESET         720u
#define CTDC_CH_STATUS_RESET        0x00004000u
#define CTDC_CH_GAIN_RESET          0x400000u

/* LIMITS */
#define CTDC_MAX_CH                 8u
#define CTDC_LATENCY                72u
#define CTDC_HOLDOFF_MIN            64u
#define CTDC_CAL_M_MIN              16u
#define CTDC_CAL_M_MAX              22u
#define CTDC_CAL_TIMEOUT_MIN        1u
/* Spans below this fail whatever SPAN_MIN says. */
#define CTDC_SPAN_FLOOR             257u
#define CTDC_LUT_WORDS              2048u
#define CTDC_FIFO_BANK_RECORDS      64u

/* ID */
#define CTDC_ID_CODE_SHIFT          16u
#define CTDC_ID_CODE_MASK           0xFFFF0000u
#define CTDC_ID_CODE                0x4354u
#define CTDC_ID_MAJOR_SHIFT         8u
#define CTDC_ID_MAJOR_MASK          0x0000FF00u
#define CTDC_ID_MAJOR               1u
#define CTDC_ID_MINOR_SHIFT         0u
#define CTDC_ID_MINOR_MASK          0x000000FFu
#define CTDC_ID_MINOR               0u

/* CONFIG */
#define CTDC_CONFIG_NUM_CH_SHIFT    0u
#define CTDC_CONFIG_NUM_CH_MASK     0x000000FFu
#define CTDC_CONFIG_NUM_ENG_SHIFT   8u
#define CTDC_CONFIG_NUM_ENG_MASK    0x0000FF00u
#define CTDC_CONFIG_LATENCY_SHIFT   16u
#define CTDC_CONFIG_LATENCY_MASK    0x00FF0000u
#define CTDC_CONFIG_FIFO_SHIFT      24u
#define CTDC_CONFIG_FIFO_MASK       0xFF000000u
/* The FIFO field counts the stream FIFO depth in units of 8 records. */
#define CTDC_CONFIG_FIFO_UNIT       8u
#define CTDC_CONFIG_FIFO_DEPTH(config) \
  ((((uint32_t)(config) & CTDC_CONFIG_FIFO_MASK) >> CTDC_CONFIG_FIFO_SHIFT) * CTDC_CONFIG_FIFO_UNIT)

/* CTRL */
#define CTDC_CTRL_DRIFT_EN_SHIFT    0u
#define CTDC_CTRL_DRIFT_EN_MASK     0x00000001u
#define CTDC_CTRL_AUTO_SWAP_SHIFT   1u
#define CTDC_CTRL_AUTO_SWAP_MASK    0x00000002u

/* CALIBRATION SETTINGS */
#define CTDC_HOLDOFF_SHIFT          0u
#define CTDC_HOLDOFF_MASK           0x0000FFFFu
#define CTDC_CAL_M_SHIFT            0u
#define CTDC_CAL_M_MASK             0x0000001Fu
#define CTDC_CAL_TIMEOUT_SHIFT      0u
#define CTDC_CAL_TIMEOUT_MASK       0x0000FFFFu
#define CTDC_BIN_SHIFT_SHIFT        0u
#define CTDC_BIN_SHIFT_MASK         0x0000000Fu
#define CTDC_SPAN_MIN_SHIFT         0u
#define CTDC_SPAN_MIN_MASK          0x00000FFFu
#define CTDC_SPAN_MAX_SHIFT         0u
#define CTDC_SPAN_MAX_MASK          0x00000FFFu

/* STATUS */
#define CTDC_STATUS_INIT_DONE_SHIFT   0u
#define CTDC_STATUS_INIT_DONE_MASK    0x00000001u
#define CTDC_STATUS_REBASE_BUSY_SHIFT 1u
#define CTDC_STATUS_REBASE_BUSY_MASK  0x00000002u

/* INTERRUPTS (IRQ_STATUS and IRQ_ENABLE) */
#define CTDC_IRQ_AGE_ERR_SHIFT      0u
#define CTDC_IRQ_AGE_ERR_MASK       0x00000001u
#define CTDC_IRQ_PEND_ERR_SHIFT     1u
#define CTDC_IRQ_PEND_ERR_MASK      0x00000002u
#define CTDC_IRQ_CAL_PASS_SHIFT     2u
#define CTDC_IRQ_CAL_PASS_MASK      0x00000004u
#define CTDC_IRQ_CAL_FAIL_SHIFT     3u
#define CTDC_IRQ_CAL_FAIL_MASK      0x00000008u
#define CTDC_IRQ_STARVED_SHIFT      4u
#define CTDC_IRQ_STARVED_MASK       0x00000010u
#define CTDC_IRQ_DRIFT_SHIFT        5u
#define CTDC_IRQ_DRIFT_MASK         0x00000020u
#define CTDC_IRQ_DROP_SHIFT         6u
#define CTDC_IRQ_DROP_MASK          0x00000040u
#define CTDC_IRQ_SWAP_SHIFT         7u
#define CTDC_IRQ_SWAP_MASK          0x00000080u
#define CTDC_IRQ_REBASE_SHIFT       8u
#define CTDC_IRQ_REBASE_MASK        0x00000100u
#define CTDC_IRQ_LOAD_FAIL_SHIFT    9u
#define CTDC_IRQ_LOAD_FAIL_MASK     0x00000200u
#define CTDC_IRQ_ALL_MASK           0x000003FFu

/* COUNTERS */
#define CTDC_ERR_AGE_SHIFT          0u
#define CTDC_ERR_AGE_MASK           0x0000FFFFu
#define CTDC_ERR_PEND_SHIFT         0u
#define CTDC_ERR_PEND_MASK          0x0000FFFFu
#define CTDC_CAL_STRAY_SHIFT        0u
#define CTDC_CAL_STRAY_MASK         0x0000FFFFu
#define CTDC_CAL_EXCESS_SHIFT       0u
#define CTDC_CAL_EXCESS_MASK        0x0000FFFFu
#define CTDC_DROP_EVENTS_SHIFT      0u
#define CTDC_DROP_EVENTS_MASK       0xFFFFFFFFu

/* OFFSET AND COUNTER */
#define CTDC_OFFSET_FRAC_SHIFT      0u
#define CTDC_OFFSET_FRAC_MASK       0x00FFFFFFu
#define CTDC_OFFSET_LO_SHIFT        0u
#define CTDC_OFFSET_LO_MASK         0xFFFFFFFFu
#define CTDC_OFFSET_HI_SHIFT        0u
#define CTDC_OFFSET_HI_MASK         0x0000FFFFu
#define CTDC_CNT_LOAD_LO_SHIFT      0u
#define CTDC_CNT_LOAD_LO_MASK       0xFFFFFFFFu
#define CTDC_CNT_LOAD_HI_SHIFT      0u
#define CTDC_CNT_LOAD_HI_MASK       0x0000FFFFu
#define CTDC_CNT_LO_SHIFT           0u
#define CTDC_CNT_LO_MASK            0xFFFFFFFFu
#define CTDC_CNT_HI_SHIFT           0u
#define CTDC_CNT_HI_MASK            0x0000FFFFu
#define CTDC_ACT_OFFSET_FRAC_SHIFT  0u
#define CTDC_ACT_OFFSET_FRAC_MASK   0x00FFFFFFu
#define CTDC_ACT_OFFSET_LO_SHIFT    0u
#define CTDC_ACT_OFFSET_LO_MASK     0xFFFFFFFFu
#define CTDC_ACT_OFFSET_HI_SHIFT    0u
#define CTDC_ACT_OFFSET_HI_MASK     0x0000FFFFu

/* REBASE */
#define CTDC_REBASE_SET_OFFSET_SHIFT 0u
#define CTDC_REBASE_SET_OFFSET_MASK  0x00000001u
#define CTDC_REBASE_LOAD_CNT_SHIFT   1u
#define CTDC_REBASE_LOAD_CNT_MASK    0x00000002u

/* LUT WINDOW */
#define CTDC_LUT_SEL_CH_SHIFT       0u
#define CTDC_LUT_SEL_CH_MASK        0x00000007u
#define CTDC_LUT_SEL_BANK_SHIFT     8u
#define CTDC_LUT_SEL_BANK_MASK      0x00000100u
#define CTDC_LUT_INDEX_SHIFT        0u
#define CTDC_LUT_INDEX_MASK         0x000007FFu
#define CTDC_LUT_DATA_SHIFT         0u
#define CTDC_LUT_DATA_MASK          0x00FFFFFFu
#define CTDC_EDGE_KLO_SHIFT         0u
#define CTDC_EDGE_KLO_MASK          0x000007FFu
#define CTDC_EDGE_KHI_SHIFT         0u
#define CTDC_EDGE_KHI_MASK          0x000007FFu
#define CTDC_EDGE_LLO_SHIFT         0u
#define CTDC_EDGE_LLO_MASK          0x00FFFFFFu
#define CTDC_EDGE_LHI_SHIFT         0u
#define CTDC_EDGE_LHI_MASK          0x00FFFFFFu
#define CTDC_EDGE_STEP_SHIFT        0u
#define CTDC_EDGE_STEP_MASK         0x0000FFFFu
#define CTDC_EDGE_VREF_SHIFT        0u
#define CTDC_EDGE_VREF_MASK         0x00FFFFFFu

/* CH_STATUS */
#define CTDC_CH_STATUS_VERSION_SHIFT      0u
#define CTDC_CH_STATUS_VERSION_MASK       0x000000FFu
#define CTDC_CH_STATUS_ACTIVE_BANK_SHIFT  8u
#define CTDC_CH_STATUS_ACTIVE_BANK_MASK   0x00000100u
#define CTDC_CH_STATUS_CAL_STATE_SHIFT    9u
#define CTDC_CH_STATUS_CAL_STATE_MASK     0x00000E00u
#define CTDC_CH_STATUS_SHADOW_VALID_SHIFT 12u
#define CTDC_CH_STATUS_SHADOW_VALID_MASK  0x00001000u
#define CTDC_CH_STATUS_GAIN_READY_SHIFT   13u
#define CTDC_CH_STATUS_GAIN_READY_MASK    0x00002000u
#define CTDC_CH_STATUS_NO_REF_SHIFT       14u
#define CTDC_CH_STATUS_NO_REF_MASK        0x00004000u
#define CTDC_CH_STATUS_STARVED_SHIFT      15u
#define CTDC_CH_STATUS_STARVED_MASK       0x00008000u
#define CTDC_CH_STATUS_FAIL_SAT_SHIFT     16u
#define CTDC_CH_STATUS_FAIL_SAT_MASK      0x00010000u
#define CTDC_CH_STATUS_FAIL_SPAN_SHIFT    17u
#define CTDC_CH_STATUS_FAIL_SPAN_MASK     0x00020000u
#define CTDC_CH_STATUS_FAIL_TOTAL_SHIFT   18u
#define CTDC_CH_STATUS_FAIL_TOTAL_MASK    0x00040000u
#define CTDC_CH_STATUS_DRIFT_FAULT_SHIFT  19u
#define CTDC_CH_STATUS_DRIFT_FAULT_MASK   0x00080000u
#define CTDC_CH_STATUS_CHECK_BUSY_SHIFT   20u
#define CTDC_CH_STATUS_CHECK_BUSY_MASK    0x00100000u
#define CTDC_CH_STATUS_LOAD_FAIL_SHIFT    21u
#define CTDC_CH_STATUS_LOAD_FAIL_MASK     0x00200000u
#define CTDC_CH_STATUS_W1C_MASK           0x002F8000u

/* CAL_STATE values */
#define CTDC_CAL_STATE_IDLE         0u
#define CTDC_CAL_STATE_DRAIN        1u
#define CTDC_CAL_STATE_COLLECT      2u
#define CTDC_CAL_STATE_SCAN         3u
#define CTDC_CAL_STATE_SETTLE       4u
#define CTDC_CAL_STATE_READY        5u

/* CH_GAIN */
#define CTDC_CH_GAIN_SHIFT          0u
#define CTDC_CH_GAIN_MASK           0x00FFFFFFu
#define CTDC_CH_GAIN_FRAC_BITS      22u

/* TIMESTAMP (48-bit cycle count above a 24-bit fraction) */
#define CTDC_TS_FRAC_BITS           24u
#define CTDC_TS_CYCLE_BITS          48u
#define CTDC_TS_SAMPLE_SHIFT        19u
#define CTDC_TS_SAMPLE_MASK         0x00F80000u
#define CTDC_TS_PHASE_MASK          0x0007FFFFu

/* STREAM RECORDS (bit positions in the 128-bit record) */
#define CTDC_REC_BITS               128u
#define CTDC_REC_KIND_LSB           126u
#define CTDC_REC_KIND_WIDTH         2u
#define CTDC_REC_KIND_EVENT         0u
#define CTDC_REC_KIND_GAP           1u
#define CTDC_REC_KIND_REBASE        2u
/* Bits 71:0 hold the timestamp of an event or gap, and the new offset of a rebase. */
#define CTDC_REC_TS_LSB             0u
#define CTDC_REC_TS_WIDTH           72u
#define CTDC_REC_EVENT_OVF_BIT      125u
#define CTDC_REC_EVENT_CH_LSB       120u
#define CTDC_REC_EVENT_CH_WIDTH     3u
#define CTDC_REC_EVENT_VER_LSB      112u
#define CTDC_REC_EVENT_VER_WIDTH    8u
#define CTDC_REC_GAP_LOST_LSB       80u
#define CTDC_REC_GAP_LOST_WIDTH     32u
#define CTDC_REC_REBASE_LOADED_BIT  125u
#define CTDC_REC_REBASE_OFFSET_SET_BIT 124u
#define CTDC_REC_REBASE_CNT_LSB     72u
#define CTDC_REC_REBASE_CNT_WIDTH   48u

#endif
