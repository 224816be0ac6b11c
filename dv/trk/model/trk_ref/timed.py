"""Host accesses at fixed traffic cycles: bank swaps, the model window and what each access returns.

Every rule is counted from the acceptance cycle A of an access and the marker cycle M of the swap
slot, as the bank swap and AXI4-Lite tables give it, with the track trigger's drain of 11 slots.
"""

from . import spec
from .bank import Bank, ModelError

# Register block registers answer in A + 2, model store registers and refusals in A + 5
RESPONSE_REGISTER_BLOCK = 2
RESPONSE_MODEL_STORE = 5
RESPONSE_MODEL_WRITE = 10
RESPONSE_MODEL_READ = 12
# The statistics registers are the register block's and answer in A + 2
RESPONSE_STATISTICS = 2

# Swap and drain bounds, in acceptance cycles relative to M
DISARM_LAST = -3
SWAP_JUDGED = -2
SWAP_SHOWN = -1
GENERATION_SHOWN = 2
DRAIN_LAST = 118
SWAP_DONE_EVENT = 122

# A MODEL_DATA write that meets a hardware reset keeps its item when rst_ni first goes low in
# A + 4 or later for a scalar item, and A + 6 or later for a pattern or a column
CUT_KEPT_SCALAR = 4
CUT_KEPT_OTHER = 6

AHEAD_MIN = 4
AHEAD_MAX = 2047

# The settings are written in the bring-up after a hardware reset
SETTINGS = {"CTRL", "RX_OFFSET", "LATENCY", "LOCK_CFG", "LANE_ENABLE", "ERROR_MASK"}
REGISTER_BLOCK = {"ERR_STICKY", "IRQ_STATUS", "IRQ_ENABLE"} | SETTINGS
WDATA_EXT = {f"MODEL_WDATA_EXT[{i}]" for i in range(4)}
MODEL_STORE = {"MODEL_ADDR", "MODEL_WDATA_HI", "SWAP_STATUS", "GEN_ACTIVE"} | WDATA_EXT
STATISTICS = {"STAT_INTERVAL", "STAT_STATUS"} | {f"STAT[{i}]" for i in range(spec.STATISTICS)}
# Read only with a value that the case knows, such as a reset value
FIXED_ONLY = SETTINGS - {"RX_OFFSET", "LATENCY"} | {"LANE_LOCKED"}
# Codeword of the last MODEL_DATA read
READ_BACK = {"MODEL_RDATA_HI", "MODEL_RCHECK"} | {f"MODEL_RDATA_EXT[{i}]" for i in range(4)}
READABLE = REGISTER_BLOCK | MODEL_STORE | STATISTICS | FIXED_ONLY | READ_BACK | {"STATUS", "MODEL_DATA"}
WRITABLE = {"ERR_STICKY", "IRQ_STATUS", "IRQ_ENABLE", "STAT_INTERVAL", "MODEL_ADDR", "MODEL_WDATA_HI",
            "MODEL_DATA", "SWAP_CTRL"} | SETTINGS | WDATA_EXT
# Reads whose value is known only once the crossings have run
AFTER_RUN = {"IRQ_STATUS", "STAT_STATUS"} | {f"STAT[{i}]" for i in range(spec.STATISTICS)}

# WC counters, and the path-length registers that are written in soft reset alone
COUNTERS = {"SBE_COUNT", "DBE_COUNT", "DEFAULT_COUNT", "MARKER_ERRORS", "DROP_LAYER", "DROP_RANGE"} | \
    {f"TRUNC_COUNT[{c}]" for c in range(6)}
PATH_LENGTH = {"RX_OFFSET": (0x3F, spec.RX_MIN, spec.RX_MAX), "LATENCY": (0xFF, spec.L_MIN, spec.L_MAX)}
READABLE |= COUNTERS
WRITABLE |= COUNTERS
AFTER_RUN |= COUNTERS


def address_of(register):
    if register.startswith("STAT["):
        return spec.STAT(int(register[5:-1]))
    if register.startswith("TRUNC_COUNT["):
        return spec.TRUNC_COUNT(int(register[12:-1]))
    if register.startswith("MODEL_WDATA_EXT["):
        return spec.MODEL_WDATA_EXT(int(register[16:-1]))
    if register.startswith("MODEL_RDATA_EXT["):
        return spec.MODEL_RDATA_EXT(int(register[16:-1]))
    return getattr(spec, register)


