#!/usr/bin/env python3
"""Draw a random soak case from a seed: python3 gen_soak.py <seed> <folder> [<case folder>]."""

import json
import math
import pathlib
import shutil
import sys
import tempfile

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import gen_case  # noqa: E402
import gen_cascade  # noqa: E402
from ashl_ref import regmap, system  # noqa: E402

CASCADE_EVERY = 4
ATTEMPTS = 60
WINDOWS = ("full", "narrow", "wide", "overlap", "overflow", "mixed")
SKEWS = ("zero", "random", "random", "random", "split", "max", "descend")
LANE_FAULTS = ("crc", "missing", "late", "early", "xid", "length")
MARKER_FAULTS = ("missing", "mistimed", "wrong")
RECUT_RATE = 0.4
RECUT_KINDS = ("full", "full", "signal", "background", "ties", "empty")
PRESCALES = (256, 256, 300, 384, 512, 640, 1000, 65535)
HOST_READS = ("STATUS", "LANE_LOCKED", "SWAP_STATUS", "GEN_ACTIVE", "IRQ_STATUS", "ERR_STICKY",
              "SBE_COUNT", "DBE_COUNT", "MISSING_COUNT", "MARKER_ERRORS", "LMIN", "CONFIG",
              "IRQ_ENABLE", "LANE_ENABLE")
HOST_PHASES = (2, 3, 4, 5, 9)
SLOT_CYCLES = system.SLOT_CYCLES
EDITS = ("delay", "drop", "xid", "generation", "flags", "drop_beat", "beat_number", "gap",
         "order", "repeat")
NODE_FIELDS = ("any", "leaf_clear", "leaf_set", "feature", "threshold", "value")
ITEM_KINDS = {"FEATDEF_A": 64, "FEATDEF_B": 64, "OBJ_THRESH": 4, "BASE": 4, "LOG_NUM": 7, "LOG_DEN": 7,
              "EXP_NUM": 7, "EXP_DEN": 7, "XF_CTRL": 0, "LOG_SHAPE": 0, "EXP_SHAPE": 0, "GENERATION": 0,
              "WINDOWS": 24, "ROOT": 24}


def trail(operations):
    """Slots taken by untimed host operations, each at most 9 cycles after the one before."""
    return math.ceil(operations * 9 / 11) + 1


def case_name(seed):
    return f"casc_soak_{seed}" if seed % CASCADE_EVERY == CASCADE_EVERY - 1 else f"soak_{seed}"


