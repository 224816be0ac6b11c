"""Crossing data path of the track trigger, bit for bit: stubs to track frame."""

from collections import namedtuple

import numpy as np

from . import spec
from .classifier import crc

MASK16 = 0xFFFF
MASK48 = (1 << 48) - 1

Road = namedtuple("Road", "index ss dc set mask")
Slot = namedtuple("Slot", "road comb stubs variant set")
Fit = namedtuple("Fit", "curv phi0 cot z0 residuals chi2 usable sbe acc")
Track = namedtuple("Track", "road comb curv phi0 cot z0 chi2 mask pattern stubs")


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# Stub words

def stub_word(layer, phi, z, reserved=0, valid=True):
    """48-bit stub field of a link word."""
    return ((int(valid) << 47) | ((layer & 7) << 44) | ((phi & MASK16) << 28) | ((z & 0xFFF) << 16)
            | (reserved & MASK16))


def stub_fields(word):
    """(valid, layer, phi, z) of a 48-bit stub field."""
    return word >> 47 & 1, word >> 44 & 7, word >> 28 & MASK16, signed(word >> 16, 12)


def superstrip_params(ss_phi, ss_z):
    """(PHI_OFFSET, PHI_SHIFT, Z_OFFSET, Z_SHIFT) of one layer's SS_PHI and SS_Z items."""
    return ss_phi & MASK16, ss_phi >> 16 & 0xF, signed(ss_z, 12), ss_z >> 12 & 0xF


def superstrip(phi, z, ss_phi, ss_z):
    """8-bit superstrip of a stub, or None when it is out of range."""
    phi_offset, phi_shift, z_offset, z_shift = superstrip_params(ss_phi, ss_z)
    dphi = phi - phi_offset
    dz = z - z_offset
    if dphi < 0 or dz < 0:
        return None
    phi_bin = dphi >> phi_shift
    z_bin = dz >> z_shift
    if phi_bin >= 64 or z_bin >= 4:
        return None
    return (phi_bin << 2) | z_bin


class StubLists:
    """Per-layer stub lists of a crossing, entries (superstrip, phi, z), with hit maps and drop counts."""

    def __init__(self):
        self.lists = [[] for _ in range(spec.LAYERS)]
        self.hits = np.zeros((spec.LAYERS, 256), dtype=bool)
        self.valid = 0
        self.drop_layer = 0
        self.drop_range = 0
        self.drop_list = 0

    @property
    def dropped(self):
        return self.drop_layer + self.drop_range + self.drop_list


def superstrips(words, ss_phi, ss_z):
    """Stub former.

    words: 48-bit stub fields in arrival order (frame word 0 to 10, lane 0 to 15 within a word),
    disabled lanes and unfilled words left out or given as 0.
    ss_phi, ss_z: the six SS_PHI and SS_Z items of the crossing's bank, as used.
    Returns a StubLists.
    """
    result = StubLists()
    for word in words:
        valid, layer, phi, z = stub_fields(word)
        if not valid:
            continue
        result.valid += 1
        if layer >= spec.LAYERS:
            result.drop_layer += 1
            continue
        strip = superstrip(phi, z, ss_phi[layer], ss_z[layer])
        if strip is None:
            result.drop_range += 1
            continue
        if len(result.lists[layer]) == spec.LIST_SIZE:
            result.drop_list += 1
            continue
        result.lists[layer].append((strip, phi, z))
        result.hits[layer, strip] = True
    return result


# Pattern matching

def pattern_fields(data):
    """(superstrips, don't-care bits, constant set) of a 57-bit pattern word."""
    strips = tuple(data >> (8 * l) & 0xFF for l in range(spec.LAYERS))
    dont_care = tuple(data >> (48 + l) & 1 for l in range(spec.LAYERS))
    return strips, dont_care, data >> 54 & 7


def pattern_word(strips, dont_care=(0,) * 6, set_index=0):
    data = 0
    for l in range(spec.LAYERS):
        data |= (strips[l] & 0xFF) << (8 * l)
        data |= (dont_care[l] & 1) << (48 + l)
    return data | ((set_index & 7) << 54)


def match_min_value(item):
    return 6 if item & 7 in (6, 7) else 5


def pattern_count_value(item):
    return min(item & 0x7FF, spec.PATTERNS)


class PatternTable:
    """Patterns of a bank as arrays, for matching many crossings."""

    def __init__(self, words, usable=None):
        words = list(words)
        count = len(words)
        self.words = words
        self.strips = np.array([[w >> (8 * l) & 0xFF for l in range(6)] for w in words],
                               dtype=np.int64).reshape(count, 6)
        self.dont_care = np.array([[w >> (48 + l) & 1 for l in range(6)] for w in words],
                                  dtype=bool).reshape(count, 6)
        self.sets = np.array([w >> 54 & 7 for w in words], dtype=np.int64)
        self.usable = np.ones(count, dtype=bool) if usable is None else np.array(usable, dtype=bool)


