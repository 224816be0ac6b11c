"""Block-level model: registers, sequencer, lanes, bank swap and decisions."""

import heapq

import numpy as np

from . import datapath, image, monitor, playback, regmap, secded, shape, xform
from .regmap import (
    ID, CONFIG, CTRL, STATUS, RX_OFFSET, LATENCY, LMIN, LANE_ENABLE, LOCK_CFG, LANE_LOCKED,
    DEFAULT_DECISION, CASCADE_CFG, IRQ_STATUS, IRQ_ENABLE, ERR_STICKY, MODEL_ADDR, MODEL_WDATA_HI,
    MODEL_DATA, MODEL_RDATA_HI, MODEL_INJECT_LO, MODEL_INJECT_HI, SWAP_CTRL, SWAP_STATUS, GEN_ACTIVE,
    SBE_COUNT, DBE_COUNT, MISSING_COUNT, MARKER_ERRORS, CASCADE_ERRORS, MENU_COMMIT, MENU_STATUS, VERSION)

SLOT_CYCLES = 11
L_MIN = regmap.L_MIN
L_MAX = regmap.L_MAX
DRAIN_CYCLES = regmap.DRAIN_CYCLES
# A pending menu commit takes effect in T0 + 72 of its crossing, and a MENU_COMMIT
# accepted by T0 + 69 (pending from T0 + 72, performed by T0 + 70) is taken by that crossing
DECIDE_AFTER_T0 = 72
MENU_CUT_AFTER_T0 = 70

NUM_LANES = regmap.NUM_LANES
NUM_TRIG = regmap.NUM_TRIG
LANE_KINDS = 4
LANE_ERR_AT = {regmap.LANE_ERR(lane, kind): (lane, kind)
               for lane in range(NUM_LANES) for kind in range(LANE_KINDS)}
TRIG_AT = {macro(bit): (bit, field) for bit in range(NUM_TRIG)
           for field, macro in enumerate((regmap.TRIG_CTRL, regmap.TRIG_THRESH, regmap.TRIG_PRESCALE))}
TRIG = regmap.TRIG_CTRL(0)
TRIG_FIELD_MASKS = (
    regmap.TRIG_ENABLE_MASK | regmap.TRIG_CLASS_MASK | regmap.TRIG_SOURCE_MASK | regmap.TRIG_VETO_MASK,
    regmap.TRIG_THRESH_MASK, regmap.TRIG_PRESCALE_MASK)

# Identification
BLOCK_ID = regmap.ID_VALUE
CONFIG_VALUE = (regmap.place(regmap.NUM_ENGINES, "CONFIG_ENGINES")
                | regmap.place(regmap.TREES_PER_ENGINE, "CONFIG_TREES")
                | regmap.place(regmap.NUM_CLASSES, "CONFIG_CLASSES")
                | regmap.place(regmap.NUM_FEATURES, "CONFIG_FEATURES")
                | regmap.place(regmap.NUM_LANES, "CONFIG_LANES"))
VERSION_VALUE = (regmap.place(regmap.VERSION_MAJOR, "VERSION_MAJOR")
                 | regmap.place(regmap.VERSION_MINOR, "VERSION_MINOR"))
READ_ONLY = (ID, CONFIG, STATUS, LMIN, LANE_LOCKED, VERSION, MODEL_RDATA_HI, SWAP_STATUS, GEN_ACTIVE,
             MENU_STATUS)

OKAY = 0
SLVERR = 2

# Flags, interrupt sources, lane error kinds
FLAG_LINK, FLAG_LOCK, FLAG_MARKER, FLAG_MODEL, FLAG_CASCADE, FLAG_MISSING, FLAG_XFORM = range(7)
(IRQ_LINK_ERROR, IRQ_LOCK_LOST, IRQ_MARKER_ERROR, IRQ_MODEL_SBE, IRQ_MODEL_DBE, IRQ_SWAP_DONE,
 IRQ_MISSING, IRQ_CASCADE_ERROR, IRQ_REFUSED, IRQ_XFORM, IRQ_SEQ_LOCKED, IRQ_PB_DONE) = (
    regmap.bit_of(f"IRQ_{name}") for name in (
        "LINK_ERROR", "LOCK_LOST", "MARKER_ERROR", "MODEL_SBE", "MODEL_DBE", "SWAP_DONE", "MISSING",
        "CASCADE_ERROR", "REFUSED", "XFORM", "SEQ_LOCKED", "PB_DONE"))
KIND_CRC, KIND_LENGTH, KIND_TIMING, KIND_XID = (
    regmap.LANE_ERR_CRC, regmap.LANE_ERR_LENGTH, regmap.LANE_ERR_TIMING, regmap.LANE_ERR_XID)

FAULT_NONE, FAULT_CRC, FAULT_MISSING, FAULT_LATE, FAULT_EARLY, FAULT_XID, FAULT_LENGTH = range(7)
FAULT_GARBAGE = 7
MARKER_NORMAL, MARKER_MISSING, MARKER_MISTIMED, MARKER_WRONG_ID = range(4)
# The testbench sends a mistimed marker in this phase
MISTIMED_PHASE = 5

# Longest operation spans
WRITE_SPAN = 8
MODEL_WRITE_SPAN = 13
READ_SPAN = 8
MODEL_READ_SPAN = 15

# Held in the model store, which answers in A + 5 or later
MODEL_STORE_REGISTERS = (MODEL_ADDR, MODEL_WDATA_HI, MODEL_DATA, MODEL_RDATA_HI, MODEL_INJECT_LO,
                         MODEL_INJECT_HI, SWAP_CTRL, SWAP_STATUS, GEN_ACTIVE)


class ModelError(Exception):
    """The case asks for something whose outcome is not defined."""

    # Line of axi.txt of an untimed access that a slot and phase would settle
    line = None


class SlotRecord:
    def __init__(self, true_xid, marker_kind, marker_xid, veto, lanes, kind):
        self.true_xid = true_xid
        self.marker_kind = marker_kind
        self.marker_xid = marker_xid
        self.veto = veto
        self.lanes = lanes
        self.kind = kind
        self.shift = 0
        self.extra = []


