/* Adamite-IPE risk gate registers and message fields */
#ifndef ADM_RISK_REGS_H
#define ADM_RISK_REGS_H

#include <stdint.h>

/* Global registers */
#define ADM_RISK_ID                 0x000u
#define ADM_RISK_INFO               0x004u
#define ADM_RISK_CONTROL            0x008u
#define ADM_RISK_STATUS             0x00Cu
#define ADM_RISK_IRQ_ENABLE         0x010u
#define ADM_RISK_CANCELS            0x014u
#define ADM_RISK_REPORTS            0x018u
#define ADM_RISK_OVERFILLS          0x01Cu
#define ADM_RISK_UNEXPECTED         0x020u
#define ADM_RISK_SATURATIONS        0x024u
#define ADM_RISK_POS_SELECT         0x030u
#define ADM_RISK_POS_ADJUST         0x034u
#define ADM_RISK_POS_LO             0x038u
#define ADM_RISK_POS_HI             0x03Cu
#define ADM_RISK_BUY_LO             0x040u
#define ADM_RISK_BUY_HI             0x044u
#define ADM_RISK_SELL_LO            0x048u
#define ADM_RISK_SELL_HI            0x04Cu

/* Reject counters, one per reason code */
#define ADM_RISK_REJECTS_BASE       0x080u
#define ADM_RISK_REJECTS(reason)    (ADM_RISK_REJECTS_BASE + 4u * (uint32_t)(reason))

/* Group register blocks */
#define ADM_RISK_GROUP_BASE         0x100u
#define ADM_RISK_GROUP_STRIDE       0x040u
#define ADM_RISK_GROUP_REG(g, reg)  (ADM_RISK_GROUP_BASE + ADM_RISK_GROUP_STRIDE * (uint32_t)(g) + (reg))

#define ADM_RISK_G_CTRL             0x00u
#define ADM_RISK_G_MASK             0x04u
#define ADM_RISK_G_MAX_QTY          0x08u
#define ADM_RISK_G_BAND             0x0Cu
#define ADM_RISK_G_LONG             0x10u
#define ADM_RISK_G_SHORT            0x14u
#define ADM_RISK_G_THROTTLE         0x18u
#define ADM_RISK_G_REF_STATE        0x1Cu
#define ADM_RISK_G_PASSED           0x20u
#define ADM_RISK_G_REJECTED         0x24u
#define ADM_RISK_G_REF_DROPS        0x28u

/* Reset values */
#define ADM_RISK_ID_RESET           0x52534B31u
#define ADM_RISK_CONTROL_RESET      0x00000001u
#define ADM_RISK_STATUS_RESET       0x00000000u
#define ADM_RISK_IRQ_ENABLE_RESET   0x00000000u
#define ADM_RISK_POS_SELECT_RESET   0x00000000u
#define ADM_RISK_COUNTER_RESET      0x00000000u
#define ADM_RISK_G_CTRL_RESET       0x00000000u
#define ADM_RISK_G_MASK_RESET       0x001FFFFFu
#define ADM_RISK_G_MAX_QTY_RESET    0x00000000u
#define ADM_RISK_G_BAND_RESET       0x00000000u
#define ADM_RISK_G_LONG_RESET       0x00000000u
#define ADM_RISK_G_SHORT_RESET      0x00000000u
#define ADM_RISK_G_THROTTLE_RESET   0x00000000u
#define ADM_RISK_G_REF_STATE_RESET  0x00000000u

/* INFO */
#define ADM_RISK_INFO_GROUPS_SHIFT      0
#define ADM_RISK_INFO_GROUPS_MASK       0x000000FFu
#define ADM_RISK_INFO_SLOTS_LOG2_SHIFT  8
#define ADM_RISK_INFO_SLOTS_LOG2_MASK   0x00000F00u

/* CONTROL */
#define ADM_RISK_CONTROL_KILL           0x00000001u
#define ADM_RISK_CONTROL_KILL_ON_ERROR  0x00000002u

/* STATUS: bits 2:0 are sticky and cleared by writing 1, bit 3 is read only */
#define ADM_RISK_STATUS_OVERFILL        0x00000001u
#define ADM_RISK_STATUS_UNEXPECTED      0x00000002u
#define ADM_RISK_STATUS_SATURATED       0x00000004u
#define ADM_RISK_STATUS_KILL_IN         0x00000008u
#define ADM_RISK_STATUS_STICKY_MASK     0x00000007u

