"""Crossing data path: objects, sorter, features, windows, trees and scores."""

from . import batch, image, secded, xform


def sign16(value):
    return xform.sign_extend(value, 16)


BLOCK_SLOTS = 512


class BankView:
    """Decoded view of one bank's stored codewords, tracking SECDED use."""

    def __init__(self, stored):
        self.stored = stored
        self.cache = {}
        self.batch = None

    def invalidate(self, address):
        self.cache.pop(address, None)
        self.batch = None

    def result(self, words, slot, lane_enable):
        """evaluate() for one slot of words (slots, 16, 11), computed in blocks."""
        if self.batch is not None:
            first, enable, source, results = self.batch
            if enable == lane_enable and source is words and first <= slot < first + len(results):
                found = results[slot - first]
                if found is None:
                    raise KeyError(f"slot {slot} uses an item never loaded")
                return found
        decoded = batch.Decoded.from_stored(self.stored, self.cache)
        results = batch.evaluate_many(decoded, words[slot:slot + BLOCK_SLOTS], lane_enable)
        self.batch = (slot, lane_enable, words, results)
        return self.result(words, slot, lane_enable)

    def decoded(self, address):
        if address not in self.cache:
            if address not in self.stored:
                raise KeyError(f"item {address:#06x} used but never loaded")
            data, check = self.stored[address]
            self.cache[address] = secded.decode(data, check, image.item_width(address))
        return self.cache[address]


class Use:
    """Reads items for one crossing and records the worst SECDED status."""

    def __init__(self, view):
        self.view = view
        self.cache = view.cache
        self.status = 0

    @property
    def sbe(self):
        return bool(self.status & 1)

    @property
    def dbe(self):
        return bool(self.status & 2)

    def peek(self, address):
        entry = self.cache.get(address)
        if entry is None:
            entry = self.view.decoded(address)
        return entry[0]

    def __call__(self, address):
        entry = self.cache.get(address)
        if entry is None:
            entry = self.view.decoded(address)
        if entry[1]:
            self.status |= entry[1]
        return entry[0]


def unpack(lanes, lane_enable):
    """Objects per type (44 slots each) as (valid, pt, eta, phi, quality)."""
    types = []
    for obj_type in range(4):
        slots = []
        for slot in range(44):
            lane = 4 * obj_type + slot % 4
            word = lanes[lane][slot // 4] if lane_enable >> lane & 1 else 0
            slots.append(((word >> 47) & 1, (word >> 31) & 0xFFFF,
                          xform.sign_extend(word >> 19, 12), xform.sign_extend(word >> 7, 12),
                          word & 0x7F))
        types.append(slots)
    return types


def top_objects(slots):
    """The 8 ranked objects of one type, None for an empty rank."""
    present = [(obj[1], 43 - s, obj) for s, obj in enumerate(slots) if obj[0]]
    present.sort(reverse=True)
    ranked = [entry[2] for entry in present[:8]]
    return ranked + [None] * (8 - len(ranked))


def features(use, types):
    """The 64 signed 16-bit features of one crossing."""
    ranked = [top_objects(slots) for slots in types]
    sums, counts = [], []
    for obj_type in range(4):
        thresholds = use(image.OBJ_THRESH + obj_type)
        sum_thr, count_thr = thresholds & 0xFFFF, thresholds >> 16
        pts = [obj[1] for obj in types[obj_type] if obj[0]]
        sums.append(sum(pt for pt in pts if pt > sum_thr) & 0x3FFFFF)
        counts.append(sum(1 for pt in pts if pt > count_thr) & 0x3F)

    values = []
    for index in range(64):
        word_a = use(image.FEATDEF + 2 * index)
        word_b = use(image.FEATDEF + 2 * index + 1)
        source = word_a & 3
        obj_type = (word_a >> 2) & 3
        rank = (word_a >> 4) & 7
        field = (word_a >> 7) & 3
        shift = (word_a >> 9) & 31
        scale = sign16(word_a >> 16)
        offset = sign16(word_b)
        default = sign16(word_b >> 16)
        if source == 0:
            obj = ranked[obj_type][rank]
            if obj is None:
                values.append(default)
                continue
            raw = obj[1 + field]
        elif source == 1:
            raw = sums[obj_type]
        elif source == 2:
            raw = counts[obj_type]
        else:
            raw = 0
        product = raw * scale
        rounded = (product + ((1 << (shift - 1)) if shift else 0)) >> shift
        values.append(xform.sat(rounded + offset, 16))
    return values


def local_file(windows, feature_values):
    base_a = windows & 0x3F
    len_a = (windows >> 8) & 0x7F
    base_b = (windows >> 16) & 0x3F
    len_b = (windows >> 24) & 0x7F
    entries = [0] * 64
    for i in range(64):
        if i < len_a:
            entries[i] = feature_values[(base_a + i) % 64]
        elif i < len_a + len_b:
            entries[i] = feature_values[(base_b + i - len_a) % 64]
    return entries


def tree_value(use, engine, slot, entries):
    """Traverse one tree slot, returning (class, value)."""
    base = image.engine_base(engine)
    root = use(base + image.ROOT + slot)
    node = root & 0x7FFFFF
    index = 0
    for level in range(6):
        if node & 0x400000:
            break
        threshold = (node & 0xFFFF) - ((node & 0x8000) << 1)
        direction = 1 if entries[(node >> 16) & 0x3F] >= threshold else 0
        if level == 5:
            pair = use(base + image.LEAF + slot * 32 + index)
            node = pair >> 16 if direction else pair
            break
        pair = use(base + LEVEL_BASE[level + 1] + (slot << level) + index)
        node = (pair >> 23 if direction else pair) & 0x7FFFFF
        index = 2 * index + direction
    return (root >> 23) & 3, (node & 0xFFFF) - ((node & 0x8000) << 1)


LEVEL_BASE = [0] + [image.LEVEL[level] for level in range(1, 6)]


def raw_scores(use, feature_values):
    totals = [0, 0, 0, 0]
    for engine in range(image.NUM_ENGINES):
        entries = local_file(use(image.engine_base(engine) + image.WINDOWS), feature_values)
        for slot in range(image.TREES):
            klass, value = tree_value(use, engine, slot, entries)
            totals[klass] += value
    return [xform.sat(sign16(use(image.BASE + c)) + totals[c], 16) for c in range(4)]


def transform_items(use):
    counted = set(xform.used_items(use(image.XF_CTRL)))
    addresses = [image.XF_CTRL, image.LOG_SHAPE, image.EXP_SHAPE]
    for base in (image.LOG_NUM, image.LOG_DEN, image.EXP_NUM, image.EXP_DEN):
        addresses += [base + k for k in range(7)]
    return {address: use(address) if address in counted else use.peek(address)
            for address in addresses}


def evaluate(view, lanes, lane_enable, use=None):
    """Scores, outputs, flags and generation of one crossing through one bank."""
    use = use or Use(view)
    values = features(use, unpack(lanes, lane_enable))
    scores = raw_scores(use, values)
    outputs, scores_out, flag = xform.transform(scores, transform_items(use))
    generation = use(image.GENERATION) & 0xFFFF
    return {"features": values, "scores": scores_out, "outputs": outputs,
            "xform": flag, "sbe": use.sbe, "dbe": use.dbe, "generation": generation}