class Access:
    """One timed access. kind is 'W' or 'R'; the model fills in the rest."""

    def __init__(self, cycle, kind, register, data=0, mask=None, note="", expect=None):
        self.cycle = cycle
        self.kind = kind
        self.register = register
        self.address = address_of(register)
        self.data = data
        self.mask = mask
        self.note = note
        # "okay" or "refused" when the case names the outcome it is written for
        self.expect = expect
        self.accept = None
        self.respond = None
        self.resp = spec.OKAY
        # The response cycle is only bounded by respond
        self.respond_any = False
        # A NOW swap in soft reset, as the bring-up after a hardware reset has it
        self.in_soft_reset = False
        # The value a read must return when the case knows it without the model
        self.fixed = None
        # A model store access whose response a hardware reset cuts off
        self.cut = False

    def line(self):
        respond = f"<={self.respond}" if self.respond_any else f"{self.respond}"
        if self.cut:
            respond = "-"
        head = f"{self.cycle} {self.accept} {respond}"
        if self.kind == "W":
            return f"{head} W {self.address:04x} {self.data:08x} {self.resp:x}"
        return f"{head} R {self.address:04x} {self.data & self.mask:08x} {self.mask:08x} {self.resp:x}"


class Swap:
    def __init__(self, armed_at, xid, slot, marker):
        self.armed_at = armed_at
        self.xid = xid
        self.slot = slot
        self.marker = marker
        self.disarmed_at = None

    def live(self, cycle):
        """Armed before cycle and not disarmed by then."""
        return self.armed_at < cycle and (self.disarmed_at is None or self.disarmed_at >= cycle)


class Window:
    """MODEL_ADDR, the staged write data and the inject masks, followed through the host operations."""

    def __init__(self):
        self.address = 0
        self.staged = {}
        self.inject = 0
        self.read_back = (0, 0)

    def follow(self, ops):
        for op in ops:
            if op.op != "W":
                continue
            if op.addr == spec.MODEL_ADDR:
                self.address = op.data & 0xFFFF
            elif op.addr == spec.MODEL_DATA:
                self.address = (self.address + 1) & 0xFFFF
                self.inject = 0
            elif op.addr in (spec.MODEL_INJECT_LO, spec.MODEL_INJECT_HI, spec.MODEL_INJECT_CHECK) or \
                    op.addr in [spec.MODEL_INJECT_EXT(i) for i in range(4)]:
                self.inject |= op.data
            else:
                self.staged[op.addr] = op.data

    def read_register(self, register):
        data, check = self.read_back
        if register == "MODEL_RCHECK":
            return check
        if register == "MODEL_RDATA_HI":
            return data >> 32 & 0xFFFFFFFF
        return data >> (64 + 32 * int(register[16:-1])) & 0xFFFFFFFF

    def value(self, data):
        value = data
        for register, shift in [(spec.MODEL_WDATA_HI, 32)] + [(spec.MODEL_WDATA_EXT(i), 64 + 32 * i)
                                                              for i in range(4)]:
            value |= self.staged.get(register, 0) << shift
        return value


