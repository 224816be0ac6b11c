"""Cascade cases: two chips on one stream, or one chip facing a partner model with edited words."""

import copy
import zlib

import numpy as np

import gen_case
from ashl_ref import cascade, events, models, system

PAIR_KINDS = ("pair_trained", "pair_saturate")
SUM_MASK = (1 << 26) - 1
CHIP_KEYS = ("live", "shadow", "actions", "lock_cfg", "lane_enable", "irq_enable", "ignore", "wait", "inject",
             "retime")


class ChipCase(gen_case.Case):
    """Host operations of one chip, on the stream and models of the whole case."""

    def __init__(self, spec, name, shared):
        super().__init__(spec, name)
        self.stream = shared.stream
        self.models = shared.models
        self.injections = shared.injections
        self.tail = shared.tail
        self.wait = spec.get("wait", 0)
        self.ignore = spec.get("ignore", 0)

    def cascade_cfg(self, wait):
        return (self.ignore & 1) | (wait << 4)

    def register_ops(self, setup):
        spec = self.spec
        self.add("W", system.RX_OFFSET, self.rx, setup=setup, expect=0)
        # Wait 0 first, so the latency and then the wait are each in range when written
        self.add("W", system.CASCADE_CFG, self.cascade_cfg(0), setup=setup, expect=0)
        self.add("W", system.LATENCY, self.latency, setup=setup, expect=0)
        self.add("W", system.CASCADE_CFG, self.cascade_cfg(self.wait), setup=setup, expect=0)
        lock = spec.get("lock_cfg", [4, 2])
        self.add("W", system.LOCK_CFG, lock[0] | (lock[1] << 8), setup=setup, expect=0)
        self.add("W", system.LANE_ENABLE, gen_case.number(spec.get("lane_enable", 0xFFFF)),
                 setup=setup, expect=0)
        self.add("W", system.IRQ_ENABLE, gen_case.number(spec.get("irq_enable", 0x7FF)),
                 setup=setup, expect=0)

    def menu_ops(self, setup):
        pass

    def setup_ops(self):
        self.add("R", system.ID, setup=True)
        self.add("R", system.CONFIG, setup=True)
        self.add("R", system.LMIN, setup=True)
        self.register_ops(True)
        self.add("R", system.LMIN, setup=True)
        self.load_ops(self.spec["live"], True)
        self.add("W", system.SWAP_CTRL, 1 << 31, setup=True, expect=0)
        if self.spec.get("shadow"):
            self.load_ops(self.spec["shadow"], True)
        self.add("W", system.CTRL, 0, setup=True, expect=0)
        self.add("SETUP_END", setup=False)

    def action_ops(self):
        actions = self.spec.get("actions", [])
        for action in actions:
            if action["do"] == "setup":
                self.add("R", system.STATUS)
                self.register_ops(False)
                if action.get("load"):
                    self.load_ops(action["load"], False)
                if action.get("swap_now", True):
                    self.add("W", system.SWAP_CTRL, 1 << 31, expect=0)
                continue
            self.spec["actions"] = [action]
            super().action_ops()
        self.spec["actions"] = actions

    def reset_phase(self, delay):
        """A phase whose reset stays clear of the result beats and the partial scores."""
        t0 = self.rx + 10
        busy = [(t0 + self.latency) % 11, (t0 + cascade.PARTIAL_AFTER_T0) % 11]

        def clearance(phase):
            when = phase + delay
            gaps = []
            for first in busy:
                ahead = (when - first) % 11
                gaps.append(0 if ahead <= 3 else min(ahead - 3, 11 - ahead))
            return min(gaps)

        return max(range(1, 9), key=lambda p: (clearance(p), -p))

    def final_ops(self):
        phase = self.reset_phase(1)
        last = self.slots - 2
        self.add("R", system.LANE_LOCKED, slot=last - 4, phase=2)
        self.add("R", system.STATUS, slot=last - 2, phase=2)
        self.add("W", system.CTRL, 1, slot=last, phase=phase, expect=0)
        for name in ("STATUS", "LANE_LOCKED", "SBE_COUNT", "DBE_COUNT", "MISSING_COUNT",
                     "MARKER_ERRORS", "CASCADE_ERRORS", "IRQ_STATUS", "ERR_STICKY", "SWAP_STATUS",
                     "GEN_ACTIVE", "CONFIG", "CASCADE_CFG", "LMIN", "LATENCY"):
            self.add("R", gen_case.REGISTERS[name])
        for address in sorted(system.LANE_ERR_AT):
            self.add("R", address)
        self.add("END")

    def build(self):
        self.setup_ops()
        self.action_ops()
        self.final_ops()

    def run(self, input_beats, outputs_only=False):
        ops = copy.deepcopy(self.ops)
        block = cascade.CascadeBlock(self.stream, self.rx, self.latency, input_beats, outputs_only)
        block.retimed = gen_case.retimed(self.spec, ops)
        try:
            block.run(ops)
        except system.ModelError as error:
            error.chip = self.key
            raise
        return block, ops


