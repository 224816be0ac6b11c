#!/usr/bin/env python3
"""Generate one track trigger case: python3 gen_case.py <case.json> <output folder>."""

import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from trk_ref import block, core, default_frame, irq, link, meet, physics, scenarios, soak, spec, swap  # noqa: E402
from trk_ref import swap_reset, synthetic, timed  # noqa: E402
from trk_ref.bank import Bank, ModelError  # noqa: E402
from trk_ref.classifier import secded  # noqa: E402

FIRST_MARKER = 8
# The testbench starts the final operations this long after the last traffic line and frame
FINAL_GAP = 64
# Registers read in the bring-up after a hardware reset, with their reset values
HARD_RESET_VALUES = (("CTRL", spec.CTRL_SOFT_RESET), ("STATUS", spec.STATUS_SOFT_RESET), ("RX_OFFSET", 8),
                     ("LATENCY", 80), ("LOCK_CFG", 0x0204), ("LANE_ENABLE", 0xFFFF),
                     ("ERROR_MASK", spec.ERROR_MASK_RESET), ("LANE_LOCKED", 0), ("IRQ_ENABLE", 0),
                     ("ERR_STICKY", 0), ("SBE_COUNT", 0), ("DBE_COUNT", 0), ("DEFAULT_COUNT", 0),
                     ("MARKER_ERRORS", 0), ("DROP_LAYER", 0), ("DROP_RANGE", 0), ("STAT_INTERVAL", 0),
                     ("SWAP_STATUS", 0), ("MODEL_ADDR", 0))
scenarios.KINDS.update(synthetic.KINDS)
scenarios.KINDS["tracked"] = swap.tracked_fill
ATTEMPTS = 40
# Directed cases bring their own patterns and may use more of the region's azimuth
DIRECTED_PHI0 = (0.14, 0.36)


class Retry(Exception):
    """A directed crossing missed its figure with this draw."""


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


class Op:
    def __init__(self, op, addr=0, data=0, mask=0xFFFFFFFF, resp=spec.OKAY, cycles=0):
        self.op, self.addr, self.data, self.mask, self.resp, self.cycles = op, addr, data, mask, resp, cycles

    def line(self):
        if self.op == "W":
            return f"W {self.addr:04x} {self.data:08x} {self.resp:x}"
        if self.op == "R":
            return f"R {self.addr:04x} {self.data & self.mask:08x} {self.mask:08x} {self.resp:x}"
        return f"P {self.cycles}"


