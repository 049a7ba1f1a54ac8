/* Legazpi-FEC registers, descriptor and record */
#ifndef LGZ_FEC_REGS_H
#define LGZ_FEC_REGS_H

#include <stdint.h>

/* Register offsets */
#define LGZ_REG_ID 0x000u
#define LGZ_REG_CAPS 0x004u
#define LGZ_REG_STATUS 0x008u
#define LGZ_REG_VERSION 0x00Cu
#define LGZ_REG_CMD 0x010u
#define LGZ_REG_CMD_STATUS 0x014u
#define LGZ_REG_SALT_PERIOD 0x018u
#define LGZ_REG_ERR_VECTOR 0x01Cu
#define LGZ_REG_PTAB_ROW 0x020u
#define LGZ_REG_PTAB_PASID 0x024u
#define LGZ_REG_PTAB_CTRL 0x028u
#define LGZ_REG_PTAB_QUOTA 0x02Cu
#define LGZ_REG_PTAB_CMD 0x030u
#define LGZ_REG_PR_ALLOC 0x034u
#define LGZ_REG_PR_POOL 0x038u
#define LGZ_REG_WQ_CFG(q) (0x100u + 16u * (q))
#define LGZ_REG_WQ_LIMIT(q) (0x104u + 16u * (q))
#define LGZ_REG_WQ_QUANTUM(q) (0x108u + 16u * (q))
#define LGZ_REG_WQ_DEPTH(q) (0x10Cu + 16u * (q))
#define LGZ_REG_STAT_ACCEPTED 0x200u
#define LGZ_REG_STAT_RETRIED 0x204u
#define LGZ_REG_STAT_MALFORMED 0x208u
#define LGZ_REG_STAT_DROPPED 0x20Cu
#define LGZ_REG_STAT_COMPLETED 0x210u
#define LGZ_REG_STAT_DESC_ERROR 0x214u
#define LGZ_REG_STAT_FAULT 0x218u
#define LGZ_REG_STAT_ABORTED 0x21Cu
#define LGZ_REG_STAT_HALF_ITERS 0x220u
#define LGZ_REG_STAT_PR_SENT 0x224u
#define LGZ_REG_STAT_PR_FAILED 0x228u
#define LGZ_REG_STAT_DEC_JOBS(p) (0x240u + 8u * (p))
#define LGZ_REG_STAT_DEC_BUSY(p) (0x244u + 8u * (p))
#define LGZ_REG_ERRLOG_COUNT 0x300u
#define LGZ_REG_ERRLOG_HEAD 0x304u
#define LGZ_REG_ERRLOG_PASID 0x308u
#define LGZ_REG_ERRLOG_POP 0x30Cu

/* Field helpers */
#define LGZ_FIELD(value, lsb, width) (((value) >> (lsb)) & ((1u << (width)) - 1u))
#define LGZ_PUT(value, lsb, width) (((uint32_t)(value) & ((1u << (width)) - 1u)) << (lsb))

/* Identification */
#define LGZ_ID_VALUE 0x4C475A01u
#define LGZ_VERSION_MAJOR 1u
#define LGZ_VERSION_MINOR 2u
#define LGZ_VERSION_VALUE ((LGZ_VERSION_MAJOR << 16) | LGZ_VERSION_MINOR)
#define LGZ_CAPS_WQ_LSB 0
#define LGZ_CAPS_WQ_WIDTH 4
#define LGZ_CAPS_DEC_LSB 8
#define LGZ_CAPS_DEC_WIDTH 4
#define LGZ_CAPS_ENCODER (1u << 16)
#define LGZ_CAPS_PR_LSB 20
#define LGZ_CAPS_PR_WIDTH 4

/* STATUS and CMD_STATUS */
#define LGZ_STATUS_INITIALIZED (1u << 0)
#define LGZ_STATUS_CMD_BUSY (1u << 1)
#define LGZ_CMD_STATUS_BUSY (1u << 0)
#define LGZ_CMD_STATUS_DONE (1u << 1)

