/* Ashland-BDT register map and model item addresses */
#ifndef ASHL_BDT_REGS_H
#define ASHL_BDT_REGS_H

#include <stdint.h>

/* Register byte offsets */
#define ASHL_BDT_ID                 0x0000u
#define ASHL_BDT_CONFIG             0x0004u
#define ASHL_BDT_CTRL               0x0008u
#define ASHL_BDT_STATUS             0x000Cu
#define ASHL_BDT_RX_OFFSET          0x0010u
#define ASHL_BDT_LATENCY            0x0014u
#define ASHL_BDT_LMIN               0x0018u
#define ASHL_BDT_LANE_ENABLE        0x001Cu
#define ASHL_BDT_LOCK_CFG           0x0020u
#define ASHL_BDT_LANE_LOCKED        0x0024u
#define ASHL_BDT_DEFAULT_DECISION   0x0028u
#define ASHL_BDT_CASCADE_CFG        0x002Cu
#define ASHL_BDT_IRQ_STATUS         0x0030u
#define ASHL_BDT_IRQ_ENABLE         0x0034u
#define ASHL_BDT_ERR_STICKY         0x0038u
#define ASHL_BDT_VERSION            0x003Cu
#define ASHL_BDT_MODEL_ADDR         0x0040u
#define ASHL_BDT_MODEL_WDATA_HI     0x0044u
#define ASHL_BDT_MODEL_DATA         0x0048u
#define ASHL_BDT_MODEL_RDATA_HI     0x004Cu
#define ASHL_BDT_MODEL_INJECT_LO    0x0050u
#define ASHL_BDT_MODEL_INJECT_HI    0x0054u
#define ASHL_BDT_SWAP_CTRL          0x0058u
#define ASHL_BDT_SWAP_STATUS        0x005Cu
#define ASHL_BDT_GEN_ACTIVE         0x0060u
#define ASHL_BDT_SBE_COUNT          0x0070u
#define ASHL_BDT_DBE_COUNT          0x0074u
#define ASHL_BDT_MISSING_COUNT      0x0078u
#define ASHL_BDT_MARKER_ERRORS      0x007Cu
#define ASHL_BDT_CASCADE_ERRORS     0x0080u
#define ASHL_BDT_LANE_ERR(n, k)     (0x0100u + 16u * (uint32_t)(n) + 4u * (uint32_t)(k))
#define ASHL_BDT_TRIG_CTRL(b)       (0x0200u + 16u * (uint32_t)(b))
#define ASHL_BDT_TRIG_THRESH(b)     (0x0204u + 16u * (uint32_t)(b))
#define ASHL_BDT_TRIG_PRESCALE(b)   (0x0208u + 16u * (uint32_t)(b))
#define ASHL_BDT_MENU_COMMIT        0x0280u
#define ASHL_BDT_MENU_STATUS        0x0284u
#define ASHL_BDT_RATE_PRE(b)        (0x0300u + 8u * (uint32_t)(b))
#define ASHL_BDT_RATE_POST(b)       (0x0304u + 8u * (uint32_t)(b))
#define ASHL_BDT_RATE_PRE_ACCEPT    0x0340u
#define ASHL_BDT_RATE_POST_ACCEPT   0x0344u
#define ASHL_BDT_RATE_FLAGGED       0x0348u
#define ASHL_BDT_RATE_INTERVAL      0x0350u
#define ASHL_BDT_RATE_STATUS        0x0354u
#define ASHL_BDT_SPY_CTRL           0x0400u
#define ASHL_BDT_SPY_TRIG           0x0404u
#define ASHL_BDT_SPY_POST           0x0408u
#define ASHL_BDT_SPY_STATUS         0x040Cu
#define ASHL_BDT_SPY_ADDR           0x0410u
#define ASHL_BDT_SPY_DATA           0x0414u
#define ASHL_BDT_PB_CTRL            0x0500u
#define ASHL_BDT_PB_CFG             0x0504u
#define ASHL_BDT_PB_ADDR            0x0508u
#define ASHL_BDT_PB_DATA_LO         0x050Cu
#define ASHL_BDT_PB_DATA_HI         0x0510u

