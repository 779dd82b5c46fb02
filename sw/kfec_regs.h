#ifndef KFEC_REGS_H
#define KFEC_REGS_H

#include <stddef.h>
#include <stdint.h>

/* GLOBAL REGISTERS */
#define KFEC_ID                     0x000u
#define KFEC_VERSION                0x004u
#define KFEC_IRQ_STATUS             0x010u
#define KFEC_IRQ_ENABLE             0x014u
#define KFEC_LOGMAP0                0x020u
#define KFEC_LOGMAP1                0x024u
#define KFEC_LOGMAP2                0x028u
#define KFEC_LOGMAP3                0x02Cu
#define KFEC_LOGMAP(t)              (KFEC_LOGMAP0 + 4u * (t))

#define KFEC_ID_VALUE               0x4B464543u
#define KFEC_VERSION_VALUE          0x00010002u

#define KFEC_NUM_QUEUES             4u
#define KFEC_IRQ_CQ_DONE_SHIFT      0u
#define KFEC_IRQ_CQ_DONE_MASK       0x0000000Fu
#define KFEC_IRQ_Q_ERROR_SHIFT      4u
#define KFEC_IRQ_Q_ERROR_MASK       0x000000F0u
#define KFEC_IRQ_CQ_DONE(q)         (1u << (KFEC_IRQ_CQ_DONE_SHIFT + (q)))
#define KFEC_IRQ_Q_ERROR(q)         (1u << (KFEC_IRQ_Q_ERROR_SHIFT + (q)))

#define KFEC_NUM_LOGMAP_TABLES      4u
#define KFEC_LOGMAP_ENTRIES         8u
#define KFEC_LOGMAP_T_MAX           7u
#define KFEC_LOGMAP_T_SHIFT(i)      (3u * (i))
#define KFEC_LOGMAP_T_MASK(i)       (0x7u << KFEC_LOGMAP_T_SHIFT(i))
#define KFEC_LOGMAP_S_MAX           3u
#define KFEC_LOGMAP_S_SHIFT         24u
#define KFEC_LOGMAP_S_MASK          0x03000000u
#define KFEC_LOGMAP_MASK            0x03FFFFFFu
#define KFEC_LOGMAP_T(i, value)     (((uint32_t)(value) & KFEC_LOGMAP_T_MAX) << KFEC_LOGMAP_T_SHIFT(i))
#define KFEC_LOGMAP_S(value)        (((uint32_t)(value) & KFEC_LOGMAP_S_MAX) << KFEC_LOGMAP_S_SHIFT)
/* S 1, T = 3, 2, 1, 1, 0, 0, 0, 0: the table for channel LLRs at four times the true LLR */
#define KFEC_LOGMAP_RESET           0x01000253u

/* QUEUE REGISTERS */
#define KFEC_QUEUE_BASE             0x100u
#define KFEC_QUEUE_STRIDE           0x080u
#define KFEC_QUEUE_REG(q, offset)   (KFEC_QUEUE_BASE + KFEC_QUEUE_STRIDE * (q) + (offset))

#define KFEC_SQ_BASE_LO             0x00u
#define KFEC_SQ_BASE_HI             0x04u
#define KFEC_CQ_BASE_LO             0x08u
#define KFEC_CQ_BASE_HI             0x0Cu
#define KFEC_RING_SIZE              0x10u
#define KFEC_SQ_TAIL                0x14u
#define KFEC_SQ_HEAD                0x18u
#define KFEC_CQ_TAIL                0x1Cu
#define KFEC_CQ_HEAD                0x20u
#define KFEC_CTRL                   0x24u
#define KFEC_STATUS                 0x28u
#define KFEC_COAL_COUNT             0x2Cu
#define KFEC_COAL_TIMER             0x30u
#define KFEC_ERR_ADDR_LO            0x34u
#define KFEC_ERR_ADDR_HI            0x38u
#define KFEC_ERR_INFO               0x3Cu
#define KFEC_STATS_FIRST            0x40u
#define KFEC_STATS_LAST             0x7Cu
#define KFEC_STAT_JOBS              0x40u
#define KFEC_STAT_CBS               0x44u
#define KFEC_STAT_CRC_FAIL          0x48u
#define KFEC_STAT_ERRORS            0x4Cu
#define KFEC_STAT_HALF_ITERS        0x50u
#define KFEC_STAT_CLEAR             0x7Cu

