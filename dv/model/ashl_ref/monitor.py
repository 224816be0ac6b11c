"""Monitor model: rate counters and spy buffer, fed by released crossings."""

from . import regmap
from .regmap import (RATE_PRE_ACCEPT, RATE_POST_ACCEPT, RATE_FLAGGED, RATE_INTERVAL, RATE_STATUS,
                     SPY_CTRL, SPY_TRIG, SPY_POST, SPY_STATUS, SPY_ADDR, SPY_DATA)

NUM_TRIG = regmap.NUM_TRIG
RATE_PRE = regmap.RATE_PRE(0)
RATE_POST = regmap.RATE_POST(0)
SPY_REGISTERS = (SPY_CTRL, SPY_TRIG, SPY_POST, SPY_STATUS, SPY_ADDR, SPY_DATA)

# End of the rate and spy pages
PAGES_END = regmap.PB_CTRL

REGISTERS = {"RATE_PRE_ACCEPT": RATE_PRE_ACCEPT, "RATE_POST_ACCEPT": RATE_POST_ACCEPT,
             "RATE_FLAGGED": RATE_FLAGGED, "RATE_INTERVAL": RATE_INTERVAL,
             "RATE_STATUS": RATE_STATUS, "SPY_CTRL": SPY_CTRL, "SPY_TRIG": SPY_TRIG,
             "SPY_POST": SPY_POST, "SPY_STATUS": SPY_STATUS, "SPY_ADDR": SPY_ADDR,
             "SPY_DATA": SPY_DATA}
REGISTERS.update({f"RATE_PRE{b}": regmap.RATE_PRE(b) for b in range(NUM_TRIG)})
REGISTERS.update({f"RATE_POST{b}": regmap.RATE_POST(b) for b in range(NUM_TRIG)})

# Snapshot registers in read order
SNAPSHOTS = ([regmap.RATE_PRE(b) for b in range(NUM_TRIG)] + [regmap.RATE_POST(b) for b in range(NUM_TRIG)]
             + [RATE_PRE_ACCEPT, RATE_POST_ACCEPT, RATE_FLAGGED])

IRQ_RATE_DONE = regmap.bit_of("IRQ_RATE_DONE")
IRQ_SPY_FROZEN = regmap.bit_of("IRQ_SPY_FROZEN")
FLAG_MISSING = 5

IDLE, ARMED, TRIGGERED, FROZEN = (regmap.SPY_STATE_IDLE, regmap.SPY_STATE_ARMED, regmap.SPY_STATE_TRIGGERED,
                                  regmap.SPY_STATE_FROZEN)
ARM, FORCE, STOP = regmap.SPY_CTRL_ARM, regmap.SPY_CTRL_FORCE, regmap.SPY_CTRL_STOP

RECORDS = regmap.SPY_RECORDS
WORDS = regmap.SPY_WORDS
COUNT_MASK = regmap.RATE_COUNT_MASK
TRIG_MASK = (regmap.SPY_TRIG_MASK_MASK | regmap.SPY_TRIG_ERROR | regmap.SPY_TRIG_MATCH
             | regmap.SPY_TRIG_XID_MASK)
ADDR_MASK = regmap.SPY_ADDR_WORD_MASK | regmap.SPY_ADDR_RECORD_MASK
FULL = 0xFFFFFFFF
VALID = regmap.SPY_RECORD_VALID


def refuse_case(message):
    from .system import ModelError
    raise ModelError(message)


