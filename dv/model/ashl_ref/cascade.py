"""Cascade top: partial-score beats, partner input, result words and registers."""

import numpy as np

from . import batch, datapath, image, models, regmap, system, xform

L_MIN_BASE = regmap.L_MIN_CASCADE_BASE
DRAIN_CYCLES = regmap.DRAIN_CYCLES_CASCADE
PARTIAL_AFTER_T0 = 37
DEADLINE_AFTER_T0 = 39
KEEP = 4
SUM_W = 26
SUM_MASK = (1 << SUM_W) - 1
VARIANT = regmap.place(1, "CONFIG_CASCADE")

CASCADE_BIT = 1 << system.FLAG_CASCADE
XFORM_BIT = 1 << system.FLAG_XFORM
# Flags a chip has gathered when its sums are formed, and the partner flags it takes
PARTIAL_FLAGS = (1 << system.FLAG_LINK) | (1 << system.FLAG_LOCK) | (1 << system.FLAG_MARKER)
PARTNER_FLAGS = PARTIAL_FLAGS | (1 << system.FLAG_MODEL)

# Partner conditions for coverage
(PARTNER_NONE, PARTNER_ON_TIME, PARTNER_LATE, PARTNER_MISSING, PARTNER_OTHER_ID,
 PARTNER_OTHER_GENERATION, PARTNER_FLAGGED, PARTNER_IGNORED) = range(8)

# Rate registers, absent on the cascade top
RATE_FIRST = regmap.RATE_PRE(0)
RATE_LAST = regmap.RATE_STATUS


def wait_of(cfg):
    return regmap.field(cfg, "CASCADE_WAIT")


def missing_register(addr):
    if addr in (system.DEFAULT_DECISION, system.MENU_COMMIT, system.MENU_STATUS):
        return True
    if addr in system.TRIG_AT:
        return True
    return RATE_FIRST <= addr <= RATE_LAST


# Beats

def partial_beats(xid, flags, generation, sums):
    beat0 = xid | (flags << 12) | (generation << 20)
    beat1 = (1 << 62) | (sums[0] & SUM_MASK) | ((sums[1] & SUM_MASK) << SUM_W)
    beat2 = (2 << 62) | (sums[2] & SUM_MASK) | ((sums[3] & SUM_MASK) << SUM_W)
    return [beat0, beat1, beat2]


def sign_sum(value):
    return xform.sign_extend(value & SUM_MASK, SUM_W)


class Word:
    """A partner word as assembled from its three beats."""

    def __init__(self, beat0):
        self.xid = beat0 & 0xFFF
        self.flags = (beat0 >> 12) & 0xFF
        self.generation = (beat0 >> 20) & 0xFFFF
        self.sums = [0, 0, 0, 0]
        self.next_beat = 1
        self.last = None

    def add(self, beat, data):
        low, high = sign_sum(data), sign_sum(data >> SUM_W)
        self.sums[2 * beat - 2] = low
        self.sums[2 * beat - 1] = high


def split_words(beats):
    """Group (cycle, data) beats of a partial-score output into words, a cut word included."""
    words = []
    for cycle, data in beats:
        if data >> 62 == 0:
            words.append([])
        elif not words or words[-1][-1][0] != cycle - 1:
            raise system.ModelError(f"partial-score beat without its beat 0 in cycle {cycle}")
        words[-1].append((cycle, data))
    return words


# Bank view with the class sums

class CascadeView(datapath.BankView):
    """Bank view whose results also carry the unsaturated class sums and their SECDED state."""

    def result(self, words, slot, lane_enable):
        if self.batch is None or self.batch[2] is not words or self.batch[1] != lane_enable or \
                not self.batch[0] <= slot < self.batch[0] + len(self.batch[3]):
            block = words[slot:slot + datapath.BLOCK_SLOTS]
            decoded = batch.Decoded.from_stored(self.stored, self.cache)
            results = batch.evaluate_many(decoded, block, lane_enable)
            self.add_sums(decoded, results, block, lane_enable)
            self.batch = (slot, lane_enable, words, results)
        found = self.batch[3][slot - self.batch[0]]
        if found is None:
            raise KeyError(f"slot {slot} uses an item never loaded")
        return found

    def add_sums(self, decoded, results, words, lane_enable):
        early_items = ([image.FEATDEF + i for i in range(128)] + [image.OBJ_THRESH + t for t in range(4)]
                       + [image.BASE + c for c in range(4)])
        for e in range(image.NUM_ENGINES):
            base = image.engine_base(e)
            early_items += [base + image.WINDOWS] + [base + image.ROOT + j for j in range(image.TREES)]
        shared = int(np.bitwise_or.reduce(decoded.status[early_items]))
        if shared & batch.MISSING:
            return
        values = batch.features(decoded, words, lane_enable)
        totals, status = batch.trees(decoded, values)
        bases = np.array([xform.sign_extend(decoded.word(image.BASE + c), 16) for c in range(4)])
        sums = (bases + totals).tolist()
        for row, result in enumerate(results):
            if result is None:
                continue
            result["sums"] = sums[row]
            result["early_dbe"] = bool((int(status[row]) | shared) & 2)


