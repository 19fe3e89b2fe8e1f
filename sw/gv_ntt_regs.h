/* Register map of the Gavial-NTT engine. */
#ifndef GV_NTT_REGS_H
#define GV_NTT_REGS_H

#include <stdint.h>

/* IDENTIFICATION AND BUILD */
#define GV_NTT_REG_ID              0x000u
#define GV_NTT_REG_VERSION         0x004u
#define GV_NTT_REG_PARAM0          0x008u
#define GV_NTT_REG_PARAM1          0x00Cu

#define GV_NTT_ID_VALUE            0x47564E54u /* "GVNT" */
#define GV_NTT_VERSION_VALUE       0x00000001u /* major 31:16, minor 15:0 */
#define GV_NTT_PARAM0_FIELD_BITS_SHIFT   0
#define GV_NTT_PARAM0_FIELD_BITS_MASK    0x0000FFFFu
#define GV_NTT_PARAM0_SUB_LOG_MAX_SHIFT  16
#define GV_NTT_PARAM0_SUB_LOG_MAX_MASK   0x00FF0000u
#define GV_NTT_PARAM0_LOG_MAX_SHIFT      24
#define GV_NTT_PARAM0_LOG_MAX_MASK       0xFF000000u
#define GV_NTT_PARAM1_WBUF_DEPTH_SHIFT   0
#define GV_NTT_PARAM1_WBUF_DEPTH_MASK    0x0000FFFFu
#define GV_NTT_PARAM1_LANDING_SHIFT      16
#define GV_NTT_PARAM1_LANDING_MASK       0x00FF0000u

/* CONTROL AND STATUS */
#define GV_NTT_REG_CTRL            0x010u
#define GV_NTT_CTRL_ENABLE         (1u << 0)
#define GV_NTT_CTRL_ABORT          (1u << 1)

#define GV_NTT_REG_STATUS          0x014u
#define GV_NTT_STATUS_BUSY         (1u << 0)
#define GV_NTT_STATUS_PFAULT       (1u << 1)
#define GV_NTT_STATUS_WERR         (1u << 2)
#define GV_NTT_STATUS_HALTED       (1u << 3)
#define GV_NTT_STATUS_TABLES_READY (1u << 4)
#define GV_NTT_STATUS_RTIMEOUT     (1u << 5)

/* RINGS, 128-BYTE DESCRIPTOR SLOTS */
#define GV_NTT_REG_DRING_BASE_LO   0x020u
#define GV_NTT_REG_DRING_BASE_HI   0x024u
#define GV_NTT_REG_CRING_BASE_LO   0x028u
#define GV_NTT_REG_CRING_BASE_HI   0x02Cu
#define GV_NTT_REG_RING_LOG2       0x030u
#define GV_NTT_REG_RING_HEAD       0x034u
#define GV_NTT_REG_RING_TAIL       0x038u
#define GV_NTT_RING_LOG2_MAX       16u

/* INTERRUPTS */
#define GV_NTT_REG_IRQ_STATUS      0x040u
#define GV_NTT_REG_IRQ_ENABLE      0x044u
#define GV_NTT_IRQ_DONE            (1u << 0)
#define GV_NTT_IRQ_ERROR           (1u << 1)
#define GV_NTT_IRQ_PFAULT          (1u << 2)
#define GV_NTT_IRQ_WERR            (1u << 3)
#define GV_NTT_IRQ_RTIMEOUT        (1u << 4)

/* SCRUBBING OF THE TABLES */
#define GV_NTT_REG_SCRUB_CTRL      0x050u
#define GV_NTT_SCRUB_ENABLE        (1u << 0)
#define GV_NTT_REG_SCRUB_INTERVAL  0x054u

/* PASS TIME-OUT */
/* Cycles without progress that end a pass, 0 turns the time-out off. */
#define GV_NTT_REG_PASS_TIMEOUT    0x058u
#define GV_NTT_PASS_TIMEOUT_RESET  0x00100000u
#define GV_NTT_PASS_TIMEOUT_MIN    0x00010000u

/* FAULT COUNTERS */
#define GV_NTT_REG_CNT_ECC_CORR    0x060u
#define GV_NTT_REG_CNT_ECC_UNCORR  0x064u
#define GV_NTT_REG_CNT_RETRY       0x068u
#define GV_NTT_REG_CNT_PFAULT      0x06Cu
#define GV_NTT_REG_CNT_TABLE_MISS  0x070u
#define GV_NTT_REG_CNT_TIMEOUT     0x074u

