"""Crossing contents: physics fill and directed crossings that sit exactly at or past a capacity.

A directed crossing returns its stubs in arrival order and the patterns it needs in the bank, and
names a check that the case generator applies to the model's result, so a draw that misses its
figure (for example because another pattern also matches) is caught and drawn again.
"""

import numpy as np

from . import core, physics, spec


class NoDraw(Exception):
    """No stubs were found that meet a directed crossing's constraints with this draw."""


class Draw:
    """Stubs of one crossing, in arrival order when ordered is set, and the patterns to append."""

    def __init__(self, stubs, patterns=(), ordered=False, check=None, note=""):
        self.stubs = list(stubs)
        self.patterns = list(patterns)
        self.ordered = ordered
        self.check = check
        self.note = note


class Context:
    def __init__(self, rng, ss_phi, ss_z, constants):
        self.rng = rng
        self.ss_phi = ss_phi
        self.ss_z = ss_z
        self.constants = constants
        self.previous = None
        self.qpt_range = (-physics.QPT_MAX, physics.QPT_MAX)
        self.phi0_range = physics.PHI0_RANGE
        # Superstrips of the patterns of earlier crossings. A new track differs from each of them
        # in at least three layers, so neither those patterns nor their one-layer variants match it.
        self.registered = []

    # Tracks

    def track(self, avoid=(), layers=range(spec.LAYERS), apart=range(spec.LAYERS)):
        """A physics track with every stub in range whose superstrips, and their pair siblings,
        differ from those of every track in avoid in each layer of apart (all layers by default).
        Returns (stubs, strips, set), the stubs of the given layers only."""
        for _ in range(2000):
            tracks = physics.draw(self.rng, 1, self.qpt_range, phi0_range=self.phi0_range)
            strips = physics.strips_of(tracks, self.ss_phi, self.ss_z)[0]
            if np.any(strips < 0):
                continue
            strips = tuple(int(s) for s in strips)
            if any(strips[l] in (other[l], other[l] ^ 4) for other in avoid for l in apart):
                continue
            if any(sum(strips[l] in (other[l], other[l] ^ 4) for l in range(spec.LAYERS)) > 3
                   for other in self.registered):
                continue
            stubs = [core.stub_word(l, int(tracks.iphi[0, l]), int(tracks.iz[0, l]), self.junk())
                     for l in layers]
            return stubs, strips, int(physics.set_of(tracks.qpt[0]))
        raise NoDraw("no track found apart from the others")

    def register(self, draw):
        self.registered += [core.pattern_fields(word)[0] for word in draw.patterns]

    def chi2(self, stubs, set_index, variant=0):
        """Chi-square of a fit of the given stubs (one per layer, None for an empty one)."""
        phi = [core.stub_fields(s)[2] if s is not None else 0 for s in stubs]
        z = [core.stub_fields(s)[3] if s is not None else 0 for s in stubs]
        return core.fit(phi, z, self.constants[(set_index, variant)]).chi2

    def junk(self):
        return int(self.rng.integers(0, 1 << 16))

    def strip_bounds(self, layer, strip):
        """Lowest and highest (phi, z) of a superstrip."""
        phi_offset, phi_shift, z_offset, z_shift = core.superstrip_params(self.ss_phi[layer], self.ss_z[layer])
        phi_low = phi_offset + ((strip >> 2) << phi_shift)
        z_low = z_offset + ((strip & 3) << z_shift)
        return (phi_low, min(phi_low + (1 << phi_shift) - 1, 0xFFFF),
                z_low, min(z_low + (1 << z_shift) - 1, 2047))

    def stub_in(self, layer, strip):
        """A stub at a random place inside a superstrip."""
        phi_low, phi_high, z_low, z_high = self.strip_bounds(layer, strip)
        phi = int(self.rng.integers(phi_low, phi_high + 1))
        z = int(self.rng.integers(z_low, z_high + 1))
        return core.stub_word(layer, phi, z, self.junk())

    def free_strip(self, layer, taken):
        """An in-range superstrip of a layer, away from every strip in taken and its pair sibling."""
        banned = set(taken) | {s ^ 4 for s in taken}
        while True:
            strip = int(self.rng.integers(0, 256))
            if strip in banned:
                continue
            phi_low, _, z_low, z_high = self.strip_bounds(layer, strip)
            if phi_low <= 0xFFFF and z_low <= 2047 and z_low >= -2048:
                return strip

    # Noise

    def noise(self, count, dropped_share=0.2):
        """Random stubs over the whole stub format; some are of layer 6 or 7, many out of range."""
        stubs = []
        for _ in range(count):
            if self.rng.random() < dropped_share / 2:
                layer = int(self.rng.integers(6, 8))
            else:
                layer = int(self.rng.integers(0, 6))
            phi = int(self.rng.integers(0, 1 << 16))
            z = int(self.rng.integers(-2048, 2048))
            if self.rng.random() > dropped_share:
                # Noise not meant to be dropped stays inside the layer's four z bins
                _, _, z_low, z_high = self.strip_bounds(min(layer, 5), 4)
                z = int(self.rng.integers(z_low, min(z_low + 4 * (z_high - z_low + 1), 2048)))
            stubs.append(core.stub_word(layer, phi, z, self.junk()))
        return stubs