/* Identification values of this release */
#define ASHL_BDT_ID_VALUE           0x41534244u
#define ASHL_BDT_VERSION_MAJOR      1u
#define ASHL_BDT_VERSION_MINOR      0u
#define ASHL_BDT_VERSION_VALUE      0x00000100u
#define ASHL_BDT_CONFIG_STANDALONE  0x10408B18u
#define ASHL_BDT_CONFIG_CASCADE     0x10409B18u

/* Fixed values */
#define ASHL_BDT_NUM_LANES          16u
#define ASHL_BDT_NUM_ENGINES        24u
#define ASHL_BDT_TREES_PER_ENGINE   11u
#define ASHL_BDT_NUM_FEATURES       64u
#define ASHL_BDT_NUM_CLASSES        4u
#define ASHL_BDT_NUM_TRIG           8u
#define ASHL_BDT_L_MIN              76u
#define ASHL_BDT_L_MIN_CASCADE_BASE 78u
#define ASHL_BDT_L_MAX              176u
#define ASHL_BDT_RX_OFFSET_MIN      8u
#define ASHL_BDT_RX_OFFSET_MAX      63u
#define ASHL_BDT_SWAP_MIN_AHEAD     4u
#define ASHL_BDT_SWAP_MAX_AHEAD     2047u
#define ASHL_BDT_DRAIN_CYCLES       143u
#define ASHL_BDT_DRAIN_CYCLES_CASCADE 165u
#define ASHL_BDT_RATE_INTERVAL_MAX  0x00FFFFFFu
#define ASHL_BDT_SPY_RECORDS        16u
#define ASHL_BDT_SPY_WORDS          38u
#define ASHL_BDT_PB_FRAMES          8u
#define ASHL_BDT_PB_LANE_WORDS      88u

/* CONFIG */
#define ASHL_BDT_CONFIG_ENGINES_SHIFT   0u
#define ASHL_BDT_CONFIG_ENGINES_MASK    0x000000FFu
#define ASHL_BDT_CONFIG_TREES_SHIFT     8u
#define ASHL_BDT_CONFIG_TREES_MASK      0x00000F00u
#define ASHL_BDT_CONFIG_CASCADE_SHIFT   12u
#define ASHL_BDT_CONFIG_CASCADE_MASK    0x00001000u
#define ASHL_BDT_CONFIG_CLASSES_SHIFT   13u
#define ASHL_BDT_CONFIG_CLASSES_MASK    0x0000E000u
#define ASHL_BDT_CONFIG_FEATURES_SHIFT  16u
#define ASHL_BDT_CONFIG_FEATURES_MASK   0x00FF0000u
#define ASHL_BDT_CONFIG_LANES_SHIFT     24u
#define ASHL_BDT_CONFIG_LANES_MASK      0xFF000000u

/* VERSION */
#define ASHL_BDT_VERSION_MINOR_SHIFT    0u
#define ASHL_BDT_VERSION_MINOR_MASK     0x000000FFu
#define ASHL_BDT_VERSION_MAJOR_SHIFT    8u
#define ASHL_BDT_VERSION_MAJOR_MASK     0x0000FF00u

/* CTRL */
#define ASHL_BDT_CTRL_SOFT_RESET_SHIFT  0u
#define ASHL_BDT_CTRL_SOFT_RESET_MASK   0x00000001u
#define ASHL_BDT_CTRL_RELOCK_SHIFT      1u
#define ASHL_BDT_CTRL_RELOCK_MASK       0x00000002u

/* STATUS */
#define ASHL_BDT_STATUS_SEQ_LOCKED_SHIFT    0u
#define ASHL_BDT_STATUS_SEQ_LOCKED_MASK     0x00000001u
#define ASHL_BDT_STATUS_SOFT_RESET_SHIFT    1u
#define ASHL_BDT_STATUS_SOFT_RESET_MASK     0x00000002u
#define ASHL_BDT_STATUS_SWAP_ARMED_SHIFT    2u
#define ASHL_BDT_STATUS_SWAP_ARMED_MASK     0x00000004u
#define ASHL_BDT_STATUS_DRAINING_SHIFT      3u
#define ASHL_BDT_STATUS_DRAINING_MASK       0x00000008u
#define ASHL_BDT_STATUS_ACTIVE_BANK_SHIFT   4u
#define ASHL_BDT_STATUS_ACTIVE_BANK_MASK    0x00000010u