def match(hits, patterns, count, match_min, usable=None):
    """Pattern matcher.

    hits: hit maps, array (6, 256) of bool (StubLists.hits).
    patterns: a PatternTable, or a sequence of 57-bit pattern words in bank order.
    count: the PATTERN_COUNT item, match_min: the MATCH_MIN item (both raw).
    usable: per pattern, False for an uncorrectable word (only with a word sequence).
    Returns (roads, matches): the road list (at most 16 Roads) and the number of matching patterns.
    """
    if not isinstance(patterns, PatternTable):
        patterns = PatternTable(patterns, usable)
    limit = min(pattern_count_value(count), len(patterns.words))
    if pattern_count_value(count) > len(patterns.words):
        raise ValueError("PATTERN_COUNT names patterns that are not given")
    strips = patterns.strips[:limit]
    dont_care = patterns.dont_care[:limit]
    layer_hit = np.zeros((limit, spec.LAYERS), dtype=bool)
    for l in range(spec.LAYERS):
        layer_hit[:, l] = hits[l, strips[:, l]] | (dont_care[:, l] & hits[l, strips[:, l] ^ 4])
    matched = (layer_hit.sum(axis=1) >= match_min_value(match_min)) & patterns.usable[:limit]
    indices = np.flatnonzero(matched)
    roads = []
    for p in indices[:spec.ROAD_LIMIT]:
        mask = int(sum(1 << l for l in range(spec.LAYERS) if layer_hit[p, l]))
        roads.append(Road(int(p), tuple(int(s) for s in strips[p]), tuple(int(d) for d in dont_care[p]),
                          int(patterns.sets[p]), mask))
    return roads, len(indices)


# Combinations and fit slots

def candidates(road, entries, layer):
    """List positions of the stubs of a layer's list that a road takes in that layer (all of them)."""
    strip = road.ss[layer]
    return [i for i, entry in enumerate(entries)
            if entry[0] == strip or (road.dc[layer] and entry[0] == strip ^ 4)]


def combine(roads, lists):
    """Combination builder.

    roads: the road list from match(); lists: the six stub lists (StubLists.lists).
    Returns (slots, causes): the occupied fit slots in slot order, each a Slot whose stubs gives the
    stub number per layer (None for an empty layer), and the set of truncation causes among
    STUBS, COMBS and FITS.
    """
    slots, causes = [], set()
    position = 0
    for r, road in enumerate(roads):
        taken = []
        for l in range(spec.LAYERS):
            found = candidates(road, lists[l], l)
            if len(found) > spec.STUB_LIMIT:
                causes.add(spec.CAUSE_STUBS)
            taken.append(found[:spec.STUB_LIMIT])
        empty = [l for l in range(spec.LAYERS) if not taken[l]]
        if len(empty) >= 2:
            continue
        variant = empty[0] + 1 if empty else 0
        doubles = [l for l in range(spec.LAYERS) if len(taken[l]) == 2]
        combinations = 1 << len(doubles)
        if combinations > spec.COMB_LIMIT:
            causes.add(spec.CAUSE_COMBS)
        for k in range(min(combinations, spec.COMB_LIMIT)):
            if position >= spec.FIT_SLOTS:
                causes.add(spec.CAUSE_FITS)
                position += 1
                continue
            stubs = [found[0] if found else None for found in taken]
            for j, l in enumerate(doubles):
                if k >> j & 1:
                    stubs[l] = taken[l][1]
            slots.append(Slot(r, k, tuple(stubs), variant, road.set))
            position += 1
    return slots, causes


# Track fit

def column_word(values):
    """192-bit column from twelve signed 16-bit values."""
    return sum((int(v) & MASK16) << (16 * k) for k, v in enumerate(values))


def column_values(word):
    return [signed(word >> (16 * k), 16) for k in range(spec.ROWS)]


def round_saturate(acc, width):
    value = (acc + 2048) >> 12
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return min(max(value, low), high)


RESIDUAL_ROWS = (2, 3, 4, 5, 8, 9, 10, 11)
CHI2_MAX = (1 << 14) - 1


def accumulate(phi, z, columns):
    """Exact row sums acc[0..11]; phi and z per layer (0 for an empty layer), columns 7 x 12 values."""
    acc = []
    for k in range(spec.ROWS):
        coordinate = phi if k < 6 else z
        acc.append(sum(columns[c][k] * coordinate[c] for c in range(spec.LAYERS)) + columns[6][k] * 4096)
    return acc