class TrackCase:
    def __init__(self, case, name):
        self.case = case
        self.name = name
        self.seed = case.get("seed", 1)
        self.crossings = case["crossings"]
        self.rx = case.get("rx_offset", 8)
        self.latency = case.get("latency", 80)
        lock = case.get("lock_cfg", [4, 2])
        self.settings = block.Settings(self.rx, self.latency, number(case.get("lane_enable", 0xFFFF)),
                                       lock[0], lock[1], number(case.get("error_mask", spec.ERROR_MASK_RESET)),
                                       self.stat_interval())
        self.model = case.get("model", {})
        self.model_kind = self.model.get("kind", "physics")
        self._constants = {}
        self.second = case.get("second_bank")
        self.bank_b = None
        self.timeline = None
        self.accesses = []
        self.irq_enable = number(case.get("irq_enable", spec.IRQ_ALL))
        # One reset entry or a list of them, taken in cycle order
        entries = case.get("reset") or []
        self.reset = sorted(entries if isinstance(entries, list) else [entries], key=self.reset_cycle)
        if self.reset and (case.get("faults") or case.get("markers")):
            raise ModelError("a reset case takes no lane fault or marker fault")

    def stat_interval(self):
        if not self.case.get("statistics", True):
            return 0
        return number(self.case.get("stat_interval", self.crossings))

    # Model

    def constants(self, sets):
        missing = [s for s in sets if s not in self._constants]
        if missing and self.model_kind == "synthetic":
            self._constants.update(synthetic.constants(missing))
        elif missing:
            rng = np.random.default_rng([self.seed, 1])
            table = physics.derive_constants(rng, range(spec.SETS))
            self._constants.update({s: {v: table[(s, v)] for v in range(spec.VARIANTS)} for s in range(spec.SETS)})
        return {(s, v): self._constants[s][v] for s in sets for v in range(spec.VARIANTS)}

    def superstrip_items(self):
        if self.model_kind == "synthetic":
            return synthetic.superstrip_items()
        return physics.superstrip_items()

    def base_patterns(self):
        count = self.model.get("patterns", 0)
        if not count:
            return []
        if not hasattr(self, "_base"):
            self._base, coverage = physics.build_patterns(np.random.default_rng([self.seed, 2]), count)
            self.coverage = coverage
        return list(self._base)

    def build_bank(self, patterns, model=None, superstrips=None, table=None, pattern_count=None):
        first = model is None
        model = self.model if first else model
        ss_phi, ss_z = superstrips or self.superstrip_items()
        items = {spec.PATTERN_BASE + p: word for p, word in enumerate(patterns)}
        if pattern_count is None:
            pattern_count = number(model.get("pattern_count", len(patterns)))
        items[spec.PATTERN_COUNT] = pattern_count
        items[spec.MATCH_MIN] = number(model.get("match_min", 5))
        items[spec.DUP_MIN] = number(model.get("dup_min", 3))
        items[spec.GENERATION] = number(model.get("generation", 0x5A5A))
        cuts = model.get("chi2_cut", physics.CHI2_CUT)
        cuts = cuts if isinstance(cuts, list) else [cuts] * spec.SETS
        for s in range(spec.SETS):
            items[spec.CHI2_CUT + s] = number(cuts[s])
        for l in range(spec.LAYERS):
            items[spec.SS_PHI + l] = ss_phi[l]
            items[spec.SS_Z + l] = ss_z[l]
        sets = sorted({core.pattern_fields(w)[2] for w in patterns} | set(model.get("extra_sets", [])))
        table = table or self.constants(sets)
        for s in sets:
            for v in range(spec.VARIANTS):
                for c in range(spec.COLUMNS):
                    items[spec.const_address(0, s, v, c)] = core.column_word(table[(s, v)][c])
        inject = {}
        for entry in self.case.get("inject", []) if first else []:
            address = number(entry["address"]) if "address" in entry else spec.const_address(
                0, entry["set"], entry.get("variant", 0), entry["column"])
            if "fitter" in entry:
                address = self.fitter_copy(items, address, entry["fitter"])
            width = spec.item_width(address)
            flips = [0, 0]
            for bit in entry["bits"]:
                if bit < width:
                    flips[0] |= 1 << bit
                else:
                    flips[1] |= 1 << (bit - width)
            inject[address] = tuple(flips)
        return Bank(items, inject)

    @staticmethod
    def fitter_copy(items, address, fitter):
        """Address of one fitter's own copy of a loaded column. The copy is written clean with target
        1 or 2 after the target-0 load, so only its own flips differ from the other fitter's copy."""
        kind = spec.item_kind(address)
        if not isinstance(kind, tuple) or kind[1] != 0 or address not in items or fitter not in (0, 1):
            raise ModelError(f"an error in fitter {fitter} alone needs a loaded target-0 column, not {address:#06x}")
        own = spec.const_address(1 + fitter, *kind[2:])
        items[own] = items[address]
        return own

    # Crossings

    def draw_crossings(self, rng, ctx):
        overrides = {}
        for entry in self.case.get("directed", []):
            at = entry["at"] if isinstance(entry["at"], list) else [entry["at"]]
            for k in at:
                if not self.settings.lock_good - 1 <= k < self.crossings:
                    raise ValueError(f"directed crossing {k} is a lock-up crossing or past the end")
                overrides[k] = entry
        fill = self.case.get("fill", {"tracks": 0})
        lockup = self.case.get("lockup", "empty")
        draws = []
        for k in range(self.crossings):
            if k in overrides:
                entry = dict(overrides[k])
                entry.setdefault("dup_min", self.model.get("dup_min", 3))
                draw = scenarios.KINDS[entry["kind"]](ctx, entry)
            elif k < self.settings.lock_good - 1 and lockup == "empty":
                draw = scenarios.Draw([], note="lock-up")
            else:
                draw = scenarios.KINDS[fill.get("kind", "fill")](ctx, fill)
            ctx.register(draw)
            draws.append(draw)
        return draws

    def place(self, rng, draw, enable):
        """16 x 11 lane words of a crossing. Unused words of enabled lanes carry junk with the valid
        bit clear, and disabled lanes carry valid stubs, which the block must ignore."""
        positions = [(w, lane) for w in range(spec.FRAME_WORDS) for lane in range(spec.NUM_LANES)
                     if enable >> lane & 1]
        if len(draw.stubs) > len(positions):
            raise ValueError(f"{len(draw.stubs)} stubs for {len(positions)} words")
        chosen = sorted(int(i) for i in rng.choice(len(positions), size=len(draw.stubs), replace=False))
        stubs = list(draw.stubs)
        if not draw.ordered:
            stubs = [stubs[int(i)] for i in rng.permutation(len(stubs))]
        words = [[int(rng.integers(0, 1 << 47)) for _ in range(spec.FRAME_WORDS)] for _ in range(spec.NUM_LANES)]
        for lane in range(spec.NUM_LANES):
            if not enable >> lane & 1:
                words[lane] = [w | (1 << 47) for w in words[lane]]
        for index, stub in zip(chosen, stubs):
            w, lane = positions[index]
            words[lane][w] = stub
        return words

    def skews(self, rng):
        mode = self.case.get("skew", "random")
        if mode == "zero":
            return [0] * 16
        if isinstance(mode, int):
            return [mode] * 16
        if isinstance(mode, list):
            return list(mode)
        if mode == "max":
            return [8] * 16
        if mode == "split":
            return [8 if n % 2 == 0 else n % 8 for n in range(16)]
        if mode == "random":
            return [int(s) for s in rng.integers(0, 9, size=16)]
        raise ValueError(f"skew {mode}")

    def build(self, attempt):
        rng = np.random.default_rng([self.seed, 3, attempt])
        ss_phi, ss_z = self.superstrip_items()
        ctx = synthetic.Context(rng, ss_phi, ss_z, self.constants(range(spec.SETS)))
        if not self.model.get("patterns"):
            ctx.phi0_range = DIRECTED_PHI0
        if "sets" in self.model:
            low, high = self.model["sets"]
            ctx.qpt_range = (physics.set_range(low)[0], physics.set_range(high)[1])
        draws = self.draw_crossings(rng, ctx)

        patterns = self.base_patterns()
        for draw in draws:
            # A directed crossing given twice needs its patterns once
            patterns += [word for word in draw.patterns if word not in patterns[len(self.base_patterns()):]]
        if len(patterns) > spec.PATTERNS:
            raise ValueError(f"{len(patterns)} patterns")
        self.bank = self.build_bank(patterns)

        enable = self.settings.lane_enable
        skews = self.skews(rng)
        xid0 = number(self.case.get("xid0", int(rng.integers(0, 4096))))
        stream = []
        for k, draw in enumerate(draws):
            stream.append(link.slot_record((xid0 + k + self.xid_jump(k)) % 4096, self.place(rng, draw, enable),
                                           skews))
        for entry in self.case.get("faults", []):
            lanes = entry["lanes"] if "lanes" in entry else [entry["lane"]]
            for lane in lanes:
                if entry["crossing"] < 1:
                    raise ValueError("a lane fault in the locking crossing")
                link.set_fault(stream[entry["crossing"]], lane, entry["fault"])
        for entry in self.case.get("markers", []):
            if entry["crossing"] < 1:
                raise ValueError("a marker fault in the locking crossing")
            link.set_marker(stream[entry["crossing"]], entry["kind"])
        self.stream = stream
        self.draws = draws
        self.lines = link.render(stream, self.rx, FIRST_MARKER, rng)

        crossing_banks, final_bank = self.plan_swaps(draws, xid0)
        self.crossing_banks, self.final_bank = crossing_banks, final_bank
        self.released, self.summary = block.run(stream, self.bank, self.settings, FIRST_MARKER, crossing_banks,
                                                final_bank)
        self.lock_markers = [FIRST_MARKER]
        self.losses = self.summary["losses"]
        self.cuts = []
        if self.reset:
            self.run_reset()
        self.injections = default_frame.apply(self.released, self.case.get("default_inject", []), self.latency)
        self.follow_interrupts()
        for k, (draw, crossing) in enumerate(zip(draws, self.released)):
            if draw.check:
                message = draw.check(crossing.result)
                if message:
                    raise Retry(f"crossing {k} ({draw.note}): {message}")
        if self.second and self.second.get("differ"):
            self.check_differences(crossing_banks)
        self.attempt = attempt

    # Resets in the traffic

    @staticmethod
    def reset_cycle(entry):
        if "cycle" in entry:
            return entry["cycle"]
        return FIRST_MARKER + spec.SLOT_CYCLES * entry["slot"] + entry.get("phase", 0)

    def relock_slot(self, plan):
        unlock = plan["unlock"]
        return next((k for k in range(self.crossings) if FIRST_MARKER + spec.SLOT_CYCLES * k >= unlock), None)

    def xid_jump(self, slot):
        """The markers from the one that locks again after a reset may carry crossing IDs that do not
        follow those before it. The jumps of several resets add up."""
        jump = 0
        for entry, plan in zip(self.reset, self.reset_plans()):
            if not entry.get("xid_jump"):
                continue
            relock = self.relock_slot(plan)
            if relock is not None and slot >= relock:
                jump += number(entry["xid_jump"])
        return jump

    def reset_plans(self):
        """Plan of every reset, and a check that each one finds the sequencer locked again by the
        reset before it."""
        plans = []
        for entry in self.reset:
            plan = self.reset_plan(entry)
            if plans:
                relock = self.relock_slot(plans[-1])
                if relock is None or plan["first"] <= FIRST_MARKER + spec.SLOT_CYCLES * relock:
                    raise ModelError(f"the reset in {plan['first']} comes before the sequencer locks again")
            plans.append(plan)
        return plans

    def reset_plan(self, entry):
        """First cycle F of the reset, the first cycle U whose marker locks the sequencer again, the
        host accesses that make the reset and the hardware reset as (cycle, cycles low)."""
        kind = entry["kind"]
        cycle = self.reset_cycle(entry)
        hold = entry.get("hold", 0)
        accesses = []
        hard = None
        if kind == "relock":
            accesses.append(timed.Access(cycle, "W", "CTRL", spec.CTRL_RELOCK, note="RELOCK"))
            first, unlock = cycle + 2, cycle + 3
        elif kind == "soft":
            if hold < 3:
                raise ModelError("the soft reset is cleared 3 or more cycles after it is set")
            accesses += [timed.Access(cycle, "W", "CTRL", spec.CTRL_SOFT_RESET, note="soft reset"),
                         timed.Access(cycle + hold, "W", "CTRL", 0, note="soft reset cleared")]
            first, unlock = cycle + 2, cycle + hold + 2
        elif kind == "hard":
            if not 1 <= hold <= 32:
                raise ModelError("rst_ni is held low for 1 to 32 cycles")
            hard = (cycle, hold)
            first = cycle
            settings = self.settings
            # The bring-up starts in the first cycle after rst_ni rises, and each access follows the
            # response of the one before. It reads the reset values first.
            steps = [("R", register, value) for register, value in HARD_RESET_VALUES]
            steps += [("R", "IRQ_STATUS", None), ("R", "STAT_STATUS", None), ("R", "STAT[0]", None)]
            steps += [("W", register, data) for register, data in (
                ("RX_OFFSET", settings.rx_offset), ("LATENCY", settings.latency),
                ("LOCK_CFG", settings.lock_good | settings.lock_bad << 8),
                ("LANE_ENABLE", settings.lane_enable), ("ERROR_MASK", settings.error_mask),
                ("IRQ_ENABLE", self.irq_enable), ("STAT_INTERVAL", settings.stat_interval),
                ("SWAP_CTRL", spec.SWAP_NOW if entry.get("now", True) else 0), ("CTRL", 0))]
            at = cycle + hold
            for operation, register, data in steps:
                if operation == "W":
                    access = timed.Access(at, "W", register, data, note=f"bring-up {register}")
                else:
                    access = timed.Access(at, "R", register, note=f"reset value of {register}")
                    access.fixed = data
                access.in_soft_reset = True
                accesses.append(access)
                accept = at + 1 if at == cycle + hold else at
                if register in timed.STATISTICS:
                    respond = accept + timed.RESPONSE_STATISTICS
                elif register in timed.REGISTER_BLOCK or register in timed.COUNTERS:
                    respond = accept + timed.RESPONSE_REGISTER_BLOCK
                else:
                    respond = accept + timed.RESPONSE_MODEL_STORE
                at = respond + 1
            unlock = accept + 2
        else:
            raise ModelError(f"reset kind {kind}")
        return {"kind": kind, "first": first, "unlock": unlock, "accesses": accesses, "hard": hard}

    def run_reset(self):
        """Frames, counts and events with the resets: what is due by F stays, the frame due in F or
        before is cut after its word of F, and the sequencer locks again at the first marker from U on
        with every lane unlocked. Each reset cuts the run that the one before it started."""
        plans = self.reset_plans()
        released = []
        run, start = self.released, 0
        run_losses = self.losses
        losses = [False] * self.crossings
        self.lock_markers = [FIRST_MARKER]
        for plan in plans:
            first = plan["first"]
            kept = [c for c in run if c.cycle <= first]
            released += kept
            self.cuts += [(c.cycle, first - c.cycle + 1) for c in kept if first - c.cycle + 1 < spec.FRAME_WORDS]
            relock = self.relock_slot(plan)
            if relock is None or self.crossings - relock < self.settings.lock_good + 2:
                raise ModelError("too few crossings after the reset for the lanes to lock")
            for k in range(start, relock):
                t0 = FIRST_MARKER + spec.SLOT_CYCLES * k + self.rx + 10
                losses[k] = run_losses[k - start] and t0 + 3 <= first
            marker = FIRST_MARKER + spec.SLOT_CYCLES * relock
            banks = self.crossing_banks[relock:] if self.second else None
            run, summary = block.run(self.stream[relock:], self.bank, self.settings, marker, banks,
                                     self.final_bank if self.second else None)
            for crossing in run:
                crossing.slot += relock
            run_losses, start = summary["losses"], relock
            self.lock_markers.append(marker)
        for k, lost in enumerate(run_losses):
            losses[start + k] = lost
        released += run

        # A hardware reset clears the counters, so only what is released after the last one counts
        hard = [plan["first"] for plan in plans if plan["kind"] == "hard"]
        counted = [c for c in released if not hard or c.cycle > hard[-1]]
        self.summary = block.summarize(counted, [summary["final_view"]], self.settings, summary["lane_counts"],
                                       losses, summary["lock_state"])
        self.released = released
        self.losses = losses
        self.reset_info = plans

    def follow_interrupts(self):
        """Interrupts, statistics intervals and counters through the traffic and the slots after it up
        to the final soft reset, and the timed reads that depend on them."""
        first = self.stop_first()
        until = self.host_cycle()
        summary = self.summary
        settings = self.settings
        tail, tail_losses = irq.tail_slots(self.crossings, FIRST_MARKER, settings, summary["lock_state"],
                                           summary["final_view"], first)
        found = irq.events(self.released, tail, self.losses, tail_losses, self.stream, FIRST_MARKER,
                           settings, self.lock_markers)
        released_tail = [t for t in tail if t.cycle <= first]
        timeline = self.timeline
        writes = list(timeline.stat_writes)
        clears = []
        resets = []
        for plan in self.reset_info if self.reset else []:
            if plan["hard"]:
                # rst_ni low stops counting until the bring-up writes STAT_INTERVAL again
                clears.append(plan["first"])
                writes.append((plan["first"] - 1, 0))
                resets.append(plan["hard"])
            else:
                # The crossing released in the first cycle of a soft reset opens the new interval
                writes.append((plan["first"] - 2, None))
        cleared = clears[-1] if clears else None
        writes.append((first - 2, None))
        self.intervals = irq.Intervals(list(self.released) + released_tail, settings.stat_interval, writes,
                                       clears)
        found += [(cycle, spec.IRQ_STAT_DONE) for cycle, _ in self.intervals.ends]
        found += irq.host_events(timeline)
        # Events after the first cycle of the final soft reset never happen
        found = [(cycle, source) for cycle, source in found if cycle <= first]
        self.interrupts = irq.Interrupts(found, self.irq_enable, timeline.irq_clears, timeline.irq_enables,
                                         until, resets)

        # Counters that the slots after the traffic add to, from the hardware reset on
        def counted(cycle):
            return cycle <= first and (cleared is None or cycle > cleared)
        view = summary["final_view"]
        tag = timeline.end_state()["active"]
        last_xid = self.stream[-1].true_xid
        self.tail_frames = []
        for t in released_tail:
            slots = [0] * spec.TRACK_SLOTS
            xid = last_xid + 1 + t.slot - self.crossings
            frame = [core.frame_words(lane, xid, t.flags, 0, view.generation, tag, slots)
                     for lane in range(2)]
            self.tail_frames.append((t.cycle, frame))
            if first - t.cycle + 1 < spec.FRAME_WORDS:
                self.cuts.append((t.cycle, first - t.cycle + 1))
        enable = settings.lane_enable & 0xFFFF
        lane_counts = dict(summary["lane_counts"])
        for t in tail:
            if counted(t.cycle - settings.latency + 3):
                for lane in range(spec.NUM_LANES):
                    if enable >> lane & 1:
                        key = (lane, spec.KIND_TIMING)
                        lane_counts[key] = lane_counts.get(key, 0) + 1
        self.final_counts = {
            "sbe": summary["counts"]["sbe"] + sum(1 for t in released_tail if t.sbe),
            "dbe": summary["counts"]["dbe"] + sum(1 for t in released_tail if t.ecc),
            "marker": sum(1 for cycle, source in found if source == spec.IRQ_MARKER_ERROR and counted(cycle)),
            "default": sum(1 for c in self.released if c.flags >> spec.FLAG_DEFAULT & 1 and counted(c.cycle)),
            "lanes": lane_counts}
        meet.check_no_reset(self)
        self.counters = meet.Counters(self.released, tail, self.stream, FIRST_MARKER, timeline.counter_clears,
                                      first)

        for access in self.accesses:
            if access.kind != "R" or access.register not in timed.AFTER_RUN or access.resp != spec.OKAY \
                    or access.fixed is not None:
                continue
            sample = access.accept + 1
            if access.register == "IRQ_STATUS":
                value = self.interrupts.status[sample]
            elif access.register in timed.COUNTERS:
                value = self.counters.read(access.register, sample)
            else:
                # A read sampled in the cycle an interval ends returns the old snapshot and count
                count, snapshot = self.intervals.read(sample)
                value = count if access.register == "STAT_STATUS" else snapshot[int(access.register[5:-1])]
            access.data = value
            access.mask = 0xFFFFFFFF if access.mask is None else access.mask

    def generate(self):
        for attempt in range(ATTEMPTS):
            try:
                self.build(attempt)
                return
            except (Retry, scenarios.NoDraw) as retry:
                last = retry
        raise ModelError(f"{self.name}: no draw met every directed figure, last: {last}")

    # Swaps and timed accesses

    def final_cycle(self):
        """Traffic cycle in which the final soft reset is presented."""
        last_frame = FIRST_MARKER + spec.SLOT_CYCLES * (self.crossings - 1) + self.rx + 10 + self.latency
        return max(len(self.lines), last_frame + spec.FRAME_WORDS) + FINAL_GAP

    def stop_first(self):
        """First cycle of the final soft reset."""
        return self.final_cycle() + 2

    def host_cycle(self):
        """Traffic cycle in which the testbench starts the final operations, a few cycles after the soft
        reset's response so that the timed access has ended on the bus."""
        return self.final_cycle() + timed.RESPONSE_REGISTER_BLOCK + 3

    def timed_accesses(self, xid0):
        accesses = []
        for n, entry in enumerate(self.case.get("timed", [])):
            if "cycle" in entry:
                cycle = entry["cycle"]
            else:
                cycle = FIRST_MARKER + spec.SLOT_CYCLES * entry["slot"] + entry.get("phase", 0)
            if "arm" in entry:
                target = entry["arm"]
                if "slot" in target:
                    xid = xid0 + target["slot"] + self.xid_jump(target["slot"])
                elif "ahead" in target:
                    judged = (cycle + 1 - FIRST_MARKER) // spec.SLOT_CYCLES
                    xid = xid0 + judged + self.xid_jump(judged) + target["ahead"]
                else:
                    xid = number(target["xid"])
                access = timed.Access(cycle, "W", "SWAP_CTRL", spec.SWAP_ARM | xid % 4096)
            elif "write" in entry:
                access = timed.Access(cycle, "W", entry["write"], number(entry.get("data", 0)))
            else:
                mask = number(entry["mask"]) if "mask" in entry else None
                access = timed.Access(cycle, "R", entry["read"], mask=mask)
            access.note = f"timed access {n} ({entry.get('note', 'no note')})"
            access.expect = entry.get("expect")
            accesses.append(access)
        for plan in self.reset_plans():
            accesses += plan["accesses"]
        # The soft reset that stops the slots after the traffic is timed, so their frames, events and
        # counts are known
        accesses.append(timed.Access(self.final_cycle(), "W", "CTRL", spec.CTRL_SOFT_RESET,
                                     note="final soft reset"))
        return accesses

    def second_bank(self, draws, swap_slot):
        """The bank loaded into bank 0 for the first swap, and the first bank reordered when the second
        holds patterns out."""
        knobs = self.second
        hold_out = knobs.get("hold_out", 0)
        if hold_out and (swap_slot is None or self.model.get("patterns")):
            raise ModelError("hold_out needs a swap within the traffic and no physics bank")
        ss_a = self.superstrip_items()
        ss_b = swap.alternate_superstrip_items() if knobs.get("superstrips") == "alternate" else ss_a
        held = 0
        if hold_out:
            patterns_a, _ = swap.ordered_patterns(draws, *ss_a, swap_slot, hold_out, first=True)
            self.bank = self.build_bank(patterns_a)
        if hold_out or ss_b != ss_a:
            patterns_b, held = swap.ordered_patterns(draws, *ss_b, swap_slot, hold_out)
        else:
            count = core.pattern_count_value(self.bank.items[spec.PATTERN_COUNT])
            patterns_b = [self.bank.items[spec.PATTERN_BASE + p] for p in range(count)]
        if hold_out:
            # Equal lengths let either bank's PATTERN_COUNT apply to the other's patterns. The filler
            # sits in superstrip 255 of every layer, which neither bank's superstrips reach.
            filler = core.pattern_word((255,) * spec.LAYERS)
            gap = len(patterns_b) - len(patterns_a)
            if gap > 0:
                self.bank = self.build_bank([filler] * gap + patterns_a)
            patterns_b = [filler] * -gap + patterns_b
        table = None
        if "constants_seed" in knobs:
            if self.model_kind != "physics":
                raise ModelError("constants_seed needs physics constants")
            rng = np.random.default_rng([self.seed, 1, knobs["constants_seed"]])
            table = physics.derive_constants(rng, range(spec.SETS))
        model = {key: value for key, value in self.model.items() if key != "pattern_count"}
        model.update(knobs)
        return self.build_bank(patterns_b, model, ss_b, table, len(patterns_b) - held)

    def plan_swaps(self, draws, xid0):
        """Crossing banks from the timed accesses: a first run finds the swap slots, which place the
        second bank's patterns, and a second run with both banks gives every access its outcome."""
        final_cycle = self.host_cycle()
        # A soft reset or RELOCK in the traffic meets the swaps of the second bank
        kind = swap_reset.ResetTimeline if self.reset and self.second else timed.Timeline
        tags = kind(FIRST_MARKER, xid0, self.crossings, final_cycle, timed.Window())
        tags.initial_enable, tags.initial_interval = self.irq_enable, self.settings.stat_interval
        tags.hard_resets = [plan["hard"] for plan in self.reset_plans() if plan["hard"]]
        tags.jump = self.xid_jump
        tags.run(self.timed_accesses(xid0))
        swaps = tags.completed()
        if self.second:
            self.bank_b = self.second_bank(draws, swaps[0].slot if swaps else None)
        elif swaps:
            raise ModelError("a swap without a second bank would make an unloaded bank active")
        window = timed.Window()
        window.follow(self.setup_ops())
        self.timeline = kind(FIRST_MARKER, xid0, self.crossings, final_cycle, window, [self.bank_b, self.bank])
        self.timeline.initial_enable = self.irq_enable
        self.timeline.initial_interval = self.settings.stat_interval
        self.timeline.initial_path = {"RX_OFFSET": self.rx, "LATENCY": self.latency}
        self.timeline.hard_resets = tags.hard_resets
        self.timeline.jump = self.xid_jump
        self.accesses = self.timed_accesses(xid0)
        self.timeline.run(self.accesses)
        for access in self.accesses:
            outcome = "refused" if access.resp == spec.SLVERR else "okay"
            if access.expect and access.expect != outcome:
                raise ModelError(f"{access.note}: {outcome}, the case expects it {access.expect}")
        return self.timeline.crossing_banks(), self.timeline.end_state()["bank"]

    def check_differences(self, crossing_banks):
        """Every item group that differs between the banks must change a frame on each side of the
        first swap when the crossing takes that group from the other bank. The crossings checked
        are those still in flight when the swap slot starts, and as many after it."""
        swaps = self.timeline.completed()
        if not swaps:
            raise ModelError("differ needs a swap within the traffic")
        slot = swaps[0].slot
        # A crossing whose T0 + 57 falls after M + 1 of the swap slot is still in flight
        reach = (self.rx + 66) // spec.SLOT_CYCLES
        before = [k for k in range(slot - reach, slot) if k >= 0]
        after = [k for k in range(slot, min(slot + reach, self.crossings))]
        columns = [a for a in crossing_banks[before[0]][0].items if isinstance(spec.item_kind(a), tuple)]
        groups = {
            "patterns": [spec.PATTERN_BASE + p for p in range(spec.PATTERNS)],
            "pattern count": [spec.PATTERN_COUNT],
            "MATCH_MIN": [spec.MATCH_MIN],
            "DUP_MIN": [spec.DUP_MIN],
            "generation": [spec.GENERATION],
            "chi-square cuts": [spec.CHI2_CUT + s for s in range(spec.SETS)],
            "superstrips": [spec.SS_PHI + l for l in range(spec.LAYERS)]
                           + [spec.SS_Z + l for l in range(spec.LAYERS)],
            "constants": columns,
        }
        for name, group in groups.items():
            addresses = set(group)
            mixed = list(crossing_banks)
            for k in before + after:
                own, tag = crossing_banks[k]
                other = crossing_banks[after[0] if k in before else before[-1]][0]
                items = {a: v for a, v in own.items.items() if a not in addresses}
                items.update({a: v for a, v in other.items.items() if a in addresses})
                mixed[k] = (Bank(items), tag)
            released, _ = block.run(self.stream, self.bank, self.settings, FIRST_MARKER, mixed)
            for side, slots in (("before", before), ("after", after)):
                if all(released[k].frame == self.released[k].frame for k in slots):
                    raise Retry(f"the other bank's {name} changes no frame {side} the swap")

    # Host operations

    def load_ops(self, ops, bank=None, staged=None):
        bank = bank or self.bank
        if staged is None:
            staged = {spec.MODEL_WDATA_HI: 0, **{spec.MODEL_WDATA_EXT(i): 0 for i in range(4)}}
        next_address = None
        for address in sorted(bank.items):
            width = spec.item_width(address)
            data = bank.items[address] & spec.item_mask(address)
            if address != next_address:
                ops.append(Op("W", spec.MODEL_ADDR, address))
            for register, shift in [(spec.MODEL_WDATA_HI, 32)] + [(spec.MODEL_WDATA_EXT(i), 64 + 32 * i)
                                                                  for i in range(4)]:
                if shift >= width:
                    continue
                value = data >> shift & 0xFFFFFFFF
                if staged[register] != value:
                    ops.append(Op("W", register, value))
                    staged[register] = value
            if self.case.get("unused_bits") and spec.item_kind(address) == "scalar":
                # Unused bits are stored as zero, so the junk must not reach the codeword
                data |= ~spec.item_mask(address) & 0xA5C3F00F
            if address in bank.inject:
                flip_data, flip_check = bank.inject[address]
                for register, shift in [(spec.MODEL_INJECT_LO, 0), (spec.MODEL_INJECT_HI, 32)] + [
                        (spec.MODEL_INJECT_EXT(i), 64 + 32 * i) for i in range(4)]:
                    if flip_data >> shift & 0xFFFFFFFF:
                        ops.append(Op("W", register, flip_data >> shift & 0xFFFFFFFF))
                if flip_check:
                    ops.append(Op("W", spec.MODEL_INJECT_CHECK, flip_check))
            ops.append(Op("W", spec.MODEL_DATA, data & 0xFFFFFFFF))
            next_address = address + 1

    def setup_ops(self):
        settings = self.settings
        ops = [Op("R", spec.ID, spec.ID_VALUE), Op("R", spec.VERSION, spec.VERSION_VALUE),
               Op("R", spec.CONFIG, spec.CONFIG_VALUE), Op("R", spec.LMIN, spec.L_MIN),
               Op("W", spec.RX_OFFSET, settings.rx_offset), Op("W", spec.LATENCY, settings.latency),
               Op("W", spec.LOCK_CFG, settings.lock_good | settings.lock_bad << 8),
               Op("W", spec.LANE_ENABLE, settings.lane_enable),
               Op("W", spec.ERROR_MASK, settings.error_mask),
               Op("W", spec.IRQ_ENABLE, self.irq_enable),
               Op("W", spec.STAT_INTERVAL, settings.stat_interval)]
        staged = {spec.MODEL_WDATA_HI: 0, **{spec.MODEL_WDATA_EXT(i): 0 for i in range(4)}}
        self.load_ops(ops, self.bank, staged)
        ops += [Op("R", spec.STATUS, spec.STATUS_SOFT_RESET),
                Op("W", spec.SWAP_CTRL, spec.SWAP_NOW),
                Op("R", spec.STATUS, spec.STATUS_SOFT_RESET | spec.STATUS_BANK),
                Op("R", spec.GEN_ACTIVE, self.bank.view().generation)]
        if self.bank_b is not None:
            self.load_ops(ops, self.bank_b, staged)
        ops.append(Op("W", spec.CTRL, 0))
        return ops

    def end_state(self):
        if self.timeline:
            return self.timeline.end_state()
        return {"active": 1, "bank": self.bank, "last_swap": 0, "sticky": 0}

    def readback_ops(self, ops, address):
        width = spec.item_width(address)
        data, check = self.end_state()["bank"].readback(address)
        ops.append(Op("W", spec.MODEL_ADDR, address))
        ops.append(Op("R", spec.MODEL_DATA, data & 0xFFFFFFFF))
        ops.append(Op("R", spec.MODEL_RDATA_HI, data >> 32 & 0xFFFFFFFF))
        for i in range(4):
            ops.append(Op("R", spec.MODEL_RDATA_EXT(i), data >> (64 + 32 * i) & 0xFFFFFFFF))
        ops.append(Op("R", spec.MODEL_RCHECK, check))
        ops.append(Op("R", spec.MODEL_ADDR, address + 1))
        if secded.check_width(width) > 9:
            raise ValueError("check bits wider than MODEL_RCHECK")

    def final_ops(self):
        summary = self.summary
        settings = self.settings
        end = self.end_state()
        bank = spec.STATUS_BANK if end["active"] else 0
        other = 0 if end["active"] else spec.STATUS_BANK
        irq_status, irq_mask = self.interrupts.final()
        ops = [Op("R", spec.STATUS, spec.STATUS_SOFT_RESET | bank),
               Op("R", spec.LANE_LOCKED, 0),
               Op("R", spec.IRQ_STATUS, irq_status, irq_mask),
               Op("R", spec.ERR_STICKY, end["sticky"])]
        if self.case.get("final_arm"):
            # An arm in soft reset is refused
            ops += [Op("W", spec.SWAP_CTRL, spec.SWAP_ARM | (self.stream[0].true_xid + 100) % 4096,
                       resp=spec.SLVERR),
                    Op("R", spec.STATUS, spec.STATUS_SOFT_RESET | bank),
                    Op("R", spec.ERR_STICKY, end["sticky"] | spec.ERR_REFUSED)]
        counts = summary["counts"]
        final = self.final_counts
        ops += [Op("R", spec.SBE_COUNT, min(final["sbe"], 0xFFFF)),
                Op("R", spec.DBE_COUNT, min(final["dbe"], 0xFFFF)),
                Op("R", spec.DEFAULT_COUNT, min(final["default"], 0xFFFF)),
                Op("R", spec.MARKER_ERRORS, min(final["marker"], 0xFFFF))]
        for cause in range(6):
            ops.append(Op("R", spec.TRUNC_COUNT(cause), min(summary["trunc"][cause], 0xFFFF)))
        ops += [Op("R", spec.DROP_LAYER, min(counts["drop_layer"], 0xFFFF)),
                Op("R", spec.DROP_RANGE, min(counts["drop_range"], 0xFFFF))]
        intervals, snapshot = self.intervals.read(self.host_cycle())
        ops.append(Op("R", spec.STAT_STATUS, intervals))
        for i in range(spec.STATISTICS):
            ops.append(Op("R", spec.STAT(i), snapshot[i]))
        ops.append(Op("R", spec.GEN_ACTIVE, summary["generation"]))
        lanes = range(spec.NUM_LANES) if self.case.get("faults") else (0, spec.NUM_LANES - 1)
        for lane in lanes:
            for kind in (spec.KIND_CRC, spec.KIND_LENGTH, spec.KIND_TIMING, spec.KIND_XID):
                value = final["lanes"].get((lane, kind), 0)
                ops.append(Op("R", spec.LANE_ERR(lane, kind), min(value, 0xFFFF)))
        if self.case.get("final_writes"):
            ops += self.final_writes(end["sticky"])
        last_swap = end["last_swap"] << 16
        ops += [Op("R", spec.SWAP_STATUS, (spec.SWAP_STATUS_BANK if end["active"] else 0) | last_swap),
                Op("W", spec.SWAP_CTRL, spec.SWAP_NOW),
                Op("R", spec.STATUS, spec.STATUS_SOFT_RESET | other),
                Op("R", spec.SWAP_STATUS, (0 if end["active"] else spec.SWAP_STATUS_BANK) | last_swap)]
        for address in self.readback_addresses():
            self.readback_ops(ops, address)
        if self.case.get("refused"):
            hole = spec.GENERATION + 1
            ops += [Op("W", spec.MODEL_ADDR, hole),
                    Op("R", spec.MODEL_DATA, 0, resp=spec.SLVERR),
                    Op("W", spec.MODEL_DATA, 0x1234, resp=spec.SLVERR),
                    Op("R", spec.MODEL_ADDR, hole),
                    Op("R", spec.ERR_STICKY, end["sticky"] | spec.ERR_REFUSED),
                    Op("R", spec.IRQ_STATUS, irq_status | 1 << spec.IRQ_REFUSED, irq_mask | 1 << spec.IRQ_REFUSED)]
        self.counters.adjust_final(ops)
        return ops

    def final_writes(self, sticky):
        """Settings out of range, refused in soft reset with their values kept, and a write that
        clears the lane error counters of the first and last lane and the frame counters."""
        settings = self.settings
        ops = [Op("W", spec.RX_OFFSET, spec.RX_MIN - 1, resp=spec.SLVERR),
               Op("R", spec.RX_OFFSET, settings.rx_offset),
               Op("W", spec.LATENCY, spec.L_MIN - 1, resp=spec.SLVERR),
               Op("W", spec.LATENCY, spec.L_MAX + 1, resp=spec.SLVERR),
               Op("R", spec.LATENCY, settings.latency),
               Op("R", spec.ERR_STICKY, sticky | spec.ERR_REFUSED)]
        counters = [spec.LANE_ERR(lane, kind) for lane in (0, spec.NUM_LANES - 1)
                    for kind in (spec.KIND_CRC, spec.KIND_LENGTH, spec.KIND_XID)]
        counters += [spec.TRUNC_COUNT(cause) for cause in range(6)]
        counters += [spec.DEFAULT_COUNT, spec.DROP_LAYER, spec.DROP_RANGE]
        for address in counters:
            ops += [Op("W", address, 0xFFFFFFFF), Op("R", address, 0)]
        return ops

    def readback_addresses(self):
        bank = self.end_state()["bank"]
        addresses = [spec.PATTERN_BASE, spec.SS_Z, spec.GENERATION]
        count = core.pattern_count_value(bank.items[spec.PATTERN_COUNT])
        if count > 1:
            addresses.append(spec.PATTERN_BASE + count - 1)
        first_set = min(s for s in range(spec.SETS) if spec.const_address(0, s, 0, 0) in bank.items)
        addresses += [spec.const_address(0, first_set, 0, 0), spec.const_address(2, first_set, 6, 6)]
        addresses += sorted(bank.inject)
        # A fitter's own copy is read back through every target, so the other copy shows as well
        for address in sorted(bank.inject):
            kind = spec.item_kind(address)
            if isinstance(kind, tuple) and kind[1]:
                addresses += [spec.const_address(t, *kind[2:]) for t in range(spec.TARGETS) if t != kind[1]]
        for entry in self.case.get("readback", []):
            addresses.append(number(entry))
        return addresses

    # Output

    def write(self, folder):
        folder.mkdir(parents=True, exist_ok=True)
        with open(folder / "setup.txt", "w") as out:
            out.writelines(op.line() + "\n" for op in self.setup_ops())
        with open(folder / "traffic.txt", "w") as out:
            for marker, xid, valid, sof, words in self.lines:
                out.write(f"{marker} {xid:03x} {valid:04x} {sof:04x} " + " ".join(f"{w:016x}" for w in words) + "\n")
        with open(folder / "expect.txt", "w") as out:
            frames = [(c.cycle, c.frame) for c in self.released] + self.tail_frames
            for cycle, frame in frames:
                words = frame[0] + frame[1]
                out.write(f"{cycle} " + " ".join(f"{w:016x}" for w in words) + "\n")
        with open(folder / "final.txt", "w") as out:
            out.writelines(op.line() + "\n" for op in self.final_ops())
        meta = {"name": self.name, "seed": self.seed, "cycles": len(self.lines),
                "frames": len(self.released) + len(self.tail_frames), "latency": self.latency,
                "rx_offset": self.rx, "first_marker": FIRST_MARKER, "tail": len(self.tail_frames),
                "final": self.host_cycle(), "patterns": core.pattern_count_value(
                    self.bank.items[spec.PATTERN_COUNT]), "attempt": self.attempt,
                "tracks": sum(c.track_count for c in self.released),
                "truncated": sum(1 for c in self.released if c.flags >> spec.FLAG_TRUNC & 1)}
        with open(folder / "irq.txt", "w") as out:
            for cycle, level, status, enable in self.interrupts.changes():
                out.write(f"{cycle} {level} {status:04x} {enable:04x}\n")
        meta["irq_until"] = self.interrupts.until
        with open(folder / "cuts.txt", "w") as out:
            out.writelines(f"{cycle} {shown}\n" for cycle, shown in self.cuts)
        meta["cuts"] = len(self.cuts)
        if self.reset:
            hard = [plan["hard"] for plan in self.reset_info if plan["hard"]]
            with open(folder / "resets.txt", "w") as out:
                out.writelines(f"{low} {length}\n" for low, length in hard)
            meta["resets"] = len(hard)
        tags = self.timeline.tags()
        with open(folder / "timed.txt", "w") as out:
            out.writelines(access.line() + "\n" for access in sorted(self.accesses, key=lambda a: a.cycle))
        meta["timed"] = len(self.accesses)
        if "default_inject" in self.case:
            with open(folder / "default.txt", "w") as out:
                out.writelines(injection.line() + "\n" for injection in self.injections)
            meta["default_inject"] = len(self.injections)
        meta["swap_slots"] = ",".join(str(s.slot) for s in self.timeline.completed()) or "-"
        with open(folder / "meta.txt", "w") as out:
            out.writelines(f"{key} {value}\n" for key, value in meta.items())
        with open(folder / "crossings.txt", "w") as out:
            for crossing in self.released:
                draw = self.draws[crossing.slot]
                result = crossing.result
                out.write(f"{crossing.slot} xid {crossing.xid:03x} flags {crossing.flags:02x} "
                          f"stubs {result.lists.valid} roads {len(result.roads)}/{result.matches} "
                          f"fits {len(result.slots)} tracks {crossing.track_count} causes "
                          f"{','.join(spec.CAUSE_NAMES[c] for c in sorted(result.causes)) or '-'} "
                          + f"bank {tags[crossing.slot]} {draw.note}\n")
        return meta


