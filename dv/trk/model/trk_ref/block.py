"""Block-level run of a case: crossings, frames, counters, statistics and interrupt sources."""

from . import core, datapath, link, spec
from .bank import ModelError


class Settings:
    def __init__(self, rx_offset=8, latency=80, lane_enable=0xFFFF, lock_good=4, lock_bad=2,
                 error_mask=spec.ERROR_MASK_RESET, stat_interval=0, bank_tag=1):
        if not spec.RX_MIN <= rx_offset <= spec.RX_MAX:
            raise ValueError(f"RX_OFFSET {rx_offset}")
        if not spec.L_MIN <= latency <= spec.L_MAX:
            raise ValueError(f"LATENCY {latency}")
        self.rx_offset = rx_offset
        self.latency = latency
        self.lane_enable = lane_enable
        self.lock_good = lock_good
        self.lock_bad = lock_bad
        self.error_mask = error_mask
        self.stat_interval = stat_interval
        self.bank_tag = bank_tag


class Released:
    """One crossing as released: its frame fields and its data-path result."""

    def __init__(self, slot, xid, cycle, flags, result, frame, track_count):
        self.slot = slot
        self.xid = xid
        self.cycle = cycle
        self.flags = flags
        self.result = result
        self.frame = frame
        self.track_count = track_count


def run(stream, bank, settings, first_marker, crossing_banks=None, final_bank=None):
    """Every slot of the stream released in order. Returns (released crossings, summary dict).

    crossing_banks gives (Bank, bank tag) per slot when a swap moves crossings to the other bank,
    and final_bank the bank active after the traffic. Both default to bank with settings.bank_tag.
    """
    if stream[0].marker_kind != link.MARKERS["normal"]:
        raise ModelError("the marker that locks the sequencer must be a normal one")
    kinds, words = link.receive(stream, settings.rx_offset)
    enable = settings.lane_enable & 0xFFFF
    slots = len(stream)
    lock_flags, losses, lock_state = link.lock_states(kinds, enable, settings.lock_good,
                                                      settings.lock_bad, slots)
    if crossing_banks is None:
        crossing_banks = [(bank, settings.bank_tag)] * slots
    final_view = (final_bank or bank).view()
    views = [final_view]
    released = []
    lane_counts = {}
    for k, record in enumerate(stream):
        xid = record.true_xid
        flags = 0
        for lane in range(spec.NUM_LANES):
            if enable >> lane & 1 and kinds[k][lane]:
                flags |= 1 << spec.FLAG_LINK
                for kind in kinds[k][lane]:
                    lane_counts[(lane, kind)] = lane_counts.get((lane, kind), 0) + 1
        if lock_flags[k]:
            flags |= 1 << spec.FLAG_LOCK
        if record.marker_kind != link.MARKERS["normal"]:
            flags |= 1 << spec.FLAG_MARKER
        view = crossing_banks[k][0].view()
        if view not in views:
            views.append(view)
        result = datapath.process(datapath.stub_order(words[k], enable), view)
        if result.ecc:
            flags |= 1 << spec.FLAG_ECC
        if result.causes:
            flags |= 1 << spec.FLAG_TRUNC
        empty = flags & settings.error_mask
        tracks = [] if empty else result.tracks
        slot_bits = [core.track_bits(t) for t in tracks] + [0] * (spec.TRACK_SLOTS - len(tracks))
        tag = crossing_banks[k][1]
        frame = [core.frame_words(lane, xid, flags, len(tracks), view.generation, tag, slot_bits)
                 for lane in range(2)]
        t0 = first_marker + spec.SLOT_CYCLES * k + settings.rx_offset + 10
        released.append(Released(k, xid, t0 + settings.latency, flags, result, frame, len(tracks)))

    summary = summarize(released, views, settings, lane_counts, losses, lock_state)
    return released, summary


def summarize(released, views, settings, lane_counts, losses, lock_state):
    """Counters, statistics and interrupt status as read after the run.

    The sequencer runs on after the last marker of the traffic, so every later slot is released with
    MARKER and LINK and, after LOCK_CFG.BAD of them, with its lanes unlocked. Those slots carry no
    stubs, so they add nothing to the truncation and drop counters, but they do raise LINK_ERROR,
    MARKER_ERROR and LOCK_LOST and count in the next statistics interval.
    """
    enable = settings.lane_enable & 0xFFFF
    trunc = [0] * 6
    counts = {"sbe": 0, "dbe": 0, "drop_layer": 0, "drop_range": 0}
    stats = [0] * spec.STATISTICS
    irq = 1 << spec.IRQ_SEQ_LOCKED
    for crossing in released:
        result = crossing.result
        for cause in result.causes:
            trunc[cause] += 1
        counts["sbe"] += int(result.sbe)
        counts["dbe"] += int(result.ecc)
        counts["drop_layer"] += result.lists.drop_layer
        counts["drop_range"] += result.lists.drop_range
        for i, value in enumerate(result.stats):
            stats[i] += value
        stats[spec.STAT_TRACKS] += crossing.track_count
        stats[spec.STAT_TRUNC] += int(bool(crossing.flags >> spec.FLAG_TRUNC & 1))
        for flag, source in ((spec.FLAG_LINK, spec.IRQ_LINK_ERROR), (spec.FLAG_MARKER, spec.IRQ_MARKER_ERROR),
                             (spec.FLAG_TRUNC, spec.IRQ_TRUNC)):
            if crossing.flags >> flag & 1:
                irq |= 1 << source
        if result.sbe:
            irq |= 1 << spec.IRQ_ECC_SBE
        if result.ecc:
            irq |= 1 << spec.IRQ_ECC_DBE
    if any(losses):
        irq |= 1 << spec.IRQ_LOCK_LOST

    # Slots after the traffic
    irq |= 1 << spec.IRQ_MARKER_ERROR
    if enable:
        irq |= 1 << spec.IRQ_LINK_ERROR
    tail = 12
    missing = [[{spec.KIND_TIMING}] * spec.NUM_LANES for _ in range(tail)]
    _, tail_losses, _ = link.lock_states(missing, enable, settings.lock_good, settings.lock_bad, tail,
                                         *lock_state)
    if any(tail_losses):
        lost_in = tail_losses.index(True)
        # LOCK_LOST is raised in T0 + 3 of that slot, which must come before the final operations
        if spec.SLOT_CYCLES * (lost_in + 1) + 3 > settings.latency + 64:
            raise ModelError("LOCK_CFG.BAD is too large for the lanes to lose their lock before the "
                             "final operations")
        irq |= 1 << spec.IRQ_LOCK_LOST

    interval = settings.stat_interval & 0xFFFFFF
    snapshot = None
    intervals = 0
    if interval and interval != len(released):
        # Intervals also end in the slots after the traffic, so only the timed reads know them
        intervals = None
        irq |= 1 << spec.IRQ_STAT_DONE
    elif interval:
        if interval < 24:
            raise ModelError("a statistics interval under 24 crossings could end again in the slots "
                             "after the traffic")
        snapshot = stats
        intervals = 1
        irq |= 1 << spec.IRQ_STAT_DONE

    # views[0] is the bank active after the traffic, which the slots after it read
    return {"trunc": trunc, "counts": counts, "stats": snapshot, "intervals": intervals, "irq": irq,
            "lane_counts": lane_counts, "generation": views[0].generation, "losses": losses,
            "lock_state": lock_state, "final_view": views[0],
            "bank_flags": (any(v.sbe for v in views), any(v.ecc for v in views))}