# The chip

class CascadeBlock(system.Block):
    """A cascade chip, with (cycle, data) input beats on casc_in."""

    drain_cycles = DRAIN_CYCLES

    def __init__(self, stream, rx_offset, latency, input_beats=(), outputs_only=False):
        self.input_beats = sorted(input_beats)
        self.outputs_only = outputs_only
        self.partial = []
        super().__init__(stream, rx_offset, latency)
        self.views = [CascadeView(self.stored[0]), CascadeView(self.stored[1])]
        for cycle, data in self.input_beats:
            self.push(cycle, "casc_beat", data)

    def hardware_reset(self):
        self.kept = {}
        self.assembly = None
        self.completed = []
        self.missed = {}
        super().hardware_reset()

    # Crossings

    def start_crossing(self, k, record):
        super().start_crossing(k, record)
        crossing = self.in_flight[-1]
        result = crossing.result
        crossing.flags &= ~XFORM_BIT
        crossing.early = 1 << system.FLAG_MODEL if result["early_dbe"] else 0
        t0 = crossing.start + self.rx + 10
        crossing.partial_at = t0 + PARTIAL_AFTER_T0
        crossing.cut = None
        crossing.ignore = bool(self.regs[system.CASCADE_CFG] & regmap.CASCADE_IGNORE_MASK) or self.outputs_only
        crossing.deadline = t0 + DEADLINE_AFTER_T0 + wait_of(self.regs[system.CASCADE_CFG])
        self.partial.append(crossing)
        self.push(crossing.deadline, "deadline", crossing)

    def on_lane_lock(self, crossing):
        """Beat 0 carries the flags as judged in T0 + 2, LOCK included."""
        super().on_lane_lock(crossing)
        crossing.early |= crossing.flags & PARTIAL_FLAGS

    def on_deadline(self, crossing):
        if crossing.discarded:
            return
        own = crossing.result
        word = self.kept.pop(crossing.xid, None)
        flags = crossing.flags
        crossing.partner_flags = 0
        if crossing.ignore:
            scores = own["scores"]
            crossing.partner = PARTNER_IGNORED
        else:
            if word is None:
                flags |= CASCADE_BIT
                others = [xid for cycle, xid in self.completed
                          if cycle > crossing.deadline - system.SLOT_CYCLES and xid != crossing.xid]
                crossing.partner = PARTNER_OTHER_ID if others else PARTNER_MISSING
                self.missed[crossing.xid] = crossing
            else:
                partner = word.flags & PARTNER_FLAGS
                crossing.partner_flags = partner
                flags |= partner
                if partner or word.generation != own["generation"]:
                    flags |= CASCADE_BIT
                crossing.partner = (PARTNER_FLAGGED if partner else PARTNER_OTHER_GENERATION
                                    if word.generation != own["generation"] else PARTNER_ON_TIME)
            scores = [xform.sat(own["sums"][c] + (word.sums[c] if word else 0), 16) for c in range(4)]

        # Flagged or not, a taken partner word adds into the sums the transform sees
        config = self.xform_config(crossing.bank)
        outputs, scores_out, xform_flag = xform.transform(scores, config)
        if xform_flag:
            flags |= XFORM_BIT
        crossing.flags = flags
        crossing.result = dict(own, scores=scores_out, outputs=outputs, xform=xform_flag)

    def xform_config(self, bank):
        view = self.views[bank]
        return xform.decode_items({address: view.decoded(address)[0] for address in batch.TRANSFORM_ITEMS})

    def on_decide(self, crossing):
        if crossing.discarded:
            return
        crossing.word = self.decision(crossing)

    def decision(self, crossing):
        flags = crossing.flags
        result = crossing.result
        word = (crossing.xid << 20) | (flags << 12) | (crossing.bank << 9)
        mon0 = crossing.xid | (crossing.bank << 12) | (flags << 16) | (result["generation"] << 32)
        mon1 = mon2 = 0
        if not flags:
            for c in range(4):
                mon1 |= (result["scores"][c] & 0xFFFF) << (16 * c)
                mon2 |= (result["outputs"][c] & 0xFFFF) << (16 * c)
        return word, mon0, mon1, mon2

    def on_release(self, crossing):
        if not crossing.discarded and crossing.flags & CASCADE_BIT:
            self.count(system.CASCADE_ERRORS)
            self.irq |= 1 << system.IRQ_CASCADE_ERROR
        super().on_release(crossing)

    def count_model_events(self, crossing):
        """Partner flags act as the chip's own where the decision leaves."""
        super().count_model_events(crossing)
        partner = getattr(crossing, "partner_flags", 0)
        if partner & (1 << system.FLAG_LINK):
            self.irq |= 1 << system.IRQ_LINK_ERROR
        if partner & (1 << system.FLAG_MODEL) and not crossing.result["dbe"]:
            self.count(system.DBE_COUNT)
            self.irq |= 1 << system.IRQ_MODEL_DBE

    def discard_in_flight(self, first, hard=False):
        """Partial-score beats due after the first reset cycle are not sent."""
        for crossing in self.in_flight:
            if first < crossing.partial_at + 2:
                crossing.cut = first + 1
        super().discard_in_flight(first, hard)

    def enter_soft_reset(self, when):
        super().enter_soft_reset(when)
        self.kept = {}
        self.assembly = None

    # Partner input

    def on_casc_beat(self, data):
        # Beats count from the locking marker's cycle on, which the slot event has
        # already handled, so a word begun before the lock continues nothing
        if not self.running() or not self.locked:
            self.assembly = None
            return
        beat = data >> 62
        if beat == 0:
            self.assembly = Word(data)
            self.assembly.last = self.now
            return
        word = self.assembly
        if word is None or beat != word.next_beat or word.last != self.now - 1:
            self.assembly = None
            return
        word.add(beat, data)
        word.last = self.now
        word.next_beat += 1
        if beat == 2:
            self.assembly = None
            self.note_word(word)
            self.complete(word)

    def note_word(self, word):
        """Partner condition for coverage, late meaning within four slots after the deadline."""
        self.completed = self.completed[-8:] + [(self.now, word.xid)]
        missed = self.missed.pop(word.xid, None)
        if missed is not None and self.now - missed.deadline <= KEEP * system.SLOT_CYCLES:
            missed.partner = PARTNER_LATE

    def complete(self, word):
        """Keep rule for a word complete in the current cycle."""
        if not self.locked:
            return
        waiting = sorted((c for c in self.in_flight if not c.discarded and c.deadline >= self.now),
                         key=lambda c: c.deadline)[:KEEP]

        # Crossings not started yet have their deadlines in the sequencer's schedule too
        ahead = [(self.seq_xid + n) % 4096 for n in range(1, KEEP - len(waiting) + 1)]
        if word.xid not in [c.xid for c in waiting] + ahead:
            return
        self.kept[word.xid] = word

    def partial_out(self):
        """(cycle, data) of every partial-score beat sent."""
        beats = []
        for crossing in self.partial:
            result = crossing.result
            data = partial_beats(crossing.xid, crossing.early, result["generation"], result["sums"])
            for n in range(3):
                cycle = crossing.partial_at + n
                if crossing.cut is not None and cycle >= crossing.cut:
                    continue
                beats.append((cycle, data[n]))
        return sorted(beats)

    # Registers

    def write(self, addr, data):
        if missing_register(addr):
            return self.refuse()
        if self.soft_reset and addr == system.LATENCY:
            value = data & 0xFF
            if value < L_MIN_BASE + wait_of(self.regs[system.CASCADE_CFG]):
                return self.refuse()
        if self.soft_reset and addr == system.CASCADE_CFG:
            if L_MIN_BASE + wait_of(data) > self.regs[system.LATENCY]:
                return self.refuse()
        return super().write(addr, data)

    def read(self, addr):
        if missing_register(addr):
            return 0, self.refuse()
        if addr == system.LMIN:
            return L_MIN_BASE + wait_of(self.regs[system.CASCADE_CFG]), system.OKAY
        if addr == system.CONFIG:
            return system.CONFIG_VALUE | VARIANT, system.OKAY
        return super().read(addr)

    def check_stable(self, op, low, high):
        if op.op == "R" and op.addr == system.CASCADE_CFG:
            return
        if op.op == "W" and op.addr == system.CASCADE_CFG and not self.soft_reset:
            return
        if missing_register(op.addr):
            return
        super().check_stable(op, low, high)


