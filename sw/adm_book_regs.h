/* Adamite-IPE order-book builder registers and message fields */
#ifndef ADM_BOOK_REGS_H
#define ADM_BOOK_REGS_H

#include <stdint.h>

/* Global registers */
#define ADM_BOOK_ID                     0x000u
#define ADM_BOOK_INFO                   0x004u
#define ADM_BOOK_UNROUTED               0x008u
#define ADM_BOOK_STATUS                 0x00Cu
#define ADM_BOOK_STICKY                 0x010u
#define ADM_BOOK_IRQ_ENABLE             0x014u
#define ADM_BOOK_RECOVERY               0x018u
#define ADM_BOOK_PUBLISH_ENABLE         0x01Cu
#define ADM_BOOK_REPUBLISH              0x020u
#define ADM_BOOK_FREE_LEAVES            0x024u
#define ADM_BOOK_DEPTH_SIDE             0x030u
#define ADM_BOOK_DEPTH_CTRL             0x034u
#define ADM_BOOK_DEPTH_PRICE            0x038u
#define ADM_BOOK_DEPTH_QTY              0x03Cu
#define ADM_BOOK_DEPTH_QTY_HI           0x040u

/* Group register blocks */
#define ADM_BOOK_GROUP_BASE             0x100u
#define ADM_BOOK_GROUP_STRIDE           0x040u
#define ADM_BOOK_GROUP_REG(g, reg)      (ADM_BOOK_GROUP_BASE + ADM_BOOK_GROUP_STRIDE * (uint32_t)(g) + (reg))

#define ADM_BOOK_G_STATE                0x00u
#define ADM_BOOK_G_OUT_SEQ              0x04u
#define ADM_BOOK_G_ORDER_CEILING        0x08u
#define ADM_BOOK_G_LEAF_CEILING         0x0Cu
#define ADM_BOOK_G_ORDER_COUNT          0x10u
#define ADM_BOOK_G_LEAF_COUNT           0x14u
#define ADM_BOOK_G_COUNTER_BASE         0x18u
#define ADM_BOOK_G_COUNTER(code)        (ADM_BOOK_G_COUNTER_BASE + 4u * (uint32_t)(code))

/* Reset values */
#define ADM_BOOK_ID_RESET               0x41444D30u
#define ADM_BOOK_STATUS_RESET           0x00000001u
#define ADM_BOOK_ORDER_CEILING_RESET    16384u
#define ADM_BOOK_COUNTER_RESET          0x00000000u

/* INFO */
#define ADM_BOOK_INFO_GROUPS_SHIFT      0
#define ADM_BOOK_INFO_GROUPS_MASK       0x000000FFu
#define ADM_BOOK_INFO_BUCKET_BITS_SHIFT 8
#define ADM_BOOK_INFO_BUCKET_BITS_MASK  0x00000F00u
#define ADM_BOOK_INFO_LEAF_BITS_SHIFT   12
#define ADM_BOOK_INFO_LEAF_BITS_MASK    0x0000F000u

/* STATUS */
#define ADM_BOOK_STATUS_SWEEP           0x00000001u

/* Codes: per-group counters 0 to 9, UNROUTED 10. STICKY and IRQ_ENABLE
   have one bit per code. */
#define ADM_BOOK_CODE_GAP               0u
#define ADM_BOOK_CODE_DUPLICATE         1u
#define ADM_BOOK_CODE_STALE             2u
#define ADM_BOOK_CODE_FRAMING           3u
#define ADM_BOOK_CODE_ERRORS            4u
#define ADM_BOOK_CODE_DUPLICATE_ID      5u
#define ADM_BOOK_CODE_UNKNOWN_ID        6u
#define ADM_BOOK_CODE_OVER_EXECUTE      7u
#define ADM_BOOK_CODE_ORDER_FULL        8u
#define ADM_BOOK_CODE_LEVEL_FULL        9u
#define ADM_BOOK_CODE_UNROUTED          10u
#define ADM_BOOK_GROUP_CODES            10u
#define ADM_BOOK_STICKY_MASK            0x000007FFu
#define ADM_BOOK_STICKY_BIT(code)       (1u << (code))
#define ADM_BOOK_COUNTER_MAX            0x0000FFFFu

/* Group state (STATE bits 1:0) */
#define ADM_BOOK_G_STATE_MASK           0x00000003u
#define ADM_BOOK_STATE_STALE            0u
#define ADM_BOOK_STATE_SYNC             1u
#define ADM_BOOK_STATE_LIVE             2u

