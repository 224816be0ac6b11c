"""Model images: feature definitions, windows, trees and transform items."""

import numpy as np

from . import batch, image, xform


# Feature definitions

def physics_featdefs(rng):
    defs = []
    for obj_type in range(4):
        for rank in range(4):
            defs.append(dict(source=0, obj_type=obj_type, rank=rank, field=0, shift=2, scale=1, default=-1))
    for obj_type in range(4):
        for rank in range(2):
            defs.append(dict(source=0, obj_type=obj_type, rank=rank, field=1, scale=4, default=0))
    for obj_type in range(4):
        defs.append(dict(source=0, obj_type=obj_type, rank=0, field=2, scale=1, default=0))
    for obj_type in range(4):
        defs.append(dict(source=0, obj_type=obj_type, rank=0, field=3, shift=1, scale=100, default=-5))
    for obj_type in range(4):
        defs.append(dict(source=1, obj_type=obj_type, shift=4, scale=1))
    for obj_type in range(4):
        defs.append(dict(source=2, obj_type=obj_type, scale=1000, offset=-2000))
    while len(defs) < 64:
        defs.append(random_featdef(rng))
    return defs


def random_featdef(rng):
    return dict(source=int(rng.choice(4, p=[0.6, 0.15, 0.15, 0.1])),
                obj_type=int(rng.integers(0, 4)), rank=int(rng.integers(0, 8)),
                field=int(rng.integers(0, 4)), shift=int(rng.choice([0, 1, 3, 7, 12, 20, 31])),
                scale=int(rng.integers(-32768, 32768)) if rng.random() < 0.3 else int(rng.integers(-64, 64)),
                offset=int(rng.integers(-32768, 32768)) if rng.random() < 0.2 else int(rng.integers(-300, 300)),
                default=int(rng.integers(-32768, 32768)))


def global_items(rng, spec):
    items = {}
    kind = spec.get("featdefs", "physics")
    defs = physics_featdefs(rng) if kind == "physics" else [random_featdef(rng) for _ in range(64)]
    for index, fields in enumerate(defs):
        word_a, word_b = image.featdef_words(**fields)
        items[image.FEATDEF + 2 * index] = word_a
        items[image.FEATDEF + 2 * index + 1] = word_b
    for obj_type in range(4):
        items[image.OBJ_THRESH + obj_type] = (int(rng.integers(0, 3000))
                                              | (int(rng.integers(300, 5000)) << 16))
    bases = spec.get("base", [int(rng.integers(-2000, 2000)) for _ in range(4)])
    for c in range(4):
        items[image.BASE + c] = bases[c] & 0xFFFF
    items[image.GENERATION] = spec.get("generation", 1) & 0xFFFF
    items.update(xform.make_xform_items(
        order=spec.get("order", 4), mode=spec.get("mode", 0), classes=spec.get("classes", 1),
        log_centre=spec.get("log_centre", xform.LOG_CENTRE), log_range=spec.get("log_range", xform.LOG_RANGE),
        exp_centre=spec.get("exp_centre", xform.EXP_CENTRE), exp_range=spec.get("exp_range", xform.EXP_RANGE),
        coef_order=spec.get("coef_order")))
    items.update(coefficient_items(spec))
    return items


def coefficient_items(spec):
    """Hand-set transform coefficients, given in real units (1.0 is code 65536)."""
    items = {}
    for name, base in (("log_num", image.LOG_NUM), ("log_den", image.LOG_DEN),
                       ("exp_num", image.EXP_NUM), ("exp_den", image.EXP_DEN)):
        if name in spec:
            values = list(spec[name]) + [0.0] * (xform.TERMS - len(spec[name]))
            for k, value in enumerate(values):
                items[base + k] = int(round(value * 65536)) & ((1 << xform.COEF_W) - 1)
    return items


def sample_features(items, events):
    words = np.array([lanes for _, lanes in events], dtype=np.int64).reshape(len(events), 16, 11)
    return batch.features(batch.Decoded.from_items(items), words, 0xFFFF)


# Windows