#define KFEC_SQ_BASE_ALIGN          64u
#define KFEC_CQ_BASE_ALIGN          16u
#define KFEC_SQ_BASE_LO_MASK        0xFFFFFFC0u
#define KFEC_CQ_BASE_LO_MASK        0xFFFFFFF0u

#define KFEC_RING_SQ_LOG2_SHIFT     0u
#define KFEC_RING_SQ_LOG2_MASK      0x0000000Fu
#define KFEC_RING_CQ_LOG2_SHIFT     8u
#define KFEC_RING_CQ_LOG2_MASK      0x00000F00u
#define KFEC_RING_LOG2_MIN          1u
#define KFEC_RING_LOG2_MAX          8u
#define KFEC_RING_SIZE_VALUE(sq_log2, cq_log2) \
  (((uint32_t)(sq_log2) << KFEC_RING_SQ_LOG2_SHIFT) | ((uint32_t)(cq_log2) << KFEC_RING_CQ_LOG2_SHIFT))

#define KFEC_INDEX_MASK             0x000000FFu

#define KFEC_CTRL_ENABLE            0x00000001u
#define KFEC_CTRL_ABORT             0x00000002u

#define KFEC_STATUS_STATE_SHIFT     0u
#define KFEC_STATUS_STATE_MASK      0x00000003u
#define KFEC_STATUS_IN_FLIGHT_SHIFT 4u
#define KFEC_STATUS_IN_FLIGHT_MASK  0x00000070u
#define KFEC_STATUS_DROPPED_SHIFT   8u
#define KFEC_STATUS_DROPPED_MASK    0x0000FF00u
#define KFEC_STATUS_PHASE_SHIFT     16u
#define KFEC_STATUS_PHASE_MASK      0x00010000u

#define KFEC_STATE_IDLE             0u
#define KFEC_STATE_ENABLED          1u
#define KFEC_STATE_DRAINING         2u
#define KFEC_STATE_ERROR            3u

#define KFEC_STAT_CLEAR_ALL         0x00000001u
#define KFEC_STAT_MAX               0xFFFFFFFFu

#define KFEC_COAL_COUNT_MASK        0x000000FFu
#define KFEC_COAL_TIMER_MASK        0x00FFFFFFu

#define KFEC_ERR_INFO_INDEX_SHIFT   0u
#define KFEC_ERR_INFO_INDEX_MASK    0x000000FFu
#define KFEC_ERR_INFO_KIND_SHIFT    8u
#define KFEC_ERR_INFO_KIND_MASK     0x00000700u
#define KFEC_ERR_INFO_VALID         0x80000000u

#define KFEC_ERR_KIND_FETCH         1u
#define KFEC_ERR_KIND_DATA_READ     2u
#define KFEC_ERR_KIND_DATA_WRITE    3u
#define KFEC_ERR_KIND_COMPLETION    4u

/* DESCRIPTOR */
#define KFEC_OP_TURBO_DECODE        0u
#define KFEC_OP_TURBO_ENCODE        1u
#define KFEC_OP_CONV_DECODE         2u
#define KFEC_OP_CONV_ENCODE         3u
#define KFEC_OP_LDPC_DECODE         4u

#define KFEC_DESC_FLAG_COMBINE      0x01u
#define KFEC_DESC_ET_SHIFT          1u
#define KFEC_DESC_ET_MASK           0x06u
#define KFEC_ET_OFF                 0u
#define KFEC_ET_CRC                 1u
#define KFEC_ET_UNCHANGED           2u  /* turbo decode */
#define KFEC_ET_SYNDROME            2u  /* LDPC decode */
#define KFEC_DESC_FLAG_LOGMAP       0x08u  /* turbo decode only */
#define KFEC_DESC_TABLE_SHIFT       4u     /* turbo decode only */
#define KFEC_DESC_TABLE_MASK        0x30u
#define KFEC_DESC_TABLE(t)          ((uint8_t)(((t) << KFEC_DESC_TABLE_SHIFT) & KFEC_DESC_TABLE_MASK))

