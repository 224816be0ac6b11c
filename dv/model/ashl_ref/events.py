"""Synthetic collider events as link object fields."""

import numpy as np

MASK48 = (1 << 48) - 1


def object_field(pt, eta, phi, quality):
    return ((1 << 47) | ((int(pt) & 0xFFFF) << 31) | ((int(eta) & 0xFFF) << 19)
            | ((int(phi) & 0xFFF) << 7) | (int(quality) & 0x7F))


# Mean multiplicity and pT scale per type, background then signal
MULTIPLICITY = {"background": (6, 4, 3, 2), "signal": (7, 5, 4, 3)}
PT_SCALE = {"background": (1500, 1200, 900, 2500), "signal": (2300, 1700, 1200, 3300)}


def make_event(rng, kind="background"):
    """Sixteen lanes of eleven 48-bit object fields."""
    # Empty slots carry random bits with the valid bit clear, to show that the receiver ignores them
    junk = rng.integers(0, 1 << 47, size=(16, 11))
    lanes = [[int(value) for value in row] for row in junk]
    if kind == "empty":
        return lanes
    for obj_type in range(4):
        if kind == "full":
            count = 44
        else:
            base = "signal" if kind == "signal" else "background"
            count = min(44, int(rng.poisson(MULTIPLICITY[base][obj_type])))
        scale = PT_SCALE["signal" if kind == "signal" else "background"][obj_type]
        slots = rng.choice(44, size=count, replace=False)
        pts = np.minimum(rng.exponential(scale, size=count) + 16, 65535).astype(int)
        if kind in ("ties", "full"):
            pts = pts[rng.integers(0, max(1, count // 3), size=count)] if count else pts
        if kind == "full" and count:
            pts[rng.integers(0, count, size=4)] = 65535
        for slot, pt in zip(slots, pts):
            lane = 4 * obj_type + slot % 4
            lanes[lane][slot // 4] = object_field(
                pt, rng.integers(-2048, 2048), rng.integers(-2048, 2048), rng.integers(0, 128))
    return lanes


def event_mix(rng, count, mix):
    """A list of (kind, lanes) drawn with the given kind fractions."""
    kinds = list(mix.keys())
    weights = np.array([mix[k] for k in kinds], dtype=float)
    weights /= weights.sum()
    chosen = rng.choice(len(kinds), size=count, p=weights)
    return [(kinds[i], make_event(rng, kinds[i])) for i in chosen]