/* RX_OFFSET, LATENCY, LMIN, LANE_ENABLE, LANE_LOCKED */
#define ASHL_BDT_RX_OFFSET_MASK         0x0000003Fu
#define ASHL_BDT_LATENCY_MASK           0x000000FFu
#define ASHL_BDT_LMIN_MASK              0x000000FFu
#define ASHL_BDT_LANE_MASK              0x0000FFFFu

/* LOCK_CFG */
#define ASHL_BDT_LOCK_CFG_GOOD_SHIFT    0u
#define ASHL_BDT_LOCK_CFG_GOOD_MASK     0x000000FFu
#define ASHL_BDT_LOCK_CFG_BAD_SHIFT     8u
#define ASHL_BDT_LOCK_CFG_BAD_MASK      0x0000FF00u

/* DEFAULT_DECISION */
#define ASHL_BDT_DEFAULT_TRIG_SHIFT     0u
#define ASHL_BDT_DEFAULT_TRIG_MASK      0x000000FFu
#define ASHL_BDT_DEFAULT_ACCEPT_SHIFT   8u
#define ASHL_BDT_DEFAULT_ACCEPT_MASK    0x00000100u

/* CASCADE_CFG */
#define ASHL_BDT_CASCADE_IGNORE_SHIFT   0u
#define ASHL_BDT_CASCADE_IGNORE_MASK    0x00000001u
#define ASHL_BDT_CASCADE_WAIT_SHIFT     4u
#define ASHL_BDT_CASCADE_WAIT_MASK      0x000000F0u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define ASHL_BDT_IRQ_LINK_ERROR         (1u << 0)
#define ASHL_BDT_IRQ_LOCK_LOST          (1u << 1)
#define ASHL_BDT_IRQ_MARKER_ERROR       (1u << 2)
#define ASHL_BDT_IRQ_MODEL_SBE          (1u << 3)
#define ASHL_BDT_IRQ_MODEL_DBE          (1u << 4)
#define ASHL_BDT_IRQ_SWAP_DONE          (1u << 5)
#define ASHL_BDT_IRQ_MISSING            (1u << 6)
#define ASHL_BDT_IRQ_CASCADE_ERROR      (1u << 7)
#define ASHL_BDT_IRQ_REFUSED            (1u << 8)
#define ASHL_BDT_IRQ_XFORM              (1u << 9)
#define ASHL_BDT_IRQ_SEQ_LOCKED         (1u << 10)
#define ASHL_BDT_IRQ_RATE_DONE          (1u << 11)
#define ASHL_BDT_IRQ_SPY_FROZEN         (1u << 12)
#define ASHL_BDT_IRQ_PB_DONE            (1u << 13)
#define ASHL_BDT_IRQ_ALL                0x00003FFFu

/* ERR_STICKY bits */
#define ASHL_BDT_ERR_REFUSED            (1u << 0)
#define ASHL_BDT_ERR_SHADOW_WRITE       (1u << 1)
#define ASHL_BDT_ERR_SWAP_CANCELLED     (1u << 2)

/* MODEL_ADDR, MODEL_WDATA_HI, MODEL_RDATA_HI, MODEL_INJECT_HI */
#define ASHL_BDT_MODEL_ADDR_MASK        0x0000FFFFu
#define ASHL_BDT_MODEL_HI_DATA_SHIFT    0u
#define ASHL_BDT_MODEL_HI_DATA_MASK     0x00003FFFu
#define ASHL_BDT_MODEL_HI_CHECK_SHIFT   16u
#define ASHL_BDT_MODEL_HI_CHECK_MASK    0x007F0000u