# Checks on a crossing's result

def expect(condition, message):
    return None if condition else message


def check_all(*checks):
    def run(result):
        for check in checks:
            message = check(result)
            if message:
                return message
        return None
    return run


def causes_are(wanted):
    return lambda r: expect(r.causes == set(wanted), f"causes {sorted(r.causes)}, wanted {sorted(wanted)}")


def tracks_are(count):
    return lambda r: expect(len(r.tracks) == count, f"{len(r.tracks)} tracks, wanted {count}")


def roads_are(count, matches=None):
    return lambda r: expect(len(r.roads) == count and (matches is None or r.matches == matches),
                            f"{len(r.roads)} roads of {r.matches} matches, wanted {count} of {matches}")


def fits_are(count):
    return lambda r: expect(len(r.slots) == count, f"{len(r.slots)} fit slots, wanted {count}")


# Fill

def fill(ctx, knobs):
    """Physics tracks and noise; with bank set, every track's own pattern joins the bank."""
    tracks = knobs.get("tracks", 1)
    low, high = tracks if isinstance(tracks, list) else (tracks, tracks)
    count = int(ctx.rng.integers(low, high + 1))
    stubs, patterns, strips = [], [], []
    efficiency = knobs.get("efficiency", 1.0)
    for _ in range(count):
        layers = [l for l in range(spec.LAYERS) if ctx.rng.random() < efficiency]
        track_stubs, track_strips, set_index = ctx.track(strips if knobs.get("apart", True) else (), layers)
        strips.append(track_strips)
        stubs += track_stubs
        if knobs.get("bank"):
            patterns.append(core.pattern_word(track_strips, set_index=set_index))
    noise = knobs.get("noise", 0)
    if isinstance(noise, list):
        noise = int(ctx.rng.integers(noise[0], noise[1] + 1))
    if knobs.get("occupancy"):
        noise = max(0, int(round(knobs["occupancy"] * knobs.get("positions", 176))) - len(stubs))
    stubs += ctx.noise(noise, knobs.get("dropped_share", 0.2))
    check = None
    if "expect_tracks" in knobs:
        check = tracks_are(count if knobs["expect_tracks"] is True else knobs["expect_tracks"])
    return Draw(stubs, patterns, check=check, note=f"{count} tracks, {noise} noise")


# Directed crossings

def directed_list(ctx, knobs):
    """count stubs in one layer's list: the track's own stub arrives last among them."""
    layer = knobs.get("layer", 0)
    count = knobs["count"]
    stubs, strips, set_index = ctx.track()
    extra = [ctx.stub_in(layer, ctx.free_strip(layer, [strips[layer]])) for _ in range(count - 1)]
    order = extra + [s for s in stubs if core.stub_fields(s)[1] != layer] + [stubs[layer]]
    over = count > spec.LIST_SIZE
    mask = 0x3F & ~(1 << layer) if over else 0x3F

    def check(r):
        return check_all(causes_are({spec.CAUSE_LIST} if over else set()), tracks_are(1),
                         lambda r: expect(r.tracks[0].mask == mask, f"mask {r.tracks[0].mask:#x}"))(r)
    return Draw(order, [core.pattern_word(strips, set_index=set_index)], ordered=True, check=check,
                note=f"{count} stubs in layer {layer}")


