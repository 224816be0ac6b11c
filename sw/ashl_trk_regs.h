/* Ashland-BDT track trigger register map and model item addresses */
#ifndef ASHL_TRK_REGS_H
#define ASHL_TRK_REGS_H

#include <stdint.h>

/* Register byte offsets */
#define ASHL_TRK_ID                 0x0000u
#define ASHL_TRK_CONFIG             0x0004u
#define ASHL_TRK_CTRL               0x0008u
#define ASHL_TRK_STATUS             0x000Cu
#define ASHL_TRK_RX_OFFSET          0x0010u
#define ASHL_TRK_LATENCY            0x0014u
#define ASHL_TRK_LMIN               0x0018u
#define ASHL_TRK_LANE_ENABLE        0x001Cu
#define ASHL_TRK_LOCK_CFG           0x0020u
#define ASHL_TRK_LANE_LOCKED        0x0024u
#define ASHL_TRK_ERROR_MASK         0x0028u
#define ASHL_TRK_IRQ_STATUS         0x0030u
#define ASHL_TRK_IRQ_ENABLE         0x0034u
#define ASHL_TRK_ERR_STICKY         0x0038u
#define ASHL_TRK_VERSION            0x003Cu
#define ASHL_TRK_MODEL_ADDR         0x0040u
#define ASHL_TRK_MODEL_WDATA_HI     0x0044u
#define ASHL_TRK_MODEL_DATA         0x0048u
#define ASHL_TRK_MODEL_RDATA_HI     0x004Cu
#define ASHL_TRK_MODEL_INJECT_LO    0x0050u
#define ASHL_TRK_MODEL_INJECT_HI    0x0054u
#define ASHL_TRK_SWAP_CTRL          0x0058u
#define ASHL_TRK_SWAP_STATUS        0x005Cu
#define ASHL_TRK_GEN_ACTIVE         0x0060u
#define ASHL_TRK_MODEL_RCHECK       0x0064u
#define ASHL_TRK_MODEL_INJECT_CHECK 0x0068u
#define ASHL_TRK_SBE_COUNT          0x0070u
#define ASHL_TRK_DBE_COUNT          0x0074u
#define ASHL_TRK_DEFAULT_COUNT      0x0078u
#define ASHL_TRK_MARKER_ERRORS      0x007Cu
#define ASHL_TRK_MODEL_WDATA_EXT(i) (0x0080u + 4u * (uint32_t)(i))
#define ASHL_TRK_MODEL_RDATA_EXT(i) (0x0090u + 4u * (uint32_t)(i))
#define ASHL_TRK_MODEL_INJECT_EXT(i) (0x00A0u + 4u * (uint32_t)(i))
#define ASHL_TRK_TRUNC_COUNT(c)     (0x00C0u + 4u * (uint32_t)(c))
#define ASHL_TRK_DROP_LAYER         0x00D8u
#define ASHL_TRK_DROP_RANGE         0x00DCu
#define ASHL_TRK_LANE_ERR(n, k)     (0x0100u + 16u * (uint32_t)(n) + 4u * (uint32_t)(k))
#define ASHL_TRK_STAT_INTERVAL      0x0200u
#define ASHL_TRK_STAT_STATUS        0x0204u
#define ASHL_TRK_STAT(i)            (0x0210u + 4u * (uint32_t)(i))

/* Identification values of this release */
#define ASHL_TRK_ID_VALUE           0x4153544Bu
#define ASHL_TRK_VERSION_MAJOR      0u
#define ASHL_TRK_VERSION_MINOR      1u
#define ASHL_TRK_VERSION_VALUE      0x00000001u
#define ASHL_TRK_CONFIG_VALUE       0xB2161010u