# Models split across a pair

def pair_saturate_tree(half, engine, slot):
    """Trees whose class sums reach both ends of the score range only once the two halves are added."""
    # Class 0 sums to +15984 or +16776 on each chip and class 1 to the negative of that,
    # so feature 0 puts the pair on either side of the limits. Class 2 is +-32767 a tree
    # with opposite signs on the two chips and cancels, and class 3 adds up to millions.
    klass = slot % 4
    index = engine * 3 + slot // 4
    if klass == 0:
        low, high = 222, 233
    elif klass == 1:
        low, high = -233, -222
    elif klass == 2:
        value = 32767 if half == 0 else -32767
        low, high = value, value + (3 if half == 1 and index % 5 == 0 else 0)
    else:
        low, high = 32000, 32767
    return image.Tree(("split", 0, 0, ("leaf", low), ("leaf", high)), klass)


def build_pair(spec, seed, sample):
    """Both halves of a 528-tree ensemble as item images, base scores in half 0."""
    rng = np.random.default_rng(seed)
    globals_a = models.global_items(rng, spec)
    globals_b = dict(globals_a)
    for c in range(4):
        globals_b[image.BASE + c] = 0
    halves = [globals_a, globals_b]
    info = {}
    kind = spec["kind"]
    features = models.sample_features(globals_a, sample)

    if kind == "pair_trained":
        labels = np.array([1.0 if k == "signal" else 0.0 for k, _ in sample])
        prior = labels.mean()
        base = int(round(np.log(prior / (1 - prior)) * 1024))
        globals_a[image.BASE] = base & 0xFFFF
        score = np.full(labels.size, base, dtype=np.int64)
        for half in range(2):
            windows = [models.random_windows(rng, "overlap") for _ in range(image.NUM_ENGINES)]
            for engine, window in enumerate(windows):
                halves[half][image.engine_base(engine) + image.WINDOWS] = image.windows_word(*window)
                columns = models.local_columns(window, features)
                allowed = np.arange(max(min(64, window[1] + window[3]), 1))
                for slot in range(image.TREES):
                    probability = 1.0 / (1.0 + np.exp(-score / 1024.0))
                    gradient = probability - labels
                    hessian = probability * (1 - probability)
                    root = models.fit_tree(columns, gradient, hessian, allowed, spec.get("depth", 3),
                                           spec.get("learning_rate", 0.08))
                    image.encode_tree(halves[half], engine, slot, image.Tree(root, 0))
                    score = score + models.tree_predict(root, columns)
        info["accuracy"] = float(((score >= 0) == (labels > 0.5)).mean())
    elif kind == "pair_saturate":
        for half in range(2):
            for engine in range(image.NUM_ENGINES):
                halves[half][image.engine_base(engine) + image.WINDOWS] = image.windows_word(0, 64, 0, 0)
                for slot in range(image.TREES):
                    image.encode_tree(halves[half], engine, slot, pair_saturate_tree(half, engine, slot))
    else:
        raise ValueError(kind)
    return halves, info