def ghost(ctx, strips, layer, taken):
    """The pattern of a track with one layer moved to a strip that no stub of the crossing uses."""
    moved = list(strips)
    moved[layer] = ctx.free_strip(layer, taken[layer])
    return tuple(moved)


def directed_roads(ctx, knobs):
    """count matching patterns: each track's own pattern and, after it, patterns that miss one of
    its layers. The ghosts fit five stubs of their track, so duplicate removal leaves the tracks."""
    count = knobs["count"]
    tracks = (count + 5) // 6
    stubs, strip_list, sets = [], [], []
    for _ in range(tracks):
        track_stubs, strips, set_index = ctx.track(strip_list)
        stubs += track_stubs
        strip_list.append(strips)
        sets.append(set_index)
    taken = [[s[l] for s in strip_list] for l in range(spec.LAYERS)]
    patterns = []
    for t, strips in enumerate(strip_list):
        patterns.append(core.pattern_word(strips, set_index=sets[t]))
        for layer in range(spec.LAYERS):
            patterns.append(core.pattern_word(ghost(ctx, strips, layer, taken), set_index=sets[t]))
    patterns = patterns[:count]
    over = count > spec.ROAD_LIMIT
    return Draw(stubs, patterns, check=check_all(roads_are(min(count, spec.ROAD_LIMIT), count),
                                                 causes_are({spec.CAUSE_ROADS} if over else set())),
                note=f"{count} roads")


def directed_stubs(ctx, knobs):
    """count candidates in one layer of a road: the track's stub and others in its superstrip."""
    layer = knobs.get("layer", 3)
    count = knobs["count"]
    stubs, strips, set_index = ctx.track()
    stubs += [ctx.stub_in(layer, strips[layer]) for _ in range(count - 1)]
    over = count > spec.STUB_LIMIT
    return Draw(stubs, [core.pattern_word(strips, set_index=set_index)],
                check=check_all(causes_are({spec.CAUSE_STUBS} if over else set()), fits_are(2)),
                note=f"{count} candidates in layer {layer}")


def doubled_track(ctx, avoid, doubles):
    """A track with a second stub in the superstrip of each of the given layers."""
    stubs, strips, set_index = ctx.track(avoid)
    stubs += [ctx.stub_in(layer, strips[layer]) for layer in doubles]
    return stubs, strips, set_index


def directed_combs(ctx, knobs):
    """A road with two candidates in count layers, so 2 ** count combinations."""
    layers = [int(l) for l in ctx.rng.choice(spec.LAYERS, size=knobs["layers"], replace=False)]
    stubs, strips, set_index = doubled_track(ctx, (), layers)
    over = (1 << len(layers)) > spec.COMB_LIMIT
    return Draw(stubs, [core.pattern_word(strips, set_index=set_index)],
                check=check_all(causes_are({spec.CAUSE_COMBS} if over else set()),
                                fits_are(min(1 << len(layers), spec.COMB_LIMIT))),
                note=f"{1 << len(layers)} combinations")