/* Fixed values */
#define ASHL_TRK_NUM_LANES          16u
#define ASHL_TRK_NUM_LAYERS         6u
#define ASHL_TRK_NUM_PATTERNS       1408u
#define ASHL_TRK_NUM_ROADS          16u
#define ASHL_TRK_NUM_SLOTS          22u
#define ASHL_TRK_NUM_FITTERS        2u
#define ASHL_TRK_NUM_TRACKS         11u
#define ASHL_TRK_NUM_SETS           8u
#define ASHL_TRK_NUM_VARIANTS       7u
#define ASHL_TRK_NUM_COLUMNS        7u
#define ASHL_TRK_NUM_ROWS           12u
#define ASHL_TRK_NUM_OUT_LANES      2u
#define ASHL_TRK_FRAME_WORDS        11u
#define ASHL_TRK_L_MIN              59u
#define ASHL_TRK_L_MAX              176u
#define ASHL_TRK_RX_OFFSET_MIN      8u
#define ASHL_TRK_RX_OFFSET_MAX      63u
#define ASHL_TRK_SWAP_MIN_AHEAD     4u
#define ASHL_TRK_SWAP_MAX_AHEAD     2047u
#define ASHL_TRK_DRAIN_CYCLES       121u
#define ASHL_TRK_STAT_INTERVAL_MAX  0x00FFFFFFu

/* CONFIG */
#define ASHL_TRK_CONFIG_LANES_SHIFT     0u
#define ASHL_TRK_CONFIG_LANES_MASK      0x000000FFu
#define ASHL_TRK_CONFIG_ROADS_SHIFT     8u
#define ASHL_TRK_CONFIG_ROADS_MASK      0x0000FF00u
#define ASHL_TRK_CONFIG_SLOTS_SHIFT     16u
#define ASHL_TRK_CONFIG_SLOTS_MASK      0x00FF0000u
#define ASHL_TRK_CONFIG_FITTERS_SHIFT   24u
#define ASHL_TRK_CONFIG_FITTERS_MASK    0x0F000000u
#define ASHL_TRK_CONFIG_TRACKS_SHIFT    28u
#define ASHL_TRK_CONFIG_TRACKS_MASK     0xF0000000u

/* VERSION */
#define ASHL_TRK_VERSION_MINOR_SHIFT    0u
#define ASHL_TRK_VERSION_MINOR_MASK     0x000000FFu
#define ASHL_TRK_VERSION_MAJOR_SHIFT    8u
#define ASHL_TRK_VERSION_MAJOR_MASK     0x0000FF00u

/* CTRL */
#define ASHL_TRK_CTRL_SOFT_RESET_SHIFT  0u
#define ASHL_TRK_CTRL_SOFT_RESET_MASK   0x00000001u
#define ASHL_TRK_CTRL_RELOCK_SHIFT      1u
#define ASHL_TRK_CTRL_RELOCK_MASK       0x00000002u

/* STATUS */
#define ASHL_TRK_STATUS_SEQ_LOCKED_SHIFT    0u
#define ASHL_TRK_STATUS_SEQ_LOCKED_MASK     0x00000001u
#define ASHL_TRK_STATUS_SOFT_RESET_SHIFT    1u
#define ASHL_TRK_STATUS_SOFT_RESET_MASK     0x00000002u
#define ASHL_TRK_STATUS_SWAP_ARMED_SHIFT    2u
#define ASHL_TRK_STATUS_SWAP_ARMED_MASK     0x00000004u
#define ASHL_TRK_STATUS_DRAINING_SHIFT      3u
#define ASHL_TRK_STATUS_DRAINING_MASK       0x00000008u
#define ASHL_TRK_STATUS_ACTIVE_BANK_SHIFT   4u
#define ASHL_TRK_STATUS_ACTIVE_BANK_MASK    0x00000010u

/* RX_OFFSET, LATENCY, LMIN, LANE_ENABLE, LANE_LOCKED */
#define ASHL_TRK_RX_OFFSET_MASK         0x0000003Fu
#define ASHL_TRK_LATENCY_MASK           0x000000FFu
#define ASHL_TRK_LMIN_MASK              0x000000FFu
#define ASHL_TRK_LANE_MASK              0x0000FFFFu

/* LOCK_CFG */
#define ASHL_TRK_LOCK_CFG_GOOD_SHIFT    0u
#define ASHL_TRK_LOCK_CFG_GOOD_MASK     0x000000FFu
#define ASHL_TRK_LOCK_CFG_BAD_SHIFT     8u
#define ASHL_TRK_LOCK_CFG_BAD_MASK      0x0000FF00u