SOAK_DRAWS = 8


def soak_case(entry, name):
    """The first draw of a soak seed that the generator can build. A draw whose outcome the model
    does not define is logged and replaced by the next draw of the same seed."""
    for attempt in range(SOAK_DRAWS):
        drawn = soak.draw(entry["soak"], attempt, entry.get("short", False))
        case = TrackCase(drawn, name)
        try:
            case.generate()
            case.setup_ops()
            case.final_ops()
        except (ModelError, ValueError) as error:
            print(f"{name}: draw {attempt} left out: {error}")
            continue
        case.drawn, case.draw = drawn, attempt
        return case
    raise ModelError(f"{name}: no draw of soak seed {entry['soak']} could be built")


def main():
    if len(sys.argv) != 3:
        print(__doc__.strip())
        return 2
    path = pathlib.Path(sys.argv[1])
    entry = json.loads(path.read_text())
    if "soak" in entry:
        case = soak_case(entry, path.stem)
    else:
        case = TrackCase(entry, path.stem)
        case.generate()
    folder = pathlib.Path(sys.argv[2])
    meta = case.write(folder)
    if "soak" in entry:
        (folder / "case.json").write_text(json.dumps(case.drawn, indent=2) + "\n")
        with open(folder / "meta.txt", "a") as out:
            out.write(f"draw {case.draw}\n")
    print(f"{case.name}: {meta['frames']} frames, {meta['tracks']} tracks, {meta['truncated']} truncated, "
          f"{meta['patterns']} patterns, {meta['cycles']} traffic cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