def fit(phi, z, columns, usable=True, sbe=False):
    """Track fitter for one slot.

    phi, z: the six stub coordinates of the slot (phi unsigned 16 bits, z signed 12 bits, 0 for an
    empty layer); columns: the seven columns of the road's set and variant, each twelve signed
    16-bit values (column 6 the offsets); usable: False when a column was uncorrectable;
    sbe: a column was corrected. Returns a Fit with the rounded, saturated parameters,
    residuals, the chi-square and the flags.
    """
    acc = accumulate(phi, z, columns)
    residuals = [round_saturate(acc[k], 12) for k in RESIDUAL_ROWS]
    chi2 = min(sum(r * r for r in residuals), CHI2_MAX)
    return Fit(round_saturate(acc[0], 16), round_saturate(acc[1], 16), round_saturate(acc[6], 16),
               round_saturate(acc[7], 16), residuals, chi2, usable, sbe, acc)


def fit_float(phi, z, columns):
    """The same results through float64 arithmetic: acc / 4096 rounded half up and saturated."""
    table = np.array(columns, dtype=np.float64)
    u_phi = np.array(list(phi), dtype=np.float64)
    u_z = np.array(list(z), dtype=np.float64)
    acc = np.empty(spec.ROWS)
    acc[:6] = table[:6, :6].T @ u_phi + table[6, :6] * 4096.0
    acc[6:] = table[:6, 6:].T @ u_z + table[6, 6:] * 4096.0
    rounded = np.floor(acc / 4096.0 + 0.5)
    widths = np.array([16, 16, 12, 12, 12, 12, 16, 16, 12, 12, 12, 12], dtype=np.float64)
    high = 2.0 ** (widths - 1) - 1
    value = np.clip(rounded, -high - 1, high)
    residuals = value[list(RESIDUAL_ROWS)]
    chi2 = min(float(np.sum(residuals * residuals)), float(CHI2_MAX))
    return [int(v) for v in value[[0, 1, 6, 7]]], [int(v) for v in residuals], int(chi2)


# Track selection

def dup_min_value(item):
    value = item & 7
    return value if 2 <= value <= 6 else None


def select(fits, cuts, dup_min):
    """Track selector.

    fits: one entry per occupied slot, in slot order, each (Slot, Fit, Road) for the road of the slot.
    cuts: the eight CHI2_CUT items; dup_min: the DUP_MIN item (raw).
    Returns (tracks, truncated): up to 11 Tracks in frame order and whether more than 11 were left.
    """
    best = {}
    for slot, result, road in fits:
        if not result.usable or result.chi2 > (cuts[slot.set] & 0x3FFF):
            continue
        held = best.get(slot.road)
        if held is None or result.chi2 < held.chi2:
            best[slot.road] = Track(slot.road, slot.comb, result.curv, result.phi0, result.cot, result.z0,
                                    result.chi2, road.mask, road.index, slot.stubs)
    tracks = [best[r] for r in sorted(best)]

    needed = dup_min_value(dup_min)
    if needed is not None:
        removed = set()
        for a in tracks:
            for b in tracks:
                if a is b:
                    continue
                shared = sum(1 for l in range(spec.LAYERS)
                             if a.stubs[l] is not None and a.stubs[l] == b.stubs[l])
                if shared >= needed and (b.chi2, b.road) < (a.chi2, a.road):
                    removed.add(a.road)
        tracks = [t for t in tracks if t.road not in removed]

    tracks.sort(key=lambda t: (abs(t.curv), t.road))
    return tracks[:spec.TRACK_SLOTS], len(tracks) > spec.TRACK_SLOTS


# Track frame

def track_bits(track):
    """96-bit track slot."""
    return ((1 << 95) | ((track.curv & MASK16) << 79) | ((track.phi0 & MASK16) << 63)
            | ((track.cot & MASK16) << 47) | ((track.z0 & MASK16) << 31) | ((track.chi2 & 0x3FFF) << 17)
            | ((track.mask & 0x3F) << 11) | (track.pattern & 0x7FF))


def frame_words(lane, xid, flags, count, generation, bank, slots):
    """Eleven 64-bit words of one output lane: slots are the eleven 96-bit track slots."""
    control = [(xid & 0xFFF), ((flags & 0xFF) << 4) | (count & 0xF), generation & 0xFFF,
               ((bank & 1) << 11) | (generation >> 12 & 0xF)] + [0] * 6
    words = []
    for w in range(spec.FRAME_WORDS - 1):
        words.append(((lane & 0xF) << 60) | (control[w] << 48) | (slots[w] >> (48 * lane) & MASK48))
    last = slots[10] >> (48 * lane) & MASK48
    check = crc.INIT
    for word in words + [last]:
        check = crc.crc16_bits(word, 64, check)
    words.append((check << 48) | last)
    return words
