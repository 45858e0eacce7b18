/* Marias-QAE registers, descriptors and completion records for firmware */
#ifndef QAE_REGS_H
#define QAE_REGS_H

#include <stdint.h>

/* Identification */
#define QAE_ID_VALUE 0x51414531u
#define QAE_VERSION 0x0100u

/* Global registers */
#define QAE_REG_ID 0x000u
#define QAE_REG_CONFIG 0x004u
#define QAE_REG_CTRL 0x008u
#define QAE_REG_STATUS 0x00Cu
#define QAE_REG_IRQ_ENABLE 0x010u
#define QAE_REG_IRQ_STATUS 0x014u
#define QAE_REG_CPL_BASE_LO 0x020u
#define QAE_REG_CPL_BASE_HI 0x024u
#define QAE_REG_CPL_SIZE 0x028u
#define QAE_REG_CPL_TAIL 0x02Cu
#define QAE_REG_CPL_HEAD 0x030u
#define QAE_REG_FAULT_STATUS 0x040u
#define QAE_REG_FAULT_TAG 0x044u
#define QAE_REG_FAULT_CLEAR 0x048u

/* Queue registers, queue q at QAE_QREG(q, offset) */
#define QAE_NUM_QUEUES 8u
#define QAE_QUEUE_BASE 0x100u
#define QAE_QUEUE_STRIDE 0x80u
#define QAE_QREG(q, off) (QAE_QUEUE_BASE + (uint32_t)(q) * QAE_QUEUE_STRIDE + (off))

#define QAE_QREG_BASE_LO 0x00u
#define QAE_QREG_BASE_HI 0x04u
#define QAE_QREG_SIZE 0x08u
#define QAE_QREG_TAIL 0x0Cu
#define QAE_QREG_HEAD 0x10u
#define QAE_QREG_WEIGHT 0x14u
#define QAE_QREG_CTRL 0x18u
#define QAE_QREG_QSTATUS 0x1Cu
#define QAE_QREG_ERR_LO 0x20u
#define QAE_QREG_ERR_HI 0x24u
#define QAE_QREG_TAG 0x28u
#define QAE_QREG_ROWS_IN_LO 0x30u
#define QAE_QREG_ROWS_IN_HI 0x34u
#define QAE_QREG_ROWS_OUT_LO 0x38u
#define QAE_QREG_ROWS_OUT_HI 0x3Cu
#define QAE_QREG_PARTS 0x40u
#define QAE_QREG_BYTES_RD_LO 0x48u
#define QAE_QREG_BYTES_RD_HI 0x4Cu
#define QAE_QREG_BYTES_WR_LO 0x50u
#define QAE_QREG_BYTES_WR_HI 0x54u

/* CONFIG */
#define QAE_CONFIG_TABLE_LOG2_SHIFT 0u
#define QAE_CONFIG_TABLE_LOG2_MASK 0x0000001Fu
#define QAE_CONFIG_REDUCED (1u << 8)
#define QAE_CONFIG_QUEUES_M1_SHIFT 12u
#define QAE_CONFIG_QUEUES_M1_MASK 0x0000F000u
#define QAE_CONFIG_VERSION_SHIFT 16u
#define QAE_CONFIG_VERSION_MASK 0xFFFF0000u

/* CTRL */
#define QAE_CTRL_ENABLE (1u << 0)

/* STATUS */
#define QAE_STATUS_RUNNING (1u << 0)
#define QAE_STATUS_QUEUE_SHIFT 1u
#define QAE_STATUS_QUEUE_MASK 0x0000000Eu
#define QAE_STATUS_FAULT (1u << 4)
#define QAE_STATUS_ENABLE (1u << 5)

/* IRQ_ENABLE and IRQ_STATUS */
#define QAE_IRQ_CPL (1u << 0)
#define QAE_IRQ_FAULT (1u << 1)

/* Ring bases: bits [5:0] read as zero, [47:32] in the HI register */
#define QAE_BASE_LO_MASK 0xFFFFFFC0u
#define QAE_BASE_HI_MASK 0x0000FFFFu

/* Ring sizes are log2 of the entry count, 1 to 16 */
#define QAE_SIZE_MASK 0x0000001Fu
#define QAE_SIZE_MIN_LOG2 1u
#define QAE_SIZE_MAX_LOG2 16u
#define QAE_INDEX_MASK 0x0000FFFFu

/* FAULT_STATUS */
#define QAE_FAULT_VALID (1u << 0)
#define QAE_FAULT_QUEUE_SHIFT 1u
#define QAE_FAULT_QUEUE_MASK 0x0000000Eu
#define QAE_FAULT_RESP_SHIFT 4u
#define QAE_FAULT_RESP_MASK 0x00000030u
#define QAE_FAULT_INDEX_SHIFT 16u
#define QAE_FAULT_INDEX_MASK 0xFFFF0000u
#define QAE_FAULT_CLEAR_BIT (1u << 0)

