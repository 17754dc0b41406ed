/* Lomma-HJP register map */

#ifndef LHJ_REGS_H
#define LHJ_REGS_H

/* Register offsets */
#define LHJ_REG_ID          0x000u
#define LHJ_REG_VERSION     0x004u
#define LHJ_REG_BUILD_INFO  0x008u
#define LHJ_REG_CONTROL     0x00Cu
#define LHJ_REG_STATUS      0x010u
#define LHJ_REG_EVENTS      0x014u
#define LHJ_REG_IRQ_ENABLE  0x018u
#define LHJ_REG_RING_COUNT  0x020u
#define LHJ_REG_CPL_COUNT   0x024u
#define LHJ_REG_DESC(n)     (0x040u + 4u * (unsigned)(n))
#define LHJ_REG_SUBMIT      0x080u
#define LHJ_REG_CPL_HEAD_LO 0x090u
#define LHJ_REG_CPL_HEAD_HI 0x094u
#define LHJ_REG_CPL_POP     0x098u

/* Page ring registers, paged build */
#define LHJ_REG_PAGE_PUSH_LO   0x0A0u
#define LHJ_REG_PAGE_PUSH_HI   0x0A4u
#define LHJ_REG_PAGE_COUNT     0x0A8u
#define LHJ_REG_PAGE_THRESHOLD 0x0ACu
#define LHJ_REG_PAGE_HEAD_LO   0x0B0u
#define LHJ_REG_PAGE_HEAD_HI   0x0B4u
#define LHJ_REG_PAGE_DISCARD   0x0B8u

/* Identification */
#define LHJ_ID_VALUE      0x4C484A50u
#define LHJ_VERSION_VALUE 0x01000005u

/* VERSION fields */
#define LHJ_VERSION_MAJOR(v) (((v) >> 24) & 0xFFu)
#define LHJ_VERSION_MINOR(v) (((v) >> 16) & 0xFFu)
#define LHJ_VERSION_PATCH(v) ((v) & 0xFFFFu)

/* BUILD_INFO fields */
#define LHJ_BUILD_INFO_PAGED           (1u << 0)
#define LHJ_BUILD_INFO_BITS_MAX(v)     (((v) >> 8) & 0xFu)
#define LHJ_BUILD_INFO_RING_DEPTH(v)   (((v) >> 16) & 0x7Fu)
#define LHJ_BUILD_INFO_CPL_DEPTH(v)    (((v) >> 24) & 0x7Fu)

/* CONTROL fields */
#define LHJ_CONTROL_ENABLE (1u << 0)
#define LHJ_CONTROL_ABORT  (1u << 1)

/* STATUS fields */
#define LHJ_STATUS_BUSY      (1u << 0)
#define LHJ_STATUS_PAGE_WAIT (1u << 1)

/* EVENTS and IRQ_ENABLE bits */
#define LHJ_EVENT_COMPLETION      (1u << 0)
#define LHJ_EVENT_JOB_ERROR       (1u << 1)
#define LHJ_EVENT_SUBMIT_OVERFLOW (1u << 2)
#define LHJ_EVENT_PAGE_LOW        (1u << 3)
#define LHJ_EVENT_PAGE_OVERFLOW   (1u << 4)
#define LHJ_EVENT_PAGE_MISMATCH   (1u << 5)

/* Descriptor words */
#define LHJ_DESC_IN_ADDR_LO   0u
#define LHJ_DESC_IN_ADDR_HI   1u
#define LHJ_DESC_OUT_ADDR_LO  2u
#define LHJ_DESC_OUT_ADDR_HI  3u
#define LHJ_DESC_META_ADDR_LO 4u
#define LHJ_DESC_META_ADDR_HI 5u
#define LHJ_DESC_LENGTH       6u
#define LHJ_DESC_FORMAT       7u
#define LHJ_DESC_HASH_LO      8u
#define LHJ_DESC_HASH_HI      9u
#define LHJ_DESC_TAG          10u
#define LHJ_DESC_WORDS        16u