/* IRQ_ENABLE uses the sticky bits of STATUS */
#define ADM_RISK_IRQ_ENABLE_MASK        0x00000007u

/* POS_SELECT */
#define ADM_RISK_POS_SELECT_GROUP_SHIFT 0
#define ADM_RISK_POS_SELECT_GROUP_MASK  0x0000000Fu
#define ADM_RISK_POS_SELECT_EXP_SHIFT   8
#define ADM_RISK_POS_SELECT_EXP_MASK    0x00000700u
#define ADM_RISK_POS_SELECT_EXP_MAX     5u

#define ADM_RISK_POS_SELECT_VALUE(group, exp)                                              \
  ((((uint32_t)(group) << ADM_RISK_POS_SELECT_GROUP_SHIFT) & ADM_RISK_POS_SELECT_GROUP_MASK) | \
   (((uint32_t)(exp) << ADM_RISK_POS_SELECT_EXP_SHIFT) & ADM_RISK_POS_SELECT_EXP_MASK))

/* G_CTRL */
#define ADM_RISK_G_CTRL_KILL            0x00000001u
#define ADM_RISK_G_CTRL_REF_REQUIRED    0x00000002u

/* G_MASK, bit i for instrument i */
#define ADM_RISK_G_MASK_BITS            0x001FFFFFu

/* G_MAX_QTY */
#define ADM_RISK_G_MAX_QTY_MASK         0x00FFFFFFu

/* G_THROTTLE */
#define ADM_RISK_G_THROTTLE_BURST_SHIFT   0
#define ADM_RISK_G_THROTTLE_BURST_MASK    0x000000FFu
#define ADM_RISK_G_THROTTLE_PERIOD_SHIFT  16
#define ADM_RISK_G_THROTTLE_PERIOD_MASK   0xFFFF0000u

#define ADM_RISK_G_THROTTLE_VALUE(burst, period)                                                \
  ((((uint32_t)(burst) << ADM_RISK_G_THROTTLE_BURST_SHIFT) & ADM_RISK_G_THROTTLE_BURST_MASK) | \
   (((uint32_t)(period) << ADM_RISK_G_THROTTLE_PERIOD_SHIFT) & ADM_RISK_G_THROTTLE_PERIOD_MASK))

/* G_REF_STATE */
#define ADM_RISK_G_REF_STATE_MASK       0x00000003u
#define ADM_RISK_REF_STALE              0u
#define ADM_RISK_REF_SYNC               1u
#define ADM_RISK_REF_LIVE               2u

/* Upper halves of the position reads */
#define ADM_RISK_POS_HI_BITS            8
#define ADM_RISK_OPEN_HI_BITS           2

/* Responses */
#define ADM_RISK_RESP_OKAY              0u
#define ADM_RISK_RESP_SLVERR            2u

/* Order opcodes */
#define ADM_RISK_OP_NEW                 1u
#define ADM_RISK_OP_REPLACE             2u
#define ADM_RISK_OP_CANCEL              3u

/* Order sides */
#define ADM_RISK_SIDE_BUY               0u
#define ADM_RISK_SIDE_SELL              1u

/* Execution report types */
#define ADM_RISK_EXEC_FILL              0u
#define ADM_RISK_EXEC_OUT               1u
#define ADM_RISK_EXEC_REPLACED          2u
#define ADM_RISK_EXEC_REPLACE_REJECTED  3u

/* Reject reasons, in the order the checks are applied */
#define ADM_RISK_REASON_OPCODE          1u
#define ADM_RISK_REASON_GROUP           2u
#define ADM_RISK_REASON_INSTRUMENT      3u
#define ADM_RISK_REASON_ZERO_QTY        4u
#define ADM_RISK_REASON_SLOT_RANGE      5u
#define ADM_RISK_REASON_SLOT_BUSY       6u
#define ADM_RISK_REASON_NOT_OPEN        7u
#define ADM_RISK_REASON_MISMATCH        8u
#define ADM_RISK_REASON_PENDING         9u
#define ADM_RISK_REASON_KILL            10u
#define ADM_RISK_REASON_GROUP_KILL      11u
#define ADM_RISK_REASON_DISABLED        12u
#define ADM_RISK_REASON_MAX_QTY         13u
#define ADM_RISK_REASON_COLLAR          14u
#define ADM_RISK_REASON_NO_REF          15u
#define ADM_RISK_REASON_POSITION        16u
#define ADM_RISK_REASON_THROTTLE        17u
#define ADM_RISK_REASON_FIRST           1u
#define ADM_RISK_REASON_LAST            17u