/* Queue CTRL. Every write sets the enable bit, so an abort or a halt clear
   of an enabled queue must also write QAE_QCTRL_ENABLE. */
#define QAE_QCTRL_ENABLE (1u << 0)
#define QAE_QCTRL_ABORT (1u << 1)
#define QAE_QCTRL_CLEAR (1u << 2)

/* QSTATUS */
#define QAE_QSTATUS_HALTED (1u << 0)
#define QAE_QSTATUS_RUNNING (1u << 1)
#define QAE_QSTATUS_ENABLED (1u << 2)
#define QAE_QSTATUS_CODE_SHIFT 8u
#define QAE_QSTATUS_CODE_MASK 0x0000FF00u

/* WEIGHT */
#define QAE_WEIGHT_MASK 0x000000FFu

/* Opcodes */
enum qae_opcode {
  QAE_OP_JOIN_INNER = 0,
  QAE_OP_JOIN_LEFT_OUTER = 1,
  QAE_OP_JOIN_RIGHT_OUTER = 2,
  QAE_OP_JOIN_FULL_OUTER = 3,
  QAE_OP_JOIN_SEMI = 4,
  QAE_OP_JOIN_ANTI = 5,
  QAE_OP_JOIN_NOT_IN = 6,
  QAE_OP_SORT = 8
};

/* Result formats */
enum qae_fmt {
  QAE_FMT_PAIR = 0,
  QAE_FMT_PAIR_PAYLOAD = 1,
  QAE_FMT_SORT_RECORD = 0,
  QAE_FMT_SORT_ROW_PAYLOAD = 1,
  QAE_FMT_SORT_ROW_ID = 2
};

/* Column types */
enum qae_col_type {
  QAE_TYPE_I8 = 0,
  QAE_TYPE_I16 = 1,
  QAE_TYPE_I32 = 2,
  QAE_TYPE_I64 = 3,
  QAE_TYPE_U8 = 4,
  QAE_TYPE_U16 = 5,
  QAE_TYPE_U32 = 6,
  QAE_TYPE_U64 = 7,
  QAE_TYPE_F64 = 8,
  QAE_TYPE_BYTES = 9
};

/* Completion status codes */
enum qae_status {
  QAE_OK = 0,
  QAE_ERR_OPCODE = 1,
  QAE_ERR_KEY = 2,
  QAE_ERR_NOTIN = 3,
  QAE_ERR_ALIGN = 4,
  QAE_ERR_REGION = 5,
  QAE_ERR_UNSUPPORTED = 6,
  QAE_ERR_DESC_FETCH = 7,
  QAE_ERR_TABLE_DESC = 8,
  QAE_ERR_PAGE_FORMAT = 9,
  QAE_ERR_READ_RESP = 10,
  QAE_ERR_WRITE_RESP = 11,
  QAE_ERR_OUT_OVERFLOW = 12,
  QAE_ERR_SCRATCH_OVERFLOW = 13,
  QAE_ERR_ABORTED = 14,
  QAE_ERR_TABLE_FULL = 15
};

/* Detail of ERR_DESC_FETCH, ERR_READ_RESP and ERR_WRITE_RESP */
#define QAE_DETAIL_ADDR_MASK 0x0000FFFFFFFFFFFFull
#define QAE_DETAIL_RESP_SHIFT 48u
#define QAE_DETAIL_RESP_MASK 0x0003000000000000ull

/* Detail of ERR_PAGE_FORMAT */
#define QAE_DETAIL_COL_MASK 0x000000000000000Full
#define QAE_DETAIL_PROBE (1ull << 8)
#define QAE_DETAIL_PAGE_SHIFT 16u
#define QAE_DETAIL_PAGE_MASK 0x0000FFFFFFFF0000ull

/* Detail offset of the probe table in ERR_TABLE_DESC and ERR_KEY */
#define QAE_DETAIL_PROBE_TABLE 0x100u

/* Job descriptor: eight little-endian 64-bit words, 64-byte aligned */
struct qae_desc {
  uint64_t word[8];
};

#define QAE_ADDR_MASK 0x0000FFFFFFFFFFFFull

/* word 0 */
#define QAE_D0_OPCODE_SHIFT 0u
#define QAE_D0_OPCODE_MASK 0x000000000000000Full
#define QAE_D0_FMT_SHIFT 4u
#define QAE_D0_FMT_MASK 0x0000000000000030ull
#define QAE_D0_BLOOM (1ull << 6)
#define QAE_D0_FAN_IN_SHIFT 8u
#define QAE_D0_FAN_IN_MASK 0x000000000000FF00ull
#define QAE_D0_CAPACITY_SHIFT 16u
#define QAE_D0_CAPACITY_MASK 0x00000000FFFF0000ull
#define QAE_D0_TAG_SHIFT 32u
#define QAE_D0_TAG_MASK 0xFFFFFFFF00000000ull