/* SWAP_CTRL */
#define ASHL_BDT_SWAP_CTRL_XID_SHIFT    0u
#define ASHL_BDT_SWAP_CTRL_XID_MASK     0x00000FFFu
#define ASHL_BDT_SWAP_CTRL_ARM          (1u << 30)
#define ASHL_BDT_SWAP_CTRL_NOW          (1u << 31)

/* SWAP_STATUS */
#define ASHL_BDT_SWAP_STATUS_ARMED_MASK       0x00000001u
#define ASHL_BDT_SWAP_STATUS_DRAINING_MASK    0x00000002u
#define ASHL_BDT_SWAP_STATUS_ACTIVE_SHIFT     2u
#define ASHL_BDT_SWAP_STATUS_ACTIVE_MASK      0x00000004u
#define ASHL_BDT_SWAP_STATUS_XID_SHIFT        16u
#define ASHL_BDT_SWAP_STATUS_XID_MASK         0x0FFF0000u

/* GEN_ACTIVE and the error counters, which a write of any value clears */
#define ASHL_BDT_GEN_ACTIVE_MASK        0x0000FFFFu
#define ASHL_BDT_COUNTER_MASK           0x0000FFFFu

/* Lane error kinds for ASHL_BDT_LANE_ERR */
#define ASHL_BDT_LANE_ERR_CRC           0u
#define ASHL_BDT_LANE_ERR_LENGTH        1u
#define ASHL_BDT_LANE_ERR_TIMING        2u
#define ASHL_BDT_LANE_ERR_XID           3u

/* TRIG_CTRL */
#define ASHL_BDT_TRIG_ENABLE_MASK       0x00000001u
#define ASHL_BDT_TRIG_CLASS_SHIFT       1u
#define ASHL_BDT_TRIG_CLASS_MASK        0x00000006u
#define ASHL_BDT_TRIG_SOURCE_SHIFT      3u
#define ASHL_BDT_TRIG_SOURCE_MASK       0x00000008u
#define ASHL_BDT_TRIG_VETO_SHIFT        8u
#define ASHL_BDT_TRIG_VETO_MASK         0x00000F00u
#define ASHL_BDT_TRIG_THRESH_MASK       0x0000FFFFu
#define ASHL_BDT_TRIG_PRESCALE_MASK     0x0000FFFFu
#define ASHL_BDT_TRIG_PRESCALE_ONE      256u

/* MENU_COMMIT and MENU_STATUS */
#define ASHL_BDT_MENU_COMMIT_GO         0x00000001u
#define ASHL_BDT_MENU_STATUS_PENDING    0x00000001u
#define ASHL_BDT_MENU_STATUS_XID_SHIFT  16u
#define ASHL_BDT_MENU_STATUS_XID_MASK   0x0FFF0000u

/* Rate counters: RATE_PRE, RATE_POST, RATE_PRE_ACCEPT, RATE_POST_ACCEPT,
   RATE_FLAGGED and RATE_INTERVAL hold 24-bit counts */
#define ASHL_BDT_RATE_COUNT_MASK        0x00FFFFFFu
#define ASHL_BDT_RATE_STATUS_MASK       0x0000FFFFu

/* SPY_CTRL, write */
#define ASHL_BDT_SPY_CTRL_ARM           (1u << 0)
#define ASHL_BDT_SPY_CTRL_FORCE         (1u << 1)
#define ASHL_BDT_SPY_CTRL_STOP          (1u << 2)

/* SPY_CTRL, read */
#define ASHL_BDT_SPY_STATE_MASK         0x00000003u
#define ASHL_BDT_SPY_STATE_IDLE         0u
#define ASHL_BDT_SPY_STATE_ARMED        1u
#define ASHL_BDT_SPY_STATE_TRIGGERED    2u
#define ASHL_BDT_SPY_STATE_FROZEN       3u

/* SPY_TRIG */
#define ASHL_BDT_SPY_TRIG_MASK_MASK     0x000000FFu
#define ASHL_BDT_SPY_TRIG_ERROR         (1u << 8)
#define ASHL_BDT_SPY_TRIG_MATCH         (1u << 9)
#define ASHL_BDT_SPY_TRIG_XID_SHIFT     16u
#define ASHL_BDT_SPY_TRIG_XID_MASK      0x0FFF0000u

