"""Default frames of crossings whose result write the testbench spoils at the top."""

from . import core, spec
from .bank import ModelError

KINDS = ("missing", "wrong_id")
# A wrong ID is taken this far behind the crossing's own unless the entry gives one, so it names a
# crossing released long before.
WRONG_ID_BEHIND = 64


class Injection:
    def __init__(self, slot, kind, t0, xid, forced):
        self.slot = slot
        self.kind = kind
        self.t0 = t0
        self.xid = xid
        self.forced = forced

    def line(self):
        if self.kind == "missing":
            return f"{self.t0} {self.xid:03x} missing"
        return f"{self.t0} {self.xid:03x} wrong_id {self.forced:03x}"


class DefaultResult:
    """Data-path result of a crossing sent as a default frame. The figures stay for the directed
    checks and crossings.txt, and the statistics are zero because a default frame adds only to
    DEFAULT."""

    def __init__(self, result):
        self._result = result
        self.stats = [0] * spec.STATISTICS

    def __getattr__(self, name):
        return getattr(self._result, name)


def apply(released, entries, latency):
    """Turn every injected crossing of released into its default frame. Returns the injections in
    slot order."""
    by_slot = {crossing.slot: crossing for crossing in released}
    ids = {crossing.xid for crossing in released}
    injections = []
    for entry in sorted(entries, key=lambda e: e["slot"]):
        slot, kind = entry["slot"], entry["kind"]
        if kind not in KINDS:
            raise ModelError(f"default injection kind {kind}")
        crossing = by_slot.get(slot)
        if crossing is None:
            raise ModelError(f"default injection in slot {slot}, which releases no frame")
        if crossing.flags >> spec.FLAG_DEFAULT & 1:
            raise ModelError(f"two default injections in slot {slot}")

        # The specification does not say whether the counters and events of the lost result still
        # count, so we only take crossings that have none.
        result = crossing.result
        if result.sbe or result.ecc or result.causes or result.lists.drop_layer or result.lists.drop_range:
            raise ModelError(f"default injection in slot {slot}, whose result has ECC marks, truncations "
                             "or dropped stubs")

        forced = None
        if kind == "wrong_id":
            forced = entry.get("xid", crossing.xid - WRONG_ID_BEHIND)
            forced = (int(forced, 0) if isinstance(forced, str) else int(forced)) % 4096
            # The specification does not say what becomes of the result with the other ID. An ID
            # behind the crossing's own that no crossing of the case carries cannot be expected by
            # any slot, so we take only such an ID and expect every other frame unchanged.
            if not 0 < (crossing.xid - forced) % 4096 < 2048 or forced in ids:
                raise ModelError(f"default injection in slot {slot} forces ID {forced:03x}, which is not "
                                 "behind the crossing's own or belongs to a crossing of the case")

        flags = 1 << spec.FLAG_DEFAULT
        slots = [0] * spec.TRACK_SLOTS
        crossing.flags = flags
        crossing.frame = [core.frame_words(lane, crossing.xid, flags, 0, 0, 0, slots) for lane in range(2)]
        crossing.track_count = 0
        crossing.result = DefaultResult(result)
        injections.append(Injection(slot, kind, crossing.cycle - latency, crossing.xid, forced))
    return injections