/* ERROR_MASK, one bit per flag */
#define ASHL_TRK_ERROR_MASK_MASK        0x000000FFu
#define ASHL_TRK_ERROR_MASK_RESET       0x0000000Fu

/* IRQ_STATUS and IRQ_ENABLE bits, bit 9 unused */
#define ASHL_TRK_IRQ_LINK_ERROR         (1u << 0)
#define ASHL_TRK_IRQ_LOCK_LOST          (1u << 1)
#define ASHL_TRK_IRQ_MARKER_ERROR       (1u << 2)
#define ASHL_TRK_IRQ_ECC_SBE            (1u << 3)
#define ASHL_TRK_IRQ_ECC_DBE            (1u << 4)
#define ASHL_TRK_IRQ_SWAP_DONE          (1u << 5)
#define ASHL_TRK_IRQ_DEFAULT            (1u << 6)
#define ASHL_TRK_IRQ_TRUNC              (1u << 7)
#define ASHL_TRK_IRQ_REFUSED            (1u << 8)
#define ASHL_TRK_IRQ_SEQ_LOCKED         (1u << 10)
#define ASHL_TRK_IRQ_STAT_DONE          (1u << 11)
#define ASHL_TRK_IRQ_ALL                0x00000DFFu

/* ERR_STICKY bits */
#define ASHL_TRK_ERR_REFUSED            (1u << 0)
#define ASHL_TRK_ERR_SHADOW_WRITE       (1u << 1)
#define ASHL_TRK_ERR_SWAP_CANCELLED     (1u << 2)

/* Model window. MODEL_DATA carries data bits 31:0, MODEL_WDATA_HI,
   MODEL_RDATA_HI and MODEL_INJECT_HI bits 63:32, and word i of the EXT
   registers bits 32i + 95 to 32i + 64 */
#define ASHL_TRK_MODEL_ADDR_MASK        0x0000FFFFu
#define ASHL_TRK_MODEL_CHECK_MASK       0x000001FFu
#define ASHL_TRK_MODEL_EXT_WORDS        4u

/* SWAP_CTRL */
#define ASHL_TRK_SWAP_CTRL_XID_SHIFT    0u
#define ASHL_TRK_SWAP_CTRL_XID_MASK     0x00000FFFu
#define ASHL_TRK_SWAP_CTRL_ARM          (1u << 30)
#define ASHL_TRK_SWAP_CTRL_NOW          (1u << 31)

/* SWAP_STATUS */
#define ASHL_TRK_SWAP_STATUS_ARMED_MASK       0x00000001u
#define ASHL_TRK_SWAP_STATUS_DRAINING_MASK    0x00000002u
#define ASHL_TRK_SWAP_STATUS_ACTIVE_SHIFT     2u
#define ASHL_TRK_SWAP_STATUS_ACTIVE_MASK      0x00000004u
#define ASHL_TRK_SWAP_STATUS_XID_SHIFT        16u
#define ASHL_TRK_SWAP_STATUS_XID_MASK         0x0FFF0000u

/* GEN_ACTIVE and the WC counters, which a write of any value clears */
#define ASHL_TRK_GEN_ACTIVE_MASK        0x0000FFFFu
#define ASHL_TRK_COUNTER_MASK           0x0000FFFFu

/* Lane error kinds for ASHL_TRK_LANE_ERR */
#define ASHL_TRK_LANE_ERR_CRC           0u
#define ASHL_TRK_LANE_ERR_LENGTH        1u
#define ASHL_TRK_LANE_ERR_TIMING        2u
#define ASHL_TRK_LANE_ERR_XID           3u

/* Truncation causes for ASHL_TRK_TRUNC_COUNT */
#define ASHL_TRK_TRUNC_LIST             0u
#define ASHL_TRK_TRUNC_ROADS            1u
#define ASHL_TRK_TRUNC_STUBS            2u
#define ASHL_TRK_TRUNC_COMBS            3u
#define ASHL_TRK_TRUNC_FITS             4u
#define ASHL_TRK_TRUNC_TRACKS           5u
#define ASHL_TRK_NUM_TRUNC              6u