/* Ceilings */
#define ADM_BOOK_ORDER_CEILING_MAX      16384u
#define ADM_BOOK_LEAF_CEILING_MAX(leaf_bits) (1u << (leaf_bits))

/* DEPTH_SIDE */
#define ADM_BOOK_DEPTH_GROUP_SHIFT      0
#define ADM_BOOK_DEPTH_GROUP_MASK       0x0000000Fu
#define ADM_BOOK_DEPTH_ENTRY_SHIFT      8
#define ADM_BOOK_DEPTH_ENTRY_MASK       0x00003F00u
#define ADM_BOOK_DEPTH_LEVEL_SHIFT      16
#define ADM_BOOK_DEPTH_LEVEL_MASK       0x00FF0000u
#define ADM_BOOK_DEPTH_ENTRY_MAX        41u

#define ADM_BOOK_DEPTH_SIDE_VALUE(group, entry, level)                                      \
  ((((uint32_t)(group) << ADM_BOOK_DEPTH_GROUP_SHIFT) & ADM_BOOK_DEPTH_GROUP_MASK) |        \
   (((uint32_t)(entry) << ADM_BOOK_DEPTH_ENTRY_SHIFT) & ADM_BOOK_DEPTH_ENTRY_MASK) |        \
   (((uint32_t)(level) << ADM_BOOK_DEPTH_LEVEL_SHIFT) & ADM_BOOK_DEPTH_LEVEL_MASK))

/* DEPTH_CTRL */
#define ADM_BOOK_DEPTH_CTRL_BUSY        0x00000001u
#define ADM_BOOK_DEPTH_CTRL_FOUND       0x00000002u

/* Upper bits of the level quantity in DEPTH_QTY_HI */
#define ADM_BOOK_DEPTH_QTY_HI_BITS      6

/* Entry of a book side, as in the engine */
#define ADM_BOOK_ENTRY(instrument, side) (2u * (uint32_t)(instrument) + (uint32_t)(side))

/* Responses */
#define ADM_BOOK_RESP_OKAY              0u
#define ADM_BOOK_RESP_SLVERR            2u

/* Opcodes */
#define ADM_BOOK_OP_ADD                 0u
#define ADM_BOOK_OP_MODIFY              1u
#define ADM_BOOK_OP_DELETE              2u
#define ADM_BOOK_OP_EXECUTE             3u
#define ADM_BOOK_OP_MARK                4u

/* Sides */
#define ADM_BOOK_SIDE_BID               0u
#define ADM_BOOK_SIDE_ASK               1u

/* Feed head beat (128 bits), as bit positions and field widths */
#define ADM_BOOK_HEAD_ID_LSB            0
#define ADM_BOOK_HEAD_ID_BITS           64
#define ADM_BOOK_HEAD_PRICE_LSB         64
#define ADM_BOOK_HEAD_PRICE_BITS        32
#define ADM_BOOK_HEAD_QTY_LSB           96
#define ADM_BOOK_HEAD_QTY_BITS          24
#define ADM_BOOK_HEAD_OPCODE_LSB        120
#define ADM_BOOK_HEAD_OPCODE_BITS       3
#define ADM_BOOK_HEAD_SNAPSHOT_BIT      123

/* Feed tail beat (128 bits) */
#define ADM_BOOK_TAIL_SEQ_LSB           0
#define ADM_BOOK_TAIL_SEQ_BITS          32
#define ADM_BOOK_TAIL_START_BIT         32
#define ADM_BOOK_TAIL_END_BIT           33
#define ADM_BOOK_TAIL_ERROR_BIT         34
#define ADM_BOOK_TAIL_SIDE_BIT          35
#define ADM_BOOK_TAIL_INSTR_LSB         36
#define ADM_BOOK_TAIL_INSTR_BITS        5

/* Top-of-book head beat (64 bits), the engine's update format */
#define ADM_BOOK_TOB_PRICE_LSB          0
#define ADM_BOOK_TOB_PRICE_BITS         32
#define ADM_BOOK_TOB_QTY_LSB            32
#define ADM_BOOK_TOB_QTY_BITS           24
#define ADM_BOOK_TOB_INSTR_LSB          56
#define ADM_BOOK_TOB_INSTR_BITS         5
#define ADM_BOOK_TOB_SIDE_BIT           61
#define ADM_BOOK_TOB_SNAPSHOT_BIT       62

/* Top-of-book tail beat */
#define ADM_BOOK_TOB_SEQ_LSB            0
#define ADM_BOOK_TOB_SEQ_BITS           32
#define ADM_BOOK_TOB_START_BIT          32
#define ADM_BOOK_TOB_END_BIT            33

#endif
