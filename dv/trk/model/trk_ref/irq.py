"""Interrupt status, irq_o and the statistics intervals, cycle by cycle through the traffic."""

from . import link, spec, timed

# Events of the slots after the traffic are followed this far past the first final operation
TAIL_REACH = 200


class Tail:
    """A slot after the traffic: no marker, every enabled lane missing and no stubs."""

    def __init__(self, slot, cycle, flags, sbe, ecc):
        self.slot = slot
        self.cycle = cycle
        self.flags = flags
        self.sbe = sbe
        self.ecc = ecc
        self.stats = [0] * spec.STATISTICS


def tail_slots(first_count, first_marker, settings, lock_state, view, until):
    """Slots released after the traffic up to cycle until, with the slots that lost a lane's lock."""
    enable = settings.lane_enable & 0xFFFF
    count = 0
    while first_marker + spec.SLOT_CYCLES * (first_count + count) <= until:
        count += 1
    missing = [[{spec.KIND_TIMING}] * spec.NUM_LANES for _ in range(count)]
    flags_lock, losses, _ = link.lock_states(missing, enable, settings.lock_good, settings.lock_bad, count,
                                             *lock_state)
    slots = []
    for n in range(count):
        k = first_count + n
        t0 = first_marker + spec.SLOT_CYCLES * k + settings.rx_offset + 10
        flags = 1 << spec.FLAG_MARKER
        if enable:
            flags |= 1 << spec.FLAG_LINK
        if flags_lock[n]:
            flags |= 1 << spec.FLAG_LOCK
        if view.ecc:
            flags |= 1 << spec.FLAG_ECC
        slots.append(Tail(k, t0 + settings.latency, flags, view.sbe, view.ecc))
    return slots, losses


def crossing_stats(crossing):
    if isinstance(crossing, Tail):
        return crossing.stats
    stats = list(crossing.result.stats) + [0] * (spec.STATISTICS - len(crossing.result.stats))
    stats[spec.STAT_TRACKS] += crossing.track_count
    stats[spec.STAT_TRUNC] += int(bool(crossing.flags >> spec.FLAG_TRUNC & 1))
    stats[spec.STAT_DEFAULT] += int(bool(crossing.flags >> spec.FLAG_DEFAULT & 1))
    return stats


class Intervals:
    """Statistics intervals: every end as (cycle, snapshot), given STAT_INTERVAL from setup and the
    timed writes (accepted cycle, value). A write accepted in A starts a new interval with the
    crossings released from A + 2, and the crossing released in A + 1 still counts in the old one.
    A value of None is a soft reset that begins in A + 2."""

    def __init__(self, crossings, interval, writes, cleared=()):
        self.ends = []
        # A hardware reset in a cycle of cleared drops every earlier end from STAT_STATUS and the snapshots
        self.cleared = sorted(cleared)
        writes = sorted(writes, key=lambda write: write[0])
        live = [0] * spec.STATISTICS
        counted = 0
        n = interval & 0xFFFFFF
        for crossing in sorted(crossings, key=lambda c: c.cycle):
            while writes and writes[0][0] + 2 <= crossing.cycle:
                _, value = writes.pop(0)
                # A soft reset restarts the interval and keeps N
                if value is not None:
                    n = value & 0xFFFFFF
                live = [0] * spec.STATISTICS
                counted = 0
            if not n:
                continue
            live = [a + b for a, b in zip(live, crossing_stats(crossing))]
            counted += 1
            if counted == n:
                self.ends.append((crossing.cycle, [v & 0xFFFFFFFF for v in live]))
                live = [0] * spec.STATISTICS
                counted = 0

    def read(self, sample):
        """STAT_STATUS and the snapshots as sampled at the end of cycle sample."""
        last = max((low for low in self.cleared if low < sample), default=None)
        done = [snapshot for cycle, snapshot in self.ends if cycle < sample and (last is None or cycle > last)]
        return len(done) & 0xFFFF, done[-1] if done else [0] * spec.STATISTICS

    def boundary(self, cycle):
        return any(abs(cycle - end) <= 1 for end, _ in self.ends)