/* Statistics for ASHL_TRK_STAT, 32-bit snapshots */
#define ASHL_TRK_STAT_STUBS             0u
#define ASHL_TRK_STAT_DROPPED           1u
#define ASHL_TRK_STAT_ROADS             2u
#define ASHL_TRK_STAT_FITS              3u
#define ASHL_TRK_STAT_TRACKS            4u
#define ASHL_TRK_STAT_TRUNC             5u
#define ASHL_TRK_STAT_DEFAULT           6u
#define ASHL_TRK_NUM_STATS              7u
#define ASHL_TRK_STAT_INTERVAL_MASK     0x00FFFFFFu
#define ASHL_TRK_STAT_STATUS_MASK       0x0000FFFFu

/* Frame flags, also ERROR_MASK bits */
#define ASHL_TRK_FLAG_LINK              (1u << 0)
#define ASHL_TRK_FLAG_LOCK              (1u << 1)
#define ASHL_TRK_FLAG_MARKER            (1u << 2)
#define ASHL_TRK_FLAG_ECC               (1u << 3)
#define ASHL_TRK_FLAG_TRUNC             (1u << 4)
#define ASHL_TRK_FLAG_DEFAULT           (1u << 5)

/* Model item addresses, written to MODEL_ADDR */
#define ASHL_TRK_ITEM_PATTERN(p)        ((uint32_t)(p))
#define ASHL_TRK_ITEM_PATTERN_COUNT     0x0600u
#define ASHL_TRK_ITEM_MATCH_MIN         0x0601u
#define ASHL_TRK_ITEM_DUP_MIN           0x0602u
#define ASHL_TRK_ITEM_GENERATION        0x0603u
#define ASHL_TRK_ITEM_CHI2_CUT(s)       (0x0608u + (uint32_t)(s))
#define ASHL_TRK_ITEM_SS_PHI(l)         (0x0610u + (uint32_t)(l))
#define ASHL_TRK_ITEM_SS_Z(l)           (0x0618u + (uint32_t)(l))

/* Constant column c of set s and variant v for target t */
#define ASHL_TRK_ITEM_CONST(t, s, v, c) \
  (0x1000u + 512u * (uint32_t)(t) + 64u * (uint32_t)(s) + 8u * (uint32_t)(v) + (uint32_t)(c))
#define ASHL_TRK_CONST_BOTH             0u
#define ASHL_TRK_CONST_FITTER0          1u
#define ASHL_TRK_CONST_FITTER1          2u
#define ASHL_TRK_CONST_OFFSET_COLUMN    6u

/* Item widths and check bits */
#define ASHL_TRK_PATTERN_BITS           57u
#define ASHL_TRK_SCALAR_BITS            32u
#define ASHL_TRK_COLUMN_BITS            192u
#define ASHL_TRK_PATTERN_CHECK_BITS     7u
#define ASHL_TRK_SCALAR_CHECK_BITS      7u
#define ASHL_TRK_COLUMN_CHECK_BITS      9u

/* PATTERN fields, a 57-bit item */
#define ASHL_TRK_PATTERN_SS_SHIFT(l)    (8u * (uint32_t)(l))
#define ASHL_TRK_PATTERN_SS_MASK        0xFFu
#define ASHL_TRK_PATTERN_DC_SHIFT(l)    (48u + (uint32_t)(l))
#define ASHL_TRK_PATTERN_SET_SHIFT      54u
#define ASHL_TRK_PATTERN_SET_MASK       0x7u
#define ASHL_TRK_PATTERN_VALUE(ss, dc, set) \
  ((uint64_t)(ss) | ((uint64_t)(dc) << 48) | ((uint64_t)(set) << 54))

/* Superstrip ID, phi bin in bits 7:2 and z bin in bits 1:0 */
#define ASHL_TRK_SS_VALUE(phi_bin, z_bin) (((uint32_t)(phi_bin) << 2) | (uint32_t)(z_bin))

