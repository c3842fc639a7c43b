#ifndef CTDC_ACQ_REGS_H
#define CTDC_ACQ_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define CTDC_ACQ_ID_OFFSET              0x000u
#define CTDC_ACQ_CONFIG_OFFSET          0x004u
#define CTDC_ACQ_CTRL_OFFSET            0x008u
#define CTDC_ACQ_CMD_OFFSET             0x00Cu
#define CTDC_ACQ_STATUS_OFFSET          0x010u
#define CTDC_ACQ_IRQ_STATUS_OFFSET      0x014u
#define CTDC_ACQ_IRQ_ENABLE_OFFSET      0x018u
#define CTDC_ACQ_SEG_LOG2_OFFSET        0x020u
#define CTDC_ACQ_PRE_OFFSET             0x024u
#define CTDC_ACQ_REC_OFFSET             0x028u
#define CTDC_ACQ_REC_COUNT_OFFSET       0x02Cu
#define CTDC_ACQ_DELAY_OFFSET           0x030u
#define CTDC_ACQ_TRIG_SRC_OFFSET        0x034u
#define CTDC_ACQ_RD_MASK_OFFSET         0x038u
#define CTDC_ACQ_DEC_OFFSET             0x03Cu
#define CTDC_ACQ_TAKEN_COUNT_OFFSET     0x040u
#define CTDC_ACQ_READ_COUNT_OFFSET      0x044u
#define CTDC_ACQ_BUSY_COUNT_OFFSET      0x048u
#define CTDC_ACQ_EARLY_COUNT_OFFSET     0x04Cu
#define CTDC_ACQ_LATE_COUNT_OFFSET      0x050u
#define CTDC_ACQ_RANGE_COUNT_OFFSET     0x054u
#define CTDC_ACQ_FULL_COUNT_OFFSET      0x058u
#define CTDC_ACQ_OVERFLOW_COUNT_OFFSET  0x05Cu
#define CTDC_ACQ_BROKEN_COUNT_OFFSET    0x060u
#define CTDC_ACQ_ABORTED_COUNT_OFFSET   0x064u

/* RESET AND BUILD VALUES */
#define CTDC_ACQ_ID_VALUE               0x41510101u
#define CTDC_ACQ_CTRL_RESET             0x00000000u
#define CTDC_ACQ_IRQ_ENABLE_RESET       0x00000000u
#define CTDC_ACQ_SEG_LOG2_RESET         6u
#define CTDC_ACQ_PRE_RESET              0u
#define CTDC_ACQ_REC_RESET              32u
#define CTDC_ACQ_REC_COUNT_RESET        0u
#define CTDC_ACQ_DELAY_RESET            0u
#define CTDC_ACQ_TRIG_SRC_RESET         0x00000000u
#define CTDC_ACQ_DEC_RESET              0x00000000u
/* RD_MASK resets to every channel of the build, (1 << NumCh) - 1. */

/* LIMITS */
#define CTDC_ACQ_MAX_CH                 4u
#define CTDC_ACQ_MAX_TDC                8u
#define CTDC_ACQ_LANES                  32u
#define CTDC_ACQ_MEM_LOG2               9u
#define CTDC_ACQ_MEM_WORDS              512u
#define CTDC_ACQ_SEG_LOG2_MIN           3u
#define CTDC_ACQ_SEG_LOG2_MAX           9u
#define CTDC_ACQ_MAX_SEG                64u
#define CTDC_ACQ_DELAY_MAX              127u
#define CTDC_ACQ_COUNT_MAX              0xFFFFFFFFu

/* ID */
#define CTDC_ACQ_ID_CODE_SHIFT          16u
#define CTDC_ACQ_ID_CODE_MASK           0xFFFF0000u
#define CTDC_ACQ_ID_CODE                0x4151u
#define CTDC_ACQ_ID_MAJOR_SHIFT         8u
#define CTDC_ACQ_ID_MAJOR_MASK          0x0000FF00u
#define CTDC_ACQ_ID_MAJOR               1u
#define CTDC_ACQ_ID_MINOR_SHIFT         0u
#define CTDC_ACQ_ID_MINOR_MASK          0x000000FFu
#define CTDC_ACQ_ID_MINOR               1u

