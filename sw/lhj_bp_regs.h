/* Lomma-HJP build-and-probe engine register map */

#ifndef LHJ_BP_REGS_H
#define LHJ_BP_REGS_H

/* Register offsets */
#define LHJ_BP_REG_ID                0x000u
#define LHJ_BP_REG_VERSION           0x004u
#define LHJ_BP_REG_BUILD_INFO        0x008u
#define LHJ_BP_REG_CONTROL           0x00Cu
#define LHJ_BP_REG_STATUS            0x010u
#define LHJ_BP_REG_EVENTS            0x014u
#define LHJ_BP_REG_IRQ_ENABLE        0x018u
#define LHJ_BP_REG_RING_COUNT        0x020u
#define LHJ_BP_REG_CPL_COUNT         0x024u
#define LHJ_BP_REG_DESC(n)           (0x040u + 4u * (unsigned)(n))
#define LHJ_BP_REG_SUBMIT            0x080u
#define LHJ_BP_REG_CPL_HEAD_LO       0x090u
#define LHJ_BP_REG_CPL_HEAD_ROUNDS   0x094u
#define LHJ_BP_REG_CPL_POP           0x098u
#define LHJ_BP_REG_CPL_HEAD_COUNT_LO 0x0A0u
#define LHJ_BP_REG_CPL_HEAD_COUNT_HI 0x0A4u

/* Identification */
#define LHJ_BP_ID_VALUE      0x4C484A42u
#define LHJ_BP_VERSION_VALUE 0x00010000u

/* VERSION fields */
#define LHJ_BP_VERSION_MAJOR(v) (((v) >> 24) & 0xFFu)
#define LHJ_BP_VERSION_MINOR(v) (((v) >> 16) & 0xFFu)
#define LHJ_BP_VERSION_PATCH(v) ((v) & 0xFFFFu)

/* BUILD_INFO fields */
#define LHJ_BP_BUILD_INFO_BITS_MAX(v)   ((v) & 0xFu)
#define LHJ_BP_BUILD_INFO_RING_DEPTH(v) (((v) >> 16) & 0x7Fu)
#define LHJ_BP_BUILD_INFO_CPL_DEPTH(v)  (((v) >> 24) & 0x7Fu)

/* CONTROL fields */
#define LHJ_BP_CONTROL_ENABLE (1u << 0)
#define LHJ_BP_CONTROL_ABORT  (1u << 1)

/* STATUS fields */
#define LHJ_BP_STATUS_BUSY     (1u << 0)
#define LHJ_BP_STATUS_SWEEPING (1u << 1)

/* EVENTS and IRQ_ENABLE bits */
#define LHJ_BP_EVENT_COMPLETION      (1u << 0)
#define LHJ_BP_EVENT_JOB_ERROR       (1u << 1)
#define LHJ_BP_EVENT_SUBMIT_OVERFLOW (1u << 2)
#define LHJ_BP_EVENTS_MASK           0x7u

/* Ring and queue */
#define LHJ_BP_RING_DEPTH  64u
#define LHJ_BP_CPL_DEPTH   64u
#define LHJ_BP_COUNT_MASK  0x7Fu

/* Descriptor words */
#define LHJ_BP_DESC_BUILD_ADDR_LO 0u
#define LHJ_BP_DESC_BUILD_ADDR_HI 1u
#define LHJ_BP_DESC_PROBE_ADDR_LO 2u
#define LHJ_BP_DESC_PROBE_ADDR_HI 3u
#define LHJ_BP_DESC_BUILD_COUNT   4u
#define LHJ_BP_DESC_PROBE_COUNT   5u
#define LHJ_BP_DESC_FORMAT        6u
#define LHJ_BP_DESC_HASH_LO       7u
#define LHJ_BP_DESC_HASH_HI       8u
#define LHJ_BP_DESC_OUT_ADDR_LO   9u
#define LHJ_BP_DESC_OUT_ADDR_HI   10u
#define LHJ_BP_DESC_CAPACITY_LO   11u
#define LHJ_BP_DESC_CAPACITY_HI   12u
#define LHJ_BP_DESC_OVF_ADDR_LO   13u
#define LHJ_BP_DESC_OVF_ADDR_HI   14u
#define LHJ_BP_DESC_OVF_LENGTH_LO 15u
#define LHJ_BP_DESC_WORDS         16u

/* Upper halves of 48-bit addresses and lengths, with the field above them */
#define LHJ_BP_ADDR_HI(addr)      ((unsigned)((addr) >> 32) & 0xFFFFu)
#define LHJ_BP_OUT_HI_TAG(tag)    (((unsigned)(tag) & 0xFFFFu) << 16)
#define LHJ_BP_OVF_HI_LENGTH(len) (((unsigned)((len) >> 32) & 0xFFFFu) << 16)

/* FORMAT word fields */
#define LHJ_BP_FORMAT_BUILD_SIZE(code) (((unsigned)(code) & 0x7u) << 0)
#define LHJ_BP_FORMAT_PROBE_SIZE(code) (((unsigned)(code) & 0x7u) << 4)
#define LHJ_BP_FORMAT_KEY_64           (1u << 8)
#define LHJ_BP_FORMAT_MODE_HASH        (1u << 9)
#define LHJ_BP_FORMAT_BUILD_CHAIN      (1u << 10)
#define LHJ_BP_FORMAT_PROBE_CHAIN      (1u << 11)
#define LHJ_BP_FORMAT_BITS(n)          (((unsigned)(n) & 0xFu) << 16)
#define LHJ_BP_FORMAT_SHIFT(n)         (((unsigned)(n) & 0x3Fu) << 24)
#define LHJ_BP_FORMAT_IRQ              (1u << 31)

/* Tuple size codes */
#define LHJ_BP_TUPLE_8  0u
#define LHJ_BP_TUPLE_16 1u
#define LHJ_BP_TUPLE_32 2u
#define LHJ_BP_TUPLE_64 3u
#define LHJ_BP_TUPLE_BYTES(code) (8u << (code))

/* Build tuples held in one round */
#define LHJ_BP_NODE_STORE_BYTES 262144u
#define LHJ_BP_NODE_CAPACITY(code) (LHJ_BP_NODE_STORE_BYTES / LHJ_BP_TUPLE_BYTES(code))

/* Completion record */
#define LHJ_BP_CPL_TAG(lo)    ((lo) & 0xFFFFu)
#define LHJ_BP_CPL_STATUS(lo) (((lo) >> 16) & 0xFFu)

/* Status codes */
#define LHJ_BP_STATUS_OK           0x00u
#define LHJ_BP_STATUS_BAD_BITS     0x01u
#define LHJ_BP_STATUS_BAD_TUPLE    0x02u
#define LHJ_BP_STATUS_BAD_PAGE     0x03u
#define LHJ_BP_STATUS_BAD_OUT_ADDR 0x04u
#define LHJ_BP_STATUS_BAD_OVF_ADDR 0x05u
#define LHJ_BP_STATUS_BAD_HASH     0x06u
#define LHJ_BP_STATUS_BAD_RANGE    0x07u
#define LHJ_BP_STATUS_BAD_OVERFLOW 0x08u
#define LHJ_BP_STATUS_READ_ERROR   0x10u
#define LHJ_BP_STATUS_WRITE_ERROR  0x11u
#define LHJ_BP_STATUS_ABORTED      0x12u
#define LHJ_BP_STATUS_CHAIN_ERROR  0x13u
#define LHJ_BP_STATUS_OUTPUT_FULL  0x14u

#endif