def random_windows(rng, kind):
    base_a = int(rng.integers(0, 64))
    if kind == "full":
        len_a = int(rng.integers(0, 65))
        return base_a, len_a, (base_a + len_a) % 64, 64 - len_a
    if kind == "narrow":
        return base_a, int(rng.integers(1, 9)), int(rng.integers(0, 64)), int(rng.integers(0, 9))
    if kind == "a_only":
        return base_a, int(rng.integers(1, 65)), int(rng.integers(0, 64)), 0
    if kind == "b_only":
        return base_a, 0, int(rng.integers(0, 64)), int(rng.integers(1, 65))
    if kind == "zero":
        return base_a, 0, int(rng.integers(0, 64)), 0
    if kind == "wide":
        return base_a, int(rng.integers(20, 65)), int(rng.integers(0, 64)), int(rng.integers(20, 65))
    if kind == "overlap":
        len_a = int(rng.integers(8, 33))
        return base_a, len_a, (base_a + int(rng.integers(0, len_a))) % 64, int(rng.integers(8, 33))
    if kind == "overflow":
        # B starts inside A and the lengths add past 64, so the tail of B is dropped
        len_a = int(rng.integers(33, 65))
        return base_a, len_a, (base_a + int(rng.integers(0, len_a))) % 64, int(rng.integers(65 - len_a, 65))
    raise ValueError(kind)


def window_kind(spec, engine):
    kind = spec.get("windows", "full")
    if isinstance(kind, list):
        return kind[engine % len(kind)]
    if kind == "mixed":
        return ("full", "narrow", "wide", "overlap")[engine % 4]
    return kind


def local_columns(windows, features):
    base_a, len_a, base_b, len_b = windows
    columns = np.zeros((features.shape[0], 64), dtype=np.int64)
    for i in range(64):
        if i < len_a:
            columns[:, i] = features[:, (base_a + i) % 64]
        elif i < len_a + len_b:
            columns[:, i] = features[:, (base_b + i - len_a) % 64]
    return columns


# Random trees

def random_tree(rng, columns, used, spec, klass):
    depth = int(rng.integers(spec.get("min_depth", 0), spec.get("depth", 6) + 1))
    leaf_prob = spec.get("leaf_prob", 0.15)
    leaf_range = spec.get("leaf_range", 400)

    def leaf():
        return ("leaf", int(rng.integers(-leaf_range, leaf_range + 1)))

    def node(level, rows):
        if level == depth or (level > 0 and rng.random() < leaf_prob):
            return leaf()
        if used and rng.random() > 0.1:
            feature = int(rng.integers(0, used))
        else:
            feature = int(rng.integers(0, 64))
        column = columns[rows, feature] if rows.size else columns[:, feature]
        threshold = int(rng.choice(column)) if rng.random() < 0.9 else int(rng.integers(-32768, 32768))
        low = rows[columns[rows, feature] < threshold]
        high = rows[columns[rows, feature] >= threshold]
        return ("split", feature, threshold, node(level + 1, low), node(level + 1, high))

    return image.Tree(node(0, np.arange(columns.shape[0])), klass)


# Boosted trees on synthetic events

def fit_tree(columns, gradient, hessian, allowed, depth, learning_rate, quantiles=8):
    """Greedy regression tree on Newton steps, thresholds at sample quantiles."""

    def leaf(rows):
        value = -gradient[rows].sum() / (hessian[rows].sum() + 1.0) * learning_rate
        return ("leaf", int(np.clip(round(value * 1024), -32768, 32767)))

    def grow(rows, level):
        if level == depth or rows.size < 20:
            return leaf(rows)
        block = columns[np.ix_(rows, allowed)]
        points = np.quantile(block, np.linspace(0.1, 0.9, quantiles), axis=0).round().astype(np.int64).T
        high = block[:, :, None] >= points[None, :, :]
        g_high = np.einsum("n,nfq->fq", gradient[rows], high)
        h_high = np.einsum("n,nfq->fq", hessian[rows], high)
        g_all, h_all = gradient[rows].sum(), hessian[rows].sum()
        gain = g_high ** 2 / (h_high + 1.0) + (g_all - g_high) ** 2 / (h_all - h_high + 1.0)
        count = high.sum(axis=0)
        gain[(count < 5) | (count > rows.size - 5)] = -1.0
        best = np.unravel_index(np.argmax(gain), gain.shape)
        if gain[best] <= g_all ** 2 / (h_all + 1.0):
            return leaf(rows)
        feature = int(allowed[best[0]])
        threshold = int(points[best])
        go_high = columns[rows, feature] >= threshold
        return ("split", feature, threshold, grow(rows[~go_high], level + 1), grow(rows[go_high], level + 1))

    return grow(np.arange(columns.shape[0]), 0)