/* SPY_POST */
#define ASHL_BDT_SPY_POST_MASK          0x0000000Fu

/* SPY_STATUS */
#define ASHL_BDT_SPY_STATUS_XID_MASK    0x00000FFFu
#define ASHL_BDT_SPY_STATUS_VALID_SHIFT 16u
#define ASHL_BDT_SPY_STATUS_VALID_MASK  0x001F0000u

/* SPY_ADDR */
#define ASHL_BDT_SPY_ADDR_WORD_SHIFT    0u
#define ASHL_BDT_SPY_ADDR_WORD_MASK     0x0000003Fu
#define ASHL_BDT_SPY_ADDR_RECORD_SHIFT  8u
#define ASHL_BDT_SPY_ADDR_RECORD_MASK   0x00000F00u
#define ASHL_BDT_SPY_ADDR_VALUE(record, word) \
  (((uint32_t)(record) << 8) | (uint32_t)(word))

/* Spy record words read through SPY_DATA */
#define ASHL_BDT_SPY_WORD_FEATURES(f)   ((uint32_t)(f) / 2u)
#define ASHL_BDT_SPY_WORD_SCORE_01      32u
#define ASHL_BDT_SPY_WORD_SCORE_23      33u
#define ASHL_BDT_SPY_WORD_OUT_01        34u
#define ASHL_BDT_SPY_WORD_OUT_23        35u
#define ASHL_BDT_SPY_WORD_DECISION      36u
#define ASHL_BDT_SPY_WORD_GEN           37u
#define ASHL_BDT_SPY_GEN_MASK           0x0000FFFFu
#define ASHL_BDT_SPY_RECORD_VALID       (1u << 31)

/* PB_CTRL, write */
#define ASHL_BDT_PB_CTRL_XID_SHIFT      0u
#define ASHL_BDT_PB_CTRL_XID_MASK       0x00000FFFu
#define ASHL_BDT_PB_CTRL_START          (1u << 30)
#define ASHL_BDT_PB_CTRL_STOP           (1u << 31)

/* PB_CTRL, read */
#define ASHL_BDT_PB_STATUS_ARMED        (1u << 0)
#define ASHL_BDT_PB_STATUS_RUNNING      (1u << 1)

/* PB_CFG */
#define ASHL_BDT_PB_CFG_FRAMES_SHIFT    0u
#define ASHL_BDT_PB_CFG_FRAMES_MASK     0x0000000Fu
#define ASHL_BDT_PB_CFG_SKEW_SHIFT      4u
#define ASHL_BDT_PB_CFG_SKEW_MASK       0x000000F0u
#define ASHL_BDT_PB_CFG_KEEP            (1u << 8)
#define ASHL_BDT_PB_CFG_COUNT_SHIFT     16u
#define ASHL_BDT_PB_CFG_COUNT_MASK      0xFFFF0000u

/* PB_ADDR, image word 11 * frame + word of one lane */
#define ASHL_BDT_PB_ADDR_WORD_SHIFT     0u
#define ASHL_BDT_PB_ADDR_WORD_MASK      0x0000007Fu
#define ASHL_BDT_PB_ADDR_LANE_SHIFT     12u
#define ASHL_BDT_PB_ADDR_LANE_MASK      0x0000F000u
#define ASHL_BDT_PB_ADDR_VALUE(lane, frame, word) \
  (((uint32_t)(lane) << 12) | (11u * (uint32_t)(frame) + (uint32_t)(word)))