/* CMD */
#define LGZ_CMD_ABORT 1u
#define LGZ_CMD_DRAIN 2u
#define LGZ_CMD_RELEASE 3u
#define LGZ_CMD_TARGET_WQ (1u << 2)
#define LGZ_CMD_INDEX_LSB 8
#define LGZ_CMD_INDEX_WIDTH 8
#define LGZ_CMD_ROW(op, row) ((op) | LGZ_PUT(row, LGZ_CMD_INDEX_LSB, LGZ_CMD_INDEX_WIDTH))
#define LGZ_CMD_WQ(op, wq) \
  ((op) | LGZ_CMD_TARGET_WQ | LGZ_PUT(wq, LGZ_CMD_INDEX_LSB, LGZ_CMD_INDEX_WIDTH))

/* SALT_PERIOD and ERR_VECTOR */
#define LGZ_SALT_PERIOD_WIDTH 16
#define LGZ_ERR_VECTOR_LSB 0
#define LGZ_ERR_VECTOR_WIDTH 11
#define LGZ_ERR_VECTOR_ENABLE (1u << 31)

/* Permission table staging */
#define LGZ_PTAB_ROW_WIDTH 8
#define LGZ_PTAB_PASID_LSB 0
#define LGZ_PTAB_PASID_WIDTH 20
#define LGZ_PTAB_PASID_VALID (1u << 31)
#define LGZ_PTAB_CTRL_ENABLE (1u << 0)
#define LGZ_PTAB_CTRL_PRIV (1u << 1)
#define LGZ_PTAB_CTRL_OPC_LSB 8
#define LGZ_PTAB_CTRL_OPC_WIDTH 8
#define LGZ_PTAB_CTRL_WQMASK_LSB 16
#define LGZ_PTAB_CTRL_WQMASK_WIDTH 8
#define LGZ_PTAB_QUOTA_LSB 0
#define LGZ_PTAB_QUOTA_WIDTH 10
#define LGZ_PTAB_COUNT_LSB 16
#define LGZ_PTAB_COUNT_WIDTH 10
#define LGZ_PTAB_CMD_WRITE 1u
#define LGZ_PTAB_CMD_READ 2u
#define LGZ_PTAB_CMD_REFUSED (1u << 8)
#define LGZ_PTAB_SET(pasid) \
  (((pasid) & 0x3Fu) ^ (((pasid) >> 6) & 0x3Fu) ^ (((pasid) >> 12) & 0x3Fu) ^ (((pasid) >> 18) & 0x3u))
#define LGZ_PTAB_ROW_OF(set, way) ((set) * 4u + (way))

/* Work queues */
#define LGZ_WQ_NUM 8
#define LGZ_WQ_CFG_ENABLE (1u << 0)
#define LGZ_WQ_CFG_ENCODER (1u << 1)
#define LGZ_WQ_CFG_PR_ENABLE (1u << 2)
#define LGZ_WQ_CFG_WEIGHT_LSB 8
#define LGZ_WQ_CFG_WEIGHT_WIDTH 8
#define LGZ_WQ_LIMIT_WIDTH 10
#define LGZ_WQ_QUANTUM_WIDTH 24
#define LGZ_WQ_DEPTH_WIDTH 10
#define LGZ_PORTAL_OFFSET(q) (0x1000u * (q))

/* Page request limits */
#define LGZ_PR_ALLOC_WIDTH 4
#define LGZ_PR_ALLOC_RESET 1u
#define LGZ_PR_POOL_DEC_LSB 0
#define LGZ_PR_POOL_ENC_LSB 8
#define LGZ_PR_POOL_WIDTH 4
#define LGZ_PR_POOL_MAX 14u
#define LGZ_PR_POOL_RESET 7u
#define LGZ_PR_POOL(dec, enc) \
  (LGZ_PUT(dec, LGZ_PR_POOL_DEC_LSB, LGZ_PR_POOL_WIDTH) | LGZ_PUT(enc, LGZ_PR_POOL_ENC_LSB, LGZ_PR_POOL_WIDTH))