# Partner words and their edits

def output_words(beats, stream):
    """Words of a partial-score output as dicts: slot, cycles and beat data."""
    slot_of = {record.true_xid: k for k, record in enumerate(stream)}
    words = []
    for group in cascade.split_words(beats):
        slot = slot_of[group[0][1] & 0xFFF]
        words.append({"slot": slot, "cycles": [cycle for cycle, _ in group],
                      "data": [data for _, data in group]})
    return words


def edit_slots(edit):
    if "range" in edit:
        return set(range(edit["range"][0], edit["range"][1] + 1))
    if "slots" in edit:
        return set(edit["slots"])
    return {edit["slot"]}


def apply_edits(words, edits):
    by_slot = {word["slot"]: word for word in words}
    for edit in edits:
        do = edit["do"]
        chosen = [by_slot[k] for k in sorted(edit_slots(edit)) if k in by_slot]
        if not chosen:
            raise system.ModelError(f"partner edit {edit} names no sent word")
        if do == "burst":
            start = system.slot_marker(edit["at_slot"]) + edit.get("phase", 0)
            for index, word in enumerate(chosen):
                word["cycles"] = [start + 3 * index + n for n in range(3)]
            continue
        for word in chosen:
            if do == "delay":
                word["cycles"] = [cycle + edit["cycles"] for cycle in word["cycles"]]
            elif do == "drop":
                word["cycles"], word["data"] = [], []
            elif do == "xid":
                old = word["data"][0] & 0xFFF
                new = (old + edit.get("offset", 0)) % 4096 ^ gen_case.number(edit.get("xor", 0))
                word["data"][0] = word["data"][0] & ~0xFFF | new
            elif do == "generation":
                word["data"][0] ^= gen_case.number(edit["xor"]) << 20
            elif do == "flags":
                word["data"][0] |= gen_case.number(edit["flags"]) << 12
            elif do == "drop_beat":
                del word["cycles"][edit["beat"]], word["data"][edit["beat"]]
            elif do == "beat_number":
                beat = edit["beat"]
                word["data"][beat] = word["data"][beat] & ~(3 << 62) | (edit["value"] << 62)
            elif do == "gap":
                word["cycles"] = [c + (1 if n > edit["after"] else 0) for n, c in enumerate(word["cycles"])]
            elif do == "order":
                word["data"] = [word["data"][n] for n in edit["order"]]
            elif do == "repeat":
                first = word["cycles"][0]
                word["data"] = [word["data"][0]] + word["data"]
                word["cycles"] = [first + n for n in range(4)]
            elif do == "copy":
                # The whole word sent again, and a changed class 0 sum shows which copy was kept
                twin = {"slot": word["slot"], "cycles": [c + edit["cycles"] for c in word["cycles"]],
                        "data": list(word["data"])}
                if edit.get("sum0"):
                    low = (twin["data"][1] + gen_case.number(edit["sum0"])) & SUM_MASK
                    twin["data"][1] = twin["data"][1] & ~SUM_MASK | low
                words.append(twin)
            else:
                raise ValueError(do)
    beats = {}
    for word in words:
        for cycle, data in zip(word["cycles"], word["data"]):
            if cycle in beats:
                raise system.ModelError(f"partner beats collide in cycle {cycle} (slot {word['slot']})")
            beats[cycle] = data
    return sorted(beats.items())


def shifted(beats, stages):
    return [(cycle + stages, data) for cycle, data in beats]