def directed_fits(ctx, knobs):
    """Five roads of four combinations and one of two fill the 22 fit slots; count 23 adds a road of
    one. Track A has two doubled layers and brings its own pattern and four patterns that each miss
    one of its other layers, track B has one doubled layer and track C none."""
    count = knobs["count"]
    doubled = [int(l) for l in ctx.rng.choice(spec.LAYERS, size=2, replace=False)]
    a_stubs, a_strips, a_set = doubled_track(ctx, (), doubled)
    b_layer = [int(ctx.rng.integers(0, spec.LAYERS))]
    b_stubs, b_strips, b_set = doubled_track(ctx, [a_strips], b_layer)
    stubs = a_stubs + b_stubs
    strip_list = [a_strips, b_strips]
    taken = [[s[l] for s in strip_list] for l in range(spec.LAYERS)]
    patterns = [core.pattern_word(a_strips, set_index=a_set)]
    patterns += [core.pattern_word(ghost(ctx, a_strips, l, taken), set_index=a_set)
                 for l in range(spec.LAYERS) if l not in doubled]
    patterns.append(core.pattern_word(b_strips, set_index=b_set))
    if count > spec.FIT_SLOTS:
        c_stubs, c_strips, c_set = ctx.track(strip_list)
        stubs += c_stubs
        patterns.append(core.pattern_word(c_strips, set_index=c_set))
    over = count > spec.FIT_SLOTS
    return Draw(stubs, patterns, check=check_all(causes_are({spec.CAUSE_FITS} if over else set()),
                                                 fits_are(spec.FIT_SLOTS), roads_are(len(patterns))),
                note=f"{count} combinations for the fit slots")


def directed_tracks(ctx, knobs):
    """count tracks from two separate tracks, each with its own pattern and patterns that miss one
    of its layers. With duplicate removal off every road leaves a track."""
    count = knobs["count"]
    stubs, strip_list, sets = [], [], []
    for _ in range(2):
        track_stubs, strips, set_index = ctx.track(strip_list)
        stubs += track_stubs
        strip_list.append(strips)
        sets.append(set_index)
    taken = [[s[l] for s in strip_list] for l in range(spec.LAYERS)]
    patterns = []
    for layer in [None] + list(range(spec.LAYERS)):
        for t, strips in enumerate(strip_list):
            moved = strips if layer is None else ghost(ctx, strips, layer, taken)
            patterns.append(core.pattern_word(moved, set_index=sets[t]))
    patterns = patterns[:count]
    over = count > spec.TRACK_SLOTS
    return Draw(stubs, patterns, check=check_all(causes_are({spec.CAUSE_TRACKS} if over else set()),
                                                 tracks_are(min(count, spec.TRACK_SLOTS)),
                                                 roads_are(count)),
                note=f"{count} tracks")


def directed_missing_layer(ctx, knobs):
    """A track without a stub in one layer; it matches at MATCH_MIN 5 and not at 6."""
    layer = knobs.get("layer", int(ctx.rng.integers(0, spec.LAYERS)))
    stubs, strips, set_index = ctx.track()
    stubs = [s for s in stubs if core.stub_fields(s)[1] != layer]
    found = knobs.get("found", True)

    def check(r):
        if not found:
            return check_all(roads_are(0), tracks_are(0))(r)
        return check_all(roads_are(1), tracks_are(1),
                         lambda r: expect(r.slots[0].variant == layer + 1, f"variant {r.slots[0].variant}"))(r)
    return Draw(stubs, [core.pattern_word(strips, set_index=set_index)], check=check,
                note=f"layer {layer} empty")


def directed_new_road(ctx, knobs):
    """One clean track whose pattern differs from the one of the crossing before."""
    stubs, strips, set_index = ctx.track([ctx.previous] if ctx.previous else ())
    ctx.previous = strips
    return Draw(stubs, [core.pattern_word(strips, set_index=set_index)],
                check=check_all(roads_are(1), tracks_are(1)), note="new road")


# Duplicates

def shared_pair(ctx, shared_layers, omitted, own_layers):
    """Two roads: A on track P, B on P's stubs in shared_layers and track Q's in own_layers.
    Neither has a stub or a hit in the omitted layer."""
    p_stubs, p_strips, p_set = ctx.track()
    q_stubs, q_strips, _ = ctx.track([p_strips])
    stubs = [s for s in p_stubs if core.stub_fields(s)[1] != omitted]
    stubs += [s for s in q_stubs if core.stub_fields(s)[1] in own_layers]
    taken = [[p_strips[l], q_strips[l]] for l in range(spec.LAYERS)]
    a = list(p_strips)
    b = [q_strips[l] if l in own_layers else p_strips[l] for l in range(spec.LAYERS)]
    a[omitted] = b[omitted] = ctx.free_strip(omitted, taken[omitted])
    return stubs, [core.pattern_word(a, set_index=p_set), core.pattern_word(b, set_index=p_set)]