/* FORMAT word fields */
#define LHJ_FORMAT_TUPLE_SIZE(code) (((unsigned)(code) & 0x7u) << 0)
#define LHJ_FORMAT_KEY_64           (1u << 4)
#define LHJ_FORMAT_MODE_HASH        (1u << 5)
#define LHJ_FORMAT_BITS(n)          (((unsigned)(n) & 0xFu) << 8)
#define LHJ_FORMAT_SHIFT(n)         (((unsigned)(n) & 0x3Fu) << 16)
#define LHJ_FORMAT_PAGE_SIZE(code)  (((unsigned)(code) & 0x7u) << 24)
#define LHJ_FORMAT_IRQ              (1u << 31)

/* Tuple size codes */
#define LHJ_TUPLE_8  0u
#define LHJ_TUPLE_16 1u
#define LHJ_TUPLE_32 2u
#define LHJ_TUPLE_64 3u

/* Page size codes */
#define LHJ_PAGE_4K  0u
#define LHJ_PAGE_8K  1u
#define LHJ_PAGE_16K 2u
#define LHJ_PAGE_32K 3u
#define LHJ_PAGE_64K 4u
#define LHJ_PAGE_BYTES(code) (4096u << (code))

/* Page ring fields */
#define LHJ_PAGE_RING_DEPTH       256u
#define LHJ_PAGE_COUNT_MASK       0x1FFu
#define LHJ_PAGE_THRESHOLD_MASK   0x1FFu
#define LHJ_PAGE_PUSH_LO(addr, code) (((unsigned)(addr) & 0xFFFFF000u) | ((unsigned)(code) & 0x7u))
#define LHJ_PAGE_PUSH_HI(addr)       ((unsigned)((addr) >> 32) & 0xFFFFu)
#define LHJ_PAGE_HEAD_ADDR_LO(lo)    ((lo) & 0xFFFFF000u)
#define LHJ_PAGE_HEAD_SIZE(lo)       ((lo) & 0x7u)
#define LHJ_PAGE_HEAD_ADDR_HI(hi)    ((hi) & 0xFFFFu)

/* Page header, byte offsets */
#define LHJ_PAGE_HDR_NEXT      0u
#define LHJ_PAGE_HDR_COUNT     8u
#define LHJ_PAGE_HDR_PARTITION 12u
#define LHJ_PAGE_HDR_FLAGS     14u
#define LHJ_PAGE_HDR_SIZE      15u
#define LHJ_PAGE_HDR_BYTES     64u
#define LHJ_PAGE_FLAG_LAST     (1u << 0)

/* Directory entry, byte offsets */
#define LHJ_DIR_HEAD        0u
#define LHJ_DIR_COUNT       8u
#define LHJ_DIR_PAGES       12u
#define LHJ_DIR_ENTRY_BYTES 16u

/* Completion record */
#define LHJ_CPL_TAG(lo)    ((lo) & 0xFFFFu)
#define LHJ_CPL_STATUS(lo) (((lo) >> 16) & 0xFFu)

/* Status codes */
#define LHJ_STATUS_OK            0x00u
#define LHJ_STATUS_BAD_BITS      0x01u
#define LHJ_STATUS_BAD_TUPLE     0x02u
#define LHJ_STATUS_BAD_PAGE      0x03u
#define LHJ_STATUS_BAD_OUT_ADDR  0x04u
#define LHJ_STATUS_BAD_META_ADDR 0x05u
#define LHJ_STATUS_BAD_HASH      0x06u
#define LHJ_STATUS_BAD_RANGE     0x07u
#define LHJ_STATUS_READ_ERROR    0x10u
#define LHJ_STATUS_WRITE_ERROR   0x11u
#define LHJ_STATUS_ABORTED       0x12u

#endif