#define KFEC_TB_CRC_POLY_MASK       0x00FFFFFFu
#define KFEC_TB_CRC_LEN_SHIFT       24u
#define KFEC_TB_CRC_VALUE(poly, len) \
  (((uint32_t)(poly) & KFEC_TB_CRC_POLY_MASK) | ((uint32_t)(len) << KFEC_TB_CRC_LEN_SHIFT))

/* Little-endian layout, as the block reads it from memory. */
struct kfec_desc {
  uint8_t opcode;
  uint8_t flags;
  uint8_t max_iter;
  uint8_t reserved_3;
  uint32_t sw_tag;
  uint32_t tb_size;
  uint32_t tb_crc;     /* [23:0] polynomial, [31:24] length */
  uint8_t c;
  uint8_t c_minus;
  uint8_t filler;
  uint8_t reserved_19;
  uint16_t k_plus;
  uint16_t k_minus;
  union {
    struct {
      uint16_t f1_plus;
      uint16_t f2_plus;
      uint16_t f1_minus;
      uint16_t f2_minus;
    };
    uint64_t ldpc_table_addr;  /* LDPC decode, 8-byte aligned */
  };
  uint16_t e0;
  uint16_t e1;
  uint8_t e_switch;
  uint8_t rv;
  uint8_t cols;
  uint8_t reserved_39;
  uint64_t input_addr;
  uint64_t output_addr;
  uint64_t harq_addr;
};

_Static_assert(sizeof(struct kfec_desc) == 64, "descriptor is 64 bytes");
_Static_assert(offsetof(struct kfec_desc, sw_tag) == 4, "descriptor sw_tag offset");
_Static_assert(offsetof(struct kfec_desc, tb_crc) == 12, "descriptor tb_crc offset");
_Static_assert(offsetof(struct kfec_desc, c) == 16, "descriptor c offset");
_Static_assert(offsetof(struct kfec_desc, k_plus) == 20, "descriptor k_plus offset");
_Static_assert(offsetof(struct kfec_desc, f1_plus) == 24, "descriptor f1_plus offset");
_Static_assert(offsetof(struct kfec_desc, ldpc_table_addr) == 24, "descriptor code-table offset");
_Static_assert(offsetof(struct kfec_desc, e0) == 32, "descriptor e0 offset");
_Static_assert(offsetof(struct kfec_desc, e_switch) == 36, "descriptor e_switch offset");
_Static_assert(offsetof(struct kfec_desc, cols) == 38, "descriptor cols offset");
_Static_assert(offsetof(struct kfec_desc, input_addr) == 40, "descriptor input_addr offset");
_Static_assert(offsetof(struct kfec_desc, output_addr) == 48, "descriptor output_addr offset");
_Static_assert(offsetof(struct kfec_desc, harq_addr) == 56, "descriptor harq_addr offset");

/* LDPC CODE TABLE */
#define KFEC_LDPC_Z_MIN             8u
#define KFEC_LDPC_Z_MAX             96u
#define KFEC_LDPC_NB_MAX            24u
#define KFEC_LDPC_MB_MIN            4u
#define KFEC_LDPC_MB_MAX            12u
#define KFEC_LDPC_KB_MIN            1u
#define KFEC_LDPC_KB_MAX            20u
#define KFEC_LDPC_CIRCULANTS_MAX    96u
#define KFEC_LDPC_ROW_WEIGHT_MIN    2u   /* circulants per block row */
#define KFEC_LDPC_ROW_WEIGHT_MAX    20u
#define KFEC_LDPC_K_MAX             (KFEC_LDPC_KB_MAX * KFEC_LDPC_Z_MAX)
#define KFEC_LDPC_N_MAX             (KFEC_LDPC_NB_MAX * KFEC_LDPC_Z_MAX)
#define KFEC_LDPC_RVS               4u