/* Model item addresses, written to MODEL_ADDR */
#define ASHL_BDT_ITEM_FEATDEF_A(f)      (2u * (uint32_t)(f))
#define ASHL_BDT_ITEM_FEATDEF_B(f)      (2u * (uint32_t)(f) + 1u)
#define ASHL_BDT_ITEM_OBJ_THRESH(t)     (0x0080u + (uint32_t)(t))
#define ASHL_BDT_ITEM_BASE(c)           (0x0084u + (uint32_t)(c))
#define ASHL_BDT_ITEM_XF_CTRL           0x0088u
#define ASHL_BDT_ITEM_LOG_SHAPE         0x0089u
#define ASHL_BDT_ITEM_EXP_SHAPE         0x008Au
#define ASHL_BDT_ITEM_GENERATION        0x008Bu
#define ASHL_BDT_ITEM_LOG_NUM(k)        (0x0090u + (uint32_t)(k))
#define ASHL_BDT_ITEM_LOG_DEN(k)        (0x0098u + (uint32_t)(k))
#define ASHL_BDT_ITEM_EXP_NUM(k)        (0x00A0u + (uint32_t)(k))
#define ASHL_BDT_ITEM_EXP_DEN(k)        (0x00A8u + (uint32_t)(k))

#define ASHL_BDT_ITEM_ENGINE(e)         (0x1000u + 0x0800u * (uint32_t)(e))
#define ASHL_BDT_ITEM_WINDOWS(e)        (ASHL_BDT_ITEM_ENGINE(e) + 0x000u)
#define ASHL_BDT_ITEM_ROOT(e, j)        (ASHL_BDT_ITEM_ENGINE(e) + 0x010u + (uint32_t)(j))
#define ASHL_BDT_ITEM_L1(e, i)          (ASHL_BDT_ITEM_ENGINE(e) + 0x020u + (uint32_t)(i))
#define ASHL_BDT_ITEM_L2(e, i)          (ASHL_BDT_ITEM_ENGINE(e) + 0x040u + (uint32_t)(i))
#define ASHL_BDT_ITEM_L3(e, i)          (ASHL_BDT_ITEM_ENGINE(e) + 0x080u + (uint32_t)(i))
#define ASHL_BDT_ITEM_L4(e, i)          (ASHL_BDT_ITEM_ENGINE(e) + 0x100u + (uint32_t)(i))
#define ASHL_BDT_ITEM_L5(e, i)          (ASHL_BDT_ITEM_ENGINE(e) + 0x200u + (uint32_t)(i))
#define ASHL_BDT_ITEM_LEAF(e, i)        (ASHL_BDT_ITEM_ENGINE(e) + 0x400u + (uint32_t)(i))

/* Pair at level k (1 to 5) for tree slot j and node index n, and the leaf pair */
#define ASHL_BDT_ITEM_PAIR(e, k, j, n) \
  (ASHL_BDT_ITEM_ENGINE(e) + (0x010u << (uint32_t)(k)) + \
   ((uint32_t)(j) << ((uint32_t)(k) - 1u)) + (uint32_t)(n))
#define ASHL_BDT_ITEM_LEAF_PAIR(e, j, n) \
  (ASHL_BDT_ITEM_LEAF(e, 32u * (uint32_t)(j) + (uint32_t)(n)))

/* Level 1 to 5 pairs hold 46 bits, every other item 32 */
#define ASHL_BDT_ITEM_IS_PAIR(addr) \
  ((uint32_t)(addr) >= 0x1000u && ((uint32_t)(addr) & 0x7FFu) >= 0x020u && \
   ((uint32_t)(addr) & 0x7FFu) < 0x400u)

/* Item fields */
#define ASHL_BDT_NODE_LEAF              (1u << 22)
#define ASHL_BDT_NODE_FEATURE_SHIFT     16u
#define ASHL_BDT_NODE_FEATURE_MASK      0x003F0000u
#define ASHL_BDT_NODE_VALUE_MASK        0x0000FFFFu
#define ASHL_BDT_NODE_BITS              23u
#define ASHL_BDT_ROOT_CLASS_SHIFT       23u
#define ASHL_BDT_ROOT_CLASS_MASK        0x01800000u
#define ASHL_BDT_LEAF_PAIR_LOW_MASK     0x0000FFFFu
#define ASHL_BDT_LEAF_PAIR_HIGH_SHIFT   16u
#define ASHL_BDT_LEAF_PAIR_HIGH_MASK    0xFFFF0000u