# Self-test

def selftest(check):
    sums = [-(1 << 25), (1 << 25) - 1, -5, 0]
    beats = partial_beats(0xABC, 0x0B, 0x1234, sums)
    word = Word(beats[0])
    word.add(1, beats[1])
    word.add(2, beats[2])
    check("cascade beat fields", (word.xid, word.flags, word.generation, word.sums)
          == (0xABC, 0x0B, 0x1234, sums), vars(word))

    class Pending:
        def __init__(self, xid, start, deadline):
            self.xid, self.start, self.deadline, self.discarded, self.slot = xid, start, deadline, False, xid

    # Deadlines every 11 cycles, so a word complete in cycle 60 can wait for crossings 6 to 9
    chip = CascadeBlock.__new__(CascadeBlock)
    chip.locked, chip.seq_xid, chip.now = True, 9, 60
    chip.in_flight = [Pending(x, 11 * x - 61, 11 * x) for x in range(4, 10)]
    outcome = {}
    for xid in (5, 6, 9, 10):
        chip.kept = {}
        chip.complete(Word(xid))
        outcome[xid] = xid in chip.kept
    check("cascade keep rule", outcome == {5: False, 6: True, 9: True, 10: False}, outcome)

    # Right after the lock the four include crossings not started yet
    chip.in_flight = chip.in_flight[-1:]
    chip.locked_at = 0
    outcome = {}
    for xid in (9, 11, 12, 13):
        chip.kept = {}
        chip.complete(Word(xid))
        outcome[xid] = xid in chip.kept
    check("cascade keep rule after lock", outcome == {9: True, 11: True, 12: True, 13: False}, outcome)
