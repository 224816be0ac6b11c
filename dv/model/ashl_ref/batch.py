"""Many crossings through one bank at once, bit-exact with datapath.evaluate."""

import numpy as np

from . import image, secded, xform

SPACE = image.ENGINE_BASE + image.ENGINE_STRIDE * image.NUM_ENGINES
MISSING = 4

# Object slot s of type t sits in lane 4t + s % 4, word s // 4
_SLOT = np.arange(44)
_LANE = (4 * np.arange(4)[:, None] + _SLOT[None, :] % 4)
_WORD = np.broadcast_to(_SLOT[None, :] // 4, (4, 44))

TRANSFORM_ITEMS = [image.XF_CTRL, image.LOG_SHAPE, image.EXP_SHAPE] + [
    base + k for base in (image.LOG_NUM, image.LOG_DEN, image.EXP_NUM, image.EXP_DEN)
    for k in range(7)]
GLOBAL_ITEMS = ([image.FEATDEF + i for i in range(128)] + [image.OBJ_THRESH + t for t in range(4)]
                + [image.BASE + c for c in range(4)] + [image.GENERATION])


class Decoded:
    """Decoded copy of one bank. Status bits per item: 0 corrected, 1 uncorrectable, 2 never loaded."""

    def __init__(self, data, status):
        self.data = data
        self.status = status

    @classmethod
    def from_stored(cls, stored, cache=None):
        data = np.zeros(SPACE, dtype=np.int64)
        status = np.full(SPACE, MISSING, dtype=np.int64)
        for address, (value, check) in stored.items():
            entry = cache.get(address) if cache is not None else None
            if entry is None:
                entry = secded.decode(value, check, image.item_width(address))
                if cache is not None:
                    cache[address] = entry
            data[address] = entry[0]
            status[address] = entry[1]
        return cls(data, status)

    @classmethod
    def from_items(cls, items):
        data = np.zeros(SPACE, dtype=np.int64)
        status = np.full(SPACE, MISSING, dtype=np.int64)
        addresses = np.fromiter(items.keys(), dtype=np.int64)
        data[addresses] = np.fromiter(items.values(), dtype=np.int64)
        status[addresses] = 0
        return cls(data, status)

    def word(self, address):
        return int(self.data[address])


def _signed(values, width):
    values = values & ((1 << width) - 1)
    return values - ((values >> (width - 1)) << width)


def objects(words, lane_enable):
    """Fields (valid, pt, eta, phi, quality) per crossing, type and slot."""
    enabled = np.array([lane_enable >> n & 1 for n in range(16)], dtype=bool)
    fields = words[:, _LANE, _WORD] * enabled[_LANE]
    valid = (fields >> 47) & 1
    pt = (fields >> 31) & 0xFFFF
    eta = _signed(fields >> 19, 12)
    phi = _signed(fields >> 7, 12)
    quality = fields & 0x7F
    return valid, (pt, eta, phi, quality)


def features(decoded, words, lane_enable):
    """The 64 features of every crossing, shape (N, 64)."""
    valid, fields = objects(words, lane_enable)
    pt = fields[0]
    key = np.where(valid == 1, pt * 64 + (43 - _SLOT), -1)
    order = np.argsort(-key, axis=2, kind="stable")[:, :, :8]
    present = np.take_along_axis(key, order, axis=2) >= 0
    ranked = [np.take_along_axis(field, order, axis=2) for field in fields]

    sums, counts = [], []
    for obj_type in range(4):
        thresholds = decoded.word(image.OBJ_THRESH + obj_type)
        sum_thr, count_thr = thresholds & 0xFFFF, thresholds >> 16
        pts = np.where(valid[:, obj_type] == 1, pt[:, obj_type], -1)
        sums.append(np.where(pts > sum_thr, pts, 0).sum(axis=1) & 0x3FFFFF)
        counts.append((pts > count_thr).sum(axis=1) & 0x3F)

    count = words.shape[0]
    values = np.zeros((count, 64), dtype=np.int64)
    for index in range(64):
        word_a = decoded.word(image.FEATDEF + 2 * index)
        word_b = decoded.word(image.FEATDEF + 2 * index + 1)
        source = word_a & 3
        obj_type = (word_a >> 2) & 3
        rank = (word_a >> 4) & 7
        field = (word_a >> 7) & 3
        shift = (word_a >> 9) & 31
        scale = xform.sign_extend(word_a >> 16, 16)
        offset = xform.sign_extend(word_b, 16)
        default = xform.sign_extend(word_b >> 16, 16)
        if source == 0:
            raw = ranked[field][:, obj_type, rank]
        elif source == 1:
            raw = sums[obj_type]
        elif source == 2:
            raw = counts[obj_type]
        else:
            raw = np.zeros(count, dtype=np.int64)
        rounded = (raw * scale + ((1 << (shift - 1)) if shift else 0)) >> shift
        column = np.clip(rounded + offset, -32768, 32767)
        if source == 0:
            column = np.where(present[:, obj_type, rank], column, default)
        values[:, index] = column
    return values


def window_index(windows):
    """Feature index of each local file entry, -1 for a zero entry."""
    base_a = windows & 0x3F
    len_a = (windows >> 8) & 0x7F
    base_b = (windows >> 16) & 0x3F
    len_b = (windows >> 24) & 0x7F
    index = np.full(64, -1, dtype=np.int64)
    for i in range(64):
        if i < len_a:
            index[i] = (base_a + i) % 64
        elif i < len_a + len_b:
            index[i] = (base_b + i - len_a) % 64
    return index


def trees(decoded, values, trace=None):
    """Class totals (N, 4) and the OR of the statuses of the pair words read.
    A trace list collects (rows, addresses, elements) of every pair word read."""
    count = values.shape[0]
    rows = np.arange(count)
    totals = np.zeros((count, 4), dtype=np.int64)
    status = np.zeros(count, dtype=np.int64)
    padded = np.concatenate((values, np.zeros((count, 1), dtype=np.int64)), axis=1)
    for engine in range(image.NUM_ENGINES):
        base = image.engine_base(engine)
        entries = padded[:, window_index(decoded.word(base + image.WINDOWS))]
        for slot in range(image.TREES):
            root = decoded.word(base + image.ROOT + slot)
            klass = (root >> 23) & 3
            node = np.full(count, root & 0x7FFFFF, dtype=np.int64)
            if root & 0x400000:
                totals[:, klass] += xform.sign_extend(root, 16)
                continue
            index = np.zeros(count, dtype=np.int64)
            live = np.ones(count, dtype=bool)
            for level in range(6):
                live &= (node & 0x400000) == 0
                if not live.any():
                    break
                threshold = _signed(node, 16)
                direction = (entries[rows, (node >> 16) & 0x3F] >= threshold).astype(np.int64)
                if level == 5:
                    address = base + image.LEAF + slot * 32 + index
                else:
                    address = base + LEVEL_BASE[level + 1] + (slot << level) + index
                address = np.where(live, address, 0)
                if trace is not None:
                    trace.append((rows[live], address[live], direction[live]))
                pair = decoded.data[address]
                status |= np.where(live, decoded.status[address], 0)
                if level == 5:
                    node = np.where(live, np.where(direction == 1, pair >> 16, pair), node)
                    break
                node = np.where(live, np.where(direction == 1, pair >> 23, pair) & 0x7FFFFF, node)
                index = np.where(live, 2 * index + direction, index)
            totals[:, klass] += _signed(node, 16)
    return totals, status


LEVEL_BASE = [0] + [image.LEVEL[level] for level in range(1, 6)]


def always_used(decoded):
    engines = [image.engine_base(e) for e in range(image.NUM_ENGINES)]
    transform = xform.used_items(decoded.word(image.XF_CTRL))
    return GLOBAL_ITEMS + transform + [b + image.WINDOWS for b in engines] + [
        b + image.ROOT + j for b in engines for j in range(image.TREES)]


def used_items(decoded, words, lane_enable):
    """Set of item addresses each crossing reads."""
    trace = []
    trees(decoded, features(decoded, words, lane_enable), trace)
    always = set(always_used(decoded))
    used = [set(always) for _ in range(words.shape[0])]
    if trace:
        rows = np.concatenate([entry[0] for entry in trace])
        addresses = np.concatenate([entry[1] for entry in trace])
        for row, address in zip(rows.tolist(), addresses.tolist()):
            used[row].add(address)
    return used


def used_nodes(decoded, words, lane_enable):
    """Set of (pair address, element) that each crossing takes a node or leaf value from."""
    trace = []
    trees(decoded, features(decoded, words, lane_enable), trace)
    used = [set() for _ in range(words.shape[0])]
    for rows, addresses, elements in trace:
        for row, address, element in zip(rows.tolist(), addresses.tolist(), elements.tolist()):
            used[row].add((address, element))
    return used


def evaluate_many(decoded, words, lane_enable):
    """datapath.evaluate for every crossing in words (N, 16, 11), None where an item was never loaded."""
    always = always_used(decoded)
    shared = int(np.bitwise_or.reduce(decoded.status[always]))
    if shared & MISSING:
        return [None] * words.shape[0]

    values = features(decoded, words, lane_enable)
    totals, status = trees(decoded, values)
    bases = np.array([xform.sign_extend(decoded.word(image.BASE + c), 16) for c in range(4)])
    scores = np.clip(bases + totals, -32768, 32767).tolist()
    status = (status | shared).tolist()
    config = xform.decode_items({address: decoded.word(address) for address in TRANSFORM_ITEMS})
    generation = decoded.word(image.GENERATION) & 0xFFFF

    results = []
    memo = {}
    for row, (score, state) in enumerate(zip(scores, status)):
        if state & MISSING:
            results.append(None)
            continue
        key = tuple(score)
        if key not in memo:
            memo[key] = xform.transform(score, config)
        outputs, scores_out, flag = memo[key]
        results.append({"features": values[row].tolist(), "scores": list(scores_out),
                        "outputs": list(outputs), "xform": flag, "sbe": bool(state & 1),
                        "dbe": bool(state & 2), "generation": generation})
    return results