/* CONFIG */
#define CTDC_ACQ_CONFIG_NUM_CH_SHIFT    0u
#define CTDC_ACQ_CONFIG_NUM_CH_MASK     0x000000FFu
#define CTDC_ACQ_CONFIG_NUM_TDC_SHIFT   8u
#define CTDC_ACQ_CONFIG_NUM_TDC_MASK    0x0000FF00u
#define CTDC_ACQ_CONFIG_MEM_LOG2_SHIFT  16u
#define CTDC_ACQ_CONFIG_MEM_LOG2_MASK   0x000F0000u

/* CTRL (a write that sets ENABLE checks the layout settings) */
#define CTDC_ACQ_CTRL_ENABLE_SHIFT      0u
#define CTDC_ACQ_CTRL_ENABLE_MASK       0x00000001u
#define CTDC_ACQ_CTRL_RD_ENABLE_SHIFT   1u
#define CTDC_ACQ_CTRL_RD_ENABLE_MASK    0x00000002u

/* CMD */
#define CTDC_ACQ_CMD_CLEAR_SHIFT        0u
#define CTDC_ACQ_CMD_CLEAR_MASK         0x00000001u

/* STATUS (CFG_ERR is W1C, the other bits are read-only) */
#define CTDC_ACQ_STATUS_ENABLED_SHIFT   0u
#define CTDC_ACQ_STATUS_ENABLED_MASK    0x00000001u
#define CTDC_ACQ_STATUS_FILLING_SHIFT   1u
#define CTDC_ACQ_STATUS_FILLING_MASK    0x00000002u
#define CTDC_ACQ_STATUS_PRE_FULL_SHIFT  2u
#define CTDC_ACQ_STATUS_PRE_FULL_MASK   0x00000004u
#define CTDC_ACQ_STATUS_REC_SET_SHIFT   3u
#define CTDC_ACQ_STATUS_REC_SET_MASK    0x00000008u
#define CTDC_ACQ_STATUS_FULL_SHIFT      4u
#define CTDC_ACQ_STATUS_FULL_MASK       0x00000010u
#define CTDC_ACQ_STATUS_DONE_SHIFT      5u
#define CTDC_ACQ_STATUS_DONE_MASK       0x00000020u
#define CTDC_ACQ_STATUS_READING_SHIFT   6u
#define CTDC_ACQ_STATUS_READING_MASK    0x00000040u
#define CTDC_ACQ_STATUS_CFG_ERR_SHIFT   8u
#define CTDC_ACQ_STATUS_CFG_ERR_MASK    0x00000100u
#define CTDC_ACQ_STATUS_QUEUED_SHIFT    16u
#define CTDC_ACQ_STATUS_QUEUED_MASK     0x007F0000u

/* INTERRUPTS (IRQ_STATUS and IRQ_ENABLE) */
#define CTDC_ACQ_IRQ_RECORD_SHIFT       0u
#define CTDC_ACQ_IRQ_RECORD_MASK        0x00000001u
#define CTDC_ACQ_IRQ_DONE_SHIFT         1u
#define CTDC_ACQ_IRQ_DONE_MASK          0x00000002u
#define CTDC_ACQ_IRQ_FULL_SHIFT         2u
#define CTDC_ACQ_IRQ_FULL_MASK          0x00000004u
#define CTDC_ACQ_IRQ_ERROR_SHIFT        3u
#define CTDC_ACQ_IRQ_ERROR_MASK         0x00000008u
#define CTDC_ACQ_IRQ_ALL_MASK           0x0000000Fu

/* LAYOUT SETTINGS (written only while ENABLE is clear and no segment is complete or reading) */
#define CTDC_ACQ_SEG_LOG2_SHIFT         0u
#define CTDC_ACQ_SEG_LOG2_MASK          0x0000000Fu
#define CTDC_ACQ_PRE_SHIFT              0u
#define CTDC_ACQ_PRE_MASK               0x00003FFFu
#define CTDC_ACQ_REC_SHIFT              0u
#define CTDC_ACQ_REC_MASK               0x00003FFFu
#define CTDC_ACQ_REC_COUNT_SHIFT        0u
#define CTDC_ACQ_REC_COUNT_MASK         0xFFFFFFFFu
#define CTDC_ACQ_DELAY_SHIFT            0u
#define CTDC_ACQ_DELAY_MASK             0x0000007Fu
#define CTDC_ACQ_TRIG_SRC_TDC_SHIFT     0u
#define CTDC_ACQ_TRIG_SRC_TDC_MASK      0x00000001u
#define CTDC_ACQ_TRIG_SRC_CH_SHIFT      8u
#define CTDC_ACQ_TRIG_SRC_CH_MASK       0x00000700u
#define CTDC_ACQ_DEC_MODE_SHIFT         0u
#define CTDC_ACQ_DEC_MODE_MASK          0x00000003u
#define CTDC_ACQ_DEC_K_SHIFT            8u
#define CTDC_ACQ_DEC_K_MASK             0x00001F00u