/* Scalar item fields */
#define ASHL_TRK_PATTERN_COUNT_MASK     0x000007FFu
#define ASHL_TRK_MATCH_MIN_MASK         0x00000007u
#define ASHL_TRK_DUP_MIN_MASK           0x00000007u
#define ASHL_TRK_GENERATION_MASK        0x0000FFFFu
#define ASHL_TRK_CHI2_CUT_MASK          0x00003FFFu
#define ASHL_TRK_SS_PHI_OFFSET_SHIFT    0u
#define ASHL_TRK_SS_PHI_OFFSET_MASK     0x0000FFFFu
#define ASHL_TRK_SS_PHI_SHIFT_SHIFT     16u
#define ASHL_TRK_SS_PHI_SHIFT_MASK      0x000F0000u
#define ASHL_TRK_SS_Z_OFFSET_SHIFT      0u
#define ASHL_TRK_SS_Z_OFFSET_MASK       0x00000FFFu
#define ASHL_TRK_SS_Z_SHIFT_SHIFT       12u
#define ASHL_TRK_SS_Z_SHIFT_MASK        0x0000F000u

/* Constant columns: row k in bits 16k + 15 to 16k, so in 32-bit window word
   k / 2 (0 MODEL_DATA, 1 MODEL_WDATA_HI, 2 to 5 MODEL_WDATA_EXT[0] to [3]) */
#define ASHL_TRK_CONST_ROW_WORD(k)      ((uint32_t)(k) / 2u)
#define ASHL_TRK_CONST_ROW_SHIFT(k)     (16u * ((uint32_t)(k) % 2u))
#define ASHL_TRK_CONST_ROW_MASK         0x0000FFFFu

/* Track slot of 96 bits, lane j of the frame carries bits 48j + 47 to 48j */
#define ASHL_TRK_TRACK_VALID_SHIFT      95u
#define ASHL_TRK_TRACK_CURV_SHIFT       79u
#define ASHL_TRK_TRACK_PHI0_SHIFT       63u
#define ASHL_TRK_TRACK_COT_SHIFT        47u
#define ASHL_TRK_TRACK_Z0_SHIFT         31u
#define ASHL_TRK_TRACK_PARAM_MASK       0xFFFFu
#define ASHL_TRK_TRACK_CHI2_SHIFT       17u
#define ASHL_TRK_TRACK_CHI2_MASK        0x3FFFu
#define ASHL_TRK_TRACK_HITS_SHIFT       11u
#define ASHL_TRK_TRACK_HITS_MASK        0x3Fu
#define ASHL_TRK_TRACK_PATTERN_SHIFT    0u
#define ASHL_TRK_TRACK_PATTERN_MASK     0x7FFu

/* Frame word control field, bits 63:48 */
#define ASHL_TRK_WORD_LANE_SHIFT        60u
#define ASHL_TRK_WORD_LANE_MASK         0xFu
#define ASHL_TRK_WORD_XID_SHIFT         48u
#define ASHL_TRK_WORD_XID_MASK          0xFFFu
#define ASHL_TRK_WORD_FLAGS_SHIFT       52u
#define ASHL_TRK_WORD_FLAGS_MASK        0xFFu
#define ASHL_TRK_WORD_COUNT_SHIFT       48u
#define ASHL_TRK_WORD_COUNT_MASK        0xFu
#define ASHL_TRK_WORD_GEN_LOW_SHIFT     48u
#define ASHL_TRK_WORD_GEN_LOW_MASK      0xFFFu
#define ASHL_TRK_WORD_BANK_SHIFT        59u
#define ASHL_TRK_WORD_GEN_HIGH_SHIFT    48u
#define ASHL_TRK_WORD_GEN_HIGH_MASK     0xFu
#define ASHL_TRK_WORD_CRC_HIGH_SHIFT    60u
#define ASHL_TRK_WORD_CRC_LOW_SHIFT     48u
#define ASHL_TRK_PAYLOAD_MASK           0x0000FFFFFFFFFFFFull

#endif