/* Error log */
#define LGZ_ERRLOG_DEPTH 16
#define LGZ_ERRLOG_COUNT_LSB 0
#define LGZ_ERRLOG_COUNT_WIDTH 5
#define LGZ_ERRLOG_OVERFLOW (1u << 31)
#define LGZ_ERRLOG_CODE_LSB 0
#define LGZ_ERRLOG_CODE_WIDTH 8
#define LGZ_ERRLOG_REASON_LSB 8
#define LGZ_ERRLOG_REASON_WIDTH 4
#define LGZ_ERRLOG_WQ_LSB 12
#define LGZ_ERRLOG_WQ_WIDTH 3
#define LGZ_LOG_PORTAL_RETRY 1u
#define LGZ_LOG_PORTAL_DROP 2u
#define LGZ_LOG_REC_FAULT 3u
#define LGZ_LOG_REC_BUS_ERROR 4u
#define LGZ_LOG_PR_STRAY 5u

/* Portal reasons in the error log */
#define LGZ_REASON_MALFORMED 1u
#define LGZ_REASON_PASID 2u
#define LGZ_REASON_PRIV 3u
#define LGZ_REASON_OPCODE 4u
#define LGZ_REASON_WQ_MASK 5u
#define LGZ_REASON_WQ_DISABLED 6u
#define LGZ_REASON_WQ_FULL 7u
#define LGZ_REASON_NO_SLOT 8u
#define LGZ_REASON_QUOTA 9u
#define LGZ_REASON_BLOCKED 10u

/* Descriptor: 16 little-endian words */
#define LGZ_DESC_WORDS 16
#define LGZ_DESC_BYTES 64
#define LGZ_OP_DECODE 0x01u
#define LGZ_OP_ENCODE 0x02u

/* Word 0 */
#define LGZ_D0_OPCODE_LSB 0
#define LGZ_D0_OPCODE_WIDTH 8
#define LGZ_D0_OVERLAP (1u << 8)
#define LGZ_D0_OUT_LLR (1u << 9)
#define LGZ_D0_HARQ_IN (1u << 10)
#define LGZ_D0_HARQ_OUT (1u << 11)
#define LGZ_D0_IRQ (1u << 12)
#define LGZ_D0_BLOCK_ON_FAULT (1u << 13)
#define LGZ_D0_STOP_LSB 16
#define LGZ_D0_STOP_WIDTH 2
#define LGZ_STOP_NONE 0u
#define LGZ_STOP_CB 1u
#define LGZ_STOP_TB 2u
#define LGZ_D0_TB_FIRST (1u << 18)
#define LGZ_D0_TB_LAST (1u << 19)
#define LGZ_D0_CB_CRC24B (1u << 20)
#define LGZ_D0_CRC_ATTACH (1u << 21)
#define LGZ_D0_TB (1u << 22)
#define LGZ_D0_TB_CTX_LSB 24
#define LGZ_D0_TB_CTX_WIDTH 4

/* Words 1 to 6 */
#define LGZ_D1_K_LSB 0
#define LGZ_D1_K_WIDTH 13
#define LGZ_D1_F_LSB 16
#define LGZ_D1_F_WIDTH 6
#define LGZ_D1_HALF_ITERS_LSB 24
#define LGZ_D1_HALF_ITERS_WIDTH 5
#define LGZ_D2_F1_LSB 0
#define LGZ_D2_F1_WIDTH 13
#define LGZ_D2_F2_LSB 16
#define LGZ_D2_F2_WIDTH 13
#define LGZ_D3_E_LSB 0
#define LGZ_D3_E_WIDTH 17
#define LGZ_D3_W_LSB 24
#define LGZ_D3_W_WIDTH 7
#define LGZ_D4_K0_LSB 0
#define LGZ_D4_K0_WIDTH 15
#define LGZ_D4_NCB_LSB 16
#define LGZ_D4_NCB_WIDTH 15
#define LGZ_D5_VECTOR_LSB 0
#define LGZ_D5_VECTOR_WIDTH 11
#define LGZ_D6_TAG 6

