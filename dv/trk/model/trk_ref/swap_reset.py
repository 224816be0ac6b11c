"""Bank swaps that meet a soft reset, RELOCK or hardware reset in the traffic."""

from . import spec, timed
from .bank import ModelError


class ResetTimeline(timed.Timeline):
    """Timeline of a case whose traffic holds a reset and a second bank.

    A reset whose first cycle F is M + 1 of the swap slot or earlier disarms the swap and sets
    SWAP_CANCELLED. A later one ends the drain in F, so SWAP_DONE moves to F + 1. While the
    datapath is in reset an arm is refused and SWAP_CTRL.NOW swaps at once. A hardware reset
    of any length first low by M + 122 makes bank 0 active, disarms and ends every swap without
    SWAP_DONE, clears ERR_STICKY and the model window, and leaves the datapath in soft reset until the bring-up clears it. With
    several resets each one meets the bank state that the ones before it left.
    """

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        # (F, first cycle out of reset), the second None while the soft reset holds
        self.resets = []
        # Acceptance cycles of the NOW swaps
        self.now_swaps = []
        # Hardware resets already applied, and the last one's first low cycle
        self.applied = 0
        self.hard_low = None

    # Datapath reset

    def in_reset(self, cycle):
        return any(first <= cycle and (end is None or cycle < end) for first, end in self.resets)

    def relock_marker(self, end):
        """Marker cycle that locks the sequencer again, the first one from the end of the reset."""
        slot = -(-(end - self.first_marker) // spec.SLOT_CYCLES)
        return self.marker(slot)

    def locked(self, cycle):
        if cycle < self.first_marker:
            return False
        for first, end in self.resets:
            if first <= cycle and (end is None or cycle < self.relock_marker(end)):
                return False
        return True

    def start_reset(self, first):
        self.resets.append((first, None))
        for swap in self.swaps:
            if swap.disarmed_at is not None or swap.armed_at >= first or self.drain_ended(swap):
                continue
            if first <= swap.marker + 1:
                swap.disarmed_at = first - 2
                self.sticky |= spec.ERR_SWAP_CANCELLED
            elif first <= swap.marker + timed.SWAP_DONE_EVENT - 1:
                swap.drain_end = first

    def end_reset(self, end):
        first, _ = self.resets[-1]
        self.resets[-1] = (first, end)

    def catch_up(self, cycle):
        """Apply the hardware resets that start before an access accepted in cycle."""
        while self.applied < len(self.hard_resets) and self.hard_resets[self.applied][0] < cycle:
            low, _ = self.hard_resets[self.applied]
            self.applied += 1
            for swap in self.swaps:
                if self.drain_ended(swap):
                    continue
                if swap.disarmed_at is None and low <= swap.marker + timed.SWAP_DONE_EVENT:
                    # Armed swaps vanish, and a drain ends with no SWAP_DONE, whatever the length
                    swap.disarmed_at = low - 1 if low <= swap.marker + 1 else None
                    swap.drain_end = low
                    swap.cut = True
            self.hard_low = low
            self.sticky = 0
            self.window.address = 0
            self.window.staged = {}
            self.window.inject = 0
            self.window.read_back = (0, 0)
            if self.resets and self.resets[-1][1] is None:
                self.resets[-1] = (self.resets[-1][0], low)
            self.resets.append((low, None))

    # Swaps

    @staticmethod
    def drain_ended(swap):
        """A reset before this one has already ended the drain."""
        return getattr(swap, "drain_end", None) is not None

    def drain_last(self, swap):
        """Last acceptance cycle of an access that the drain refuses."""
        end = getattr(swap, "drain_end", None)
        last = swap.marker + timed.DRAIN_LAST
        # An access is judged in A + 3, and the drain ends in F
        return last if end is None else min(last, end - 3)

    def draining(self, cycle, offset=timed.SWAP_JUDGED):
        return any(s.disarmed_at is None and s.marker + offset <= cycle <= self.drain_last(s) for s in self.swaps)

    def last_hard(self, cycle):
        """First low cycle of the last hardware reset before cycle, or None."""
        lows = [low for low, _ in self.hard_resets if low < cycle]
        return lows[-1] if lows else None

    def active(self, cycle, offset):
        # Bank 1 from the setup's NOW, and bank 0 from each hardware reset on
        since = self.last_hard(cycle)
        start = 1 if since is None else 0
        after = -1 if since is None else since
        now = sum(1 for a in self.now_swaps if after < a < cycle)
        taken = [s for s in self.taken(cycle, offset) if s.armed_at > after]
        return (start + len(taken) + now) % 2

    def swap_done_events(self):
        events = []
        for swap in self.completed():
            end = getattr(swap, "drain_end", None)
            if getattr(swap, "cut", False):
                continue
            events.append(swap.marker + timed.SWAP_DONE_EVENT if end is None else end + 1)
        return events

    def tags(self):
        return [self.active(self.marker(k), 0) for k in range(self.slots)]

    def end_state(self):
        state = super().end_state()
        active = self.active(self.final_cycle, 1)
        state["active"] = active
        state["bank"] = self.bank_at(active, self.final_cycle)
        if self.hard_low is not None:
            # SWAP_STATUS names no swap slot after a hardware reset until the next swap
            done = [s for s in self.completed() if s.armed_at > self.hard_low]
            state["last_swap"] = done[-1].xid if done else 0
        return state

    # Accesses

    def write(self, access):
        a = access.accept
        self.catch_up(a)
        if access.register in timed.SETTINGS:
            # Settings are no IRQ_STATUS clears
            access.mask = 0xFFFFFFFF
            access.respond = a + timed.RESPONSE_REGISTER_BLOCK
            if access.register == "CTRL":
                self.ctrl(a, access.data)
            return
        super().write(access)

    def ctrl(self, a, data):
        soft = bool(self.resets) and self.resets[-1][1] is None
        if soft and not data & spec.CTRL_SOFT_RESET:
            self.end_reset(a + 2)
        elif not soft and data & spec.CTRL_SOFT_RESET:
            self.start_reset(a + 2)
        elif not soft and data & spec.CTRL_RELOCK:
            self.start_reset(a + 2)
            self.end_reset(a + 3)

    def arm(self, access):
        a = access.accept
        data = access.data
        arm, now = data & spec.SWAP_ARM, data & spec.SWAP_NOW
        if now and not arm and self.in_reset(a + 3):
            access.mask = 0xFFFFFFFF
            access.respond = a + timed.RESPONSE_MODEL_STORE
            self.now_swaps.append(a)
            return
        if arm and not now and not self.locked(a):
            access.mask = 0xFFFFFFFF
            self.refuse(access, timed.RESPONSE_MODEL_STORE)
            return
        if not arm or now:
            super().arm(access)
            return
        access.mask = 0xFFFFFFFF
        access.respond = a + timed.RESPONSE_MODEL_STORE
        if any(s.live(a) and a <= self.drain_last(s) for s in self.swaps):
            self.refuse(access, timed.RESPONSE_MODEL_STORE)
            return
        xid = data & 0xFFF
        judged = self.slot_of(a + 1)
        ahead = (xid - self.xid(judged)) % 4096
        if not timed.AHEAD_MIN <= ahead <= timed.AHEAD_MAX:
            self.refuse(access, timed.RESPONSE_MODEL_STORE)
            return
        slot = judged + ahead
        self.swaps.append(timed.Swap(a, xid, slot, self.marker(slot)))

    def read(self, access):
        self.catch_up(access.accept)
        super().read(access)
        after_hard = self.hard_low is not None and access.accept > self.hard_low
        if access.register == "SWAP_STATUS" and access.resp == spec.OKAY and after_hard:
            # The swap slot ID is reset with the rest of the bank state
            shown = [s for s in self.taken(access.accept, timed.SWAP_SHOWN) if s.armed_at > self.hard_low]
            access.data = access.data & 0xFFFF | (shown[-1].xid << 16 if shown else 0)
        if access.register != "STATUS" or access.resp != spec.OKAY:
            return
        # Bits 0 and 1 are sampled in A + 4
        sample = access.accept + 4
        value = access.data & ~(spec.STATUS_LOCKED | spec.STATUS_SOFT_RESET)
        value |= int(self.locked(sample - 1)) * spec.STATUS_LOCKED
        value |= int(self.in_reset(sample)) * spec.STATUS_SOFT_RESET
        access.data = value