/* Order beat (128 bits), as bit positions and field widths */
#define ADM_RISK_ORDER_PRICE_LSB        0
#define ADM_RISK_ORDER_PRICE_BITS       32
#define ADM_RISK_ORDER_QTY_LSB          32
#define ADM_RISK_ORDER_QTY_BITS         24
#define ADM_RISK_ORDER_INSTR_LSB        56
#define ADM_RISK_ORDER_INSTR_BITS       5
#define ADM_RISK_ORDER_SIDE_LSB         61
#define ADM_RISK_ORDER_SIDE_BITS        1
#define ADM_RISK_ORDER_OP_LSB           64
#define ADM_RISK_ORDER_OP_BITS          3
#define ADM_RISK_ORDER_GROUP_LSB        68
#define ADM_RISK_ORDER_GROUP_BITS       4
#define ADM_RISK_ORDER_SLOT_LSB         72
#define ADM_RISK_ORDER_SLOT_BITS        10
#define ADM_RISK_ORDER_TAG_LSB          96
#define ADM_RISK_ORDER_TAG_BITS         32

/* Reject beat (64 bits) */
#define ADM_RISK_REJECT_TAG_LSB         0
#define ADM_RISK_REJECT_TAG_BITS        32
#define ADM_RISK_REJECT_SLOT_LSB        32
#define ADM_RISK_REJECT_SLOT_BITS       10
#define ADM_RISK_REJECT_OP_LSB          44
#define ADM_RISK_REJECT_OP_BITS         3
#define ADM_RISK_REJECT_GROUP_LSB       48
#define ADM_RISK_REJECT_GROUP_BITS      4
#define ADM_RISK_REJECT_REASON_LSB      56
#define ADM_RISK_REJECT_REASON_BITS     5

/* Execution report beat (64 bits) */
#define ADM_RISK_EXEC_QTY_LSB           0
#define ADM_RISK_EXEC_QTY_BITS          24
#define ADM_RISK_EXEC_DONE_LSB          24
#define ADM_RISK_EXEC_DONE_BITS         1
#define ADM_RISK_EXEC_TYPE_LSB          25
#define ADM_RISK_EXEC_TYPE_BITS         2
#define ADM_RISK_EXEC_FLAGS_LSB         27
#define ADM_RISK_EXEC_FLAGS_BITS        5
#define ADM_RISK_EXEC_SLOT_LSB          32
#define ADM_RISK_EXEC_SLOT_BITS         10
#define ADM_RISK_EXEC_GROUP_LSB         48
#define ADM_RISK_EXEC_GROUP_BITS        4
#define ADM_RISK_EXEC_INSTR_LSB         56
#define ADM_RISK_EXEC_INSTR_BITS        5
#define ADM_RISK_EXEC_SIDE_LSB          61
#define ADM_RISK_EXEC_SIDE_BITS         1

/* Gate flags on m_axis_exec, as bit positions in the report beat */
#define ADM_RISK_FLAG_RELEASE_BIT       27
#define ADM_RISK_FLAG_UNEXPECTED_BIT    28
#define ADM_RISK_FLAG_OVERFILL_BIT      29
#define ADM_RISK_FLAG_SATURATED_BIT     30
#define ADM_RISK_FLAG_MALFORMED_BIT     31

#define ADM_RISK_FLAG_RELEASE           ((uint64_t)1u << ADM_RISK_FLAG_RELEASE_BIT)
#define ADM_RISK_FLAG_UNEXPECTED        ((uint64_t)1u << ADM_RISK_FLAG_UNEXPECTED_BIT)
#define ADM_RISK_FLAG_OVERFILL          ((uint64_t)1u << ADM_RISK_FLAG_OVERFILL_BIT)
#define ADM_RISK_FLAG_SATURATED         ((uint64_t)1u << ADM_RISK_FLAG_SATURATED_BIT)
#define ADM_RISK_FLAG_MALFORMED         ((uint64_t)1u << ADM_RISK_FLAG_MALFORMED_BIT)

#endif
