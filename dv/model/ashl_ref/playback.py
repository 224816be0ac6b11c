"""Playback injector: image memory, arm and stop, and the receiver's view of the links."""

import copy

from . import crc, regmap
from .regmap import PB_CTRL, PB_CFG, PB_ADDR, PB_DATA_LO, PB_DATA_HI
REGISTERS = (PB_CTRL, PB_CFG, PB_ADDR, PB_DATA_LO, PB_DATA_HI)
REGISTER_NAMES = {"PB_CTRL": PB_CTRL, "PB_CFG": PB_CFG, "PB_ADDR": PB_ADDR,
                  "PB_DATA_LO": PB_DATA_LO, "PB_DATA_HI": PB_DATA_HI}

FRAME_WORDS = 11
IMAGE_FRAMES = regmap.PB_FRAMES
IMAGE_WORDS = IMAGE_FRAMES * FRAME_WORDS
MASK48 = (1 << 48) - 1
IRQ_PB_DONE = regmap.bit_of("IRQ_PB_DONE")
OKAY = 0

IDLE, ARMED, RUNNING = "idle", "armed", "running"


def model_error(message):
    from .system import ModelError
    return ModelError(message)


def frames_of(cfg):
    return min(max(regmap.field(cfg, "PB_CFG_FRAMES"), 1), IMAGE_FRAMES)


def skew_of(cfg):
    return min(regmap.field(cfg, "PB_CFG_SKEW"), 8)


def played_words(stored, xid, keep):
    """Eleven words as the injector presents them, and the checks they fail."""
    words = list(stored)
    if not keep:
        words[0] = (words[0] & ~(0xFFF << 48)) | ((xid & 0xFFF) << 48)
        words[10] &= MASK48
        words[10] |= frame_crc(words) << 48
        return words, frozenset()
    errors = set()
    if frame_crc(words) != words[10] >> 48:
        errors.add("crc")
    if (words[0] >> 48) & 0xFFF != xid:
        errors.add("xid")
    return words, frozenset(errors)


def frame_crc(words):
    value = crc.INIT
    for index, word in enumerate(words):
        value = crc.crc16_bits(word & MASK48 if index == FRAME_WORDS - 1 else word, 64, value)
    return value


class Span:
    """One playback from its arm: slots played, configuration and image."""

    def __init__(self, first_slot, cfg, image, rx_offset, stream=None):
        self.first_slot = first_slot
        self.stream = stream
        self.frames = frames_of(cfg)
        self.skew = skew_of(cfg)
        self.keep = bool(cfg & regmap.PB_CFG_KEEP)
        count = regmap.field(cfg, "PB_CFG_COUNT")
        self.last_slot = first_slot + count - 1 if count else None
        self.image = image
        self.rx = rx_offset
        self.cut = None
        self.stopped = False

    def frame_start(self, slot):
        from .system import slot_marker
        return slot_marker(slot, self.stream) + self.rx - self.skew

    @property
    def first(self):
        return self.frame_start(self.first_slot)

    @property
    def end(self):
        """Last cycle of the last played crossing, None while it runs open-ended."""
        if self.last_slot is None:
            return None
        return self.frame_start(self.last_slot) + FRAME_WORDS - 1

    @property
    def last_seen(self):
        """Last cycle in which the receiver sees the injector."""
        ends = [c for c in (self.end, None if self.cut is None else self.cut - 1) if c is not None]
        return min(ends) if ends else float("inf")


