#ifndef FAU_REGS_H
#define FAU_REGS_H

#include <stdint.h>

/* register offsets */
#define FAU_ID                   0x000u
#define FAU_STATUS               0x004u
#define FAU_APPLY                0x008u
#define FAU_BAR_RESET            0x00Cu
#define FAU_IRQ_EN               0x010u
#define FAU_IRQ_STATUS           0x014u
#define FAU_LOG_COUNT            0x018u
#define FAU_LOG_POP              0x01Cu
#define FAU_LOG_INFO             0x020u
#define FAU_LOG_ADDR_LO          0x024u
#define FAU_LOG_ADDR_HI          0x028u

#define FAU_NUM_REGIONS          16u
#define FAU_REGION_STRIDE        0x20u
#define FAU_REGION_BASE_LO(n)    (0x100u + FAU_REGION_STRIDE * (uint32_t)(n))
#define FAU_REGION_BASE_HI(n)    (0x104u + FAU_REGION_STRIDE * (uint32_t)(n))
#define FAU_REGION_LIMIT_LO(n)   (0x108u + FAU_REGION_STRIDE * (uint32_t)(n))
#define FAU_REGION_LIMIT_HI(n)   (0x10Cu + FAU_REGION_STRIDE * (uint32_t)(n))
#define FAU_REGION_CTRL(n)       (0x110u + FAU_REGION_STRIDE * (uint32_t)(n))

#define FAU_ID_VALUE             0x46415501u

/* STATUS */
#define FAU_STATUS_APPLY_PENDING (1u << 0)
#define FAU_STATUS_LOG_NOT_EMPTY (1u << 1)
#define FAU_STATUS_LOST_NOT_ZERO (1u << 2) /* the lost count of LOG_COUNT is not zero */
#define FAU_STATUS_LOG_OVERFLOW  FAU_STATUS_LOST_NOT_ZERO /* the same bit, its earlier name */

/* APPLY */
#define FAU_APPLY_MASK           0x0000FFFFu

/* BAR_RESET */
#define FAU_BAR_RESET_ID_MASK    0x0000003Fu

/* IRQ_EN and IRQ_STATUS */
#define FAU_IRQ_LOG              (1u << 0)

/* LOG_COUNT */
#define FAU_LOG_COUNT_HELD_SHIFT 0
#define FAU_LOG_COUNT_HELD_MASK  0x0000000Fu
#define FAU_LOG_COUNT_LOST_SHIFT 8
#define FAU_LOG_COUNT_LOST_MASK  0x0000FF00u

/* LOG_POP */
#define FAU_LOG_POP_ENTRY        (1u << 0)
#define FAU_LOG_POP_CLEAR_LOST   (1u << 1)

/* LOG_INFO */
#define FAU_LOG_INFO_CODE_SHIFT   0
#define FAU_LOG_INFO_CODE_MASK    0x0000000Fu
#define FAU_LOG_INFO_OPCODE_SHIFT 4
#define FAU_LOG_INFO_OPCODE_MASK  0x000000F0u
#define FAU_LOG_INFO_SIZE_SHIFT   8
#define FAU_LOG_INFO_SIZE_MASK    0x00000300u
#define FAU_LOG_INFO_RID_SHIFT    16
#define FAU_LOG_INFO_RID_MASK     0x00FF0000u
#define FAU_LOG_INFO_TAG_SHIFT    24
#define FAU_LOG_INFO_TAG_MASK     0xFF000000u

/* LOG_ADDR_HI, REGION_BASE_HI and REGION_LIMIT_HI hold address bits 47:32 */
#define FAU_ADDR_HI_MASK         0x0000FFFFu

/* REGION_BASE_LO and REGION_LIMIT_LO hold address bits 31:12 */
#define FAU_PAGE_SHIFT           12
#define FAU_ADDR_LO_PAGE_MASK    0xFFFFF000u

/* REGION_CTRL */
#define FAU_REGION_CTRL_EN       (1u << 0)
#define FAU_REGION_CTRL_PASSTHRU (1u << 1)

/* opcodes */
#define FAU_OP_SWAP              0u
#define FAU_OP_ADD               1u
#define FAU_OP_AND               2u
#define FAU_OP_OR                3u
#define FAU_OP_XOR               4u
#define FAU_OP_MIN               5u
#define FAU_OP_MAX               6u
#define FAU_OP_MINU              7u
#define FAU_OP_MAXU              8u
#define FAU_OP_CAS               9u
#define FAU_OP_WAITNE            10u
#define FAU_OP_BARRIER           11u

/* operand sizes */
#define FAU_SIZE_W               0u
#define FAU_SIZE_D               1u
#define FAU_SIZE_Q               2u

/* response status and log codes */
#define FAU_ST_OK                0u
#define FAU_ST_RECHECK           1u
#define FAU_ST_TIMEOUT           2u
#define FAU_ST_RETRY             3u
#define FAU_ST_ABORTED           4u
#define FAU_ST_ERR_ALIGN         8u
#define FAU_ST_ERR_REGION        9u
#define FAU_ST_ERR_OPCODE        10u
#define FAU_ST_ERR_BARRIER       11u
#define FAU_ST_LOG_CREDIT        12u
#define FAU_ST_LOG_FILL          13u

/* request flit, bit positions in the 359-bit flit */
#define FAU_FLIT_BITS            359u
#define FAU_FLIT_PAYLOAD_LSB     0u
#define FAU_FLIT_OPND_B_LSB      128u
#define FAU_FLIT_AUX_LSB         256u
#define FAU_FLIT_ADDR_LSB        288u
#define FAU_FLIT_TAG_LSB         336u
#define FAU_FLIT_RID_LSB         344u
#define FAU_FLIT_NR_LSB          352u
#define FAU_FLIT_SIZE_LSB        353u
#define FAU_FLIT_OPCODE_LSB      355u

/* auxiliary field */
#define FAU_AUX_BAR_ID_SHIFT     0
#define FAU_AUX_BAR_ID_MASK      0x0000003Fu
#define FAU_AUX_BAR_COUNT_SHIFT  8
#define FAU_AUX_BAR_COUNT_MASK   0x0001FF00u
#define FAU_AUX_TIMEOUT_MASK     0x00FFFFFFu

/* response, bit positions in the 148-bit response */
#define FAU_RSP_BITS             148u
#define FAU_RSP_DATA_LSB         0u
#define FAU_RSP_STATUS_LSB       128u
#define FAU_RSP_TAG_LSB          132u
#define FAU_RSP_RID_LSB          140u

/* sizes */
#define FAU_ADDR_BITS            48u
#define FAU_LINE_BYTES           64u
#define FAU_REQ_CREDITS          128u
#define FAU_NUM_BARRIERS         64u
#define FAU_BAR_COUNT_MAX        256u
#define FAU_NUM_WAITERS          256u
#define FAU_ERRLOG_DEPTH         8u

#endif
