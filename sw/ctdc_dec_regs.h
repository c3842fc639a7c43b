#ifndef CTDC_DEC_REGS_H
#define CTDC_DEC_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define CTDC_DEC_ID_OFFSET              0x000u
#define CTDC_DEC_CONFIG_OFFSET          0x004u
#define CTDC_DEC_CTRL_OFFSET            0x008u
#define CTDC_DEC_STATUS_OFFSET          0x010u
#define CTDC_DEC_IRQ_STATUS_OFFSET      0x014u
#define CTDC_DEC_IRQ_ENABLE_OFFSET      0x018u
#define CTDC_DEC_MODE_OFFSET            0x020u
#define CTDC_DEC_K_OFFSET               0x024u
#define CTDC_DEC_WORD_COUNT_OFFSET      0x040u
#define CTDC_DEC_DISCARD_COUNT_OFFSET   0x044u
#define CTDC_DEC_DROP_COUNT_OFFSET      0x048u
#define CTDC_DEC_TRIG_COUNT_OFFSET      0x04Cu

/* RESET AND BUILD VALUES */
#define CTDC_DEC_ID_VALUE               0x44430100u
#define CTDC_DEC_CTRL_RESET             0x00000000u
#define CTDC_DEC_IRQ_ENABLE_RESET       0x00000000u
#define CTDC_DEC_MODE_RESET             0u
#define CTDC_DEC_K_RESET                0u

/* LIMITS */
#define CTDC_DEC_MAX_CH                 4u
#define CTDC_DEC_MAX_TDC                8u
#define CTDC_DEC_K_MAX                  16u
#define CTDC_DEC_COUNT_MAX              0xFFFFFFFFu

/* ID */
#define CTDC_DEC_ID_CODE_SHIFT          16u
#define CTDC_DEC_ID_CODE_MASK           0xFFFF0000u
#define CTDC_DEC_ID_CODE                0x4443u
#define CTDC_DEC_ID_MAJOR_SHIFT         8u
#define CTDC_DEC_ID_MAJOR_MASK          0x0000FF00u
#define CTDC_DEC_ID_MAJOR               1u
#define CTDC_DEC_ID_MINOR_SHIFT         0u
#define CTDC_DEC_ID_MINOR_MASK          0x000000FFu
#define CTDC_DEC_ID_MINOR               0u

/* CONFIG */
#define CTDC_DEC_CONFIG_NUM_CH_SHIFT    0u
#define CTDC_DEC_CONFIG_NUM_CH_MASK     0x000000FFu
#define CTDC_DEC_CONFIG_NUM_TDC_SHIFT   8u
#define CTDC_DEC_CONFIG_NUM_TDC_MASK    0x0000FF00u

/* CTRL (a write that sets ENABLE checks MODE and K) */
#define CTDC_DEC_CTRL_ENABLE_SHIFT      0u
#define CTDC_DEC_CTRL_ENABLE_MASK       0x00000001u

/* STATUS (CFG_ERR is W1C, the other bits are read-only) */
#define CTDC_DEC_STATUS_ENABLED_SHIFT   0u
#define CTDC_DEC_STATUS_ENABLED_MASK    0x00000001u
#define CTDC_DEC_STATUS_BUILDING_SHIFT  1u
#define CTDC_DEC_STATUS_BUILDING_MASK   0x00000002u
#define CTDC_DEC_STATUS_CFG_ERR_SHIFT   8u
#define CTDC_DEC_STATUS_CFG_ERR_MASK    0x00000100u

/* INTERRUPTS (IRQ_STATUS and IRQ_ENABLE) */
#define CTDC_DEC_IRQ_DISCARD_SHIFT      0u
#define CTDC_DEC_IRQ_DISCARD_MASK       0x00000001u
#define CTDC_DEC_IRQ_ERROR_SHIFT        1u
#define CTDC_DEC_IRQ_ERROR_MASK         0x00000002u
#define CTDC_DEC_IRQ_ALL_MASK           0x00000003u

/* SETTINGS (written only while ENABLE is clear) */
#define CTDC_DEC_MODE_SHIFT             0u
#define CTDC_DEC_MODE_MASK              0x00000003u
#define CTDC_DEC_K_SHIFT                0u
#define CTDC_DEC_K_MASK                 0x0000001Fu

/* MODE VALUES (peak detect needs K >= 1) */
#define CTDC_DEC_MODE_SAMPLE            0u
#define CTDC_DEC_MODE_PEAK              1u
#define CTDC_DEC_MODE_BOXCAR            2u
#define CTDC_DEC_MODE_RESERVED          3u

/* COUNTERS (any write clears, saturating) */
#define CTDC_DEC_WORD_COUNT_MASK        0xFFFFFFFFu
#define CTDC_DEC_DISCARD_COUNT_MASK     0xFFFFFFFFu
#define CTDC_DEC_DROP_COUNT_MASK        0xFFFFFFFFu
#define CTDC_DEC_TRIG_COUNT_MASK        0xFFFFFFFFu

#endif