class Playback:
    def __init__(self, block):
        self.block = block
        self.image = [[None] * IMAGE_WORDS for _ in range(16)]
        self.spans = []
        self.current = None
        self.cfg = 0
        self.addr = 0
        self.data_lo = 0

    # Resets

    def hardware_reset(self):
        self.stop_now(self.block.now)
        self.cfg = 0
        self.addr = 0
        self.data_lo = 0

    def soft_reset(self, first):
        self.stop_now(first)

    def stop_now(self, first):
        """Either reset disarms and ends playback, and drops PB_DONE when its first cycle is E or earlier."""
        span = self.current
        self.current = None
        if span is None:
            return
        if span.end is not None and first > span.end:
            return
        now = self.block.now
        if now < span.first:
            self.spans.remove(span)
        else:
            span.cut = now
        self.block.refresh_lanes()

    # State

    def state(self, now):
        """IDLE, ARMED or RUNNING as an access performed in cycle now sees it."""
        # Armed runs to B - 1 and running from B to E, so a read accepted in B - 1
        # reads running and a write accepted in E is performed
        span = self.current
        if span is None:
            return IDLE
        if now < span.first:
            return ARMED
        if span.end is None or now <= span.end:
            return RUNNING
        return IDLE

    def busy(self, now):
        return self.state(now) != IDLE

    def on_event(self, payload):
        span, end = payload
        if span is self.current and span.end == end:
            self.block.irq |= 1 << IRQ_PB_DONE

    def schedule_done(self, span):
        if span.end is not None:
            self.block.push(span.end, "playback", (span, span.end))

    # Host access

    def write(self, addr, data):
        block = self.block
        now = block.now
        if addr == PB_CTRL:
            return self.control(data)
        if self.busy(now):
            return block.refuse()
        if addr == PB_CFG:
            self.cfg = data & (regmap.PB_CFG_FRAMES_MASK | regmap.PB_CFG_SKEW_MASK | regmap.PB_CFG_KEEP
                               | regmap.PB_CFG_COUNT_MASK)
        elif addr == PB_ADDR:
            self.addr = data & (regmap.PB_ADDR_WORD_MASK | regmap.PB_ADDR_LANE_MASK)
        elif addr == PB_DATA_LO:
            self.data_lo = data & 0xFFFFFFFF
        else:
            word = regmap.field(self.addr, "PB_ADDR_WORD")
            if word >= IMAGE_WORDS:
                return block.refuse()
            lane = regmap.field(self.addr, "PB_ADDR_LANE")
            self.image[lane][word] = ((data & 0xFFFFFFFF) << 32) | self.data_lo
            self.addr = (self.addr & ~regmap.PB_ADDR_WORD_MASK) | ((word + 1) % IMAGE_WORDS)
        return OKAY

    def control(self, data):
        block = self.block
        now = block.now
        start, stop = int(bool(data & regmap.PB_CTRL_START)), int(bool(data & regmap.PB_CTRL_STOP))
        if start and stop:
            return block.refuse()
        if not start and not stop:
            return OKAY
        if start:
            if self.busy(now) or block.soft_reset:
                return block.refuse()
            if not block.locked:
                return block.refuse()
        elif self.state(now) != RUNNING or self.current.stopped:
            return block.refuse()
        ahead, slot = self.ahead(regmap.field(data, "PB_CTRL_XID"))
        if ahead < 4 or ahead > 2047:
            return block.refuse()
        if start:
            span = Span(slot + ahead, self.cfg, copy.deepcopy(self.image), block.rx, block.stream)
            self.check_loaded(span)
            self.spans.append(span)
            self.current = span
        else:
            span = self.current
            span.stopped = True
            last = slot + ahead - 1
            if span.last_slot is not None and span.last_slot <= last:
                return OKAY
            span.last_slot = last
        self.schedule_done(span)
        block.refresh_lanes()
        return OKAY

    def ahead(self, xid):
        """Slots from the one that holds now (A + 1) to xid, with that slot's index."""
        from .system import slot_marker
        now = self.block.now
        stream = self.block.stream
        slot = max(k for k in range(len(stream)) if slot_marker(k, stream) <= now)
        return (xid - stream[slot].true_xid) % 4096, slot

    def check_loaded(self, span):
        used = span.frames * FRAME_WORDS
        for lane in range(16):
            if any(word is None for word in span.image[lane][:used]):
                raise model_error(f"playback of lane {lane} uses image words never written")

    def read(self, addr):
        now = self.block.now
        if addr == PB_CTRL:
            state = self.state(now)
            return ((regmap.PB_STATUS_ARMED if state == ARMED else 0)
                    | (regmap.PB_STATUS_RUNNING if state == RUNNING else 0)), OKAY
        if addr == PB_CFG:
            return self.cfg, OKAY
        if addr == PB_ADDR:
            return self.addr, OKAY
        if addr == PB_DATA_LO:
            return self.data_lo, OKAY
        return 0, OKAY

    def check_stable(self, op, low, high):
        """An untimed access must find the same state anywhere in low to high."""
        if op.op == "R" and op.addr != PB_CTRL:
            return
        if op.op == "W" and op.addr == PB_CTRL and not self.block.soft_reset:
            raise model_error("untimed PB_CTRL write while the datapath runs")
        times = range(low, high + 1)
        if op.addr == PB_CTRL:
            states = {self.state(t) for t in times}
        else:
            states = {self.busy(t) for t in times}
        if len(states) > 1:
            raise model_error(f"untimed access to {op.addr:#06x} may meet a playback state change")

    # Receiver view

    def view(self, lane, frames):
        if not self.spans:
            return frames
        from .system import KIND_CRC, KIND_XID
        kinds = {"crc": KIND_CRC, "xid": KIND_XID}
        stream = self.block.stream
        shown = [f for f in frames
                 if not any(span.first <= f[0] <= span.last_seen for span in self.spans)]
        for span in self.spans:
            slot = span.first_slot
            while slot < len(stream) and span.frame_start(slot) <= span.last_seen:
                frame = (slot - span.first_slot) % span.frames
                stored = span.image[lane][FRAME_WORDS * frame:FRAME_WORDS * (frame + 1)]
                words, errors = played_words(stored, stream[slot].true_xid, span.keep)
                start = span.frame_start(slot)
                shown.append([start, slot, frozenset(kinds[e] for e in errors),
                              list(range(start, start + FRAME_WORDS)), [w & MASK48 for w in words]])
                slot += 1
        shown.sort(key=lambda frame: frame[0])
        return shown

    def finish(self):
        """Garbage on the links must lie wholly inside a played span."""
        from .system import FAULT_GARBAGE, slot_marker
        for k, record in enumerate(self.block.stream):
            for lane, (skew, fault, _) in enumerate(record.lanes):
                if fault != FAULT_GARBAGE:
                    continue
                first = slot_marker(k, self.block.stream) + self.block.rx - skew
                if not any(span.first <= first and first + FRAME_WORDS - 1 <= span.last_seen
                           for span in self.spans):
                    raise model_error(f"garbage in slot {k} lane {lane} is outside playback")