/* DEC.MODE values, the decimator's MODE (peak detect needs K >= 1 and an even PRE) */
#define CTDC_ACQ_DEC_MODE_SAMPLE        0u
#define CTDC_ACQ_DEC_MODE_PEAK          1u
#define CTDC_ACQ_DEC_MODE_BOXCAR        2u
#define CTDC_ACQ_DEC_MODE_RESERVED      3u
#define CTDC_ACQ_DEC_K_MAX              16u

/* RD_MASK */
#define CTDC_ACQ_RD_MASK_SHIFT          0u
#define CTDC_ACQ_RD_MASK_MASK           0x0000000Fu

/* COUNTERS (any write clears, saturating) */
#define CTDC_ACQ_TAKEN_COUNT_MASK       0xFFFFFFFFu
#define CTDC_ACQ_READ_COUNT_MASK        0xFFFFFFFFu
#define CTDC_ACQ_BUSY_COUNT_MASK        0xFFFFFFFFu
#define CTDC_ACQ_EARLY_COUNT_MASK       0xFFFFFFFFu
#define CTDC_ACQ_LATE_COUNT_MASK        0xFFFFFFFFu
#define CTDC_ACQ_RANGE_COUNT_MASK       0xFFFFFFFFu
#define CTDC_ACQ_FULL_COUNT_MASK        0xFFFFFFFFu
#define CTDC_ACQ_OVERFLOW_COUNT_MASK    0xFFFFFFFFu
#define CTDC_ACQ_BROKEN_COUNT_MASK      0xFFFFFFFFu
#define CTDC_ACQ_ABORTED_COUNT_MASK     0xFFFFFFFFu

/* HEADER BEAT (bit positions in the 256-bit TDATA, TUSER = 1) */
#define CTDC_ACQ_HDR_TS_LSB             0u
#define CTDC_ACQ_HDR_TS_WIDTH           72u
#define CTDC_ACQ_HDR_SEQ_LSB            72u
#define CTDC_ACQ_HDR_SEQ_WIDTH          16u
#define CTDC_ACQ_HDR_START_LSB          88u
#define CTDC_ACQ_HDR_START_WIDTH        9u
#define CTDC_ACQ_HDR_SEG_LSB            97u
#define CTDC_ACQ_HDR_SEG_WIDTH          6u
#define CTDC_ACQ_HDR_OFF_LSB            103u
#define CTDC_ACQ_HDR_OFF_WIDTH          5u
#define CTDC_ACQ_HDR_SRC_TDC_LSB        108u
#define CTDC_ACQ_HDR_SRC_TDC_WIDTH      1u
#define CTDC_ACQ_HDR_CH_LSB             109u
#define CTDC_ACQ_HDR_CH_WIDTH           3u
#define CTDC_ACQ_HDR_VER_LSB            112u
#define CTDC_ACQ_HDR_VER_WIDTH          8u
#define CTDC_ACQ_HDR_FORCED_LSB         120u
#define CTDC_ACQ_HDR_FORCED_WIDTH       1u
#define CTDC_ACQ_HDR_MODE_LSB           121u
#define CTDC_ACQ_HDR_MODE_WIDTH         2u
#define CTDC_ACQ_HDR_NEGATIVE_LSB       123u
#define CTDC_ACQ_HDR_NEGATIVE_WIDTH     1u
#define CTDC_ACQ_HDR_MASK_LSB           128u
#define CTDC_ACQ_HDR_MASK_WIDTH         4u
#define CTDC_ACQ_HDR_BEATS_LSB          136u
#define CTDC_ACQ_HDR_BEATS_WIDTH        10u
#define CTDC_ACQ_HDR_DEC_MODE_LSB       160u
#define CTDC_ACQ_HDR_DEC_MODE_WIDTH     2u
#define CTDC_ACQ_HDR_DEC_K_LSB          168u
#define CTDC_ACQ_HDR_DEC_K_WIDTH        5u

/* TUSER */
#define CTDC_ACQ_TUSER_HEADER_MASK      0x1u
#define CTDC_ACQ_TUSER_CH_SHIFT         1u
#define CTDC_ACQ_TUSER_CH_MASK          0x6u

#endif