class Timeline:
    """Bank state of a run with timed accesses.

    first_marker: traffic cycle of the marker that locks the sequencer; xid0: its crossing ID;
    slots: crossings in the traffic; final_cycle: traffic cycle of the first final operation;
    window: the Window after setup; banks: the Bank in bank 0 and in bank 1, or None to find the
    crossing tags alone. Bank 1 is active when the traffic starts.
    """

    def __init__(self, first_marker, xid0, slots, final_cycle, window, banks=None):
        self.first_marker = first_marker
        self.xid0 = xid0
        self.slots = slots
        self.final_cycle = final_cycle
        self.window = window
        # Versions of each bank: (first access cycle after the write, Bank)
        self.versions = [[(-1, bank)] for bank in (banks or [None, None])]
        self.swaps = []
        self.sticky = 0
        self.irq_clears = []
        self.irq_enables = []
        self.stat_writes = []
        self.refusals = []
        # Setup values of IRQ_ENABLE and STAT_INTERVAL
        self.initial_enable = spec.IRQ_ALL
        self.initial_interval = 0
        # Hardware resets as (first low cycle, cycles low), and those that have cleared the window
        self.hard_resets = []
        self.window_resets = set()
        # Clearing writes of WC counters as (accepted cycle, name), CTRL writes as (accepted cycle, data)
        self.counter_clears = []
        self.ctrl_writes = []
        self.initial_path = {"RX_OFFSET": 8, "LATENCY": 80}
        self.path_writes = []
        # Added to the crossing IDs of a slot, from the relock of a reset with xid_jump on
        self.jump = lambda slot: 0

    # Slots

    def marker(self, slot):
        return self.first_marker + spec.SLOT_CYCLES * slot

    def slot_of(self, cycle):
        return (cycle - self.first_marker) // spec.SLOT_CYCLES

    def xid(self, slot):
        return (self.xid0 + slot + self.jump(slot)) % 4096

    # Swaps as seen from an access accepted in cycle A

    def taken(self, cycle, offset):
        """Swaps not disarmed whose M + offset is at or before cycle."""
        return [s for s in self.swaps if s.disarmed_at is None and s.marker + offset <= cycle]

    def active(self, cycle, offset):
        return (1 + len(self.taken(cycle, offset))) % 2

    def pending(self, cycle):
        """The armed swap whose slot has not started for an access judged from cycle."""
        for swap in self.swaps:
            if swap.live(cycle) and cycle < swap.marker + SWAP_JUDGED:
                return swap
        return None

    def draining(self, cycle, offset=SWAP_JUDGED):
        return any(s.disarmed_at is None and s.marker + offset <= cycle <= s.marker + DRAIN_LAST
                   for s in self.swaps)

    def bank_at(self, index, cycle):
        """Contents of a bank as written by accesses accepted before cycle."""
        contents = None
        for start, bank in self.versions[index]:
            if start <= cycle:
                contents = bank
        return contents

    # Accesses

    def run(self, accesses):
        previous = None
        for access in sorted(accesses, key=lambda a: a.cycle):
            if access.cycle < 0:
                raise ModelError(f"{access.note}: traffic cycle {access.cycle}")
            if previous is not None and access.cycle <= previous.respond:
                raise ModelError(f"{access.note}: presented in {access.cycle}, but the access before it "
                                 f"is answered in {previous.respond}")
            access.accept = access.cycle
            for low, length in self.hard_resets:
                if low <= access.cycle < low + length:
                    raise ModelError(f"{access.note}: presented while rst_ni is low")
                # READY stays low in the first cycle after rst_ni rises
                if access.cycle == low + length:
                    access.accept = access.cycle + 1
            self.clear_window(access.accept)
            if access.kind == "W":
                self.write(access)
            else:
                self.read(access)
            if not access.cut:
                self.cut_read(access)
            # A model store response in the first low cycle is still presented
            last = access.respond - 1 if self.model_store(access) else access.respond
            if not access.cut and any(access.cycle < low <= last for low, _ in self.hard_resets):
                raise ModelError(f"{access.note}: still open when rst_ni falls")
            if access.respond >= self.final_cycle:
                raise ModelError(f"{access.note}: answered in {access.respond}, after the final operations "
                                 f"start in {self.final_cycle}")
            previous = access
        self.check_swaps()

    def clear_window(self, cycle):
        """The window registers take their reset values at every hardware reset before cycle."""
        for low, _ in self.hard_resets:
            if low < cycle and low not in self.window_resets:
                self.window_resets.add(low)
                self.window = Window()

    def model_store(self, access):
        """Answered by the model store, in A + 5 or, for a MODEL_DATA read, in A + 12."""
        if access.register == "MODEL_DATA":
            return True
        return not access.respond_any and access.respond - access.accept == RESPONSE_MODEL_STORE

    def cut_read(self, access):
        """A model store read is dropped by a reset that first goes low before its response rises,
        and the window registers then take their reset values."""
        if access.kind != "R" or not self.model_store(access):
            return
        low = next((low for low, _ in self.hard_resets if access.accept < low < access.respond), None)
        if low is None:
            return
        if access.resp != spec.OKAY:
            raise ModelError(f"{access.note}: a refused read that meets a hardware reset is not modelled")
        access.cut = True
        access.respond = low
        self.window = Window()
        self.window_resets.add(low)

    def refuse(self, access, response):
        access.resp = spec.SLVERR
        access.respond = access.accept + response
        self.sticky |= spec.ERR_REFUSED
        # The REFUSED event is in the cycle before the response
        self.refusals.append(access.respond - 1)

    def write(self, access):
        a = access.accept
        name = access.register
        if name not in WRITABLE:
            raise ModelError(f"{access.note}: timed write of {name} is not modelled")
        access.mask = 0xFFFFFFFF
        if name in COUNTERS:
            access.respond = a + RESPONSE_REGISTER_BLOCK
            self.counter_clears.append((a, name))
            return
        if name in PATH_LENGTH:
            self.path_write(access)
            return
        if name in REGISTER_BLOCK:
            access.respond = a + RESPONSE_REGISTER_BLOCK
            if name == "ERR_STICKY":
                self.sticky &= ~access.data
            elif name == "IRQ_ENABLE":
                self.irq_enables.append((a, access.data))
            elif name == "IRQ_STATUS":
                self.irq_clears.append((a, access.data))
            elif name == "CTRL":
                self.ctrl_writes.append((a, access.data))
            return
        if name == "STAT_INTERVAL":
            access.respond = a + RESPONSE_STATISTICS
            access.respond_any = False
            self.stat_writes.append((a, access.data))
            return
        if name == "SWAP_CTRL":
            self.arm(access)
            return
        if name == "MODEL_DATA":
            self.model_write(access)
            return
        access.respond = a + RESPONSE_MODEL_STORE
        if name == "MODEL_ADDR":
            self.window.address = access.data & 0xFFFF
        else:
            self.window.staged[access.address] = access.data

    def soft_reset_held(self, cycle):
        """CTRL.SOFT_RESET as held in cycle: 0 while the traffic runs, 1 from the second cycle of a
        hardware reset, and a CTRL write accepted in A sets it from A + 2."""
        changes = [(low + 1, True) for low, _ in self.hard_resets]
        changes += [(a + 2, bool(data & spec.CTRL_SOFT_RESET)) for a, data in self.ctrl_writes]
        held = False
        for start, value in sorted(changes, key=lambda change: change[0]):
            if start <= cycle:
                held = value
        return held

    def path_write(self, access):
        """Judged in A + 1 against SOFT_RESET as it holds then and the field alone against its range."""
        a = access.accept
        access.respond = a + RESPONSE_REGISTER_BLOCK
        field, low, high = PATH_LENGTH[access.register]
        value = access.data & field
        if not (self.soft_reset_held(a + 1) or access.in_soft_reset) or not low <= value <= high:
            self.refuse(access, RESPONSE_REGISTER_BLOCK)
            return
        self.path_writes.append((a, access.register, value))

    def path_value(self, name, sample):
        value = self.initial_path[name]
        for a, register, data in self.path_writes:
            if register == name and a + 1 < sample:
                value = data
        return value

    def arm(self, access):
        a = access.accept
        data = access.data
        access.respond = a + RESPONSE_MODEL_STORE
        arm, now = data & spec.SWAP_ARM, data & spec.SWAP_NOW
        if now and not arm and access.in_soft_reset:
            return
        if now:
            # The datapath runs through the traffic, so NOW is refused, and so is ARM with NOW
            self.refuse(access, RESPONSE_MODEL_STORE)
            return
        if not arm:
            return
        xid = data & 0xFFF
        # Locked in A itself, which counts the locking marker's cycle
        if a < self.first_marker:
            self.refuse(access, RESPONSE_MODEL_STORE)
            return
        if any(s.live(a) and a <= s.marker + DRAIN_LAST for s in self.swaps):
            self.refuse(access, RESPONSE_MODEL_STORE)
            return
        judged = self.slot_of(a + 1)
        ahead = (xid - self.xid(judged)) % 4096
        if not AHEAD_MIN <= ahead <= AHEAD_MAX:
            self.refuse(access, RESPONSE_MODEL_STORE)
            return
        slot = judged + ahead
        self.swaps.append(Swap(a, xid, slot, self.marker(slot)))

    def model_write(self, access):
        a = access.accept
        pending = self.pending(a)
        if pending is not None and a <= pending.marker + DISARM_LAST:
            pending.disarmed_at = a
            self.sticky |= spec.ERR_SHADOW_WRITE
            self.refuse(access, RESPONSE_MODEL_STORE)
            return
        if self.draining(a):
            self.sticky |= spec.ERR_SHADOW_WRITE
            self.refuse(access, RESPONSE_MODEL_STORE)
            return
        address = self.window.address
        kind = spec.item_kind(address)
        if kind is None:
            self.refuse(access, RESPONSE_MODEL_STORE)
            return
        if self.window.inject:
            raise ModelError(f"{access.note}: a timed write with an inject mask is not modelled")
        access.respond = a + RESPONSE_MODEL_WRITE
        shadow = 1 - self.active(a, SWAP_JUDGED)
        current = self.bank_at(shadow, a)
        value = self.window.value(access.data) & spec.item_mask(address)
        low = next((low for low, _ in self.hard_resets if a < low < access.respond), None)
        if low is not None:
            # rst_ni falls before the response, so the write is answered never, the window registers
            # take their reset values, and the item is kept only when the reset comes late enough
            access.cut = True
            access.respond = low
            self.window = Window()
            keep = CUT_KEPT_SCALAR if kind == "scalar" else CUT_KEPT_OTHER
            if low < a + keep:
                return
            current = current or Bank()
        elif current is None and self.hard_resets:
            # The bank that a hardware reset case never loads holds the items written in the traffic
            current = Bank()
        if current is not None:
            items = dict(current.items)
            items[address] = value
            replaced = {address}
            if isinstance(kind, tuple) and kind[1] == 0:
                # Target 0 writes both fitters, so neither keeps a copy of its own
                replaced |= {spec.const_address(t, *kind[2:]) for t in (1, 2)}
                for own in replaced - {address}:
                    items.pop(own, None)
            inject = {k: v for k, v in current.inject.items() if k not in replaced}
            self.versions[shadow].append((a + 1, Bank(items, inject)))
        if not access.cut:
            self.window.address = (address + 1) & 0xFFFF

    def read(self, access):
        a = access.accept
        name = access.register
        if name not in READABLE:
            raise ModelError(f"{access.note}: timed read of {name} is not modelled")
        mask = 0xFFFFFFFF
        value = 0
        if access.fixed is not None:
            value = access.fixed
            if name in STATISTICS:
                access.respond = a + RESPONSE_STATISTICS
                access.respond_any = False
            elif name in REGISTER_BLOCK or name in COUNTERS or name in FIXED_ONLY:
                access.respond = a + RESPONSE_REGISTER_BLOCK
            else:
                access.respond = a + RESPONSE_MODEL_STORE
        elif name in FIXED_ONLY:
            raise ModelError(f"{access.note}: a timed read of {name} needs a known value")
        elif name == "ERR_STICKY":
            access.respond = a + RESPONSE_REGISTER_BLOCK
            value = self.sticky
        elif name == "IRQ_STATUS":
            # Filled in once the crossings have run
            access.respond = a + RESPONSE_REGISTER_BLOCK
        elif name == "IRQ_ENABLE":
            access.respond = a + RESPONSE_REGISTER_BLOCK
            value = self.enable_at(a + 1)
        elif name in COUNTERS:
            # Filled in once the crossings have run
            access.respond = a + RESPONSE_REGISTER_BLOCK
        elif name in PATH_LENGTH:
            access.respond = a + RESPONSE_REGISTER_BLOCK
            value = self.path_value(name, a + 1)
        elif name in STATISTICS:
            access.respond = a + RESPONSE_STATISTICS
            access.respond_any = False
            if name == "STAT_INTERVAL":
                value = self.interval_at(a + 1)
        elif name == "STATUS":
            access.respond = a + RESPONSE_MODEL_STORE
            # Bits 0 and 1 are sampled in A + 4, the swap bits in A + 3
            value = (int(a + 4 >= self.first_marker + 1) * spec.STATUS_LOCKED
                     | int(self.armed_shown(a)) * spec.STATUS_ARMED
                     | int(self.draining(a, SWAP_SHOWN)) * spec.STATUS_DRAINING
                     | self.active(a, SWAP_SHOWN) * spec.STATUS_BANK)
        elif name == "SWAP_STATUS":
            access.respond = a + RESPONSE_MODEL_STORE
            shown = self.taken(a, SWAP_SHOWN)
            value = (int(self.armed_shown(a)) | int(self.draining(a, SWAP_SHOWN)) << 1
                     | self.active(a, SWAP_SHOWN) << 2 | (shown[-1].xid << 16 if shown else 0))
        elif name == "GEN_ACTIVE":
            access.respond = a + RESPONSE_MODEL_STORE
            bank = self.bank_at(self.active(a, GENERATION_SHOWN), a)
            value = bank.decoded(spec.GENERATION)[0] & 0xFFFF if bank is not None else 0
        elif name == "MODEL_ADDR":
            access.respond = a + RESPONSE_MODEL_STORE
            value = self.window.address
        elif name == "MODEL_DATA":
            value = self.model_read(access)
        elif name in READ_BACK:
            access.respond = a + RESPONSE_MODEL_STORE
            value = self.window.read_register(name)
        else:
            access.respond = a + RESPONSE_MODEL_STORE
            value = self.window.staged.get(access.address, 0)
        if access.resp == spec.SLVERR:
            value, mask = 0, 0xFFFFFFFF
        if access.mask is not None:
            mask &= access.mask
        access.data = value
        access.mask = mask

    def armed_shown(self, cycle):
        return any(s.live(cycle) and cycle < s.marker + SWAP_SHOWN for s in self.swaps)

    def model_read(self, access):
        a = access.accept
        if self.draining(a):
            self.refuse(access, RESPONSE_MODEL_STORE)
            return 0
        address = self.window.address
        if spec.item_kind(address) is None:
            self.refuse(access, RESPONSE_MODEL_STORE)
            return 0
        access.respond = a + RESPONSE_MODEL_READ
        self.window.address = (address + 1) & 0xFFFF
        bank = self.bank_at(1 - self.active(a, SWAP_JUDGED), a)
        if bank is None:
            return 0
        self.window.read_back = bank.readback(address)
        return self.window.read_back[0] & 0xFFFFFFFF

    def enable_at(self, sample):
        """IRQ_ENABLE as sampled at the end of cycle sample, a write being performed at the end of A + 1."""
        value = self.initial_enable
        for a, data in self.irq_enables:
            if a + 1 < sample:
                value = data
        return value

    def interval_at(self, sample):
        value = self.initial_interval
        for a, data in self.stat_writes:
            if a + 1 < sample:
                value = data & 0xFFFFFF
        return value

    # Outcome

    def check_swaps(self):
        for swap in self.swaps:
            if swap.disarmed_at is not None:
                continue
            if swap.slot < self.slots and swap.marker + SWAP_DONE_EVENT >= self.final_cycle:
                raise ModelError(f"swap slot {swap.slot}: SWAP_DONE after the final operations start")
            if swap.slot >= self.slots and swap.marker < self.final_cycle + 40:
                raise ModelError(f"swap slot {swap.slot} comes after the traffic but before the final "
                                 "soft reset can cancel it")

    def completed(self):
        """Swaps that take place within the traffic."""
        return [s for s in self.swaps if s.disarmed_at is None and s.slot < self.slots]

    def swap_done_events(self):
        """SWAP_DONE event cycle of every swap that takes place within the traffic."""
        return [s.marker + SWAP_DONE_EVENT for s in self.completed()]

    def cancelled(self):
        """A swap still armed when the final soft reset begins."""
        return any(s.disarmed_at is None and s.slot >= self.slots for s in self.swaps)

    def tags(self):
        """Bank of every crossing in the traffic, from the slot of each swap on."""
        tags = []
        for k in range(self.slots):
            tags.append((1 + sum(1 for s in self.completed() if s.slot <= k)) % 2)
        return tags

    def crossing_banks(self):
        """(Bank, tag) of every crossing, with the contents the bank holds when its slot starts."""
        return [(self.bank_at(tag, self.marker(k)), tag) for k, tag in enumerate(self.tags())]

    def end_state(self):
        """Bank state after the traffic, before the final soft reset, and what that reset adds."""
        done = self.completed()
        active = (1 + len(done)) % 2
        sticky = self.sticky | (spec.ERR_SWAP_CANCELLED if self.cancelled() else 0)
        return {"active": active, "bank": self.bank_at(active, self.final_cycle),
                "last_swap": done[-1].xid if done else 0, "sticky": sticky}