#define ASHL_BDT_WINDOWS_BASE_A_SHIFT   0u
#define ASHL_BDT_WINDOWS_BASE_A_MASK    0x0000003Fu
#define ASHL_BDT_WINDOWS_LEN_A_SHIFT    8u
#define ASHL_BDT_WINDOWS_LEN_A_MASK     0x00007F00u
#define ASHL_BDT_WINDOWS_BASE_B_SHIFT   16u
#define ASHL_BDT_WINDOWS_BASE_B_MASK    0x003F0000u
#define ASHL_BDT_WINDOWS_LEN_B_SHIFT    24u
#define ASHL_BDT_WINDOWS_LEN_B_MASK     0x7F000000u

#define ASHL_BDT_FEATDEF_SOURCE_SHIFT   0u
#define ASHL_BDT_FEATDEF_SOURCE_MASK    0x00000003u
#define ASHL_BDT_FEATDEF_TYPE_SHIFT     2u
#define ASHL_BDT_FEATDEF_TYPE_MASK      0x0000000Cu
#define ASHL_BDT_FEATDEF_RANK_SHIFT     4u
#define ASHL_BDT_FEATDEF_RANK_MASK      0x00000070u
#define ASHL_BDT_FEATDEF_FIELD_SHIFT    7u
#define ASHL_BDT_FEATDEF_FIELD_MASK     0x00000180u
#define ASHL_BDT_FEATDEF_SHIFT_SHIFT    9u
#define ASHL_BDT_FEATDEF_SHIFT_MASK     0x00003E00u
#define ASHL_BDT_FEATDEF_SCALE_SHIFT    16u
#define ASHL_BDT_FEATDEF_SCALE_MASK     0xFFFF0000u
#define ASHL_BDT_FEATDEF_OFFSET_SHIFT   0u
#define ASHL_BDT_FEATDEF_OFFSET_MASK    0x0000FFFFu
#define ASHL_BDT_FEATDEF_DEFAULT_SHIFT  16u
#define ASHL_BDT_FEATDEF_DEFAULT_MASK   0xFFFF0000u

#define ASHL_BDT_OBJ_THRESH_SUM_MASK    0x0000FFFFu
#define ASHL_BDT_OBJ_THRESH_COUNT_SHIFT 16u
#define ASHL_BDT_OBJ_THRESH_COUNT_MASK  0xFFFF0000u
#define ASHL_BDT_BASE_SCORE_MASK        0x0000FFFFu
#define ASHL_BDT_GENERATION_MASK        0x0000FFFFu
#define ASHL_BDT_SHAPE_RANGE_MASK       0x0000FFFFu
#define ASHL_BDT_SHAPE_CENTRE_SHIFT     16u
#define ASHL_BDT_SHAPE_CENTRE_MASK      0xFFFF0000u
#define ASHL_BDT_COEF_MASK              0x000FFFFFu

#define ASHL_BDT_XF_CTRL_ORDER_MASK     0x00000007u
#define ASHL_BDT_XF_CTRL_SOFTMAX        (1u << 4)
#define ASHL_BDT_XF_CTRL_CLASSES_SHIFT  8u
#define ASHL_BDT_XF_CTRL_CLASSES_MASK   0x00000700u

/* Decision word, also spy record word 36 */
#define ASHL_BDT_DEC_TRIG_MASK          0x000000FFu
#define ASHL_BDT_DEC_ACCEPT             (1u << 8)
#define ASHL_BDT_DEC_BANK               (1u << 9)
#define ASHL_BDT_DEC_FLAGS_SHIFT        12u
#define ASHL_BDT_DEC_FLAGS_MASK         0x000FF000u
#define ASHL_BDT_DEC_XID_SHIFT          20u
#define ASHL_BDT_DEC_XID_MASK           0xFFF00000u

/* Error flags, in DEC_FLAGS */
#define ASHL_BDT_FLAG_LINK              (1u << 0)
#define ASHL_BDT_FLAG_LOCK              (1u << 1)
#define ASHL_BDT_FLAG_MARKER            (1u << 2)
#define ASHL_BDT_FLAG_MODEL             (1u << 3)
#define ASHL_BDT_FLAG_CASCADE           (1u << 4)
#define ASHL_BDT_FLAG_MISSING           (1u << 5)
#define ASHL_BDT_FLAG_XFORM             (1u << 6)

#endif