def directed_duplicates(ctx, knobs):
    """Duplicate removal at DUP_MIN (taken from the knobs, as loaded in the bank)."""
    dup_min = knobs["dup_min"]
    mode = knobs["mode"]
    omitted = 5
    if mode in ("omitted_below", "at"):
        # Both roads miss layer 5 and share dup_min - 1 (or dup_min) real stubs
        shared = dup_min - 1 if mode == "omitted_below" else dup_min
        stubs, patterns = shared_pair(ctx, list(range(shared)), omitted, list(range(shared, 5)))
        survivors = 2 if mode == "omitted_below" else 1
        return Draw(stubs, patterns, check=check_all(roads_are(2), tracks_are(survivors)),
                    note=f"two roads sharing {shared} stubs")
    if mode == "tie":
        # The same stubs under a second pattern that adds don't-care bits: equal chi-square
        stubs, strips, set_index = ctx.track()
        patterns = [core.pattern_word(strips, set_index=set_index),
                    core.pattern_word(strips, (1,) * spec.LAYERS, set_index)]
        survivors = 1 if core.dup_min_value(dup_min) else 2
        return Draw(stubs, patterns, check=check_all(
            roads_are(2), tracks_are(survivors), lambda r: expect(r.tracks[0].road == 0, "road 1 first")),
            note="tie on the chi-square")
    if mode == "chain":
        return duplicate_chain(ctx, dup_min)
    raise ValueError(mode)


def duplicate_chain(ctx, dup_min):
    """Three roads in bank order B, A, C: C removes B and B removes A, while A and C share too
    little. A is removed even though B, which removes it, is removed as well. B and A mix stubs of
    separate tracks, so their chi-squares are large and often both saturated, and then B removes A
    by its lower road number."""
    # C is track P. B takes P in layers 0 to dup_min - 1 and track Q above. A takes B's stubs from
    # layer 6 - dup_min up and track S below, so A shares dup_min stubs with B and 2 dup_min - 6
    # with C.
    b_own = [l for l in range(6) if l >= dup_min]
    a_own = [l for l in range(6) if l < 6 - dup_min]
    for _ in range(200):
        p_stubs, p_strips, p_set = ctx.track()
        q_stubs, q_strips, _ = ctx.track([p_strips], apart=b_own)
        s_stubs, s_strips, _ = ctx.track([p_strips, q_strips], apart=a_own)
        b = [q_stubs[l] if l in b_own else p_stubs[l] for l in range(6)]
        a = [s_stubs[l] if l in a_own else b[l] for l in range(6)]
        chi2 = [ctx.chi2(x, p_set) for x in (b, a, p_stubs)]
        if chi2[2] < chi2[0] <= chi2[1]:
            break
    else:
        raise NoDraw("no chain of duplicates found")
    strips_b = [q_strips[l] if l in b_own else p_strips[l] for l in range(6)]
    strips_a = [s_strips[l] if l in a_own else strips_b[l] for l in range(6)]
    stubs = list(p_stubs) + [q_stubs[l] for l in b_own] + [s_stubs[l] for l in a_own]
    patterns = [core.pattern_word(x, set_index=p_set) for x in (strips_b, strips_a, p_strips)]
    return Draw(stubs, patterns, check=check_all(
        roads_are(3), tracks_are(1), lambda r: expect(r.tracks[0].road == 2, "C removed")),
        note="chain of duplicates")


KINDS = {"fill": fill, "list": directed_list, "roads": directed_roads, "stubs": directed_stubs,
         "combs": directed_combs, "fits": directed_fits, "tracks": directed_tracks,
         "missing_layer": directed_missing_layer, "new_road": directed_new_road,
         "duplicates": directed_duplicates}