class ExtraFrame:
    """A further frame start on one lane, offset cycles from M + R of its slot, failing the checks in kinds."""

    def __init__(self, lane, offset, kinds, valid, words):
        if not -9 <= offset <= 1:
            raise ValueError(f"extra frame at M + R + {offset}, outside the early to late cycles")
        if not valid & 1:
            raise ValueError("an extra frame always sends its word 0")
        self.lane = lane
        self.offset = offset
        self.kinds = frozenset(kinds)
        self.valid = valid & 0x7FF
        self.words = words

    def cycles(self, start):
        return [start + j for j in range(11) if self.valid >> j & 1]

    def sent_words(self):
        return [self.words[j] for j in range(11) if self.valid >> j & 1]


class Op:
    def __init__(self, op, addr=0, data=0, slot=None, phase=0, expect=None, mask=0xFFFFFFFF,
                 cycles=0, setup=False, note="", prompt=False, together=False, after=None):
        self.op = op
        self.addr = addr
        self.data = data
        self.slot = slot
        self.phase = phase
        self.expect = expect
        self.mask = mask
        self.cycles = cycles
        self.setup = setup
        self.note = note
        self.prompt = prompt
        # A read presented in the same cycle as the write before it, and served after it
        self.together = together
        # A hardware reset whose first low cycle is this many cycles after the write before it
        self.after = after
        self.resp = None
        self.read = None


def access(op):
    """An operation as a retime entry names it, such as "R 0x0414"."""
    return f"{op.op} {op.addr:#06x}"


def slot_marker(slot, stream=None):
    """Marker cycle of a slot. A phase move after a relock shifts every later slot."""
    if not stream:
        return SLOT_CYCLES * slot
    return SLOT_CYCLES * slot + stream[min(max(slot, 0), len(stream) - 1)].shift


def window_slot(stream, start, rx_offset):
    """Slot whose receive window, late cycle or early cycle holds a frame start."""
    guess = (start - rx_offset + 8) // SLOT_CYCLES
    for slot in (guess, guess - 1):
        if 0 <= slot < len(stream):
            offset = start - (slot_marker(slot, stream) + rx_offset - 8)
            if 0 <= offset <= 10:
                return slot, offset
    if not 0 <= guess < len(stream):
        return guess, start - (slot_marker(guess) + rx_offset - 8)
    return None, None


# Lane receive checks

def lane_results(stream, rx_offset, view=None):
    """Per slot and lane, the set of failed checks and the in-window words as received."""
    # view(lane, frames) can replace what the receiver sees on a lane. The fault of an extra
    # frame or of a frame built by the view is a frozenset of check kinds, not a fault code.
    count = len(stream)
    kinds = [[set() for _ in range(16)] for _ in range(count)]
    data = [[[0] * 11 for _ in range(16)] for _ in range(count)]
    for lane in range(16):
        frames = []
        for k, record in enumerate(stream):
            skew, fault, words = record.lanes[lane]
            marker = slot_marker(k, stream)
            for extra in record.extra:
                if extra.lane == lane:
                    start = marker + rx_offset + extra.offset
                    frames.append([start, k, extra.kinds, extra.cycles(start), extra.sent_words()])
            if fault in (FAULT_MISSING, FAULT_GARBAGE):
                continue
            if fault == FAULT_LATE:
                start = marker + rx_offset + 1
            elif fault == FAULT_EARLY:
                start = marker + rx_offset - 9
            else:
                start = marker + rx_offset - skew
            if fault == FAULT_LENGTH:
                cycles = [start + i for i in range(6)] + [start + i + 1 for i in range(6, 11)]
            else:
                cycles = [start + i for i in range(11)]
            frames.append([start, k, fault, cycles, words])
        frames.sort(key=lambda frame: frame[0])
        starts = [frame[0] for frame in frames]
        if len(set(starts)) != len(starts):
            raise ModelError(f"lane {lane}: two frame starts in one cycle")
        if view is not None:
            frames = view(lane, frames)

        for index, (start, k, fault, cycles, words) in enumerate(frames):
            cut = frames[index + 1][0] if index + 1 < len(frames) else None
            presented = [c for c in cycles if cut is None or c < cut]
            full = len(presented) == 11 and presented[-1] == start + 10
            errors = fault if isinstance(fault, frozenset) else frozenset(
                {FAULT_CRC: [KIND_CRC], FAULT_XID: [KIND_XID]}.get(fault, []))
            slot, offset = window_slot(stream, start, rx_offset)
            if slot is None:
                # A frame start between the old and the moved marker phase
                continue
            if offset <= 8:
                if not 0 <= slot < count:
                    continue
                kinds[slot][lane].add(-1)
                if not full:
                    kinds[slot][lane].add(KIND_LENGTH)
                elif KIND_CRC in errors:
                    kinds[slot][lane].add(KIND_CRC)
                if KIND_XID in errors:
                    kinds[slot][lane].add(KIND_XID)
                # A later frame of the window overwrites word j, and a word no frame filled reads as empty
                for cycle, word in zip(cycles, words):
                    if cycle - start <= 10 and (cut is None or cycle < cut):
                        data[slot][lane][cycle - start] = word
            elif offset == 9:
                if 0 <= slot < count:
                    kinds[slot][lane].add(KIND_TIMING)
            else:
                if 0 <= slot + 1 < count:
                    kinds[slot + 1][lane].add(KIND_TIMING)

        for k in range(count):
            if -1 in kinds[k][lane]:
                kinds[k][lane].discard(-1)
            else:
                kinds[k][lane].add(KIND_TIMING)
    return kinds, data


class Crossing:
    def __init__(self, slot, xid, bank, start, release, decide):
        self.slot = slot
        self.xid = xid
        self.bank = bank
        self.start = start
        self.release = release
        self.decide = decide
        self.flags = 0
        self.result = None
        self.discarded = False
        self.reset_at = None
        self.released = False
        self.entry = None
        self.word = None
        self.takes_menu = False