/* words 1 and 2: table address in [47:0], key column k in [51+4k:48+4k] */
#define QAE_D_TABLE_MASK QAE_ADDR_MASK
#define QAE_D_KEY_COL_SHIFT(k) (48u + 4u * (uint32_t)(k))

/* word 3: out_base in [47:0], key type k in [51+4k:48+4k] */
#define QAE_D3_OUT_BASE_MASK QAE_ADDR_MASK
#define QAE_D3_KEY_TYPE_SHIFT(k) (48u + 4u * (uint32_t)(k))

/* word 4 */
#define QAE_D4_OUT_LINES_SHIFT 0u
#define QAE_D4_OUT_LINES_MASK 0x00000000FFFFFFFFull
#define QAE_D4_SCRATCH_LINES_SHIFT 32u
#define QAE_D4_SCRATCH_LINES_MASK 0xFFFFFFFF00000000ull

/* word 5: scratch_base in [47:0], key width minus one k in [51+4k:48+4k] */
#define QAE_D5_SCRATCH_BASE_MASK QAE_ADDR_MASK
#define QAE_D5_KEY_WIDTH_M1_SHIFT(k) (48u + 4u * (uint32_t)(k))

/* word 6 */
#define QAE_D6_PRED_ADDR_MASK QAE_ADDR_MASK
#define QAE_D6_DESC_SHIFT 48u
#define QAE_D6_DESC_MASK 0x000F000000000000ull
#define QAE_D6_NULLS_LAST_SHIFT 52u
#define QAE_D6_NULLS_LAST_MASK 0x00F0000000000000ull
#define QAE_D6_KEY_COLS_M1_SHIFT 56u
#define QAE_D6_KEY_COLS_M1_MASK 0x0300000000000000ull
#define QAE_D6_PAYLOAD_EN (1ull << 58)
#define QAE_D6_PAYLOAD_COL_SHIFT 59u
#define QAE_D6_PAYLOAD_COL_MASK 0x7800000000000000ull

/* word 7 */
#define QAE_D7_PRED_COUNT_SHIFT 0u
#define QAE_D7_PRED_COUNT_MASK 0x0000000000000007ull
#define QAE_D7_TOPK_SHIFT 32u
#define QAE_D7_TOPK_MASK 0xFFFFFFFF00000000ull

/* Table descriptor: 16-byte header and 15 column entries, 256 bytes */
#define QAE_MAX_TABLE_COLS 15u

struct qae_col_entry {
  uint64_t word0; /* addr [47:0], type [51:48], width_m1 [55:52], nullable [56] */
  uint64_t word1; /* bytes [31:0], rows [63:32] */
};

struct qae_table_desc {
  uint64_t hdr0; /* rows [31:0], num_cols [35:32] */
  uint64_t hdr1;
  struct qae_col_entry col[QAE_MAX_TABLE_COLS];
};

#define QAE_T_ROWS_MASK 0x00000000FFFFFFFFull
#define QAE_T_NUM_COLS_SHIFT 32u
#define QAE_T_NUM_COLS_MASK 0x0000000F00000000ull
#define QAE_C0_ADDR_MASK QAE_ADDR_MASK
#define QAE_C0_TYPE_SHIFT 48u
#define QAE_C0_TYPE_MASK 0x000F000000000000ull
#define QAE_C0_WIDTH_M1_SHIFT 52u
#define QAE_C0_WIDTH_M1_MASK 0x00F0000000000000ull
#define QAE_C0_NULLABLE (1ull << 56)
#define QAE_C1_BYTES_MASK 0x00000000FFFFFFFFull
#define QAE_C1_ROWS_SHIFT 32u
#define QAE_C1_ROWS_MASK 0xFFFFFFFF00000000ull

/* Completion record: eight little-endian 64-bit words */
struct qae_cpl {
  uint64_t word0; /* tag [31:0], queue [34:32], status [47:40], ring index [63:48] */
  uint64_t err_detail;
  uint64_t rows_in;
  uint64_t rows_out;
  uint64_t parts_spilled; /* [31:0] */
  uint64_t bytes_read;
  uint64_t bytes_written;
  uint64_t reserved;
};

#define QAE_CPL_TAG_MASK 0x00000000FFFFFFFFull
#define QAE_CPL_QUEUE_SHIFT 32u
#define QAE_CPL_QUEUE_MASK 0x0000000700000000ull
#define QAE_CPL_STATUS_SHIFT 40u
#define QAE_CPL_STATUS_MASK 0x0000FF0000000000ull
#define QAE_CPL_INDEX_SHIFT 48u
#define QAE_CPL_INDEX_MASK 0xFFFF000000000000ull

#endif
