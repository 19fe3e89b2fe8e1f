/* Register map of the Gavial-MSM engine. */
#ifndef GV_MSM_REGS_H
#define GV_MSM_REGS_H

#include <stdint.h>

/* IDENTIFICATION AND BUILD */
#define GV_REG_ID              0x000u
#define GV_REG_VERSION         0x004u
#define GV_REG_PARAM0          0x008u
#define GV_REG_PARAM1          0x00Cu

#define GV_ID_VALUE            0x47564D53u /* "GVMS" */
#define GV_VERSION_VALUE       0x00010000u /* major 31:16, minor 15:0 */
#define GV_VERSION_MAJOR_SHIFT 16
#define GV_VERSION_MINOR_MASK  0x0000FFFFu
#define GV_PARAM0_FIELD_BITS_SHIFT   0
#define GV_PARAM0_FIELD_BITS_MASK    0x0000FFFFu
#define GV_PARAM0_WINDOW_BITS_SHIFT  16
#define GV_PARAM0_WINDOW_BITS_MASK   0x00FF0000u
#define GV_PARAM0_NUM_WINDOWS_SHIFT  24
#define GV_PARAM0_NUM_WINDOWS_MASK   0xFF000000u
#define GV_PARAM1_BATCH_MAX_SHIFT    0
#define GV_PARAM1_BATCH_MAX_MASK     0x0000FFFFu
#define GV_PARAM1_SCALAR_BITS_SHIFT  16
#define GV_PARAM1_SCALAR_BITS_MASK   0x01FF0000u

/* CONTROL AND STATUS */
#define GV_REG_CTRL            0x010u
#define GV_CTRL_ENABLE         (1u << 0)
#define GV_CTRL_ABORT          (1u << 1)

#define GV_REG_STATUS          0x014u
#define GV_STATUS_BUSY         (1u << 0)
#define GV_STATUS_PFAULT       (1u << 1)
#define GV_STATUS_WERR         (1u << 2)
#define GV_STATUS_HALTED       (1u << 3)

/* RINGS */
#define GV_REG_DRING_BASE_LO   0x020u
#define GV_REG_DRING_BASE_HI   0x024u
#define GV_REG_CRING_BASE_LO   0x028u
#define GV_REG_CRING_BASE_HI   0x02Cu
#define GV_REG_RING_LOG2       0x030u
#define GV_REG_RING_HEAD       0x034u
#define GV_REG_RING_TAIL       0x038u
#define GV_RING_LOG2_MAX       16u

/* INTERRUPTS */
#define GV_REG_IRQ_STATUS      0x040u
#define GV_REG_IRQ_ENABLE      0x044u
#define GV_IRQ_DONE            (1u << 0)
#define GV_IRQ_ERROR           (1u << 1)
#define GV_IRQ_PFAULT          (1u << 2)
#define GV_IRQ_WERR            (1u << 3)

/* SCRUBBING */
#define GV_REG_SCRUB_CTRL      0x050u
#define GV_SCRUB_ENABLE        (1u << 0)
#define GV_REG_SCRUB_INTERVAL  0x054u

/* PASS TIME-OUT */
/* Cycles without progress that end a pass, 0 turns the time-out off. */
#define GV_REG_PASS_TIMEOUT    0x058u
#define GV_PASS_TIMEOUT_RESET  0x00100000u
#define GV_PASS_TIMEOUT_MIN    0x00010000u

/* FAULT COUNTERS */
#define GV_REG_CNT_ECC_CORR    0x060u
#define GV_REG_CNT_ECC_UNCORR  0x064u
#define GV_REG_CNT_RETRY       0x068u
#define GV_REG_CNT_PFAULT      0x06Cu
#define GV_REG_CNT_RECHECK     0x070u
#define GV_REG_CNT_TIMEOUT     0x074u

/* PERFORMANCE COUNTERS */
/* Read _LO first: it latches the matching _HI word, which then reads the latched copy. */
#define GV_REG_PERF_BUSY_LO    0x080u
#define GV_REG_PERF_BUSY_HI    0x084u
#define GV_REG_PERF_ADDS_LO    0x088u
#define GV_REG_PERF_ADDS_HI    0x08Cu
#define GV_REG_PERF_BATCHES    0x090u
#define GV_REG_PERF_SLOTS_LO   0x094u
#define GV_REG_PERF_SLOTS_HI   0x098u

/* DESCRIPTOR, 64 BYTES */
#define GV_DESC_BYTES          64u
#define GV_DESC_POINT_BASE     0x00u
#define GV_DESC_SCALAR_BASE    0x08u
#define GV_DESC_COUNT          0x10u
#define GV_DESC_FIRST_WINDOW   0x14u
#define GV_DESC_WINDOW_COUNT   0x15u
#define GV_DESC_FLAGS          0x16u
#define GV_DESC_TAG            0x18u
#define GV_DESC_RESERVED       0x20u
#define GV_DESC_MAX_COUNT      (1u << 24)
#define GV_ARRAY_ALIGN         512u

/* COMPLETION RECORD, 128 BYTES */
#define GV_REC_BYTES           128u
#define GV_REC_STATUS          0x00u
#define GV_REC_STATUS_SHIFT    0
#define GV_REC_STATUS_MASK     0x0000000Fu
#define GV_REC_REASON_SHIFT    4
#define GV_REC_REASON_MASK     0x000000F0u
#define GV_REC_BAD_INDEX       0x04u
#define GV_REC_TAG             0x08u
#define GV_REC_RETRIES         0x10u
#define GV_REC_RESULT          0x20u

/* JOB STATUS */
#define GV_ST_OK               0x0u
#define GV_ST_BAD_INPUT        0x1u
#define GV_ST_BAD_DESC         0x2u
#define GV_ST_DESC_ERROR       0x3u
#define GV_ST_ABORTED          0x4u
#define GV_ST_PERM_FAULT       0x5u

/* REASON CODES */
#define GV_RSN_NONE            0x0u
#define GV_RSN_BUS_ERROR       0x1u
#define GV_RSN_ENCODING        0x2u
#define GV_RSN_X_RANGE         0x3u
#define GV_RSN_Y_RANGE         0x4u
#define GV_RSN_SCALAR_RANGE    0x5u
#define GV_RSN_OFF_CURVE       0x6u
#define GV_RSN_DESC_COUNT      0x8u
#define GV_RSN_DESC_ALIGN      0x9u
#define GV_RSN_DESC_WINDOW     0xAu
#define GV_RSN_DESC_RSVD       0xBu

#endif
