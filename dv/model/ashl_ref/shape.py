"""Model shape of a bank for functional coverage: transform, tree depths and windows."""

from . import image

# Window kinds, one bit each in the shape's window mask
WINDOW_A_ONLY, WINDOW_A_AND_B, WINDOW_B_SPLIT, WINDOW_ZERO, WINDOW_OVERFLOW, WINDOW_B_ONLY = range(6)
BEAT_FEATURES = 32


def window_kinds(windows):
    base_b = (windows >> 16) & 0x3F
    len_a = min((windows >> 8) & 0x7F, 64)
    len_b_raw = (windows >> 24) & 0x7F
    len_b = min(len_b_raw, 64 - len_a)
    kinds = 0
    if len_a and not len_b:
        kinds |= 1 << WINDOW_A_ONLY
    if len_a and len_b:
        kinds |= 1 << WINDOW_A_AND_B
    if not len_a and len_b:
        kinds |= 1 << WINDOW_B_ONLY
    if not len_a and not len_b:
        kinds |= 1 << WINDOW_ZERO
    if len({((base_b + i) % 64) // BEAT_FEATURES for i in range(len_b)}) == 2:
        kinds |= 1 << WINDOW_B_SPLIT
    if len_a + len_b_raw > 64:
        kinds |= 1 << WINDOW_OVERFLOW
    return kinds


def tree_shape(word, base, slot):
    """Levels with a reachable leaf node (bits 0 to 5) and the tree's depth (0 to 6)."""
    leaves = 0
    depth = 0
    frontier = [(word(base + image.ROOT + slot) & 0x7FFFFF, 0)]
    for level in range(6):
        following = []
        for node, index in frontier:
            if node >> 22 & 1:
                leaves |= 1 << level
                continue
            depth = level + 1
            if level == 5:
                continue
            pair = word(base + image.LEVEL[level + 1] + (slot << level) + index)
            following += [(pair & 0x7FFFFF, 2 * index), ((pair >> 23) & 0x7FFFFF, 2 * index + 1)]
        frontier = following
    return leaves, depth


def model_shape(word):
    """(mode, order, classes, leaf level mask, depth mask, window mask) of a bank read through word()."""
    xf_ctrl = word(image.XF_CTRL)
    order = min(max(xf_ctrl & 7, 3), 6)
    mode = (xf_ctrl >> 4) & 1
    classes = min(max((xf_ctrl >> 8) & 7, 1), 4)
    leaves = depths = windows = 0
    for engine in range(image.NUM_ENGINES):
        base = image.engine_base(engine)
        windows |= window_kinds(word(base + image.WINDOWS))
        for slot in range(image.TREES):
            tree_leaves, depth = tree_shape(word, base, slot)
            leaves |= tree_leaves
            depths |= 1 << depth
    return mode, order, classes, leaves, depths, windows
