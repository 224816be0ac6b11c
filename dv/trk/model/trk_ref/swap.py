"""A second bank for swap cases: its superstrips, its patterns for the same tracks, and the fill
that keeps every track's six stubs so that the second bank's patterns can be built."""

from . import core, physics, scenarios, spec


class TrackRecord:
    """A drawn track: the stubs of all six layers (sent or not), its constant set and whether it
    has a twin pattern with every don't-care bit set."""

    def __init__(self, stubs, set_index, twin):
        self.stubs = stubs
        self.set_index = set_index
        self.twin = twin


def alternate_superstrip_items():
    """Superstrips of another shape over the same region: half-width azimuth bins from phi 2048 and
    double-height z bins one old bin lower, so every stub in range for the physics items stays in
    range."""
    ss_phi, ss_z = [], []
    for phi_item, z_item in zip(*physics.superstrip_items()):
        _, _, z_offset, z_shift = core.superstrip_params(phi_item, z_item)
        offset = z_offset - (1 << z_shift)
        if offset < -2048:
            raise ValueError(f"Z_OFFSET {offset} out of range")
        ss_phi.append(0x0800 | (physics.PHI_SHIFT - 1) << 16)
        ss_z.append((offset & 0xFFF) | (z_shift + 1) << 12)
    return ss_phi, ss_z


def tracked_fill(ctx, knobs):
    """Physics tracks and noise as in fill, with every track's pattern in the bank. The first twins
    tracks of the crossing also get a twin pattern, which finds the same stubs as a second road, so
    duplicate removal decides whether both leave."""
    tracks = knobs.get("tracks", 1)
    low, high = tracks if isinstance(tracks, list) else (tracks, tracks)
    count = int(ctx.rng.integers(low, high + 1))
    efficiency = knobs.get("efficiency", 1.0)
    twins = knobs.get("twins", 0)
    stubs, patterns, strip_list, records = [], [], [], []
    for t in range(count):
        track_stubs, strips, set_index = ctx.track(strip_list if knobs.get("apart", True) else ())
        strip_list.append(strips)
        stubs += [s for s in track_stubs if ctx.rng.random() < efficiency]
        patterns.append(core.pattern_word(strips, set_index=set_index))
        if t < twins:
            patterns.append(core.pattern_word(strips, (1,) * spec.LAYERS, set_index))
        records.append(TrackRecord(track_stubs, set_index, t < twins))
    noise = max(0, int(round(knobs.get("occupancy", 0) * knobs.get("positions", 176))) - len(stubs))
    stubs += ctx.noise(noise, knobs.get("dropped_share", 0.2))
    draw = scenarios.Draw(stubs, patterns, note=f"{count} tracks, {noise} noise")
    draw.tracks = records
    return draw


def track_patterns(record, ss_phi, ss_z):
    """Pattern words of a track for a bank with the given superstrip items."""
    strips = []
    for stub in record.stubs:
        _, layer, phi, z = core.stub_fields(stub)
        strip = core.superstrip(phi, z, ss_phi[layer], ss_z[layer])
        if strip is None:
            raise ValueError(f"a track stub of layer {layer} is out of range for the second bank")
        strips.append(strip)
    words = [core.pattern_word(strips, set_index=record.set_index)]
    if record.twin:
        words.append(core.pattern_word(strips, (1,) * spec.LAYERS, record.set_index))
    return words


def ordered_patterns(draws, ss_phi, ss_z, swap_slot=None, hold_out=0, first=False):
    """Patterns of every drawn track for one bank, and how many are held out past PATTERN_COUNT.

    Without hold_out the patterns follow the crossings. With it, the second bank (first False)
    lists the crossings before swap_slot, then those from it on less the last hold_out tracks of
    each, then the held tracks; the first bank (first True) lists the crossings from swap_slot on
    and then those before it, so its last patterns belong to the crossings just before the swap.
    """
    def crossing_words(k, held=False):
        records = getattr(draws[k], "tracks", [])
        chosen = records[len(records) - hold_out:] if held else (
            records[:len(records) - hold_out] if hold_out and k >= swap_slot and not first else records)
        words = []
        for record in chosen:
            words += track_patterns(record, ss_phi, ss_z)
        return words

    if any(draw.patterns and not hasattr(draw, "tracks") for draw in draws):
        raise ValueError("a second bank needs the tracked fill in every crossing with tracks")
    order = list(range(len(draws)))
    if hold_out and first:
        order = order[swap_slot:] + order[:swap_slot]
    words = []
    for k in order:
        words += [w for w in crossing_words(k) if w not in words]
    held = 0
    if hold_out and not first:
        for k in range(swap_slot, len(draws)):
            extra = [w for w in crossing_words(k, held=True) if w not in words]
            words += extra
            held += len(extra)
    return words, held