class Block:
    """Block model, timed in core cycles from the marker of slot 0."""
    # A write accepted in cycle X takes effect in X + 1, ahead of any event in that cycle

    drain_cycles = DRAIN_CYCLES

    def __init__(self, stream, rx_offset, latency):
        self.stream = stream
        self.rx = rx_offset
        self.latency = latency
        self.stored = [{}, {}]
        self.views = [datapath.BankView(self.stored[0]), datapath.BankView(self.stored[1])]
        self.playback = playback.Playback(self)
        self.refresh_lanes()
        self.expect = []
        self.released = []
        self.events = []
        self.sequence = 0
        self.now = None
        self.in_flight = []
        self.recent = []
        self.irq_trace = []
        self.irq_seen = (0, 0)
        self.irq_windows = []
        # Untimed accesses given a slot and phase, by line of axi.txt: cycles after the earliest
        self.retimed = {}
        self.shapes = [None, None]
        for k in range(len(stream)):
            self.push(slot_marker(k, stream), "slot", k)
        self.hardware_reset()

    def refresh_lanes(self):
        """Receive checks and words as the receiver sees them, playback included."""
        self.lane_kinds, self.lane_data = lane_results(self.stream, self.rx, self.playback.view)
        self.lane_words = np.array(self.lane_data, dtype=np.int64).reshape(len(self.stream), 16, 11)

    # Reset state

    def hardware_reset(self):
        self.regs = {RX_OFFSET: 8, LATENCY: 80, LANE_ENABLE: 0xFFFF, LOCK_CFG: 0x0204,
                     DEFAULT_DECISION: 0, CASCADE_CFG: 0, IRQ_ENABLE: 0, MODEL_ADDR: 0,
                     MODEL_WDATA_HI: 0, MODEL_RDATA_HI: 0, MODEL_INJECT_LO: 0, MODEL_INJECT_HI: 0}
        self.soft_reset = 1
        self.irq = 0
        self.sticky = 0
        self.counters = {SBE_COUNT: 0, DBE_COUNT: 0, MISSING_COUNT: 0, MARKER_ERRORS: 0,
                         CASCADE_ERRORS: 0}
        self.lane_err = [[0] * 4 for _ in range(16)]
        self.staged = [[0, 0, 0] for _ in range(8)]
        self.active_menu = [[0, 0, 0] for _ in range(8)]
        self.commit_pending = False
        self.menu_taker = None
        self.menu_first = 0
        self.active_bank = 0
        self.armed = False
        self.armed_xid = 0
        self.draining = False
        self.drain_end = None
        self.swap_at = None
        self.last_swap = 0
        self.monitor = monitor.Monitor(self)
        self.playback.hardware_reset()
        self.datapath_reset()

    def datapath_reset(self):
        self.locked = False
        self.locked_at = None
        self.lock_shift = 0
        self.last_start = 0
        self.lock_from = 0
        self.seq_xid = 0
        self.lane_locked = [False] * 16
        self.good_run = [0] * 16
        self.bad_run = [0] * 16
        self.accumulators = [0] * 8

    # Events

    def push(self, time, kind, payload):
        self.sequence += 1
        heapq.heappush(self.events, (time, self.sequence, kind, payload))

    def advance(self, until):
        """Handle every event before cycle until."""
        while self.events and self.events[0][0] < until:
            time, _, kind, payload = heapq.heappop(self.events)
            self.now = time
            getattr(self, "on_" + kind)(payload)
            self.trace_irq(time + 1)

    # Interrupt status and enable, cycle by cycle

    def raise_irq(self, source, when=None):
        """An event in cycle when (now by default) sets its status bit, which reads as set from the next cycle."""
        if when is not None and when > self.now:
            self.push(when, "irq", source)
            return
        self.on_irq(source)

    def on_irq(self, source):
        bit = 1 << source
        self.irq_windows = [w for w in self.irq_windows if self.now < w[1]]
        for low, high, before, line in self.irq_windows:
            # The host access may fall on either side of this event
            if low <= self.now and (bit & ~before or bit & ~self.irq):
                raise self.name_access(ModelError(f"interrupt source {source} at {self.now} inside the window "
                                                  f"{low} to {high} of a host access that changes the "
                                                  f"interrupt state"), line)
        self.irq |= bit

    def trace_irq(self, cycle, op=None, anchor="I"):
        """Record a change of (IRQ_STATUS, IRQ_ENABLE), timed from the first marker (I), from the
        acceptance of operation op (O) or from its response (R)."""
        state = (self.irq, self.regs[IRQ_ENABLE])
        if state != self.irq_seen:
            self.irq_seen = state
            self.irq_trace.append((cycle, op, anchor) + state)

    def on_playback(self, payload):
        self.playback.on_event(payload)

    def events_between(self, low, high, kinds):
        return [e for e in self.events if low <= e[0] <= high and e[2] in kinds]

    def running(self):
        return not self.soft_reset

    def on_slot(self, k):
        record = self.stream[k]
        if not self.running():
            return
        if not self.locked:
            if self.now < self.lock_from:
                return
            if record.marker_kind in (MARKER_MISTIMED, MARKER_WRONG_ID):
                raise ModelError(f"slot {k}: marker fault while the sequencer waits to lock")
            if record.marker_kind == MARKER_MISSING:
                return
            self.locked = True
            self.locked_at = self.now
            self.lock_shift = record.shift
            self.seq_xid = record.marker_xid
            self.raise_irq(IRQ_SEQ_LOCKED, self.now + 1)
        else:
            if record.shift != self.lock_shift:
                raise ModelError(f"slot {k}: marker phase moved while the sequencer is locked")
            self.seq_xid = (self.seq_xid + 1) % 4096
        if self.seq_xid != record.true_xid:
            raise ModelError(f"slot {k}: sequencer ID {self.seq_xid:#x} differs from the stream")
        self.start_crossing(k, record)

    def start_crossing(self, k, record):
        marker = slot_marker(k, self.stream)
        self.last_start = marker
        if self.armed and self.seq_xid == self.armed_xid:
            self.armed = False
            self.active_bank ^= 1
            self.draining = True
            # The model store judges host accesses in A + 3, so they see the drain end
            # three cycles before SWAP_DONE
            self.drain_end = marker + self.drain_cycles - 2
            self.swap_at = marker
            self.last_swap = self.seq_xid
            self.push(self.drain_end, "drain_end", self.drain_end)

        t0 = marker + self.rx + 10
        crossing = Crossing(k, self.seq_xid, self.active_bank, marker, t0 + self.latency,
                            t0 + DECIDE_AFTER_T0)
        flags = 0

        # Marker check with its interrupt in M + 12
        if record.marker_kind != MARKER_NORMAL:
            flags |= 1 << FLAG_MARKER
            self.push(marker + 12, "marker_check", crossing)

        # Lane checks
        enable = self.regs[LANE_ENABLE]
        crossing.enable = enable
        crossing.lane_kinds = [self.lane_kinds[k][lane] for lane in range(16)]
        lane_counts = []
        for lane in range(16):
            if not enable >> lane & 1:
                continue
            kinds = self.lane_kinds[k][lane]
            lane_counts += [(lane, kind) for kind in kinds]
            if kinds:
                flags |= 1 << FLAG_LINK
        self.push(t0, "lock_cfg", crossing)
        self.push(t0 + 2, "lane_lock", crossing)

        # Data path with the crossing's own bank
        result = self.views[crossing.bank].result(self.lane_words, k, enable)
        if result["dbe"]:
            flags |= 1 << FLAG_MODEL
        if result["xform"]:
            flags |= 1 << FLAG_XFORM
        crossing.flags |= flags
        crossing.result = result
        if lane_counts:
            crossing.lane_counts = lane_counts
            self.push(t0 + 3, "lane_count", crossing)
        crossing.veto = record.veto
        self.monitor.start(crossing)
        self.in_flight.append(crossing)
        self.push(crossing.decide - DECIDE_AFTER_T0 + MENU_CUT_AFTER_T0, "menu_cut", crossing)
        self.push(crossing.decide, "decide", crossing)
        self.push(crossing.release, "release", crossing)

    def on_lock_cfg(self, crossing):
        crossing.lock_cfg = self.regs[LOCK_CFG]

    def on_lane_lock(self, crossing):
        """Frames judged in T0 + 2, with LOCK_CFG as taken in T0 + 1."""
        if crossing.discarded:
            return
        good_needed = max(regmap.field(crossing.lock_cfg, "LOCK_CFG_GOOD"), 1)
        bad_needed = max(regmap.field(crossing.lock_cfg, "LOCK_CFG_BAD"), 1)
        t0 = crossing.start + self.rx + 10
        for lane in range(16):
            if not crossing.enable >> lane & 1:
                # A disabled lane drops its lock and counts without LOCK_LOST
                self.lane_locked[lane] = False
                self.good_run[lane] = 0
                self.bad_run[lane] = 0
                continue
            kinds = crossing.lane_kinds[lane]
            if self.lane_locked[lane]:
                self.bad_run[lane] = self.bad_run[lane] + 1 if kinds else 0
                if self.bad_run[lane] >= bad_needed:
                    self.lane_locked[lane] = False
                    self.good_run[lane] = 0
                    self.raise_irq(IRQ_LOCK_LOST, t0 + 3)
            else:
                self.good_run[lane] = 0 if kinds else self.good_run[lane] + 1
                if self.good_run[lane] >= good_needed:
                    self.lane_locked[lane] = True
                    self.bad_run[lane] = 0
            if not self.lane_locked[lane]:
                crossing.flags |= 1 << FLAG_LOCK

    def on_lane_count(self, crossing):
        if crossing.reset_at is not None and self.now > crossing.reset_at:
            return
        for lane, kind in crossing.lane_counts:
            self.lane_err[lane][kind] = min(self.lane_err[lane][kind] + 1, 0xFFFF)

    def on_marker_check(self, crossing):
        if crossing.reset_at is not None and self.now > crossing.reset_at:
            return
        self.count(MARKER_ERRORS)
        self.raise_irq(IRQ_MARKER_ERROR)

    def count_model_events(self, crossing):
        """SECDED and transform events count as the decision leaves, so a discarded crossing never counts."""
        result = crossing.result
        if result["sbe"]:
            self.count(SBE_COUNT)
            self.raise_irq(IRQ_MODEL_SBE)
        if result["dbe"]:
            self.count(DBE_COUNT)
            self.raise_irq(IRQ_MODEL_DBE)
        if result["xform"]:
            self.raise_irq(IRQ_XFORM)

    def count(self, register):
        self.counters[register] = min(self.counters[register] + 1, 0xFFFF)

    def on_menu_cut(self, crossing):
        if not crossing.discarded and self.commit_pending and self.menu_taker is None:
            crossing.takes_menu = True
            self.menu_taker = crossing

    def on_decide(self, crossing):
        if crossing.discarded:
            return
        if crossing.takes_menu:
            self.active_menu = [list(entry) for entry in self.staged]
            self.accumulators = [0] * 8
            self.commit_pending = False
            self.menu_taker = None
            self.menu_first = crossing.xid
        crossing.word = self.decision(crossing)
        self.push(crossing.release - 2, "default_sample", crossing)

    def on_default_sample(self, crossing):
        """A write performed here was accepted by T0 + L - 3 and still reaches the word."""
        if crossing.discarded or crossing.word is None:
            return
        word, *monitor_words = crossing.word
        if not word >> 12 & 0x7F:
            return
        default = self.regs[DEFAULT_DECISION]
        trig = regmap.field(default, "DEFAULT_TRIG")
        accept = regmap.field(default, "DEFAULT_ACCEPT")
        crossing.word = ((word & ~0x1FF) | (accept << 8) | trig, *monitor_words)

    def decision(self, crossing):
        flags = crossing.flags
        result = crossing.result
        crossing.candidates = 0
        crossing.passed = 0
        if flags:
            default = self.regs[DEFAULT_DECISION]
            trig = regmap.field(default, "DEFAULT_TRIG")
            accept = regmap.field(default, "DEFAULT_ACCEPT")
        else:
            trig = 0
            for bit, (ctrl, thresh, prescale) in enumerate(self.active_menu):
                klass = regmap.field(ctrl, "TRIG_CLASS")
                if regmap.field(ctrl, "TRIG_SOURCE"):
                    value, limit = result["scores"][klass], xform.sign_extend(thresh, 16)
                else:
                    value, limit = result["outputs"][klass], thresh & regmap.TRIG_THRESH_MASK
                candidate = regmap.field(ctrl, "TRIG_ENABLE") and value >= limit
                crossing.candidates |= int(bool(candidate)) << bit
                passed = candidate and (regmap.field(ctrl, "TRIG_VETO") & crossing.veto) == 0
                if passed:
                    crossing.passed |= 1 << bit
                    self.accumulators[bit] += regmap.TRIG_PRESCALE_ONE
                    factor = max(prescale & regmap.TRIG_PRESCALE_MASK, regmap.TRIG_PRESCALE_ONE)
                    if self.accumulators[bit] >= factor:
                        self.accumulators[bit] -= factor
                        trig |= 1 << bit
            accept = int(trig != 0)
        word = (crossing.xid << 20) | (flags << 12) | (crossing.bank << 9) | (accept << 8) | trig
        mon0 = crossing.xid | (crossing.bank << 12) | (flags << 16) | (result["generation"] << 32)
        mon1 = mon2 = 0
        if not flags:
            for c in range(4):
                mon1 |= (result["scores"][c] & 0xFFFF) << (16 * c)
                mon2 |= (result["outputs"][c] & 0xFFFF) << (16 * c)
        return word, mon0, mon1, mon2

    def on_release(self, crossing):
        if crossing in self.in_flight:
            self.in_flight.remove(crossing)
        if crossing.discarded or crossing.released:
            return
        crossing.released = True
        self.count_model_events(crossing)
        if crossing.flags & (1 << FLAG_LINK):
            self.raise_irq(IRQ_LINK_ERROR)
        crossing.entry = [crossing.slot, *crossing.word, 3]
        crossing.shape = self.shape_of(crossing.bank)
        self.expect.append(crossing.entry)
        self.released.append(crossing)
        self.cut_record(crossing, getattr(self, "reset_first", None))
        self.monitor.release(crossing)
        self.recent.append(crossing)
        self.recent = self.recent[-4:]

    def shape_of(self, bank):
        if self.shapes[bank] is None:
            view = self.views[bank]
            self.shapes[bank] = shape.model_shape(lambda address: view.decoded(address)[0])
        return self.shapes[bank]

    def on_drain_end(self, time):
        if self.draining and self.drain_end == time:
            self.draining = False
            self.raise_irq(IRQ_SWAP_DONE, self.now + 3)

    def cut_record(self, crossing, first):
        """Monitoring beats due after the first reset cycle are discarded."""
        if first is not None and crossing.entry is not None and crossing.release <= first:
            crossing.entry[-1] = min(crossing.entry[-1], first - crossing.release + 1)

    def discard_in_flight(self, first, hard=False):
        """A reset lets the outputs due in its first cycle leave and discards every crossing due later."""
        self.reset_first = first
        if not hard:
            # Queued events after the first cycle belong to crossings and slots discarded here,
            # except SWAP_DONE, which moves to first + 1 because the reset ends the drain
            late = [e for e in self.events if e[2] == "irq" and e[0] > first]
            self.events = [e for e in self.events if e not in late]
            heapq.heapify(self.events)
            if any(e[3] == IRQ_SWAP_DONE for e in late):
                self.raise_irq(IRQ_SWAP_DONE, first + 1)
        for crossing in self.recent:
            self.cut_record(crossing, first)
        for crossing in list(self.in_flight):
            if crossing.release <= first:
                continue
            crossing.discarded = True
            crossing.reset_at = first
        self.in_flight = [c for c in self.in_flight if not c.discarded]
        # A crossing discarded before its T0 + 72 never enters the decision unit, so the
        # commit stays pending for the first crossing after the reset
        if self.menu_taker is not None and self.menu_taker.discarded:
            self.menu_taker.takes_menu = False
            self.menu_taker = None

    def check_old_phase(self, when):
        """A locked sequencer starts a slot every 11 cycles, marker or not."""
        # After a phase move the stream has no marker there, and such a slot is not modelled
        if not self.locked or not self.running():
            return
        following = self.last_start + SLOT_CYCLES
        markers = {slot_marker(k, self.stream) for k in range(len(self.stream))}
        if following <= when + 1 and following not in markers:
            raise ModelError(f"reset at {when} comes after the sequencer starts a slot at {following} "
                             f"on the old marker phase")

    def enter_soft_reset(self, when):
        """The write is performed in cycle when and the reset begins in when + 1."""
        self.check_old_phase(when)
        self.advance(when + 1)
        self.now = when
        first = when + 1
        self.discard_in_flight(first)
        if self.draining:
            # The drain's end is an event in A + 3
            self.draining = False
            self.drain_end = None
            self.raise_irq(IRQ_SWAP_DONE, when + 2)
        if self.armed:
            self.armed = False
            self.sticky |= regmap.ERR_SWAP_CANCELLED
        self.playback.soft_reset(first)
        self.soft_reset = 1
        self.monitor.soft_reset(first if any(c.release == first for c in self.in_flight) else None)
        self.datapath_reset()

    def relock(self, when):
        """One cycle of soft reset in cycle when + 1, so a marker from when + 2 on locks."""
        self.enter_soft_reset(when)
        self.soft_reset = 0
        self.lock_from = when + 2

    def marker_at(self, cycle):
        for k, record in enumerate(self.stream):
            marker = slot_marker(k, self.stream)
            if record.marker_kind == MARKER_MISTIMED:
                marker += MISTIMED_PHASE
            if marker == cycle and record.marker_kind != MARKER_MISSING:
                return True
        return False

    # Host operations

    def refuse(self):
        self.sticky |= regmap.ERR_REFUSED
        self.irq |= 1 << IRQ_REFUSED
        return SLVERR

    def write(self, addr, data):
        regs = self.regs
        if self.monitor.owns(addr):
            return self.monitor.write(addr, data)
        if addr == CTRL:
            relock = data & regmap.CTRL_RELOCK_MASK
            setting = data & regmap.CTRL_SOFT_RESET_MASK
            # RELOCK has no effect in soft reset, and next to a setting write it
            # would only repeat the reset that begins in A + 2
            if relock and not setting and not self.soft_reset:
                self.relock(self.now)
            elif setting and not self.soft_reset:
                self.enter_soft_reset(self.now)
            elif not setting and self.soft_reset:
                # A RELOCK in the clearing write has no effect, so a marker in
                # A + 2 locks. The write is performed at the end of now, so a
                # marker in this cycle still finds the datapath in reset
                self.soft_reset = 0
                self.lock_from = 0 if self.now is None else self.now + 1
            return OKAY
        if addr in (RX_OFFSET, LATENCY, CASCADE_CFG):
            if not self.soft_reset:
                return self.refuse()
            if addr == RX_OFFSET:
                value = data & regmap.RX_OFFSET_MASK
                if not regmap.RX_OFFSET_MIN <= value <= regmap.RX_OFFSET_MAX:
                    return self.refuse()
                if value != self.rx:
                    raise ModelError("the stream header fixes RX_OFFSET")
            elif addr == LATENCY:
                value = data & regmap.LATENCY_MASK
                if not L_MIN <= value <= L_MAX:
                    return self.refuse()
                if value != self.latency:
                    raise ModelError("the stream header fixes LATENCY")
            else:
                value = data & (regmap.CASCADE_IGNORE_MASK | regmap.CASCADE_WAIT_MASK)
            regs[addr] = value
            return OKAY
        if addr in (LANE_ENABLE, LOCK_CFG, DEFAULT_DECISION, IRQ_ENABLE, MODEL_ADDR,
                    MODEL_WDATA_HI, MODEL_INJECT_LO, MODEL_INJECT_HI):
            width = {LANE_ENABLE: regmap.LANE_MASK,
                     LOCK_CFG: regmap.LOCK_CFG_GOOD_MASK | regmap.LOCK_CFG_BAD_MASK,
                     DEFAULT_DECISION: regmap.DEFAULT_TRIG_MASK | regmap.DEFAULT_ACCEPT_MASK,
                     IRQ_ENABLE: regmap.IRQ_ALL, MODEL_ADDR: regmap.MODEL_ADDR_MASK,
                     MODEL_WDATA_HI: regmap.MODEL_HI_DATA_MASK, MODEL_INJECT_LO: 0xFFFFFFFF,
                     MODEL_INJECT_HI: regmap.MODEL_HI_DATA_MASK | regmap.MODEL_HI_CHECK_MASK}[addr]
            regs[addr] = data & width
            return OKAY
        if addr == IRQ_STATUS:
            self.irq &= ~data
            return OKAY
        if addr == ERR_STICKY:
            self.sticky &= ~data
            return OKAY
        if addr == MODEL_DATA:
            return self.model_write(data)
        if addr == SWAP_CTRL:
            return self.swap_write(data)
        if addr in self.counters:
            self.counters[addr] = 0
            return OKAY
        if addr in LANE_ERR_AT:
            lane, kind = LANE_ERR_AT[addr]
            self.lane_err[lane][kind] = 0
            return OKAY
        # Checked in A + 1 ahead of that cycle's events, so a menu write or commit performed
        # in T0 + 72 of the taking crossing still finds the commit pending
        if addr in TRIG_AT:
            if self.commit_pending:
                return self.refuse()
            bit, field = TRIG_AT[addr]
            self.staged[bit][field] = data & TRIG_FIELD_MASKS[field]
            return OKAY
        if addr == MENU_COMMIT:
            if data & regmap.MENU_COMMIT_GO and not self.commit_pending:
                self.commit_pending = True
            return OKAY
        if addr in playback.REGISTERS:
            return self.playback.write(addr, data)
        if addr in READ_ONLY:
            return OKAY
        return self.refuse()

    def swap_slot_within(self, cycles):
        """Marker cycle of the slot taking the armed swap, when it comes within cycles of now."""
        if not self.armed or not self.locked or not self.running():
            return None
        if (self.seq_xid + 1) % 4096 != self.armed_xid:
            return None
        for time, _, kind, _ in self.events:
            if kind == "slot" and self.now <= time <= self.now + cycles:
                return time
        return None

    def model_write(self, data):
        if self.swap_slot_within(1) is not None:
            # Accepted in M - 2 or M - 1 of the swap slot, too late to disarm it
            self.sticky |= regmap.ERR_SHADOW_WRITE
            return self.refuse()
        if self.armed or self.draining:
            self.armed = False
            self.sticky |= regmap.ERR_SHADOW_WRITE
            return self.refuse()
        address = self.regs[MODEL_ADDR]
        width = image.item_width(address)
        if width is None:
            return self.refuse()
        value = ((self.regs[MODEL_WDATA_HI] << 32) | data) & ((1 << width) - 1)
        check = secded.encode(value, width)
        inject_hi = self.regs[MODEL_INJECT_HI]
        value ^= (self.regs[MODEL_INJECT_LO] | (regmap.field(inject_hi, "MODEL_HI_DATA") << 32)) \
            & ((1 << width) - 1)
        check ^= regmap.field(inject_hi, "MODEL_HI_CHECK")
        self.regs[MODEL_INJECT_LO] = 0
        self.regs[MODEL_INJECT_HI] = 0
        shadow = self.active_bank ^ 1
        self.last_load = (shadow, address, self.stored[shadow].get(address))
        self.stored[shadow][address] = (value, check)
        self.shapes[shadow] = None
        self.views[shadow].invalidate(address)
        self.regs[MODEL_ADDR] = (address + 1) & regmap.MODEL_ADDR_MASK
        return OKAY

    def swap_write(self, data):
        arm = data & regmap.SWAP_CTRL_ARM
        if arm and data & regmap.SWAP_CTRL_NOW:
            return self.refuse()
        if data & regmap.SWAP_CTRL_NOW:
            if not self.soft_reset or self.armed:
                return self.refuse()
            self.active_bank ^= 1
            self.swap_at = None
            return OKAY
        if arm:
            xid = regmap.field(data, "SWAP_CTRL_XID")
            if not self.locked or self.soft_reset or self.armed or self.draining:
                return self.refuse()
            if not 4 <= (xid - self.current_xid()) % 4096 <= 2047:
                return self.refuse()
            self.armed = True
            self.armed_xid = xid
        return OKAY

    def current_xid(self):
        """Sequencer ID of the slot that holds now (A + 1), which judges an arm or a PB_CTRL command."""
        # The write is applied ahead of the slot start in now, so locked is still the lock of cycle A
        last = max(k for k in range(len(self.stream)) if slot_marker(k, self.stream) <= self.now)
        return self.stream[last].true_xid

    def locked_in(self, cycle):
        """Whether the sequencer is locked in a cycle from now up to a few cycles on."""
        if self.locked:
            return True
        if not self.running():
            return False
        return any(kind == "slot" and max(self.now, self.lock_from) <= time <= cycle
                   and self.stream[k].marker_kind == MARKER_NORMAL
                   for time, _, kind, k in self.events)

    def read(self, addr):
        regs = self.regs
        simple = {ID: BLOCK_ID, CONFIG: CONFIG_VALUE, LMIN: L_MIN, VERSION: VERSION_VALUE}
        if addr in simple:
            return simple[addr], OKAY
        if self.monitor.owns(addr):
            return self.monitor.read(addr)
        if addr in regs:
            return regs[addr], OKAY
        if addr == CTRL:
            return self.soft_reset, OKAY
        # A read accepted in M - 1 of the swap slot already shows the swap
        swapping = self.swap_slot_within(0) is not None
        armed, draining = (False, True) if swapping else (self.armed, self.draining)
        active = self.active_bank ^ int(swapping)
        if addr == STATUS:
            # Bits 0 and 1 are sampled in A + 4 and the swap bits in A + 3. Bit 0 is set
            # from M + 1 of the locking marker, so it reads the lock of cycle A + 3.
            return (regmap.place(int(self.locked_in(self.now + 2)), "STATUS_SEQ_LOCKED")
                    | regmap.place(self.soft_reset, "STATUS_SOFT_RESET")
                    | regmap.place(int(armed), "STATUS_SWAP_ARMED")
                    | regmap.place(int(draining), "STATUS_DRAINING")
                    | regmap.place(active, "STATUS_ACTIVE_BANK")), OKAY
        if addr == LANE_LOCKED:
            return sum(1 << n for n in range(16) if self.lane_locked[n]), OKAY
        if addr == IRQ_STATUS:
            return self.irq, OKAY
        if addr == ERR_STICKY:
            return self.sticky, OKAY
        if addr == MODEL_DATA:
            # Judged in A + 3, so one accepted in M - 2 meets the swap cycle
            if draining or self.swap_slot_within(1) is not None:
                return 0, self.refuse()
            address = regs[MODEL_ADDR]
            value, check = self.stored[self.active_bank ^ 1][address]
            regs[MODEL_RDATA_HI] = (regmap.place(value >> 32, "MODEL_HI_DATA")
                                    | regmap.place(check, "MODEL_HI_CHECK"))
            regs[MODEL_ADDR] = (address + 1) & regmap.MODEL_ADDR_MASK
            return value & 0xFFFFFFFF, OKAY
        if addr == SWAP_CTRL:
            return self.armed_xid, OKAY
        if addr == SWAP_STATUS:
            last_swap = self.armed_xid if swapping else self.last_swap
            return (regmap.place(int(armed), "SWAP_STATUS_ARMED")
                    | regmap.place(int(draining), "SWAP_STATUS_DRAINING")
                    | regmap.place(active, "SWAP_STATUS_ACTIVE")
                    | regmap.place(last_swap, "SWAP_STATUS_XID")), OKAY
        if addr == GEN_ACTIVE:
            # The new generation shows from reads accepted in M + 2
            bank = self.active_bank
            if self.swap_at is not None and self.now < self.swap_at + 3:
                bank ^= 1
            stored = self.stored[bank].get(image.GENERATION)
            if stored is None:
                return 0, OKAY
            return secded.decode(stored[0], stored[1], 32)[0] & 0xFFFF, OKAY
        if addr in self.counters:
            return self.counters[addr], OKAY
        if addr in LANE_ERR_AT:
            lane, kind = LANE_ERR_AT[addr]
            return self.lane_err[lane][kind], OKAY
        if addr in TRIG_AT:
            bit, field = TRIG_AT[addr]
            return self.staged[bit][field], OKAY
        if addr == MENU_STATUS:
            return (int(self.commit_pending) * regmap.MENU_STATUS_PENDING
                    | regmap.place(self.menu_first, "MENU_STATUS_XID")), OKAY
        if addr in playback.REGISTERS:
            return self.playback.read(addr)
        return 0, self.refuse()

    # Running a case

    def run(self, ops):
        """Apply the host operations in order and fill in their expected results."""
        self.ops = ops
        started = False
        done_low = done_high = None
        for index, op in enumerate(ops):
            if op.setup:
                if started:
                    raise ModelError("setup operation after SETUP_END")
                self.apply(op)
                if op.resp == SLVERR:
                    self.trace_irq(0, index, "R")
                self.trace_irq(2, index, "O")
                continue
            if op.op == "SETUP_END":
                started = True
                continue
            if op.op == "END":
                self.advance(float("inf"))
                self.playback.finish()
                continue
            if op.slot == "asap":
                op.slot = max(0, -(-(done_high + 1 - op.phase) // SLOT_CYCLES))
                while op.slot > 0 and slot_marker(op.slot - 1, self.stream) + op.phase > done_high:
                    op.slot -= 1
                while slot_marker(op.slot, self.stream) + op.phase <= done_high:
                    op.slot += 1
            if op.together:
                if index == 0 or ops[index - 1].op != "W" or op.op != "R":
                    raise ModelError("only a read can be presented together with a write")
                low = high = self.read_after_write(ops[index - 1], op, write_low)
                if low is None:
                    low, high = write_low, done_high + 1
            elif op.after is not None:
                low = high = None
            elif op.slot is not None:
                start = slot_marker(op.slot, self.stream) + op.phase
                if done_high is not None and done_high >= start:
                    raise ModelError(f"operation at slot {op.slot} phase {op.phase} "
                                     f"may start before the previous one completes")
                low = high = start
            else:
                if done_high is None:
                    raise ModelError("untimed operation right after SETUP_END")
                low, high = done_low + 1, done_high + 1
                if index + 1 in self.retimed and not op.prompt:
                    low = high = self.retime(op, high + self.retimed[index + 1])
            # A slot and phase would settle an untimed access, but not one that follows a response
            line = index + 1 if low != high and not (op.prompt or op.together) else None

            if op.op == "HRST" and op.after is not None:
                low = high = self.reset_after_access(ops, index)

            if op.op == "HRST":
                self.advance(low)
                self.now = low
                before = self.irq
                self.check_old_phase(low)
                self.discard_in_flight(low, hard=True)
                for crossing in [c for c in self.in_flight if c.release == low]:
                    self.on_release(crossing)
                self.hardware_reset()
                # Counts due in the first reset cycle are lost to the register reset
                self.events = [e for e in self.events
                               if e[2] not in ("drain_end", "irq", "lane_count", "marker_check")]
                heapq.heapify(self.events)
                self.trace_irq(1, index, "O")
                if high > low:
                    self.irq_windows.append((low, high, before, line))
                done_low = done_high = low + op.cycles - 1
                continue

            write_low = low
            effect_low, effect_high = low + 1, high + 1
            self.advance(effect_low)
            if effect_low != effect_high and self.running():
                try:
                    self.check_stable(op, effect_low, effect_high)
                except ModelError as error:
                    raise self.name_access(error, line)
            elif effect_low != effect_high and op.op == "W" and op.addr == CTRL:
                try:
                    self.check_release(op, effect_low, effect_high)
                except ModelError as error:
                    raise self.name_access(error, line)
            self.now = effect_low
            self.effect_high = effect_high
            before = self.irq_seen
            self.apply(op)
            span = WRITE_SPAN if op.op == "W" else READ_SPAN
            if op.addr == MODEL_DATA:
                span = MODEL_WRITE_SPAN if op.op == "W" else MODEL_READ_SPAN
            if op.resp == SLVERR:
                # REFUSED is an event in the cycle before the response, which may come late
                self.trace_irq(0, index, "R")
                if self.irq_seen != before:
                    self.irq_windows.append((effect_low, high + span, before[0], None))
            self.trace_irq(2, index, "O")
            if effect_high > effect_low and (self.irq_seen != before or (
                    op.op == "W" and op.addr in (IRQ_STATUS, IRQ_ENABLE))):
                self.irq_windows.append((effect_low, effect_high, before[0], line))
            done_low, done_high = low + 2, high + span

    def name_access(self, error, line):
        if line is not None:
            error.line = line
            error.access = access(self.ops[line - 1])
        return error

    def retime(self, op, cycle):
        """Give an untimed access the slot and phase of cycle, and return the cycle."""
        slot = max(0, cycle // SLOT_CYCLES)
        while slot > 0 and slot_marker(slot, self.stream) > cycle:
            slot -= 1
        while slot_marker(slot + 1, self.stream) <= cycle:
            slot += 1
        op.slot, op.phase = slot, cycle - slot_marker(slot, self.stream)
        return cycle

    def read_after_write(self, write, read, accepted):
        """Cycle in which a read presented read.phase cycles after a timed write counts as
        accepted, or None when the write's response cycle is not known."""
        block = not (self.monitor.owns(write.addr) or write.addr in playback.REGISTERS
                     or write.addr in MODEL_STORE_REGISTERS)
        if write.slot is None or not block:
            if read.phase:
                raise ModelError("a read presented after a write needs a timed write answered "
                                 "by the register block")
            return None
        # The host takes the write response as soon as it rises in A + 2. A read presented
        # with the write counts from that cycle, and a later one waits for the idle slave.
        taken = accepted + 2
        if read.phase == 0:
            return taken
        return max(accepted + read.phase, taken + 1)

    def reset_after_access(self, ops, index):
        """First low cycle of a hardware reset after a timed model load write, which it can drop,
        or after a timed model read-back, which leaves the banks as they were."""
        previous = ops[index - 1] if index > 0 else None
        if (previous is None or previous.op not in ("W", "R") or previous.addr != MODEL_DATA
                or previous.slot is None):
            raise ModelError("a hardware reset placed after an access must follow a timed MODEL_DATA "
                             "write or read")
        if ops[index].after < 1:
            raise ModelError("a hardware reset after an access begins in A + 1 or later")
        accepted = slot_marker(previous.slot, self.stream) + previous.phase
        after = ops[index].after
        if previous.op == "R" or previous.resp != OKAY:
            return accepted + after
        shadow, address, old = self.last_load
        # Global items reach their memory a cycle before the items of the tree engines
        if after < (5 if address < image.ENGINE_BASE else 6):
            if old is None:
                raise ModelError("a load write dropped by a hardware reset leaves an item never loaded")
            self.stored[shadow][address] = old
            self.shapes[shadow] = None
            self.views[shadow].invalidate(address)
        return accepted + after

    def check_release(self, op, low, high):
        """An untimed write that clears SOFT_RESET, performed in low to high, must lock at the same marker."""
        if op.data & regmap.CTRL_SOFT_RESET_MASK:
            return
        # A marker in A + 2 or later locks, so one in low + 1 to high locks only for the earlier cycles
        for k, record in enumerate(self.stream):
            marker = slot_marker(k, self.stream)
            if low + 1 <= marker <= high and record.marker_kind != MARKER_MISSING:
                raise ModelError(f"untimed write clearing CTRL.SOFT_RESET, accepted in {low - 1} to "
                                 f"{high - 1}, locks the sequencer at the marker of slot {k} "
                                 f"(cycle {marker}) only when accepted by {marker - 2}")

    def check_stable(self, op, low, high):
        if self.monitor.owns(op.addr):
            self.monitor.check_stable(op, low, high)
            return
        if op.addr in playback.REGISTERS and op.op in ("R", "W"):
            self.playback.check_stable(op, low, high)
            return

        # Nothing happens in the window, so any cycle in it gives the same result
        quiet = {"lock_cfg": LOCK_CFG, "lane_lock": LANE_LOCKED, "default_sample": DEFAULT_DECISION}
        if op.op == "R" and op.addr == STATUS:
            high += 3
        pending = [e for e in self.events if low <= e[0] < high
                   and not getattr(e[3], "discarded", False) and (e[2] != "irq" or op.addr == IRQ_STATUS)
                   and quiet.get(e[2], op.addr) == op.addr]
        if op.addr != CTRL and not pending:
            return
        if op.op == "R" and op.addr in (ID, CONFIG, VERSION, CTRL, LMIN, RX_OFFSET, LATENCY, LOCK_CFG,
                                        LANE_ENABLE, DEFAULT_DECISION, IRQ_ENABLE):
            return
        if op.op == "W" and op.addr in READ_ONLY:
            return
        if op.op == "W" and op.addr in (MODEL_ADDR, MODEL_WDATA_HI, MODEL_INJECT_LO, MODEL_INJECT_HI):
            return
        if op.op == "W" and op.addr == MODEL_DATA:
            if (self.draining or self.armed) and self.events_between(low, high - 1, ("drain_end",)):
                raise ModelError("model write may meet the end of a drain")
            if self.armed and any(self.stream[e[3]].true_xid == self.armed_xid
                                  for e in self.events_between(low + 2, high + 1, ("slot",))):
                raise ModelError("model write may meet the start of the swap slot")
            return
        if op.op == "W" and op.addr in TRIG_AT:
            if self.commit_pending and self.events_between(low, high + 1, ("menu_cut", "decide")):
                raise ModelError("menu write may meet the commit")
            return
        if op.op == "W" and op.addr in (RX_OFFSET, LATENCY) and not self.soft_reset:
            return
        raise ModelError(f"untimed {op.op} {op.addr:#06x} while the datapath runs")

    def apply(self, op):
        if op.op == "W":
            op.resp = self.write(op.addr, op.data)
            if op.expect is not None and op.expect != op.resp:
                raise ModelError(f"write {op.addr:#06x} {op.note}: response {op.resp}, "
                                 f"case expects {op.expect}")
        elif op.op == "R":
            op.read, op.resp = self.read(op.addr)
            if self.monitor.owns(op.addr):
                op.mask &= self.monitor.last_mask