/* Address words, low word first */
#define LGZ_D_IN_ADDR 8
#define LGZ_D_HARQ_ADDR 10
#define LGZ_D_OUT_ADDR 12
#define LGZ_D_REC_ADDR 14

/* Reserved bits of words 0 to 7 */
#define LGZ_D0_RSVD 0xF080C000u
#define LGZ_D1_RSVD 0xE0C0E000u
#define LGZ_D2_RSVD 0xE000E000u
#define LGZ_D3_RSVD 0x80FE0000u
#define LGZ_D4_RSVD 0x80008000u
#define LGZ_D5_RSVD 0xFFFFF800u
#define LGZ_D6_RSVD 0x00000000u
#define LGZ_D7_RSVD 0xFFFFFFFFu

/* Completion record: 8 little-endian words */
#define LGZ_REC_WORDS 8
#define LGZ_REC_BYTES 32
#define LGZ_R0_STATUS_LSB 0
#define LGZ_R0_STATUS_WIDTH 8
#define LGZ_R0_FIELD_LSB 8
#define LGZ_R0_FIELD_WIDTH 8
#define LGZ_R0_CB_CRC_PASS (1u << 16)
#define LGZ_R0_TB_CRC_PASS (1u << 17)
#define LGZ_R0_STOP_FAIL (1u << 18)
#define LGZ_R0_QPP_CONFLICT (1u << 19)
#define LGZ_R0_PR_LSB 20
#define LGZ_R0_PR_WIDTH 2
#define LGZ_R0_HALF_ITERS_LSB 24
#define LGZ_R0_HALF_ITERS_WIDTH 5
#define LGZ_R0_DONE (1u << 31)
#define LGZ_R1_BYTES 1
#define LGZ_R_FAULT_ADDR 2
#define LGZ_R4_CYCLES 4
#define LGZ_R5_TAG 5
#define LGZ_R6_PASID_LSB 0
#define LGZ_R6_PASID_WIDTH 20
#define LGZ_R6_WQ_LSB 24
#define LGZ_R6_WQ_WIDTH 3

/* Record status */
#define LGZ_ST_OK 0u
#define LGZ_ST_DESC_ERROR 1u
#define LGZ_ST_FAULT 2u
#define LGZ_ST_BUS_ERROR 3u
#define LGZ_ST_ABORTED 4u

/* Failing check of a DESC_ERROR record */
#define LGZ_CHECK_OPCODE 1u
#define LGZ_CHECK_K 2u
#define LGZ_CHECK_F 3u
#define LGZ_CHECK_E 4u
#define LGZ_CHECK_NCB 5u
#define LGZ_CHECK_NCB_EMPTY 6u
#define LGZ_CHECK_K0 7u
#define LGZ_CHECK_HALF_ITERS 8u
#define LGZ_CHECK_WINDOW 9u
#define LGZ_CHECK_RESERVED 10u
#define LGZ_CHECK_STOP 11u
#define LGZ_CHECK_TB_CTX 12u
#define LGZ_CHECK_QPP 13u
#define LGZ_CHECK_BLOCK_ON_FAULT 14u

/* Page request outcome of a FAULT record */
#define LGZ_PR_NONE 0u
#define LGZ_PR_INVALID 1u
#define LGZ_PR_FAILURE 2u
#define LGZ_PR_DENIED 3u

/* Stream of a FAULT or BUS_ERROR record */
#define LGZ_STREAM_INPUT 1u
#define LGZ_STREAM_HARQ_RD 2u
#define LGZ_STREAM_HARQ_WR 3u
#define LGZ_STREAM_OUTPUT 4u

#endif