class CascadeCase:
    def __init__(self, spec, name):
        self.spec = spec
        self.name = name
        self.shared = gen_case.Case(spec, name)

    def build_models(self):
        shared = self.shared
        spec = self.spec
        listed = spec.get("models", {})

        def paired(entry):
            return entry.get("kind") in PAIR_KINDS or listed.get(entry.get("derive"), {}).get("kind") in PAIR_KINDS

        plain = {name: entry for name, entry in listed.items() if not paired(entry)}
        shared.spec = dict(spec, models=plain, inject=[])
        shared.build_models()
        shared.spec = spec
        sample = events.event_mix(np.random.default_rng(spec.get("seed", 1) + 7),
                                  spec.get("training_events", 1500), {"background": 0.5, "signal": 0.5})
        pairs = {}
        for name, entry in listed.items():
            if entry.get("kind") not in PAIR_KINDS:
                continue
            key = entry["pair"]
            if key not in pairs:
                seed = zlib.crc32(f"{self.name}:{key}".encode())
                pairs[key], info = cascade.build_pair(entry, seed, sample)
                if "accuracy" in info:
                    print(f"{self.name}: pair {key} trained, accuracy {info['accuracy']:.3f}")
            shared.models[name] = pairs[key][entry["half"]]
            shared.injections[name] = {}
        for name, entry in listed.items():
            if "derive" in entry and paired(entry):
                shared.models[name] = models.derive_model(shared.models[entry["derive"]], entry)
                shared.injections[name] = {}
        for entry in spec.get("inject", []):
            shared.pick_injections(entry)

    def chip(self, key):
        chip_spec = {k: v for k, v in self.spec.items() if k not in CHIP_KEYS}
        chip_spec.update(self.spec["chips"][key])
        chip = ChipCase(chip_spec, self.name, self.shared)
        chip.key = key
        chip.build()
        return chip

    def generate(self, folder):
        self.shared.build_stream()
        self.build_models()
        settings = self.spec["cascade"]
        mode = settings.get("mode", "pair")
        outputs = {}
        if mode == "pair":
            stages = settings.get("stages", [0, 0])
            chips = {"a": self.chip("a"), "b": self.chip("b")}
            for key, chip in chips.items():
                outputs[key] = chip.run([], outputs_only=True)[0].partial_out()
            inputs = {"a": shifted(outputs["b"], stages[1]), "b": shifted(outputs["a"], stages[0])}
            header = f"C pair {stages[0]} {stages[1]}"
        elif mode == "partner":
            chips = {"a": self.chip("a")}
            partner = self.chip("partner")
            sent = partner.run([], outputs_only=True)[0].partial_out()
            words = output_words(sent, self.shared.stream)
            for word in words:
                word["cycles"] = [c + settings.get("delay", 0) for c in word["cycles"]]
            inputs = {"a": apply_edits(words, settings.get("edits", []))}
            outputs["a"] = chips["a"].run([], outputs_only=True)[0].partial_out()
            header = "C partner 0 0"
        else:
            raise ValueError(mode)

        folder.mkdir(parents=True, exist_ok=True)
        lines = []
        for key, chip in chips.items():
            block, ops = chip.run(inputs[key])
            if block.partial_out() != outputs[key]:
                raise system.ModelError(f"chip {key}: partial scores depend on the input")
            chip.block, chip.ops = block, ops
            chip.write(folder / key)
            with open(folder / key / "casc_out.txt", "w") as out:
                for cycle, data in outputs[key]:
                    out.write(f"{cycle} {data:016x}\n")
            if mode == "partner":
                with open(folder / key / "casc_in.txt", "w") as out:
                    for cycle, data in inputs[key]:
                        out.write(f"{cycle} {data:016x}\n")
            lines.append(self.summary(key, chip, outputs[key], inputs[key]))
        with open(folder / "casc.txt", "w") as out:
            out.write(header + "\n")
        return "\n".join(lines)

    def summary(self, key, chip, sent, received):
        expect = chip.block.expect
        flagged = sum(1 for e in expect if (e[1] >> 12) & 0xFF)
        cascade_flagged = sum(1 for e in expect if (e[1] >> 12) & cascade.CASCADE_BIT)
        refused = sum(1 for op in chip.ops if op.resp == 2)
        return (f"{self.name} chip {key}: {self.shared.slots} slots, {len(expect)} results, "
                f"{flagged} flagged, {cascade_flagged} flagged CASCADE, {len(sent)} beats sent, "
                f"{len(received)} received, {refused} refused")