/* PERFORMANCE COUNTERS */
/* Read _LO first: it latches the matching _HI word, which then reads the latched copy. */
#define GV_NTT_REG_PERF_BUSY_LO    0x080u
#define GV_NTT_REG_PERF_BUSY_HI    0x084u
#define GV_NTT_REG_PERF_ELEMS_LO   0x088u
#define GV_NTT_REG_PERF_ELEMS_HI   0x08Cu
#define GV_NTT_REG_PERF_PASSES     0x090u
#define GV_NTT_REG_PERF_SETUP      0x094u

/* DESCRIPTOR, 128 BYTES */
#define GV_NTT_DESC_BYTES          128u
#define GV_NTT_DESC_SRC            0x00u
#define GV_NTT_DESC_DST            0x08u
#define GV_NTT_DESC_SCRATCH        0x10u
#define GV_NTT_DESC_LOG_SIZE       0x18u /* one byte */
#define GV_NTT_DESC_FLAGS          0x19u /* one byte */
#define GV_NTT_DESC_BATCH          0x1Cu /* four bytes */
#define GV_NTT_DESC_TAG            0x20u
#define GV_NTT_DESC_SHIFT          0x40u /* 32 bytes, little-endian */
#define GV_NTT_DESC_SHIFT_INV      0x60u /* 32 bytes, little-endian */
#define GV_NTT_FLAG_INVERSE        (1u << 0)
#define GV_NTT_FLAG_COSET          (1u << 1)
#define GV_NTT_ELEM_BYTES          32u
#define GV_NTT_ARRAY_ALIGN         512u

/* COMPLETION RECORD, 128 BYTES */
#define GV_NTT_REC_BYTES           128u
#define GV_NTT_REC_STATUS          0x00u
#define GV_NTT_REC_STATUS_SHIFT    0
#define GV_NTT_REC_STATUS_MASK     0x0000000Fu
#define GV_NTT_REC_REASON_SHIFT    4
#define GV_NTT_REC_REASON_MASK     0x000000F0u
#define GV_NTT_REC_PASS_SHIFT      8
#define GV_NTT_REC_PASS_MASK       0x00000700u
#define GV_NTT_REC_BAD_INDEX       0x04u
#define GV_NTT_REC_TAG             0x08u
#define GV_NTT_REC_RETRIES         0x10u
#define GV_NTT_REC_PASSES          0x14u

/* PASSES, AS REPORTED IN THE RECORD */
#define GV_NTT_PASS_ONE            0x0u
#define GV_NTT_PASS_A              0x1u
#define GV_NTT_PASS_B              0x2u
#define GV_NTT_PASS_C              0x3u
#define GV_NTT_PASS_D              0x4u
#define GV_NTT_PASS_E              0x5u

/* JOB STATUS */
#define GV_NTT_ST_OK               0x0u
#define GV_NTT_ST_BAD_INPUT        0x1u
#define GV_NTT_ST_BAD_DESC         0x2u
#define GV_NTT_ST_DESC_ERROR       0x3u
#define GV_NTT_ST_ABORTED          0x4u
#define GV_NTT_ST_PERM_FAULT       0x5u
#define GV_NTT_ST_BUFFER_ERROR     0x6u
#define GV_NTT_ST_WRITE_ERROR      0x7u

/* REASON CODES */
#define GV_NTT_RSN_NONE            0x0u
#define GV_NTT_RSN_BUS_ERROR       0x1u
#define GV_NTT_RSN_RANGE           0x2u
#define GV_NTT_RSN_CHECKSUM        0x3u
#define GV_NTT_RSN_SCALE           0x4u
#define GV_NTT_RSN_ECC             0x5u
#define GV_NTT_RSN_ELEMENT_SUM     0x6u
#define GV_NTT_RSN_TIMEOUT         0x7u
#define GV_NTT_RSN_DESC_SIZE       0x8u
#define GV_NTT_RSN_DESC_ALIGN      0x9u
#define GV_NTT_RSN_DESC_SPACE      0xAu
#define GV_NTT_RSN_DESC_OVERLAP    0xBu
#define GV_NTT_RSN_DESC_SHIFT      0xCu
#define GV_NTT_RSN_DESC_RSVD       0xDu
#define GV_NTT_RSN_TABLE           0xEu

#endif
