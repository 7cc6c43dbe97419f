/* Adamite-IPE configuration and status registers */
#ifndef ADM_REGS_H
#define ADM_REGS_H

#include <stdint.h>

/* Global registers */
#define ADM_ID                 0x000u
#define ADM_INFO               0x004u
#define ADM_UNROUTED           0x008u

#define ADM_ID_RESET           0x41444D10u
#define ADM_UNROUTED_RESET     0x00000000u

#define ADM_INFO_GROUPS_SHIFT  0
#define ADM_INFO_GROUPS_MASK   0x000000FFu
#define ADM_INFO_INSTANCE_SHIFT 8
#define ADM_INFO_INSTANCE_MASK 0x00000F00u

/* Group register blocks */
#define ADM_GROUP_BASE         0x100u
#define ADM_GROUP_STRIDE       0x040u
#define ADM_GROUP_REG(g, reg)  (ADM_GROUP_BASE + ADM_GROUP_STRIDE * (uint32_t)(g) + (reg))

#define ADM_CFG                0x00u
#define ADM_BID_MASK           0x04u
#define ADM_ASK_MASK           0x08u
#define ADM_STATE              0x0Cu
#define ADM_EXPECTED           0x10u
#define ADM_LAST               0x14u
#define ADM_SLOTS              0x18u
#define ADM_WORST              0x1Cu
#define ADM_DUPLICATES         0x20u
#define ADM_GAPS               0x24u
#define ADM_STALE              0x28u
#define ADM_ERRORS             0x2Cu
#define ADM_FRAMING            0x30u
#define ADM_SQUASHES           0x34u

/* Reset values */
#define ADM_CFG_RESET          0x00000126u
#define ADM_BID_MASK_RESET     0x001FFFFFu
#define ADM_ASK_MASK_RESET     0x001FFFFFu
#define ADM_STATE_RESET        0x00000000u
#define ADM_EXPECTED_RESET     0x00000000u
#define ADM_LAST_RESET         0x00000000u
#define ADM_COUNTER_RESET      0x00000000u

/* CFG fields */
#define ADM_CFG_COUNT_SHIFT    0
#define ADM_CFG_COUNT_MASK     0x00000007u
#define ADM_CFG_GENLIM_SHIFT   4
#define ADM_CFG_GENLIM_MASK    0x00000030u
#define ADM_CFG_WEIGHT_SHIFT   8
#define ADM_CFG_WEIGHT_MASK    0x00000F00u

#define ADM_CFG_COUNT_MIN      2u
#define ADM_CFG_COUNT_MAX      6u
#define ADM_CFG_GENLIM_MAX     2u
#define ADM_CFG_WEIGHT_MIN     1u
#define ADM_CFG_WEIGHT_MAX     8u

#define ADM_CFG_VALUE(count, genlim, weight)                          \
  ((((uint32_t)(count) << ADM_CFG_COUNT_SHIFT) & ADM_CFG_COUNT_MASK) | \
   (((uint32_t)(genlim) << ADM_CFG_GENLIM_SHIFT) & ADM_CFG_GENLIM_MASK) | \
   (((uint32_t)(weight) << ADM_CFG_WEIGHT_SHIFT) & ADM_CFG_WEIGHT_MASK))

/* Eligibility masks, bit x for instrument x */
#define ADM_MASK_BITS          0x001FFFFFu

/* STATE field */
#define ADM_STATE_MASK         0x00000003u
#define ADM_STATE_STALE        0u
#define ADM_STATE_SYNC         1u
#define ADM_STATE_LIVE         2u

/* Counter widths: SLOTS wraps, the others saturate */
#define ADM_SLOTS_MASK         0xFFFFFFFFu
#define ADM_COUNTER_MASK       0x0000FFFFu

/* Responses */
#define ADM_RESP_OKAY          0u
#define ADM_RESP_SLVERR        2u

#endif
