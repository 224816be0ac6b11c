"""Random cases for the soak: every knob of the case generator drawn from one seed."""

import numpy as np

from . import spec

DIRECTED = (
    {"kind": "list", "layer": 0, "count": 33},
    {"kind": "list", "layer": 4, "count": 32},
    {"kind": "roads", "count": 17},
    {"kind": "roads", "count": 16},
    {"kind": "stubs", "layer": 2, "count": 3},
    {"kind": "combs", "layers": 3},
    {"kind": "fits", "count": 23},
    {"kind": "fits", "count": 22},
)
LANE_FAULTS = ("crc", "xid", "length", "late", "early", "missing")
MARKER_FAULTS = ("missing", "mistimed", "wrong")
ERROR_MASKS = (0x0F, 0x0F, 0x07, 0x1F, 0x00, 0x3F)
SKEWS = ("random", "random", "zero", "max", "split")


def draw(seed, attempt=0, short=False):
    """The case of a seed. A later attempt draws another case for the same seed, for when the
    generator finds the first one undefined."""
    rng = np.random.default_rng([seed, 0x50A4, attempt])

    def pick(options):
        return options[int(rng.integers(0, len(options)))]

    def chance(p):
        return bool(rng.random() < p)

    crossings = int(rng.integers(24, 29) if short else rng.integers(26, 49))
    case = {"seed": 10000 + seed, "crossings": crossings, "skew": pick(SKEWS)}
    case["latency"] = pick([spec.L_MIN, int(rng.integers(60, 81)), int(rng.integers(60, 81)),
                            int(rng.integers(81, spec.L_MAX + 1))])
    case["rx_offset"] = int(rng.integers(8, 17)) if chance(0.8) else int(rng.integers(17, 64))
    if chance(0.3):
        case["xid0"] = int(rng.integers(4080, 4096))
    good, bad = int(rng.integers(1, 6)), int(rng.integers(1, 4))
    case["lock_cfg"] = [good, bad]
    case["lockup"] = pick(["empty", "fill"])

    # Kinds of trouble. Directed crossings check their own figure, which a swap, a reset or an error
    # in a pattern or scalar item can move, so they come without those.
    directed = chance(0.3)
    swap = not directed and chance(0.3)
    reset = not directed and not swap and chance(0.2)
    faults = not reset and chance(0.4)
    markers = not reset and not swap and chance(0.3)

    lanes = 0xFFFF
    if chance(0.3):
        lanes = 0
        while bin(lanes).count("1") < 8:
            lanes = int(rng.integers(1, 0x10000))
        case["lane_enable"] = hex(lanes)
    case["error_mask"] = hex(pick(ERROR_MASKS) if chance(0.85) else int(rng.integers(0, 0x40)))
    if chance(0.3):
        case["irq_enable"] = hex(int(rng.integers(1, 0x1000)) & spec.IRQ_ALL)
    if chance(0.2):
        case["statistics"] = False

    model = {"kind": "physics", "extra_sets": list(range(spec.SETS)), "generation": hex(int(rng.integers(0, 0x10000)))}
    # Directed crossings need tracks of every curvature to keep their tracks apart
    # A narrow curvature range runs out of tracks that keep apart from each other
    low = int(rng.integers(0, 5))
    if not directed:
        model["sets"] = [low, int(rng.integers(low + 3, 8))]
    model["dup_min"] = 3 if directed else int(rng.integers(0, 8))
    model["match_min"] = 5 if directed else pick([5, 5, 6, int(rng.integers(0, 8))])
    if chance(0.3):
        model["chi2_cut"] = [int(c) for c in rng.integers(60, 2000, size=spec.SETS)]
    physics_patterns = 0
    if not swap and chance(0.25):
        physics_patterns = int(rng.integers(32, 300))
        model["patterns"] = physics_patterns
        if not directed and chance(0.5):
            model["pattern_count"] = int(rng.integers(0, physics_patterns + 1))
    case["model"] = model

    # Directed crossings find their tracks apart from those of the whole case, so the fill stays light
    tracks = 0 if directed else int(rng.integers(0, 3))
    positions = spec.FRAME_WORDS * bin(lanes).count("1")
    fill = {"tracks": [tracks, tracks + int(rng.integers(1, 2 if directed else 3))], "bank": True,
            "efficiency": float(pick([1.0, 0.95, 0.9])), "apart": chance(0.8),
            "dropped_share": round(float(rng.random()), 2), "positions": positions}
    if chance(0.5):
        fill["occupancy"] = round(float(rng.uniform(0.1, 1.0)), 2)
    else:
        fill["noise"] = [0, int(rng.integers(0, 60))]
    case["fill"] = fill

    busy = set()
    if directed:
        count = int(rng.integers(1, 3))
        places = sorted(int(k) for k in rng.choice(range(good + 1, crossings), size=count, replace=False))
        case["directed"] = [dict(pick(DIRECTED), at=k) for k in places]
        busy |= set(places)
    free = [k for k in range(1, crossings) if k not in busy]
    if faults:
        case["faults"] = []
        for k in sorted(int(k) for k in rng.choice(free, size=int(rng.integers(1, 5)), replace=False)):
            lane_list = sorted(int(n) for n in rng.choice(16, size=int(rng.integers(1, 3)), replace=False))
            case["faults"].append({"crossing": k, "lanes": lane_list, "fault": pick(LANE_FAULTS)})
            busy.add(k)
    if markers:
        free = [k for k in range(1, crossings) if k not in busy]
        case["markers"] = [{"crossing": int(k), "kind": pick(MARKER_FAULTS)}
                           for k in sorted(rng.choice(free, size=int(rng.integers(1, 3)), replace=False))]

    inject = []
    for _ in range(int(rng.integers(0, 5))):
        bits = 1 if chance(0.6) else 2
        where = "column" if directed else pick(["column", "column", "scalar", "pattern"])
        if where == "column":
            entry = {"set": int(rng.integers(0, spec.SETS)), "variant": int(pick([0, 0, 0, *range(1, 7)])),
                     "column": int(rng.integers(0, spec.COLUMNS)),
                     "bits": sorted(int(b) for b in rng.choice(spec.COLUMN_W + 9, size=bits, replace=False))}
            if chance(0.6):
                entry["fitter"] = int(rng.integers(0, 2))
        elif where == "scalar":
            address = pick(spec.SCALARS)
            entry = {"address": hex(address),
                     "bits": sorted(int(b) for b in rng.choice(spec.SCALAR_W + 7, size=bits, replace=False))}
        else:
            top = max(physics_patterns, 4)
            entry = {"address": hex(int(rng.integers(0, top))),
                     "bits": sorted(int(b) for b in rng.choice(spec.PATTERN_W + 7, size=bits, replace=False))}
        if all(e.get("address") != entry.get("address") or "address" not in entry for e in inject):
            inject.append(entry)
    if inject:
        case["inject"] = inject

    if swap:
        second = {"generation": hex(int(rng.integers(0, 0x10000))), "match_min": pick([5, 6]),
                  "dup_min": int(rng.integers(0, 8)), "chi2_cut": int(rng.integers(100, 800))}
        if chance(0.5):
            case["fill"]["kind"] = "tracked"
            case["fill"]["twins"] = int(rng.integers(0, 2))
            # The tracked fill keeps every track apart over the whole case, in both kinds of superstrip
            model.pop("sets", None)
            crossings = min(crossings, 30)
            case["crossings"] = crossings
            case["fill"]["tracks"] = [1, 2]
            kept = [f for f in case.get("faults", []) if f["crossing"] < crossings]
            case.pop("faults", None)
            if kept:
                case["faults"] = kept
            second["superstrips"] = "alternate"
            second["constants_seed"] = int(rng.integers(1, 9))
        case["second_bank"] = second
        target = int(rng.integers(6, crossings - 4))
        case["timed"] = [{"slot": target - int(rng.integers(4, 6)), "phase": int(rng.integers(0, 11)),
                          "arm": {"slot": target}, "expect": "okay", "note": "swap"}]
    if reset:
        kind = pick(["soft", "relock", "hard"])
        slot = int(rng.integers(good + 2, max(good + 3, crossings - good - 12)))
        case["reset"] = {"kind": kind, "slot": slot, "phase": int(rng.integers(0, 11))}
        if kind == "soft":
            case["reset"]["hold"] = int(rng.integers(3, 30))
        elif kind == "hard":
            case["reset"]["hold"] = int(rng.integers(11, 33))
    return case
