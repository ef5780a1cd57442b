#ifndef FAU_HOME_REGS_H
#define FAU_HOME_REGS_H

#include <stdint.h>

/* register offsets */
#define FAU_HOME_ID                      0x000u
#define FAU_HOME_STATUS                  0x004u
#define FAU_HOME_CTRL                    0x008u
#define FAU_HOME_COUNT_CLEAR             0x00Cu
#define FAU_HOME_IRQ_EN                  0x010u
#define FAU_HOME_IRQ_STATUS              0x014u
#define FAU_HOME_LOG_COUNT               0x018u
#define FAU_HOME_LOG_POP                 0x01Cu
#define FAU_HOME_LOG_INFO                0x020u
#define FAU_HOME_LOG_LINE_LO             0x024u
#define FAU_HOME_LOG_LINE_HI             0x028u
#define FAU_HOME_AGENT_READY_LO          0x030u
#define FAU_HOME_AGENT_READY_HI          0x034u
#define FAU_HOME_SWEEP_PEND_LO           0x038u
#define FAU_HOME_SWEEP_PEND_HI           0x03Cu
#define FAU_HOME_REQ_COUNT               0x040u
#define FAU_HOME_SNOOP_COUNT             0x044u
#define FAU_HOME_EVICT_COUNT             0x048u
#define FAU_HOME_MEM_READ_COUNT          0x04Cu
#define FAU_HOME_MEM_WRITE_COUNT         0x050u

#define FAU_HOME_ID_VALUE                0x484E0100u

/* STATUS */
#define FAU_HOME_STATUS_LOG_NOT_EMPTY    (1u << 0)
#define FAU_HOME_STATUS_LOG_OVERFLOW     (1u << 1)
#define FAU_HOME_STATUS_SWEEP_BUSY       (1u << 2)
#define FAU_HOME_STATUS_SF_CLEARED       (1u << 3)

/* CTRL */
#define FAU_HOME_CTRL_COUNT_EN           (1u << 0)

/* COUNT_CLEAR */
#define FAU_HOME_COUNT_CLEAR_ALL         (1u << 0)

/* IRQ_EN and IRQ_STATUS */
#define FAU_HOME_IRQ_LOG                 (1u << 0)

/* LOG_COUNT */
#define FAU_HOME_LOG_COUNT_HELD_SHIFT    0
#define FAU_HOME_LOG_COUNT_HELD_MASK     0x0000000Fu
#define FAU_HOME_LOG_COUNT_LOST_SHIFT    8
#define FAU_HOME_LOG_COUNT_LOST_MASK     0x0000FF00u

/* LOG_POP */
#define FAU_HOME_LOG_POP_ENTRY           (1u << 0)
#define FAU_HOME_LOG_POP_CLEAR_LOST      (1u << 1)

/* LOG_INFO */
#define FAU_HOME_LOG_INFO_CODE_SHIFT     0
#define FAU_HOME_LOG_INFO_CODE_MASK      0x0000000Fu
#define FAU_HOME_LOG_INFO_AGENT_SHIFT    4
#define FAU_HOME_LOG_INFO_AGENT_MASK     0x000003F0u
#define FAU_HOME_LOG_INFO_AUX_SHIFT      16
#define FAU_HOME_LOG_INFO_AUX_MASK       0x00FF0000u

/* LOG_LINE_HI holds line address bits 41:32 */
#define FAU_HOME_LOG_LINE_HI_MASK        0x000003FFu

/* error codes in LOG_INFO */
#define FAU_HOME_ERR_OPCODE              1u
#define FAU_HOME_ERR_NOT_READY           2u
#define FAU_HOME_ERR_ACK                 3u
#define FAU_HOME_ERR_WB_OWNER            4u
#define FAU_HOME_ERR_WB_BEAT             5u
#define FAU_HOME_ERR_SNP_ID              6u
#define FAU_HOME_ERR_SNP_AGENT           7u
#define FAU_HOME_ERR_SNP_BEAT            8u

/* sizes */
#define FAU_HOME_AGENTS                  64u
#define FAU_HOME_LINE_BYTES              64u
#define FAU_HOME_LINE_BITS               42u
#define FAU_HOME_ERRLOG_DEPTH            8u

#endif