class Monitor:
    def __init__(self, block):
        self.block = block
        self.pending = []

        # Rate counters
        self.interval = 0
        self.seen = 0
        self.live = self.zero_counts()
        self.snapshot = self.zero_counts()
        self.intervals = 0

        # Spy buffer
        self.state = IDLE
        self.trig = 0
        self.post = 0
        self.addr = 0
        self.records = []
        self.post_left = 0
        self.force_from = None
        self.last_mask = FULL

    @staticmethod
    def zero_counts():
        return {"pre": [0] * 8, "post": [0] * 8, "pre_accept": 0, "post_accept": 0, "flagged": 0}

    def owns(self, addr):
        return RATE_PRE <= addr < PAGES_END

    def listed(self, addr):
        return addr in SNAPSHOTS or addr in (RATE_INTERVAL, RATE_STATUS) or addr in SPY_REGISTERS

    # Crossings

    def start(self, crossing):
        """Keep the features the crossing broadcasts, which come from the words as received."""
        crossing.spy_features = list(crossing.result["features"])

    def release(self, crossing):
        now = self.block.now
        # A freeze comes before a SPY_CTRL command that takes effect in the same cycle
        command = [entry for entry in self.pending if entry[0] == now and entry[1] == SPY_CTRL]
        if command and self.freezes(crossing, now):
            self.pending = [entry for entry in self.pending if entry not in command]
            self.flush(now)
            self.count(crossing)
            self.record(crossing, now)
            for when, addr, data in command:
                self.perform(when, addr, data)
            # The freezing crossing is also the first record of the capture that ARM starts
            if command[0][2] == ARM:
                self.record(crossing, now)
        else:
            self.flush(now)
            self.count(crossing)
            self.record(crossing, now)
        if getattr(self, "idle_after", None) == now:
            self.spy_reset()

    def count(self, crossing):
        if not self.interval:
            return
        live = self.live
        word = crossing.word[0]
        if crossing.flags:
            live["flagged"] += 1
        else:
            candidates = crossing.candidates
            for bit in range(8):
                live["pre"][bit] += candidates >> bit & 1
                live["post"][bit] += word >> bit & 1
            live["pre_accept"] += int(candidates != 0)
            live["post_accept"] += word >> 8 & 1
        self.seen += 1
        if self.seen == self.interval:
            crossing.rate_end = self.interval
            self.snapshot = live
            self.live = self.zero_counts()
            self.seen = 0
            self.intervals = (self.intervals + 1) & regmap.RATE_STATUS_MASK
            self.block.irq |= 1 << IRQ_RATE_DONE

    def record(self, crossing, now):
        if self.state not in (ARMED, TRIGGERED):
            return
        word = crossing.word[0]
        self.records.append((crossing, self.record_words(crossing)))
        self.records = self.records[-RECORDS:]

        if self.state == ARMED:
            forced = self.force_from is not None and self.force_from <= now
            causes = (int((word & regmap.field(self.trig, "SPY_TRIG_MASK")) != 0)
                      | int(bool(self.trig & regmap.SPY_TRIG_ERROR and crossing.flags != 0)) << 1
                      | int(self.matches(crossing)) << 2
                      | int(forced) << 3)
            if not causes:
                return
            crossing.spy_causes = causes
            self.state = TRIGGERED
            self.post_left = self.post
            self.force_from = None
        else:
            self.post_left -= 1
        if self.post_left == 0:
            self.state = FROZEN
            self.block.irq |= 1 << IRQ_SPY_FROZEN

    def hits(self, crossing, now):
        word = crossing.word[0]
        forced = self.force_from is not None and self.force_from <= now
        return ((word & regmap.field(self.trig, "SPY_TRIG_MASK")) != 0
                or (self.trig & regmap.SPY_TRIG_ERROR and crossing.flags != 0)
                or self.matches(crossing)
                or forced)

    def matches(self, crossing):
        return bool(self.trig & regmap.SPY_TRIG_MATCH
                    and crossing.xid == regmap.field(self.trig, "SPY_TRIG_XID"))

    def freezes(self, crossing, now):
        if self.state == TRIGGERED:
            return self.post_left == 1
        return self.state == ARMED and self.post == 0 and self.hits(crossing, now)

    def record_words(self, crossing):
        word, mon0, mon1, mon2 = crossing.word
        features = crossing.spy_features
        values = [(features[2 * w] & 0xFFFF) | ((features[2 * w + 1] & 0xFFFF) << 16)
                  for w in range(32)]
        values += [mon1 & FULL, mon1 >> 32, mon2 & FULL, mon2 >> 32, word,
                   ((mon0 >> 32) & 0xFFFF) | VALID]
        masks = [FULL] * WORDS
        if crossing.flags >> FLAG_MISSING & 1:
            masks[:32] = [0] * 32
        return values, masks

    # Resets

    def soft_reset(self, last_release=None):
        """A crossing released in the first reset cycle counts in the new interval,
        and is recorded and can freeze the buffer before the spy buffer goes idle."""
        self.flush(self.block.now)
        self.live = self.zero_counts()
        self.seen = 0
        self.idle_after = last_release
        if last_release is None:
            self.spy_reset()

    def spy_reset(self):
        self.idle_after = None
        if self.state in (ARMED, TRIGGERED):
            self.to_idle()

    def to_idle(self):
        self.state = IDLE
        self.records = []
        self.force_from = None

    # Host writes take effect for crossings released from A + 2 of a write accepted in A

    def flush(self, now):
        due = [entry for entry in self.pending if entry[0] <= now]
        self.pending = [entry for entry in self.pending if entry[0] > now]
        for when, addr, data in due:
            self.perform(when, addr, data)

    def write(self, addr, data):
        block = self.block
        self.flush(block.now)
        if not self.listed(addr):
            return block.refuse()
        if addr in (SPY_TRIG, SPY_POST):
            if self.state in (ARMED, TRIGGERED):
                return block.refuse()
            if addr == SPY_TRIG:
                self.trig = data & TRIG_MASK
            else:
                self.post = data & regmap.SPY_POST_MASK
            return 0
        if addr == SPY_ADDR:
            if regmap.field(data, "SPY_ADDR_WORD") >= WORDS:
                return block.refuse()
            self.addr = data & ADDR_MASK
            return 0
        if addr == SPY_CTRL:
            command = data & (ARM | FORCE | STOP)
            if command not in (0, ARM, FORCE, STOP):
                return block.refuse()
            if command:
                self.pending.append((block.now + 1, addr, command))
            return 0
        if addr == RATE_INTERVAL:
            self.pending.append((block.now + 1, addr, data & COUNT_MASK))
            return 0
        return 0

    def perform(self, when, addr, data):
        if addr == RATE_INTERVAL:
            # An interval ended by the crossing of A + 1 has already taken its snapshot
            self.interval = data
            self.live = self.zero_counts()
            self.seen = 0
        elif data == ARM:
            self.to_idle()
            self.state = ARMED
        elif data == STOP:
            self.to_idle()
        elif data == FORCE and self.state == ARMED:
            self.force_from = when

    def read(self, addr):
        self.flush(self.block.now)
        self.last_mask = FULL
        if addr in SNAPSHOTS:
            index = SNAPSHOTS.index(addr)
            snapshot = self.snapshot
            values = snapshot["pre"] + snapshot["post"] + [
                snapshot["pre_accept"], snapshot["post_accept"], snapshot["flagged"]]
            return values[index], 0
        if addr == RATE_INTERVAL:
            return self.interval, 0
        if addr == RATE_STATUS:
            return self.intervals, 0
        if addr == SPY_CTRL:
            return self.state, 0
        if addr == SPY_TRIG:
            return self.trig, 0
        if addr == SPY_POST:
            return self.post, 0
        if addr == SPY_ADDR:
            return self.addr, 0
        if addr == SPY_STATUS:
            count = len(self.records)
            if not count:
                return 0, 0
            return (regmap.place(self.records[-1][0].xid, "SPY_STATUS_XID")
                    | regmap.place(count, "SPY_STATUS_VALID")), 0
        if addr == SPY_DATA:
            if self.state != FROZEN:
                self.last_mask = 0
                return 0, self.block.refuse()
            record = regmap.field(self.addr, "SPY_ADDR_RECORD")
            word = regmap.field(self.addr, "SPY_ADDR_WORD")
            value, mask = self.record_word(record, word)
            self.last_mask = mask
            word += 1
            if word == WORDS:
                word, record = 0, (record + 1) % RECORDS
            self.addr = regmap.SPY_ADDR_VALUE(record, word)
            return value, 0
        return 0, self.block.refuse()

    def record_word(self, record, word):
        index = record - (RECORDS - len(self.records))
        if index < 0:
            return 0, FULL
        values, masks = self.records[index][1]
        return values[word], masks[word]

    # Untimed accesses

    def check_stable(self, op, low, high):
        """Raise when an untimed access could see or change a different state within [low, high]."""
        self.flush(low)
        if not self.listed(op.addr):
            return
        if op.addr == SPY_ADDR or (op.addr in (SPY_TRIG, SPY_POST, RATE_INTERVAL) and op.op == "R"):
            return
        releases = self.releases_between(low, high + 1)
        depends = True
        if op.addr in SNAPSHOTS or op.addr == RATE_STATUS:
            if op.op == "W":
                return
            depends = self.interval != 0 and self.seen + releases >= self.interval
        elif op.addr == RATE_INTERVAL:
            depends = bool(releases)
        elif self.state in (IDLE, FROZEN):
            depends = op.op == "W" and op.addr == SPY_CTRL and op.data & ARM
        elif (op.op == "W" and op.addr == SPY_CTRL and op.data & (ARM | FORCE | STOP) == FORCE
              and self.state == TRIGGERED):
            depends = False
        if not depends:
            return
        if releases:
            refuse_case(f"untimed {op.op} {op.addr:#06x} may meet a release in cycles "
                        f"{low} to {high + 1}")

    def releases_between(self, low, high):
        """Crossings that may be released in [low, high], counting slots not started yet."""
        block = self.block
        after = block.rx + 10 + block.latency
        started = sum(1 for event in block.events_between(low, high, ("release",))
                      if not event[3].discarded)
        return started + len(block.events_between(low - after, high - after, ("slot",)))
