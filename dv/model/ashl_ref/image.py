"""Model item addresses, node encoding and model images."""

from . import regmap, secded

NUM_ENGINES = regmap.NUM_ENGINES
TREES = regmap.TREES_PER_ENGINE
ENGINE_BASE, (ENGINE_STRIDE,) = regmap.base_stride("ITEM_ENGINE")

FEATDEF = regmap.ITEM_FEATDEF_A(0)
OBJ_THRESH = regmap.ITEM_OBJ_THRESH(0)
BASE = regmap.ITEM_BASE(0)
XF_CTRL = regmap.ITEM_XF_CTRL
LOG_SHAPE = regmap.ITEM_LOG_SHAPE
EXP_SHAPE = regmap.ITEM_EXP_SHAPE
GENERATION = regmap.ITEM_GENERATION
LOG_NUM = regmap.ITEM_LOG_NUM(0)
LOG_DEN = regmap.ITEM_LOG_DEN(0)
EXP_NUM = regmap.ITEM_EXP_NUM(0)
EXP_DEN = regmap.ITEM_EXP_DEN(0)

# Offsets inside an engine's item space
WINDOWS = regmap.ITEM_WINDOWS(0) - ENGINE_BASE
ROOT = regmap.ITEM_ROOT(0, 0) - ENGINE_BASE
LEVEL = {level: regmap.DEFINES[f"ITEM_L{level}"](0, 0) - ENGINE_BASE for level in range(1, 6)}
LEAF = regmap.ITEM_LEAF(0, 0) - ENGINE_BASE
LEVEL_SIZE = {1: 11, 2: 22, 3: 44, 4: 88, 5: 176}
LEAF_SIZE = 352


def engine_base(engine):
    return ENGINE_BASE + ENGINE_STRIDE * engine


def item_width(address):
    """Data width of an item (32 or 46), or None for an unused address."""
    if address < ENGINE_BASE:
        if address <= GENERATION:
            return 32
        if LOG_NUM <= address < EXP_DEN + 8 and (address & 7) < 7:
            return 32
        return None
    offset = address - ENGINE_BASE
    if offset >= ENGINE_STRIDE * NUM_ENGINES:
        return None
    offset %= ENGINE_STRIDE
    if offset == WINDOWS or ROOT <= offset < ROOT + TREES:
        return 32
    for level, base in LEVEL.items():
        if base <= offset < base + LEVEL_SIZE[level]:
            return 46
    if LEAF <= offset < LEAF + LEAF_SIZE:
        return 32
    return None


GLOBAL_NAMES = {"XF_CTRL": XF_CTRL, "LOG_SHAPE": LOG_SHAPE, "EXP_SHAPE": EXP_SHAPE,
                "GENERATION": GENERATION}
INDEXED_NAMES = {"FEATDEF_A": (FEATDEF, 2), "FEATDEF_B": (FEATDEF + 1, 2), "OBJ_THRESH": (OBJ_THRESH, 1),
                 "BASE": (BASE, 1), "LOG_NUM": (LOG_NUM, 1), "LOG_DEN": (LOG_DEN, 1),
                 "EXP_NUM": (EXP_NUM, 1), "EXP_DEN": (EXP_DEN, 1)}


def item_address(name):
    """Address of a named item: BASE2, FEATDEF_A17, XF_CTRL, WINDOWS5 (engine 5), ROOT5.3."""
    if name in GLOBAL_NAMES:
        return GLOBAL_NAMES[name]
    if name.startswith("WINDOWS"):
        return engine_base(int(name[7:])) + WINDOWS
    if name.startswith("ROOT"):
        engine, slot = name[4:].split(".")
        return engine_base(int(engine)) + ROOT + int(slot)
    for prefix in sorted(INDEXED_NAMES, key=len, reverse=True):
        if name.startswith(prefix) and name[len(prefix):].isdigit():
            base, stride = INDEXED_NAMES[prefix]
            return base + stride * int(name[len(prefix):])
    raise ValueError(f"unknown item {name}")


def node_word(leaf, feature, value):
    return (int(leaf) << 22) | ((feature & 0x3F) << 16) | (value & 0xFFFF)


def windows_word(base_a, len_a, base_b, len_b):
    return (base_a & 0x3F) | ((len_a & 0x7F) << 8) | ((base_b & 0x3F) << 16) | ((len_b & 0x7F) << 24)


def featdef_words(source, obj_type=0, rank=0, field=0, shift=0, scale=1, offset=0, default=0):
    word_a = ((source & 3) | ((obj_type & 3) << 2) | ((rank & 7) << 4) | ((field & 3) << 7)
              | ((shift & 31) << 9) | ((scale & 0xFFFF) << 16))
    word_b = (offset & 0xFFFF) | ((default & 0xFFFF) << 16)
    return word_a, word_b


class Tree:
    """Tree as nested tuples: ('leaf', value) or ('split', feature, thr, low, high)."""

    def __init__(self, root, klass=0):
        self.root = root
        self.klass = klass


def encode_tree(items, engine, slot, tree):
    """Write the items of one tree slot into an image."""
    base = engine_base(engine)

    def word(node):
        if node[0] == "leaf":
            return node_word(True, 0, node[1])
        return node_word(False, node[1], node[2])

    items[base + ROOT + slot] = word(tree.root) | ((tree.klass & 3) << 23)

    def place(node, level, index):
        if node[0] == "leaf":
            return
        low, high = node[3], node[4]
        if level == 5:
            if low[0] != "leaf" or high[0] != "leaf":
                raise ValueError("level-5 split with a non-leaf child")
            items[base + LEAF + slot * 32 + index] = (low[1] & 0xFFFF) | ((high[1] & 0xFFFF) << 16)
            return
        pair_index = slot * (1 << level) + index
        items[base + LEVEL[level + 1] + pair_index] = word(low) | (word(high) << 23)
        place(low, level + 1, 2 * index)
        place(high, level + 1, 2 * index + 1)

    place(tree.root, 0, 0)


def stored(items, inject=None):
    """Codewords (data, check) for every item, with optional flip masks."""
    bank = {}
    for address, data in items.items():
        width = item_width(address)
        data &= (1 << width) - 1
        check = secded.encode(data, width)
        if inject and address in inject:
            flip_data, flip_check = inject[address]
            data ^= flip_data & ((1 << width) - 1)
            check ^= flip_check
        bank[address] = (data, check)
    return bank