def tree_predict(node, columns):
    if node[0] == "leaf":
        return np.full(columns.shape[0], node[1], dtype=np.int64)
    high = columns[:, node[1]] >= node[2]
    return np.where(high, tree_predict(node[4], columns), tree_predict(node[3], columns))


def train_ensemble(rng, features, labels, window_list, spec):
    """Gradient boosting with logistic loss, one tree slot at a time."""
    prior = labels.mean()
    base = int(round(np.log(prior / (1 - prior)) * 1024))
    score = np.full(labels.size, base, dtype=np.int64)
    trees = {}
    for engine in range(image.NUM_ENGINES):
        columns = local_columns(window_list[engine], features)
        used = min(64, window_list[engine][1] + window_list[engine][3])
        allowed = np.arange(max(used, 1))
        for slot in range(image.TREES):
            probability = 1.0 / (1.0 + np.exp(-score / 1024.0))
            gradient = probability - labels
            hessian = probability * (1 - probability)
            root = fit_tree(columns, gradient, hessian, allowed, spec.get("depth", 3),
                            spec.get("learning_rate", 0.15))
            trees[(engine, slot)] = image.Tree(root, 0)
            score = score + tree_predict(root, columns)
    accuracy = float(((score >= 0) == (labels > 0.5)).mean())
    return base, trees, accuracy


# Whole model

def saturating_tree(engine, slot):
    """Depth-1 trees that drive classes 0 and 1 past both ends of the score range."""
    # Class 2 sums values of +-32767 that cancel over the array, so it is right only
    # when the sum saturates once at the end
    klass = slot % 4
    if klass == 0:
        low, high = 32767, 32767
    elif klass == 1:
        low, high = -32768, -32768
    elif klass == 2:
        low, high = (32767, 32767) if (slot // 4 + engine) % 2 == 0 else (-32768, -32768)
    else:
        low, high = -20, 20
    return image.Tree(("split", 0, 0, ("leaf", low), ("leaf", high)), klass)


def build_model(spec, seed, events):
    """Model image (item address -> data) and a short description."""
    rng = np.random.default_rng(seed)
    kind = spec.get("kind", "random")
    items = global_items(rng, spec)
    features = sample_features(items, events)
    classes = spec.get("classes", 1)
    window_list = [random_windows(rng, window_kind(spec, e)) for e in range(image.NUM_ENGINES)]
    info = {"kind": kind}

    if kind == "trained":
        labels = np.array([1.0 if k == "signal" else 0.0 for k, _ in events])
        window_list = [random_windows(rng, "overlap") for _ in range(image.NUM_ENGINES)]
        base, trees, accuracy = train_ensemble(rng, features, labels, window_list, spec)
        items[image.BASE] = base & 0xFFFF
        info["accuracy"] = accuracy
    else:
        trees = {}
        active = spec.get("trees_per_engine", image.TREES)
        for engine in range(image.NUM_ENGINES):
            columns = local_columns(window_list[engine], features)
            used = min(64, window_list[engine][1] + window_list[engine][3])
            for slot in range(image.TREES):
                if kind == "saturate":
                    trees[(engine, slot)] = saturating_tree(engine, slot)
                elif slot < active:
                    trees[(engine, slot)] = random_tree(rng, columns, used, spec,
                                                        int(rng.integers(0, classes)))
                else:
                    trees[(engine, slot)] = image.Tree(("leaf", 0), 0)

    for engine, windows in enumerate(window_list):
        items[image.engine_base(engine) + image.WINDOWS] = image.windows_word(*windows)
    for (engine, slot), tree in trees.items():
        image.encode_tree(items, engine, slot, tree)
    return items, info


def derive_model(parent, spec):
    """A copy of another image with new globals: generation, bases and transform."""
    items = dict(parent)
    items[image.GENERATION] = spec.get("generation", 1) & 0xFFFF
    for c, base in enumerate(spec.get("base", [])):
        items[image.BASE + c] = base & 0xFFFF
    if "order" in spec or "mode" in spec:
        items.update(xform.make_xform_items(
            order=spec.get("order", 4), mode=spec.get("mode", 0), classes=spec.get("classes", 1),
            log_centre=spec.get("log_centre", xform.LOG_CENTRE),
            exp_centre=spec.get("exp_centre", xform.EXP_CENTRE)))
    items.update(coefficient_items(spec))
    # Raw item values by name, for shapes that no Pade fit can reach
    for name, value in spec.get("items", {}).items():
        items[image.item_address(name)] = int(value, 0) if isinstance(value, str) else int(value)
    return items
