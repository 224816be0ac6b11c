"""Figures, item addresses, registers and bit positions of the track trigger."""

from .classifier import regmap

# Capacities
NUM_LANES = 16
FRAME_WORDS = 11
LAYERS = 6
LIST_SIZE = 32
ROAD_LIMIT = 16
STUB_LIMIT = 2
COMB_LIMIT = 4
FIT_SLOTS = 22
TRACK_SLOTS = 11
PATTERNS = 1408
SETS = 8
VARIANTS = 7
COLUMNS = 7
ROWS = 12
TARGETS = 3
FITTERS = 2
SLOT_CYCLES = 11

L_MIN = 59
L_MAX = 176
RX_MIN = 8
RX_MAX = 63

# Item widths and addresses
PATTERN_W = 57
SCALAR_W = 32
COLUMN_W = 192
PATTERN_BASE = 0x0000
PATTERN_COUNT = 0x0600
MATCH_MIN = 0x0601
DUP_MIN = 0x0602
GENERATION = 0x0603
CHI2_CUT = 0x0608
SS_PHI = 0x0610
SS_Z = 0x0618
CONST_BASE = 0x1000
SCALARS = ([PATTERN_COUNT, MATCH_MIN, DUP_MIN, GENERATION] + [CHI2_CUT + s for s in range(SETS)]
           + [SS_PHI + l for l in range(LAYERS)] + [SS_Z + l for l in range(LAYERS)])
# Written bits of each scalar, the rest reads back as zero
SCALAR_MASKS = {PATTERN_COUNT: 0x7FF, MATCH_MIN: 0x7, DUP_MIN: 0x7, GENERATION: 0xFFFF}
SCALAR_MASKS.update({CHI2_CUT + s: 0x3FFF for s in range(SETS)})
SCALAR_MASKS.update({SS_PHI + l: 0xFFFFF for l in range(LAYERS)})
SCALAR_MASKS.update({SS_Z + l: 0xFFFF for l in range(LAYERS)})


def const_address(target, set_index, variant, column):
    return CONST_BASE + 512 * target + 64 * set_index + 8 * variant + column


def item_kind(address):
    """'pattern', 'scalar', ('column', target, set, variant, column) or None for a refused address."""
    if PATTERN_BASE <= address < PATTERN_BASE + PATTERNS:
        return "pattern"
    if address in SCALAR_MASKS:
        return "scalar"
    offset = address - CONST_BASE
    if 0 <= offset < 512 * TARGETS:
        target, rest = divmod(offset, 512)
        set_index, rest = divmod(rest, 64)
        variant, column = divmod(rest, 8)
        if variant < VARIANTS and column < COLUMNS:
            return ("column", target, set_index, variant, column)
    return None


def item_width(address):
    kind = item_kind(address)
    if kind is None:
        raise ValueError(f"item {address:#06x} does not exist")
    if kind == "pattern":
        return PATTERN_W
    if kind == "scalar":
        return SCALAR_W
    return COLUMN_W


def item_mask(address):
    kind = item_kind(address)
    if kind == "scalar":
        return SCALAR_MASKS[address]
    return (1 << item_width(address)) - 1


# Registers
ID = 0x0000
CONFIG = 0x0004
CTRL = 0x0008
STATUS = 0x000C
RX_OFFSET = 0x0010
LATENCY = 0x0014
LMIN = 0x0018
LANE_ENABLE = 0x001C
LOCK_CFG = 0x0020
LANE_LOCKED = 0x0024
ERROR_MASK = 0x0028
IRQ_STATUS = 0x0030
IRQ_ENABLE = 0x0034
ERR_STICKY = 0x0038
VERSION = 0x003C
MODEL_ADDR = 0x0040
MODEL_WDATA_HI = 0x0044
MODEL_DATA = 0x0048
MODEL_RDATA_HI = 0x004C
MODEL_INJECT_LO = 0x0050
MODEL_INJECT_HI = 0x0054
SWAP_CTRL = 0x0058
SWAP_STATUS = 0x005C
GEN_ACTIVE = 0x0060
MODEL_RCHECK = 0x0064
MODEL_INJECT_CHECK = 0x0068
SBE_COUNT = 0x0070
DBE_COUNT = 0x0074
DEFAULT_COUNT = 0x0078
MARKER_ERRORS = 0x007C
STAT_INTERVAL = 0x0200
STAT_STATUS = 0x0204
DROP_LAYER = 0x00D8
DROP_RANGE = 0x00DC


def MODEL_WDATA_EXT(i):
    return 0x0080 + 4 * i


def MODEL_RDATA_EXT(i):
    return 0x0090 + 4 * i


def MODEL_INJECT_EXT(i):
    return 0x00A0 + 4 * i


def TRUNC_COUNT(cause):
    return 0x00C0 + 4 * cause


def STAT(i):
    return 0x0210 + 4 * i


def LANE_ERR(lane, kind):
    return regmap.LANE_ERR(lane, kind)


ID_VALUE = 0x4153544B
VERSION_VALUE = 0x00000001
CONFIG_VALUE = 0xB2161010

CTRL_SOFT_RESET = 1
CTRL_RELOCK = 2
SWAP_NOW = 1 << 31
SWAP_ARM = 1 << 30
STATUS_LOCKED, STATUS_SOFT_RESET, STATUS_ARMED, STATUS_DRAINING, STATUS_BANK = (1 << i for i in range(5))
SWAP_STATUS_BANK = 1 << 2
ERR_REFUSED, ERR_SHADOW_WRITE, ERR_SWAP_CANCELLED = (1 << i for i in range(3))

# Lane error kinds, as in the classifier
KIND_CRC = regmap.LANE_ERR_CRC
KIND_LENGTH = regmap.LANE_ERR_LENGTH
KIND_TIMING = regmap.LANE_ERR_TIMING
KIND_XID = regmap.LANE_ERR_XID

# Frame flags
FLAG_LINK, FLAG_LOCK, FLAG_MARKER, FLAG_ECC, FLAG_TRUNC, FLAG_DEFAULT = range(6)
ERROR_MASK_RESET = 0x0F

# Truncation causes
CAUSE_LIST, CAUSE_ROADS, CAUSE_STUBS, CAUSE_COMBS, CAUSE_FITS, CAUSE_TRACKS = range(6)
CAUSE_NAMES = ("LIST", "ROADS", "STUBS", "COMBS", "FITS", "TRACKS")

# Statistics
STAT_STUBS, STAT_DROPPED, STAT_ROADS, STAT_FITS, STAT_TRACKS, STAT_TRUNC, STAT_DEFAULT = range(7)
STATISTICS = 7

# Interrupt sources
(IRQ_LINK_ERROR, IRQ_LOCK_LOST, IRQ_MARKER_ERROR, IRQ_ECC_SBE, IRQ_ECC_DBE, IRQ_SWAP_DONE,
 IRQ_DEFAULT, IRQ_TRUNC, IRQ_REFUSED) = range(9)
IRQ_SEQ_LOCKED = 10
IRQ_STAT_DONE = 11
IRQ_ALL = 0x0DFF

OKAY = 0
SLVERR = 2
