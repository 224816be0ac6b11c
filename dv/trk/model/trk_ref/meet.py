"""WC counters through the traffic, for timed reads and clearing writes that meet an increment."""

from . import link, spec, timed
from .bank import ModelError
from .irq import Tail

SATURATED = 0xFFFF


def counter_address(name):
    return timed.address_of(name)


class Counters:
    """Increments of every WC counter as (cycle, amount), from the released crossings, the slots
    after the traffic and the marker errors of the stream, and the timed clears (accepted cycle, name).

    A read samples in A + 1 and returns what was counted before that cycle. A clear is performed at
    the end of A + 1, and an increment of that same cycle is kept.
    """

    def __init__(self, released, tail, stream, first_marker, clears, final_until=None):
        self.increments = {name: [] for name in timed.COUNTERS}
        if final_until is None:
            final_until = max((c.cycle for c in released), default=0)
        self.final_until = final_until
        for crossing in list(released) + list(tail):
            if isinstance(crossing, Tail):
                sbe, ecc, causes, layer, out_of_range = crossing.sbe, crossing.ecc, (), 0, 0
            else:
                result = crossing.result
                sbe, ecc, causes = result.sbe, result.ecc, result.causes
                layer, out_of_range = result.lists.drop_layer, result.lists.drop_range
            cycle = crossing.cycle
            self.add("SBE_COUNT", cycle, int(bool(sbe)))
            self.add("DBE_COUNT", cycle, int(bool(ecc)))
            self.add("DEFAULT_COUNT", cycle, crossing.flags >> spec.FLAG_DEFAULT & 1)
            for cause in causes:
                self.add(f"TRUNC_COUNT[{cause}]", cycle, 1)
            self.add("DROP_LAYER", cycle, layer)
            self.add("DROP_RANGE", cycle, out_of_range)
            marker = first_marker + spec.SLOT_CYCLES * crossing.slot
            if crossing.slot >= len(stream) or stream[crossing.slot].marker_kind != link.MARKERS["normal"]:
                self.add("MARKER_ERRORS", marker + 12, 1)
        self.clears = {name: sorted(a + 1 for a, register in clears if register == name)
                       for name in timed.COUNTERS}

    def add(self, name, cycle, amount):
        if amount:
            self.increments[name].append((cycle, amount))

    def since(self, name, sample):
        """First cycle whose increments still count at sample: the cycle of the last clear before it."""
        performed = [cycle for cycle in self.clears[name] if cycle < sample]
        return performed[-1] if performed else None

    def read(self, name, sample):
        start = self.since(name, sample)
        total = sum(amount for cycle, amount in self.increments[name]
                    if cycle < sample and (start is None or cycle >= start))
        return min(total, SATURATED)

    def final(self, name):
        """Value at the final reads: every increment up to the first cycle of the final soft reset."""
        start = self.since(name, self.final_until + 1)
        total = sum(amount for cycle, amount in self.increments[name]
                    if cycle <= self.final_until and (start is None or cycle >= start))
        return min(total, SATURATED)

    def adjust_final(self, ops):
        """The final reads of every counter that a timed write cleared."""
        addresses = {counter_address(name): name for name, cycles in self.clears.items() if cycles}
        for op in ops:
            if op.op == "R" and op.addr in addresses:
                op.data = self.final(addresses[op.addr])


def check_no_reset(case):
    if case.reset and any(a.register in timed.COUNTERS and a.fixed is None for a in case.accesses):
        raise ModelError("timed counter accesses are not modelled in a case with a reset")