#define KFEC_LDPC_TABLE_ALIGN       8u
#define KFEC_LDPC_HDR_Z             0u   /* byte offsets in the table */
#define KFEC_LDPC_HDR_NB            1u
#define KFEC_LDPC_HDR_MB            2u
#define KFEC_LDPC_HDR_CIRCULANTS    3u
#define KFEC_LDPC_HDR_K0(rv)        (8u + 2u * (rv))
#define KFEC_LDPC_HDR_BYTES         16u
#define KFEC_LDPC_ENTRY_BYTES       2u
#define KFEC_LDPC_ENTRY(j)          (KFEC_LDPC_HDR_BYTES + KFEC_LDPC_ENTRY_BYTES * (j))
#define KFEC_LDPC_TABLE_BYTES(count) KFEC_LDPC_ENTRY(count)
#define KFEC_LDPC_TABLE_BYTES_MAX   KFEC_LDPC_TABLE_BYTES(KFEC_LDPC_CIRCULANTS_MAX)

#define KFEC_LDPC_ENTRY_SHIFT_SHIFT  0u
#define KFEC_LDPC_ENTRY_SHIFT_MASK   0x007Fu
#define KFEC_LDPC_ENTRY_COLUMN_SHIFT 8u
#define KFEC_LDPC_ENTRY_COLUMN_MASK  0x1F00u
#define KFEC_LDPC_ENTRY_LAST         0x8000u  /* last circulant of its block row */
#define KFEC_LDPC_ENTRY_VALUE(column, shift, last) \
  ((uint16_t)((((uint32_t)(shift) << KFEC_LDPC_ENTRY_SHIFT_SHIFT) & KFEC_LDPC_ENTRY_SHIFT_MASK) | \
              (((uint32_t)(column) << KFEC_LDPC_ENTRY_COLUMN_SHIFT) & KFEC_LDPC_ENTRY_COLUMN_MASK) | \
              ((last) ? KFEC_LDPC_ENTRY_LAST : 0u)))

/* Little-endian header, followed by circulants 16-bit entries in processing order */
struct kfec_ldpc_table_header {
  uint8_t z;
  uint8_t nb;
  uint8_t mb;
  uint8_t circulants;
  uint32_t reserved_4;
  uint16_t k0[KFEC_LDPC_RVS];
};

_Static_assert(sizeof(struct kfec_ldpc_table_header) == KFEC_LDPC_HDR_BYTES, "code-table header is 16 bytes");
_Static_assert(offsetof(struct kfec_ldpc_table_header, circulants) == KFEC_LDPC_HDR_CIRCULANTS,
               "code-table circulant count offset");
_Static_assert(offsetof(struct kfec_ldpc_table_header, k0) == KFEC_LDPC_HDR_K0(0), "code-table k0 offset");

/* COMPLETION ENTRY */
#define KFEC_STATUS_OK              0u
#define KFEC_STATUS_CRC_FAIL        1u
#define KFEC_STATUS_DESC_ERROR      2u
#define KFEC_STATUS_BUS_ERROR       3u
#define KFEC_STATUS_ABORTED         4u

#define KFEC_CQE_FLAG_PHASE         0x01u
#define KFEC_CQE_FLAG_TB_CRC_CHECKED 0x02u
#define KFEC_CQE_FLAG_TB_CRC_PASS   0x04u

struct kfec_cqe {
  uint32_t sw_tag;
  uint16_t sq_index;
  uint8_t status;
  uint8_t flags;
  uint16_t half_iters;  /* iterations for LDPC decode */
  uint8_t cb_crc_fail;
  uint8_t cb_count;
  uint32_t reserved_12;
};

_Static_assert(sizeof(struct kfec_cqe) == 16, "completion entry is 16 bytes");
_Static_assert(offsetof(struct kfec_cqe, sq_index) == 4, "completion sq_index offset");
_Static_assert(offsetof(struct kfec_cqe, status) == 6, "completion status offset");
_Static_assert(offsetof(struct kfec_cqe, flags) == 7, "completion flags offset");
_Static_assert(offsetof(struct kfec_cqe, half_iters) == 8, "completion half_iters offset");
_Static_assert(offsetof(struct kfec_cqe, cb_crc_fail) == 10, "completion cb_crc_fail offset");
_Static_assert(offsetof(struct kfec_cqe, cb_count) == 11, "completion cb_count offset");

#endif