class Plan:
    """Episodes laid out one after another on the slot timeline of one case."""

    def __init__(self, rng, seed):
        self.rng = rng
        # Draws added to the episodes later come from here, so older seeds keep their cases
        self.extra = np.random.default_rng([seed, 1])
        self.errors = np.random.default_rng([seed, 2])
        self.menu_extra = np.random.default_rng([seed, 3])
        self.reset_extra = np.random.default_rng([seed, 4])
        self.xform_extra = np.random.default_rng([seed, 5])
        self.recuts = np.random.default_rng([seed, 6])
        self.spec = {"seed": seed}
        self.models = {}
        self.cursor = self.between(10, 16)
        self.shift = 0
        self.moves_allowed = False

    # Random draws

    def between(self, low, high):
        return int(self.rng.integers(low, high + 1))

    def chance(self, p):
        return bool(self.rng.random() < p)

    def pick(self, options):
        return options[int(self.rng.integers(0, len(options)))]

    def lane_counter(self):
        index = self.between(0, 63)
        return hex(regmap.LANE_ERR(index // 4, index % 4))

    def host_phase(self):
        return self.pick(HOST_PHASES) if self.chance(0.8) else self.between(0, 10)

    def clear_phase(self):
        """A phase whose write is performed at least two cycles away from any release."""
        release = self.spec["rx_offset"] + 10 + self.spec["latency"]
        return self.pick([p for p in range(11) if 2 <= (p + 1 - release) % 11 <= 9])

    def reset_timing(self):
        """Most resets take the generator's quiet phase, the rest any phase."""
        return {} if self.chance(0.6) else {"phase": self.between(0, 10)}

    # Shared stream

    def stream_settings(self, latency):
        rng = self.rng
        spec = self.spec
        spec["rx_offset"] = self.pick((8, 8, 12, 20, self.between(8, 63)))
        spec["latency"] = latency
        skew = self.pick(SKEWS)
        spec["skew"] = self.between(0, 8) if self.chance(0.1) else skew
        spec["xid0"] = self.between(0, 4095)
        weights = rng.dirichlet(np.ones(5))
        spec["mix"] = {kind: round(float(w) + 0.01, 3) for kind, w in
                       zip(("background", "signal", "ties", "empty", "full"), weights)}
        spec["lock_cfg"] = [self.between(0, 5), self.between(0, 3)]
        spec["irq_enable"] = self.pick(("0x7FF", "0x3FFF", hex(self.between(0, 0x3FFF))))

    def quiet_gap(self):
        """Clean slots after lane faults, so a later reset meets no lane count or LOCK_LOST still due."""
        return math.ceil((self.spec["rx_offset"] + 50) / 11) + 1

    def random_model(self, generation=None, base=None):
        spec = {"kind": "random", "depth": self.pick((1, 2, 2, 3, 3, 4, 5, 6)),
                "windows": self.pick(WINDOWS), "classes": self.between(1, 4),
                "order": self.between(3, 6), "generation": generation or self.between(1, 0xFFFF)}
        # Setup loads dominate the simulation time, so most models leave tree slots empty
        if spec["depth"] >= 4 or self.chance(0.5):
            spec["trees_per_engine"] = self.between(1, 11 if self.chance(0.2) else 5)
        if self.chance(0.3):
            spec["featdefs"] = "random"
        if self.chance(0.4):
            spec["min_depth"] = self.between(0, spec["depth"])
        if self.chance(0.5):
            spec["leaf_prob"] = round(float(self.rng.uniform(0.0, 0.3)), 2)
        if self.chance(0.4):
            spec["leaf_range"] = self.pick((50, 400, 1200, 6000))
        if spec["classes"] > 1 and self.chance(0.4):
            spec["mode"] = 1
        if base is not None:
            spec["base"] = base
        return spec

    def derived(self, parent, generation=None, base=None):
        spec = {"derive": parent, "generation": generation or self.between(1, 0xFFFF),
                "classes": self.models[parent].get("classes", 1)}
        if self.chance(0.6):
            spec["order"] = self.between(3, 6)
            spec["mode"] = self.models[parent].get("mode", 0)
        spec["base"] = base if base is not None else [self.between(-3000, 3000) for _ in range(4)]
        return spec

    def double_bit_error(self, model, named):
        """A double-bit error in any field of any item, leaf flags included."""
        rng = self.errors
        if rng.random() >= named:
            return {"model": model, "kind": "dbe", "field": str(rng.choice(NODE_FIELDS))}
        kind = str(rng.choice(list(ITEM_KINDS)))
        item = f"{kind}{int(rng.integers(0, ITEM_KINDS[kind]))}" if ITEM_KINDS[kind] else kind
        if kind == "ROOT":
            item += f".{int(rng.integers(0, 11))}"
        return {"model": model, "kind": "dbe", "items": [item], "field": "any"}

    def add_model(self, name, spec):
        self.models[name] = spec
        return name

    # Stream episodes

    def lane_faults(self, start):
        length = self.between(8, 30)
        faults = self.spec.setdefault("faults", [])
        kinds = sorted(set(self.pick(LANE_FAULTS) for _ in range(self.between(1, 4))))
        faults.append({"range": [start, start + length - 1], "kinds": kinds,
                       "rate": self.pick((0.003, 0.01, 0.03))})
        if self.chance(0.5):
            lane = self.between(0, 15)
            first = start + self.between(0, length - 4)
            for k in range(first, first + self.between(1, 4)):
                faults.append({"slot": k, "lane": lane, "fault": self.pick(LANE_FAULTS)})
        if self.chance(0.5):
            markers = self.spec.setdefault("markers", [])
            for k in sorted(set(start + self.between(0, length - 1) for _ in range(self.between(1, 3)))):
                entry = {"slot": k, "kind": self.pick(MARKER_FAULTS)}
                if entry["kind"] == "wrong":
                    entry["flip"] = hex(self.between(1, 0xFFF))
                markers.append(entry)
        self.recut(start, length)
        return start + length + self.quiet_gap()

    def recut(self, start, length):
        """Extra frame starts on a few lanes of a fault run, each in the cycle of a word of the
        lane's own frame, so they land in its window, its late cycle or the next slot."""
        rng = self.recuts
        if rng.random() >= RECUT_RATE:
            return
        # A late frame in the slot or an early one in the next could start in the same cycle
        faulted = {(fault["slot"], fault["lane"]) for fault in self.spec.get("faults", []) if "lane" in fault}
        placed = set()
        for _ in range(int(rng.integers(1, 4))):
            # The last slot of the run is left clean, because a start placed in it can fall
            # into the next slot, and the quiet gap is counted from the end of the run
            slot = start + int(rng.integers(0, length - 1))
            if rng.random() < 0.8:
                lanes = [int(rng.integers(0, 16))]
            else:
                size = int(rng.integers(2, 5))
                lanes = sorted(int(lane) for lane in rng.choice(16, size=size, replace=False))
            size = int(rng.integers(1, 3))
            words = sorted(int(word) for word in rng.choice(np.arange(1, 11), size=size, replace=False))
            if any((slot + step, lane) in faulted for step in (0, 1) for lane in lanes):
                continue
            if any((slot, lane, word) in placed for lane in lanes for word in words):
                continue
            placed.update((slot, lane, word) for lane in lanes for word in words)
            for word in words:
                entry = {"slot": slot, "word": word}
                if len(lanes) == 1:
                    entry["lane"] = lanes[0]
                else:
                    entry["lanes"] = lanes
                if rng.random() < 0.2:
                    entry["xid"] = True
                if rng.random() < 0.2:
                    entry["crc"] = True
                if rng.random() < 0.2:
                    gaps = rng.integers(1, 11, size=int(rng.integers(1, 3)))
                    entry["gaps"] = sorted(set(int(gap) for gap in gaps))
                entry["kind"] = RECUT_KINDS[int(rng.integers(0, len(RECUT_KINDS)))]
                self.spec.setdefault("extra_frames", []).append(entry)


class StandalonePlan(Plan):
    def __init__(self, rng, seed):
        super().__init__(rng, seed)
        self.actions = []
        latency = self.pick((76, 80, 80, 88, self.between(76, 176)))
        self.stream_settings(latency)
        self.commit_until = self.decided_after(0)
        spec = self.spec
        spec["lane_enable"] = "0xFFFF" if self.chance(0.8) else hex(0xFFFF ^ (1 << self.between(0, 15)))
        spec["default_decision"] = hex(self.between(0, 0x1FF))
        spec["vetoes"] = True

        if self.chance(0.1):
            live = self.add_model("A", {"kind": "trained", "depth": self.between(2, 3),
                                        "learning_rate": round(float(self.rng.uniform(0.05, 0.2)), 2),
                                        "training_events": 600, "order": self.between(3, 6),
                                        "generation": self.between(1, 0xFFFF)})
        else:
            live = self.add_model("A", self.random_model())
        self.classes = self.models[live].get("classes", 1)
        spec["live"] = live
        self.banks = [None, live]
        if self.chance(0.6):
            shadow = self.add_model("B", self.random_model() if self.chance(0.5) else self.derived(live))
            spec["shadow"] = shadow
            self.banks[0] = shadow
        self.active = 1
        spec["menu"] = self.menu()

        if self.chance(0.25):
            spec["inject"] = [{"model": live, "kind": "sbe", "count": self.between(1, 3)}]
            if "shadow" in spec and self.chance(0.5):
                spec["inject"].append({"model": spec["shadow"], "kind": self.pick(("sbe", "dbe")),
                                       "count": self.between(1, 2)})
        # Drawn from their own generator, so seeds without them keep their cases. A global item
        # flags every crossing of its bank, so the live bank takes one only now and then.
        if self.errors.random() < 0.3:
            shadow = "shadow" in spec and self.errors.random() < 0.5
            target = spec["shadow"] if shadow else live
            spec.setdefault("inject", []).append(self.double_bit_error(target, 0.4 if shadow else 0.1))

        playback = self.chance(0.3)
        if playback:
            frames = self.between(1, 3)
            spec["images"] = {"P": {"frames": frames}}
            spec["image_setup"] = [{"image": "P"}]
            self.image_frames = frames
        # The model cannot combine a marker phase move with playback
        self.moves_allowed = not playback

        episodes = [self.lane_faults, self.menu_change, self.soft_reset, self.relock, self.hard_reset,
                    self.rate, self.spy, self.host]
        weights = [3, 2, 2, 2, 1, 1, 1, 2]
        if "shadow" in spec:
            episodes.append(self.swap)
            weights.append(3)
        if playback:
            episodes.append(self.playback)
            weights.append(3)
        weights = np.array(weights, dtype=float) / sum(weights)
        for _ in range(self.between(4, 7)):
            episode = episodes[int(self.rng.choice(len(episodes), p=weights))]
            self.cursor = episode(self.cursor) + self.between(2, 5)

        tail = math.ceil((spec["rx_offset"] + 10 + latency + 60) / 11) + 2
        spec["slots"] = self.cursor + tail + 2
        spec["models"] = self.models
        spec["actions"] = self.actions

    def act(self, do, slot=None, **fields):
        action = {"do": do}
        if slot is not None:
            action["slot"] = slot
        action.update(fields)
        self.actions.append(action)

    def decided_after(self, slot):
        """A slot by which a commit requested before slot has taken effect."""
        return slot + math.ceil((self.spec["rx_offset"] + 10 + system.DECIDE_AFTER_T0) / 11) + 4

    def menu(self):
        entries = []
        for bit in sorted(int(b) for b in self.rng.choice(8, size=self.between(1, 8), replace=False)):
            entry = {"bit": bit, "class": self.between(0, self.classes - 1), "source": int(self.chance(0.3))}
            if self.chance(0.85):
                entry["quantile"] = round(float(self.rng.uniform(0.05, 0.95)), 2)
            else:
                entry["thresh"] = hex(self.between(0, 0xFFFF))
            if self.chance(0.4):
                entry["veto_mask"] = self.between(1, 15)
            if self.chance(0.5):
                entry["prescale"] = self.pick(PRESCALES) if self.chance(0.8) else self.between(0, 2000)
            if self.chance(0.05):
                entry["enable"] = 0
            entries.append(entry)
        return entries

    # Host episodes

    def host(self, start):
        slot = start
        for _ in range(self.between(1, 4)):
            phase = self.host_phase()
            if self.chance(0.6):
                name = self.pick(HOST_READS)
                self.act("read", slot, phase=phase, reg=name)
            elif self.chance(0.5):
                self.act("write", slot, phase=phase, reg="IRQ_STATUS", data=hex(self.between(1, 0x3FFF)))
            else:
                self.act("write", slot, phase=phase,
                         reg=self.pick(("ERR_STICKY", "SBE_COUNT", "MARKER_ERRORS", "IRQ_ENABLE",
                                        "LATENCY", "0x0064", self.lane_counter())),
                         data=hex(self.between(0, 0x3FFF)))
            slot += self.between(2, 3)
        return slot

    def menu_change(self, start):
        start = max(start, self.commit_until)
        self.act("read", start, phase=self.host_phase(), reg="MENU_STATUS")
        self.act("menu", menu=self.menu())
        commit = start + 1 + trail(25)
        # The phase is drawn even when a reset places the commit, so the later draws keep their values
        phase = self.between(0, 10)
        if self.reset_extra.random() < 0.4:
            return self.commit_reset(commit)
        self.act("commit", commit, phase=phase)
        if self.menu_extra.random() < 0.5:
            self.taking_access(SLOT_CYCLES * commit + phase)
        self.act("read", commit + 3, phase=self.host_phase(), reg="MENU_STATUS")
        return commit + 4

    def commit_reset(self, slot):
        """A soft reset, relock or hardware reset whose first cycle is T0 + 70 to T0 + 74 of
        the crossing that takes a commit accepted in slot or the one after."""
        rng = self.reset_extra
        kind = ("soft_reset", "relock", "hrst")[int(rng.choice(3, p=(0.45, 0.35, 0.2)))]
        t0 = self.spec["rx_offset"] + 10
        taker = -(-(SLOT_CYCLES * slot - t0 - 59) // SLOT_CYCLES)
        first = SLOT_CYCLES * taker + t0 + int(rng.integers(70, 75))
        accepted = first - 2 if kind != "hrst" else first

        # The commit must be taken by that crossing and come at least 9 cycles before the reset
        earliest = SLOT_CYCLES * taker + t0 + 59
        latest = min(earliest + 10, accepted - 9)
        commit_slot, commit_phase = divmod(int(rng.integers(earliest, latest + 1)), SLOT_CYCLES)
        self.act("commit", commit_slot, phase=commit_phase)
        reset_slot, reset_phase = divmod(accepted, SLOT_CYCLES)
        if kind == "soft_reset":
            end = self.soft_reset(reset_slot, {"phase": reset_phase})
        elif kind == "relock":
            end = self.relock(reset_slot, {"phase": reset_phase})
        else:
            end = self.hard_reset(reset_slot, {"phase": reset_phase})
        self.act("read", end, phase=self.host_phase(), reg="MENU_STATUS")
        self.commit_until = max(self.commit_until, self.decided_after(end))
        self.act("read", self.commit_until, phase=self.host_phase(), reg="MENU_STATUS")
        return self.commit_until + 1

    def taking_access(self, accepted):
        """A menu access in T0 + 70 to T0 + 73 of the crossing that takes the commit accepted
        in cycle accepted."""
        rx = self.spec["rx_offset"]
        taker = -(-(accepted + 3 - rx - 10 - system.DECIDE_AFTER_T0) // SLOT_CYCLES)
        first = SLOT_CYCLES * taker + rx + 10 + system.DECIDE_AFTER_T0 - 2
        # A timed access starts at least 9 cycles after the commit
        cycles = [first + j for j in range(4) if first + j >= accepted + 9]
        if not cycles:
            return
        slot, phase = divmod(cycles[int(self.menu_extra.integers(0, len(cycles)))], SLOT_CYCLES)
        kind = int(self.menu_extra.integers(0, 3))
        if kind == 0:
            self.act("read", slot, phase=phase, reg="MENU_STATUS")
        elif kind == 1:
            field = ("TRIG_CTRL", "TRIG_THRESH", "TRIG_PRESCALE")[int(self.menu_extra.integers(0, 3))]
            self.act("write", slot, phase=phase, reg=f"{field}{int(self.menu_extra.integers(0, 8))}",
                     data=hex(int(self.menu_extra.integers(0, 0x10000))))
        else:
            self.act("commit", slot, phase=phase)

    def swap(self, start):
        slot = start
        if self.chance(0.3):
            self.act("arm", slot, ahead=self.pick((1, 2, 3, 2048, 3000)))
            slot += 1
        ahead = self.between(5, 24)
        self.act("arm", slot, ahead=ahead, expect="OKAY")
        self.act("read", slot + 2, phase=self.host_phase(), reg=self.pick(("SWAP_CTRL", "STATUS")))
        swap_slot = slot + ahead
        if ahead > 8 and self.chance(0.2):
            # A load write while armed is refused and disarms the swap
            self.act("write", slot + 4, reg="MODEL_DATA", data=0, expect="SLVERR")
            # The write may take until phase 5 of the next slot
            phase = self.host_phase()
            self.act("read", slot + 5 + int(phase <= 5), phase=phase, reg="ERR_STICKY")
            return swap_slot + 2
        if self.chance(0.25):
            reset = self.pick((slot + 4, swap_slot + self.between(3, 10)))
            if reset > swap_slot:
                self.active ^= 1
            return self.soft_reset(reset)
        self.active ^= 1
        self.act("read", swap_slot + 2, phase=self.host_phase(), reg="SWAP_STATUS")
        end = swap_slot + 15
        self.act("read", end, phase=self.host_phase(), reg="GEN_ACTIVE")
        if self.chance(0.4):
            parent = self.banks[self.active ^ 1]
            name = self.add_model(f"D{len(self.models)}", self.derived(parent))
            self.act("load", model=name, diff_from=parent)
            self.banks[self.active ^ 1] = name
            # About 40 item writes of up to 14 cycles each, and their address writes
            end += trail(70)
        return end + 1

    def soft_reset(self, start, timing=None):
        self.act("soft_reset", start, **(self.reset_timing() if timing is None else timing))
        self.act("read", reg="STATUS")
        options = ["latency", "bad_latency", "rx", "lock", "lanes", "commit", "irq", "default", "spy"]
        if "shadow" in self.spec:
            options.append("swap_now")
        commit = False
        for option in self.rng.choice(options, size=self.between(0, 4), replace=False):
            if option == "latency":
                self.act("write", reg="LATENCY", data=self.spec["latency"], expect="OKAY")
            elif option == "bad_latency":
                self.act("write", reg="LATENCY", data=self.pick((0, 75, 177, 255)), expect="SLVERR")
            elif option == "rx":
                self.act("write", reg="RX_OFFSET", data=self.spec["rx_offset"], expect="OKAY")
            elif option == "lock":
                self.act("write", reg="LOCK_CFG", data=hex(self.between(0, 5) | self.between(0, 3) << 8))
            elif option == "lanes":
                self.act("write", reg="LANE_ENABLE", data=hex(0xFFFF ^ (self.between(0, 1) << self.between(0, 15))))
            elif option == "commit":
                self.act("write", reg="MENU_COMMIT", data=1)
                commit = True
            elif option == "irq":
                self.act("write", reg="IRQ_STATUS", data="0x3FFF")
            elif option == "default":
                self.act("write", reg="DEFAULT_DECISION", data=hex(self.between(0, 0x1FF)))
            elif option == "spy":
                self.act("write", reg="SPY_CTRL", data=1)
            elif option == "swap_now":
                self.act("swap_now")
                self.active ^= 1
        if self.moves_allowed and self.chance(0.4):
            self.move(start + 2)
        release = start + self.between(8, 14)
        self.act("release", release, phase=self.between(0, 10))
        # A reset can keep a commit pending, and so can a commit written while held
        if commit or start <= self.commit_until:
            self.commit_until = max(self.commit_until, self.decided_after(release))
        if self.chance(0.4):
            self.act("read", reg=self.pick(("ID", "CTRL", "LMIN")), prompt=True)
        return release + 3

    def move(self, slot):
        shift = self.pick([s for s in range(11) if s != self.shift])
        self.spec.setdefault("phase_moves", []).append({"slot": slot, "shift": shift})
        self.shift = shift

    def relock(self, start, timing=None):
        if timing is None and self.moves_allowed and self.chance(0.4):
            self.act("relock", start, phase=self.between(5, 8))
            self.move(start + 1)
        else:
            self.act("relock", start, **(self.reset_timing() if timing is None else timing))
        if self.chance(0.5):
            self.act("read", reg=self.pick(("CTRL", "CONFIG", "LANE_ENABLE")), prompt=True)
        self.act("read", start + 3, phase=2, reg="STATUS")
        if start <= self.commit_until:
            self.commit_until = self.decided_after(start + 1)
        return start + 5

    def hard_reset(self, start, timing=None):
        self.act("hrst", start, cycles=self.between(16, 32),
                 **(self.reset_timing() if timing is None else timing))
        self.act("read", reg="STATUS")
        if self.chance(0.5):
            self.act("read", reg=self.pick(("IRQ_STATUS", "SWAP_STATUS", "RATE_STATUS", "SPY_CTRL", "PB_CTRL")))
        self.act("setup")
        # Setup swaps to bank 1 from bank 0, which hardware reset makes active
        self.active = 1
        release = start + self.between(34, 40)
        self.commit_until = self.decided_after(release)
        self.act("release", release, phase=self.between(0, 10))
        if self.chance(0.4):
            self.act("read", reg="ID", prompt=True)
        return release + 3

    # Monitor episodes

    def rate(self, start):
        interval = self.pick((1, self.between(2, 12), self.between(20, 40)))
        phase = self.clear_phase()
        self.act("write", start, phase=phase, reg="RATE_INTERVAL", data=interval, expect="OKAY")
        self.act("read", reg="RATE_INTERVAL")
        # The snapshot reads take about 16 slots, so they must fall between two interval ends
        release = self.spec["rx_offset"] + 10 + self.spec["latency"]
        first = math.ceil((11 * start + phase + 2 - release) / 11)
        end = 11 * (first + interval - 1) + release
        slot = max(end // 11 + 1, start + 3)
        if interval < 20:
            self.act("write", slot, phase=self.clear_phase(), reg="RATE_INTERVAL", data=0, expect="OKAY")
            slot += 2
        self.act("rate_read", slot, phase=5)
        return slot + trail(20)

    def spy(self, start):
        post = self.between(0, 15)
        self.act("write", start, phase=4, reg="SPY_POST", data=post)
        arm = start + 2
        trigger = self.pick(("match", "match", "force", "mask", "error"))
        fields = {}
        if trigger == "match":
            fields["match_slot"] = arm + self.between(6, 20)
        elif trigger == "mask":
            fields["mask"] = self.between(1, 255)
        elif trigger == "error":
            fields["error"] = 1
        self.act("spy_trig", **fields)
        self.act("write", arm, phase=4, reg="SPY_CTRL", data=1)
        trigger_slot = fields.get("match_slot", arm + 12)
        if trigger == "force":
            self.act("write", arm + self.between(6, 12), phase=self.between(0, 10), reg="SPY_CTRL", data=2)
        released = trigger_slot + post + math.ceil((self.spec["rx_offset"] + 10 + self.spec["latency"]) / 11) + 2
        record = self.between(0, 15)
        word = self.between(20, 37)
        stop = self.chance(0.4)
        if trigger == "match" and self.extra.random() < 0.3:
            return self.arm_at_freeze(trigger_slot + post, released)
        self.act("read", released, phase=4, reg="SPY_CTRL")
        self.act("read", released + 1, phase=4, reg="SPY_STATUS")
        self.act("spy_dump", released + 2, phase=4, records=[record, record], word=word)
        end = released + 2 + trail(41 - word)
        if stop:
            self.act("write", end, phase=4, reg="SPY_CTRL", data=4)
            end += 1
        return end + 1

    def arm_at_freeze(self, frozen_slot, released):
        """ARM again in the release cycle of the crossing that freezes the buffer."""
        ahead = self.spec["rx_offset"] + 8 + self.spec["latency"]
        self.act("write", frozen_slot + ahead // 11, phase=ahead % 11, reg="SPY_CTRL", data=1)
        self.act("read", released, phase=4, reg="SPY_CTRL")
        self.act("read", released + 1, phase=4, reg="SPY_STATUS")
        self.act("write", released + 2, phase=4, reg="SPY_CTRL", data=4)
        return released + 3

    def playback(self, start):
        frames = self.between(1, self.image_frames)
        skew = self.between(0, 8)
        count = self.pick((0, self.between(2, 20)))
        self.act("pb_cfg", start, frames=frames, skew=skew, count=count, expect="OKAY")
        ahead = self.between(4, 10)
        self.act("pb_start", start + 1, ahead=ahead, expect="OKAY")
        first = start + 1 + ahead
        if self.chance(0.25):
            return self.pick((self.soft_reset, self.relock))(first + self.between(1, 8))
        if count:
            last = first + count - 1
        else:
            stop = first + self.between(2, 15)
            stop_ahead = self.between(4, 8)
            self.act("pb_stop", stop, ahead=stop_ahead, expect="OKAY")
            last = stop + stop_ahead - 1
        after = last + math.ceil((self.spec["rx_offset"] + 13) / 11) + 1
        self.act("read", after, phase=3, reg="PB_CTRL")
        self.act("read", after + 1, phase=3, reg="IRQ_STATUS")
        return after + 2


class CascadePlan(Plan):
    def __init__(self, rng, seed):
        super().__init__(rng, seed)
        spec = self.spec
        mode = "partner" if self.chance(0.25) else "pair"
        self.mode = mode
        stages = [self.between(0, 3), self.between(0, 3)]
        wait_a = stages[1] + self.pick((0, 0, 1, 3))
        if mode == "partner":
            delay = self.between(0, 3)
            wait_a = delay + self.pick((0, 1, 3))
        latency = max(78 + wait_a + self.pick((0, 0, 2, 10)), self.pick((80, 88, self.between(78, 150))))
        self.stream_settings(latency)
        spec["vetoes"] = False
        self.chips = {"a": {"wait": wait_a, "actions": []}}
        generation = self.between(1, 0xFFFF)

        kind = self.pick(("random", "random", "random", "random", "trained", "saturate"))
        if mode == "partner":
            kind = "random"
        if kind == "random":
            first = self.random_model(generation)
            second = dict(first, base=[0, 0, 0, 0])
            if self.chance(0.5):
                second["depth"] = self.pick((1, 2, 3, 4))
                second["windows"] = self.pick(WINDOWS)
                second["min_depth"] = min(second.get("min_depth", 0), second["depth"])
            # Logistic coefficients that divide out of range unless 1251 <= |score| <= 2600,
            # so flagged crossings raise XFORM through every partner path
            if first.get("mode", 0) == 0 and self.xform_extra.random() < 0.3:
                first.update(log_centre=0, log_range=8191, log_num=[1.0, -3.15], log_den=[-0.763, 5.0])
            self.add_model("A", first)
            self.add_model("B", second)
        else:
            pair_kind = "pair_trained" if kind == "trained" else "pair_saturate"
            common = {"kind": pair_kind, "pair": "E", "classes": self.between(1, 4), "order": self.between(3, 6),
                      "generation": generation}
            if kind == "trained":
                common.update(depth=self.between(2, 3), learning_rate=0.08)
                spec["training_events"] = 600
            # Half 0 carries the base scores
            self.add_model("A", dict(common, half=0))
            self.add_model("B", dict(common, half=1))

        if mode == "pair":
            spec["cascade"] = {"mode": "pair", "stages": stages}
            self.chips["b"] = {"live": "B", "actions": []}
            if self.chance(0.2):
                self.chips["b"]["wait"] = stages[0] + self.pick((0, 1))
            else:
                self.chips["b"]["ignore"] = 1
                self.chips["b"]["wait"] = self.between(0, 3)
            if 78 + self.chips["b"]["wait"] > latency:
                self.chips["b"]["wait"] = latency - 78
        else:
            spec["cascade"] = {"mode": "partner", "delay": delay, "edits": []}
            self.chips["partner"] = {"live": "B", "ignore": 1}
        self.chips["a"]["live"] = "A"

        if mode == "pair" and kind == "random" and self.chance(0.5):
            generation_2 = self.between(1, 0xFFFF)
            self.add_model("A2", self.derived("A", generation_2))
            self.add_model("B2", self.derived("B", generation_2, base=[0, 0, 0, 0]))
            self.chips["a"]["shadow"] = "A2"
            self.chips["b"]["shadow"] = "B2"
        if kind == "random" and self.chance(0.2):
            spec["inject"] = [{"model": self.pick(("A", "B")), "kind": self.pick(("sbe", "dbe")),
                               "count": self.between(1, 2)}]
        if kind == "random" and self.errors.random() < 0.3:
            target = "A" if self.errors.random() < 0.5 else "B"
            spec.setdefault("inject", []).append(self.double_bit_error(target, 0.2))

        episodes = [self.lane_faults, self.soft_reset, self.relock, self.hard_reset, self.host]
        weights = [3, 2, 2, 1, 2]
        if "shadow" in self.chips["a"]:
            episodes.append(self.swap)
            weights.append(3)
        if mode == "partner":
            episodes.append(self.partner_edits)
            weights.append(5)
        weights = np.array(weights, dtype=float) / sum(weights)
        for _ in range(self.between(4, 7)):
            episode = episodes[int(self.rng.choice(len(episodes), p=weights))]
            self.cursor = episode(self.cursor) + self.between(2, 5)

        tail = math.ceil((spec["rx_offset"] + 10 + latency + 60) / 11) + 2
        spec["slots"] = self.cursor + tail + 2
        spec["models"] = self.models
        spec["chips"] = self.chips

    def chip_keys(self):
        return [key for key in self.chips if key != "partner"]

    def act(self, chip, do, slot=None, **fields):
        action = {"do": do}
        if slot is not None:
            action["slot"] = slot
        action.update(fields)
        self.chips[chip]["actions"].append(action)

    def some_chips(self):
        keys = self.chip_keys()
        return keys if len(keys) == 1 or self.chance(0.3) else [self.pick(keys)]

    def host(self, start):
        slot = start
        for _ in range(self.between(1, 3)):
            chip = self.pick(self.chip_keys())
            phase = self.host_phase()
            if self.chance(0.6):
                self.act(chip, "read", slot, phase=phase,
                         reg=self.pick(HOST_READS[:10] + ("CASCADE_ERRORS", "CASCADE_CFG", "LATENCY")))
            else:
                self.act(chip, "write", slot, phase=phase,
                         reg=self.pick(("IRQ_STATUS", "CASCADE_ERRORS", "CASCADE_CFG", "TRIG_CTRL0",
                                        "RATE_INTERVAL", "ERR_STICKY")),
                         data=hex(self.between(0, 0x3FFF)))
            slot += self.between(2, 3)
        return slot

    def swap(self, start):
        ahead = self.between(5, 24)
        chips = self.chip_keys() if self.chance(0.8) else [self.pick(self.chip_keys())]
        for chip in chips:
            self.act(chip, "arm", start, ahead=ahead, expect="OKAY")
            self.act(chip, "read", start + ahead + 2, phase=self.host_phase(), reg="SWAP_STATUS")
        return start + ahead + 17

    def soft_reset(self, start):
        release = start + self.between(8, 14)
        for chip in self.some_chips():
            self.act(chip, "soft_reset", start, **self.reset_timing())
            self.act(chip, "read", reg="STATUS")
            if self.chance(0.3):
                self.act(chip, "write", reg="CASCADE_CFG",
                         data=hex(self.chips[chip].get("ignore", 0) | self.chips[chip].get("wait", 0) << 4),
                         expect="OKAY")
            if self.chance(0.3):
                self.act(chip, "write", reg="LATENCY", data=self.pick((0, 77, 177)), expect="SLVERR")
            self.act(chip, "release", release, phase=self.between(0, 10))
            if self.chance(0.4):
                self.act(chip, "read", reg="ID", prompt=True)
        return release + 3

    def relock(self, start):
        for chip in self.some_chips():
            self.act(chip, "relock", start, **self.reset_timing())
            self.act(chip, "read", start + 3, phase=2, reg="STATUS")
        return start + 5

    def hard_reset(self, start):
        release = start + self.between(34, 40)
        for chip in self.some_chips():
            self.act(chip, "hrst", start, cycles=self.between(16, 32), **self.reset_timing())
            self.act(chip, "read", reg="STATUS")
            self.act(chip, "setup")
            self.act(chip, "release", release, phase=self.between(0, 10))
        return release + 3

    def partner_edits(self, start):
        length = self.between(6, 20)
        edits = self.spec["cascade"]["edits"]
        for slot in sorted(set(start + self.between(0, length - 1) for _ in range(self.between(1, 5)))):
            do = self.pick(EDITS)
            edit = {"do": do, "slot": slot}
            if do == "delay":
                edit["cycles"] = self.between(-2, 6)
            elif do == "xid":
                edit["offset"] = self.pick((-1, 1, 2, 100))
            elif do == "generation":
                edit["xor"] = self.between(1, 0xFFFF)
            elif do == "flags":
                edit["flags"] = hex(self.between(1, 0xFF))
            elif do == "drop_beat":
                edit["beat"] = self.between(0, 2)
            elif do == "beat_number":
                edit["beat"] = self.between(0, 2)
                edit["value"] = self.between(0, 3)
            elif do == "gap":
                edit["after"] = self.between(0, 1)
            elif do == "order":
                edit["order"] = self.pick(([0, 2, 1], [1, 0, 2], [2, 1, 0]))
            edits.append(edit)
        return start + length + self.quiet_gap()


def draw(seed, attempt):
    rng = np.random.default_rng([seed, attempt])
    case_seed = seed * 100 + attempt
    plan = CascadePlan(rng, case_seed) if case_name(seed).startswith("casc_") else StandalonePlan(rng, case_seed)
    return plan.spec


def refusal(spec, name, output=None):
    """The generator's error when it refuses the case, or None when it takes it and
    has written the exchange files to output."""
    case = gen_cascade.CascadeCase(spec, name) if "cascade" in spec else gen_case.Case(spec, name)
    with tempfile.TemporaryDirectory() as folder:
        try:
            print(case.generate(pathlib.Path(folder)))
        except system.ModelError as error:
            return error
        if output is not None:
            shutil.rmtree(output, ignore_errors=True)
            shutil.copytree(folder, output)
    return None


def settle(spec, name, seed, output=None):
    """Generate the case, giving each untimed access that the model refuses a slot and phase.

    A timed access must start after the latest end of the one before, so the earliest cycle
    it can take is the last of the untimed window. We draw it from that cycle and the ten
    after, so across seeds the access falls on both sides of the release or bound it met.
    A later timed access can then start too early, and we try again with no delay at all.
    Returns the reason for a refusal that timing does not settle, or None."""
    rng = np.random.default_rng([seed, 7])
    retimed = {}
    accesses = {}
    undelayed = False
    while True:
        for key, lines in retimed.items():
            entries = [{"line": line, "access": accesses[key, line], "delay": delay}
                       for line, delay in sorted(lines.items())]
            (spec if key is None else spec["chips"][key])["retime"] = entries
        error = refusal(json.loads(json.dumps(spec)), name, output)
        if error is None:
            return None
        key = getattr(error, "chip", None)
        if error.line is not None and error.line not in retimed.get(key, {}):
            retimed.setdefault(key, {})[error.line] = 0 if undelayed else int(rng.integers(0, 11))
            accesses[key, error.line] = error.access
            print(f"{name}: line {error.line} of axi.txt timed: {error}")
            continue
        if not undelayed and any(any(lines.values()) for lines in retimed.values()):
            undelayed = True
            retimed = {key: dict.fromkeys(lines, 0) for key, lines in retimed.items()}
            print(f"{name}: timed accesses undelayed: {error}")
            continue
        return str(error)


def main():
    if len(sys.argv) not in (3, 4):
        print(__doc__.strip())
        return 2
    seed = int(sys.argv[1])
    folder = pathlib.Path(sys.argv[2])
    output = pathlib.Path(sys.argv[3]) if len(sys.argv) == 4 else None
    name = case_name(seed)
    for attempt in range(ATTEMPTS):
        spec = json.loads(json.dumps(draw(seed, attempt)))
        reason = settle(spec, name, seed * 100 + attempt, output)
        if reason is None:
            folder.mkdir(parents=True, exist_ok=True)
            (folder / f"{name}.json").write_text(json.dumps(spec, indent=2) + "\n")
            print(f"{name}: {spec['slots']} slots, {attempt} redraws")
            return 0
        print(f"{name}: draw {attempt} refused: {reason}")
    print(f"{name}: every one of {ATTEMPTS} draws refused")
    return 1


if __name__ == "__main__":
    sys.exit(main())