class Interrupts:
    """IRQ_STATUS and IRQ_ENABLE in every traffic cycle from 0 to until. events holds (cycle, source),
    clears and enables hold (accepted cycle, data) of timed writes."""

    def __init__(self, events, enable, clears, enables, until, resets=()):
        self.until = until
        # rst_ni low clears both registers from the second cycle of the reset on
        held = set()
        for low, length in resets:
            held.update(range(low, low + length))
        raised = {}
        for cycle, source in events:
            raised[cycle] = raised.get(cycle, 0) | 1 << source
        cleared = {}
        for accept, data in clears:
            cleared[accept + 1] = cleared.get(accept + 1, 0) | data
        enabled = {accept + 1: data for accept, data in enables}
        self.status = []
        self.enable = []
        status = 0
        for cycle in range(until + 1):
            self.status.append(status)
            self.enable.append(enable)
            # A write performed in this cycle meets an event of the same cycle, and the event wins
            status = (status & ~cleared.get(cycle, 0) | raised.get(cycle, 0)) & 0xFFFFFFFF
            enable = enabled.get(cycle, enable) & 0xFFFFFFFF
            if cycle in held:
                status = enable = 0
        self.late = 0
        for cycle, source in events:
            if cycle >= until:
                self.late |= 1 << source

    def level(self, cycle):
        return int(bool(self.status[cycle] & self.enable[cycle]))

    def changes(self):
        """(cycle, level, status, enable) wherever irq_o changes, starting with cycle 0."""
        lines = []
        for cycle in range(self.until):
            level = self.level(cycle)
            if not lines or lines[-1][1] != level:
                lines.append((cycle, level, self.status[cycle], self.enable[cycle]))
        return lines

    def final(self):
        """IRQ_STATUS after the traffic and the mask of the bits known then: a bit that is clear at
        until but has an event later is left out."""
        status = self.status[self.until]
        return status, 0xFFFFFFFF & ~(self.late & ~status)


def events(released, tail, losses, tail_losses, stream, first_marker, settings, lock_markers=None):
    found = [(marker + 1, spec.IRQ_SEQ_LOCKED) for marker in lock_markers or [first_marker]]
    slot_count = len(stream)
    for crossing in list(released) + list(tail):
        if isinstance(crossing, Tail):
            sbe, ecc = crossing.sbe, crossing.ecc
        else:
            sbe, ecc = crossing.result.sbe, crossing.result.ecc
        for flag, source in ((spec.FLAG_LINK, spec.IRQ_LINK_ERROR), (spec.FLAG_TRUNC, spec.IRQ_TRUNC),
                             (spec.FLAG_DEFAULT, spec.IRQ_DEFAULT)):
            if crossing.flags >> flag & 1:
                found.append((crossing.cycle, source))
        if sbe:
            found.append((crossing.cycle, spec.IRQ_ECC_SBE))
        if ecc:
            found.append((crossing.cycle, spec.IRQ_ECC_DBE))
        marker = first_marker + spec.SLOT_CYCLES * crossing.slot
        if crossing.slot < slot_count:
            lost = losses[crossing.slot]
            marker_error = stream[crossing.slot].marker_kind != link.MARKERS["normal"]
        else:
            lost = tail_losses[crossing.slot - slot_count]
            marker_error = True
        if lost:
            found.append((marker + settings.rx_offset + 13, spec.IRQ_LOCK_LOST))
        if marker_error:
            found.append((marker + 12, spec.IRQ_MARKER_ERROR))
    return found


def host_events(timeline):
    """SWAP_DONE of every swap taken in the traffic and REFUSED of every refused timed access."""
    found = [(cycle, spec.IRQ_SWAP_DONE) for cycle in timeline.swap_done_events()]
    found += [(cycle, spec.IRQ_REFUSED) for cycle in timeline.refusals]
    return found
