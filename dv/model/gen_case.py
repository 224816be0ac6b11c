#!/usr/bin/env python3
"""Generate one top-level test case: python3 gen_case.py <case.json> <output folder>."""

import json
import math
import pathlib
import re
import sys
import zlib

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import gen_monitor  # noqa: E402
from ashl_ref import batch, events, image, models, monitor, playback_case, regmap, system  # noqa: E402
from ashl_ref.system import Op  # noqa: E402

# Registers by name, indices appended (TRIG_CTRL3, RATE_PRE0, LANE_ERR_5_2)
REGISTERS = {name: regmap.DEFINES[name] for name in regmap.REGISTER_NAMES
             if not callable(regmap.DEFINES[name])}
INDEXED = {name: regmap.DEFINES[name] for name in regmap.REGISTER_NAMES if callable(regmap.DEFINES[name])}
INDEX_RANGES = {"LANE_ERR": (system.NUM_LANES, system.LANE_KINDS), "TRIG_CTRL": (system.NUM_TRIG,),
                "TRIG_THRESH": (system.NUM_TRIG,), "TRIG_PRESCALE": (system.NUM_TRIG,),
                "RATE_PRE": (system.NUM_TRIG,), "RATE_POST": (system.NUM_TRIG,)}
if set(INDEXED) != set(INDEX_RANGES):
    raise regmap.HeaderError(f"indexed registers {sorted(INDEXED)}, the generator knows {sorted(INDEX_RANGES)}")


def register_name(name, indices):
    if len(indices) == 1:
        return f"{name}{indices[0]}"
    return name + "".join(f"_{index}" for index in indices)


def register_table():
    """Every register address by name, the indexed ones as register() reads their names."""
    table = dict(REGISTERS)
    for name, sizes in INDEX_RANGES.items():
        for indices in np.ndindex(*sizes):
            table[register_name(name, indices)] = INDEXED[name](*indices)
    return table


FAULTS = {"none": 0, "crc": 1, "missing": 2, "late": 3, "early": 4, "xid": 5, "length": 6}
FAULTS["garbage"] = system.FAULT_GARBAGE
MARKERS = {"normal": 0, "missing": 1, "mistimed": 2, "wrong": 3}
RESPONSES = {"OKAY": 0, "SLVERR": 2}
# Node and leaf fields for double-bit errors
NODE_FIELDS = ("leaf_clear", "leaf_set", "feature", "threshold", "value")


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def register(name):
    if isinstance(name, str) and name in REGISTERS:
        return REGISTERS[name]
    match = re.fullmatch(r"([A-Z_]*[A-Z])_?(\d+(?:_\d+)*)", name) if isinstance(name, str) else None
    if match and match[1] in INDEXED:
        indices = [int(index) for index in match[2].split("_")]
        if len(indices) == INDEXED[match[1]].parameters:
            return INDEXED[match[1]](*indices)
    return number(name)


def retimed(spec, ops):
    """Untimed accesses that the case gives a slot and phase, by line of axi.txt."""
    lines = {}
    for entry in spec.get("retime", []):
        op = ops[entry["line"] - 1] if 0 < entry["line"] <= len(ops) else None
        if op is None or op.setup or op.slot is not None or system.access(op) != entry["access"]:
            raise ValueError(f"retime entry {entry} names no untimed {entry['access']}")
        lines[entry["line"]] = entry.get("delay", 0)
    return lines


class Case:
    def __init__(self, spec, name):
        self.spec = spec
        self.name = name
        self.rng = np.random.default_rng(spec.get("seed", 1))
        self.rx = spec.get("rx_offset", 8)
        self.latency = spec.get("latency", 80)
        self.slots = spec["slots"]
        self.tail = math.ceil((self.rx + 10 + self.latency + 60) / 11) + 2
        self.ops = []

    # Stream

    def build_stream(self):
        spec = self.spec
        rng = self.rng
        mix = spec.get("mix", {"background": 0.5, "signal": 0.3, "ties": 0.1, "empty": 0.05, "full": 0.05})
        kinds_and_events = events.event_mix(rng, self.slots, mix)
        xid0 = number(spec.get("xid0", int(rng.integers(0, 4096))))
        skews = self.skew_plan()
        stream = []
        for k in range(self.slots):
            kind, lanes = kinds_and_events[k]
            if k >= self.slots - self.tail:
                kind, lanes = "empty", events.make_event(rng, "empty")
            xid = (xid0 + k) % 4096
            veto = int(rng.integers(0, 16)) if spec.get("vetoes", True) else 0
            lane_records = [(skews[k][n], 0, lanes[n]) for n in range(16)]
            stream.append(system.SlotRecord(xid, 0, xid, veto, lane_records, kind))

        for entry in spec.get("faults", []):
            self.apply_faults(stream, entry)
        for entry in spec.get("markers", []):
            slots = entry["slots"] if "slots" in entry else [entry["slot"]]
            for k in slots:
                self.check_not_tail(k)
                record = stream[k]
                record.marker_kind = MARKERS[entry["kind"]]
                if record.marker_kind == 3:
                    record.marker_xid = record.true_xid ^ number(entry.get("flip", 0x10))
        for entry in spec.get("phase_moves", []):
            if not 0 <= entry["shift"] < 11:
                raise ValueError(f"marker shift {entry['shift']} is not a phase")
            for record in stream[entry["slot"]:]:
                record.shift = entry["shift"]
        # After the phase moves, so a frame placed at a word finds its slot's marker
        for entry in spec.get("extra_frames", []):
            self.add_extra_frames(stream, entry)
        playback_case.apply_links(self, stream)
        self.stream = stream

    def stream_words(self):
        """Object fields of every slot as sent, (slots, 16, 11)."""
        return np.array([[lane[2] for lane in record.lanes] for record in self.stream], dtype=np.int64)

    def check_not_tail(self, k):
        if k >= self.slots - self.tail:
            raise system.ModelError(f"fault in slot {k}, inside the quiet tail")

    def skew_plan(self):
        mode = self.spec.get("skew", "random")
        rng = self.rng
        if mode == "zero":
            return [[0] * 16 for _ in range(self.slots)]
        if isinstance(mode, int):
            return [[mode] * 16 for _ in range(self.slots)]
        if isinstance(mode, list):
            if len(mode) != 16 or not all(0 <= skew <= 8 for skew in mode):
                raise ValueError(f"lane skews {mode}")
            return [list(mode) for _ in range(self.slots)]
        if mode == "max":
            return [[8] * 16 for _ in range(self.slots)]
        if mode == "split":
            return [[8 if n % 2 == 0 else n % 8 for n in range(16)] for _ in range(self.slots)]
        if mode == "random":
            lane_skew = [int(s) for s in rng.integers(0, 9, size=16)]
            return [list(lane_skew) for _ in range(self.slots)]
        if mode == "descend":
            # Skew on a lane may only fall while frames run back to back
            plans = []
            steps = self.slots - self.tail
            for lane in range(16):
                drops = sorted(int(x) for x in rng.integers(1, steps, size=8))
                plans.append([8 - sum(1 for d in drops if d <= k) for k in range(self.slots)])
            return [[plans[n][k] for n in range(16)] for k in range(self.slots)]
        raise ValueError(mode)

    def apply_faults(self, stream, entry):
        rng = self.rng
        if "slot" in entry:
            self.check_not_tail(entry["slot"])
            lanes = entry["lanes"] if "lanes" in entry else [entry["lane"]]
            for lane in lanes:
                skew, _, words = stream[entry["slot"]].lanes[lane]
                stream[entry["slot"]].lanes[lane] = (skew, FAULTS[entry["fault"]], words)
            return
        first, last = entry["range"]
        self.check_not_tail(last)
        kinds = [FAULTS[k] for k in entry["kinds"]]
        for k in range(first, last + 1):
            for lane in range(16):
                if rng.random() < entry["rate"]:
                    skew, _, words = stream[k].lanes[lane]
                    stream[k].lanes[lane] = (skew, int(rng.choice(kinds)), words)

    def add_extra_frames(self, stream, entry):
        """Further frame starts on a lane, with objects of their own. An entry gives the
        start as an offset from M + R of its slot, or as the cycle of a word of the lane's
        on-time frame in that slot."""
        k = entry["slot"]
        self.check_not_tail(k)
        lanes = entry["lanes"] if "lanes" in entry else [entry["lane"]]
        valid = 0x7FF
        for gap in entry.get("gaps", []):
            if not 1 <= gap <= 10:
                raise ValueError(f"gap at word {gap}")
            valid &= ~(1 << gap)
        kinds = ([system.KIND_XID] if entry.get("xid") else []) + ([system.KIND_CRC] if entry.get("crc") else [])
        for lane in lanes:
            slot, offset = (k, entry["offset"]) if "word" not in entry else self.word_start(
                stream, k, lane, entry["word"])
            rng = np.random.default_rng(zlib.crc32(f"{self.name}:{slot}:{lane}:{offset}".encode()))
            words = events.make_event(rng, entry.get("kind", "full"))[lane]
            stream[slot].extra.append(system.ExtraFrame(lane, offset, kinds, valid, words))

    def word_start(self, stream, k, lane, word):
        """Slot and offset of a frame start in the cycle of the given word of the lane's
        on-time frame in slot k. From M + R + 2 on, that start belongs to slot k + 1."""
        if not 1 <= word <= 10:
            raise ValueError(f"frame start at word {word}")
        cycle = system.slot_marker(k, stream) + self.rx - stream[k].lanes[lane][0] + word
        for slot in (k, k + 1):
            offset = cycle - system.slot_marker(slot, stream) - self.rx
            if -9 <= offset <= 1:
                self.check_not_tail(slot)
                return slot, offset
        raise system.ModelError(f"word {word} of lane {lane} in slot {k} is between two marker phases")

    # Models

    def build_models(self):
        self.models = {}
        sample = events.event_mix(np.random.default_rng(self.spec.get("seed", 1) + 7),
                                  self.spec.get("training_events", 400),
                                  {"background": 0.6, "signal": 0.4})
        for name, model_spec in self.spec.get("models", {}).items():
            if "derive" in model_spec:
                self.models[name] = models.derive_model(self.models[model_spec["derive"]], model_spec)
                continue
            seed = zlib.crc32(f"{self.name}:{name}".encode())
            events_for_model = sample if model_spec.get("kind") != "trained" else events.event_mix(
                np.random.default_rng(seed), model_spec.get("training_events", 1500),
                {"background": 0.5, "signal": 0.5})
            items, info = models.build_model(model_spec, seed, events_for_model)
            self.models[name] = items
            if "accuracy" in info:
                print(f"{self.name}: model {name} trained, accuracy {info['accuracy']:.3f}")
        self.injections = {name: {} for name in self.models}
        for entry in self.spec.get("inject", []):
            self.pick_injections(entry)

    def traced(self, name):
        """Items used by each stream event with the given model."""
        if not hasattr(self, "_traces"):
            self._traces = {}
        if name not in self._traces:
            decoded = batch.Decoded.from_items(self.models[name])
            self._traces[name] = batch.used_items(decoded, self.stream_words(), 0xFFFF)
        return self._traces[name]

    def traced_nodes(self, name):
        """(pair address, element) taken by each stream event with the given model."""
        if not hasattr(self, "_node_traces"):
            self._node_traces = {}
        if name not in self._node_traces:
            decoded = batch.Decoded.from_items(self.models[name])
            self._node_traces[name] = batch.used_nodes(decoded, self.stream_words(), 0xFFFF)
        return self._node_traces[name]

    def pick_injections(self, entry):
        name = entry["model"]
        if "items" in entry:
            self.inject_items(entry)
            return
        field = entry.get("field", "leaf" if entry["kind"] == "dbe" else "any")
        if field in NODE_FIELDS:
            self.pick_node(entry, field)
            return
        if field not in ("leaf", "any"):
            raise ValueError(f"unknown field {field}")
        used = self.traced(name)
        quiet = set().union(*used[self.slots - self.tail:])
        first, busy = self.busy_slots(entry)
        counts = {}
        for addresses in used[first:first + busy]:
            for address in addresses:
                counts[address] = counts.get(address, 0) + 1
        candidates = []
        for address, count in counts.items():
            if address in quiet or address < image.ENGINE_BASE or address in self.injections[name]:
                continue
            offset = (address - image.ENGINE_BASE) % image.ENGINE_STRIDE
            data = self.models[name][address]
            leaf = offset >= image.LEAF or (offset >= image.LEVEL[1] and data >> 22 & data >> 45 & 1)
            if field == "leaf" and not leaf:
                continue
            if offset < image.LEVEL[1]:
                continue
            if 0.02 * busy <= count <= 0.5 * busy:
                candidates.append(address)
        candidates.sort()
        if len(candidates) < entry.get("count", 1):
            raise system.ModelError(f"not enough words to inject into for {entry}")
        chosen = self.rng.choice(len(candidates), size=entry.get("count", 1), replace=False)
        for index in chosen:
            address = candidates[int(index)]
            if "field" in entry:
                self.flip_bits(name, address, entry["kind"], self.draw_bits(address, entry["kind"]),
                               entry.get("below"))
            else:
                self.flip(name, address, entry["kind"])

    def busy_slots(self, entry):
        """First slot and number of slots an injection entry counts, by default all before the quiet tail."""
        first, last = entry.get("slots", [0, self.slots - self.tail - 1])
        if not 0 <= first <= last < self.slots - self.tail:
            raise ValueError(f"injection slots {first} to {last} outside the busy slots")
        return first, last - first + 1

    def pick_node(self, entry, field):
        """A double-bit error in one field of a node or leaf that 2% to 50% of the busy crossings take."""
        name = entry["model"]
        items = self.models[name]
        quiet = set().union(*self.traced(name)[self.slots - self.tail:])
        first, busy = self.busy_slots(entry)
        low, high = entry.get("share", [0.02, 0.5])
        counts = {}
        for nodes in self.traced_nodes(name)[first:first + busy]:
            for node in nodes:
                counts[node] = counts.get(node, 0) + 1
        candidates = []
        for (address, element), count in sorted(counts.items()):
            if address in quiet or address in self.injections[name]:
                continue
            if not low * busy <= count <= high * busy:
                continue
            if "level" in entry and self.node_level(address) != entry["level"]:
                continue
            offset = (address - image.ENGINE_BASE) % image.ENGINE_STRIDE
            if offset >= image.LEAF:
                if field == "value":
                    candidates.append((address, element, 16 * element))
                continue
            shift = 23 * element
            leaf = items[address] >> (shift + 22) & 1
            wanted = {"leaf_clear": leaf, "value": leaf, "leaf_set": not leaf, "feature": not leaf,
                      "threshold": not leaf}[field]
            below = self.below(address, element)
            if wanted and not (entry.get("below") and below in self.injections[name]):
                candidates.append((address, element, shift))
        if entry.get("alone"):
            candidates = [c for c in candidates if self.read_alone(name, c[0], first, busy)]
        if len(candidates) < entry.get("count", 1):
            raise system.ModelError(f"not enough nodes to inject into for {entry}")
        chosen = self.rng.choice(len(candidates), size=entry.get("count", 1), replace=False)
        for index in sorted(int(i) for i in chosen):
            address, element, shift = candidates[index]
            if field in ("leaf_clear", "leaf_set"):
                bits = [22, int(self.rng.integers(0, 22))]
            elif field == "feature":
                bits = [int(b) for b in 16 + self.rng.choice(6, size=2, replace=False)]
            else:
                bits = [int(b) for b in self.rng.choice(16, size=2, replace=False)]
            self.flip_bits(name, address, entry["kind"], [shift + b for b in bits], entry.get("below"))

    def read_alone(self, name, address, first, busy):
        """Whether the word and every double-bit word already placed keep a reader of their own in the slots."""
        # Readers come from the clean model's walk, and words every crossing reads are left out
        used = self.traced(name)[first:first + busy]
        words = [a for a, (data, check) in self.injections[name].items()
                 if data.bit_count() + check.bit_count() == 2] + [address]
        readers = {a: {k for k, items in enumerate(used) if a in items} for a in words}
        words = [a for a in words if len(readers[a]) < busy]
        for a in words:
            others = set().union(*(readers[b] for b in words if b != a))
            if not readers[a] - others:
                return False
        return True

    def inject_items(self, entry):
        """Named items that every crossing uses, so they may carry errors into the quiet tail."""
        for item in entry["items"]:
            address = number(item) if str(item).startswith("0x") else image.item_address(item)
            if address not in self.models[entry["model"]]:
                raise system.ModelError(f"item {item} is not in model {entry['model']}")
            if "bits" in entry or "below" in entry or "field" in entry:
                bits = entry.get("bits") or self.draw_bits(address, entry["kind"])
                self.flip_bits(entry["model"], address, entry["kind"], bits, entry.get("below"))
            else:
                self.flip(entry["model"], address, entry["kind"])

    def flip(self, name, address, kind):
        width = image.item_width(address)
        bits = self.rng.choice(width + 7, size=2 if kind == "dbe" else 1, replace=False)
        # Keep double-bit errors off the leaf flags (bit 22 or 45 of a pair), because the
        # committed cases of entries without a field were drawn that way
        while kind == "dbe" and width == 46 and {22, 45} & set(int(b) for b in bits):
            bits = self.rng.choice(width + 7, size=2, replace=False)
        flip_data = sum(1 << int(b) for b in bits if b < width)
        flip_check = sum(1 << int(b - width) for b in bits if b >= width)
        self.injections[name][address] = (flip_data, flip_check)

    def draw_bits(self, address, kind):
        """Codeword bits anywhere in the item, data or check, leaf flags included."""
        width = image.item_width(address)
        return [int(b) for b in self.rng.choice(width + 7, size=2 if kind == "dbe" else 1, replace=False)]

    def flip_bits(self, name, address, kind, bits, below=None):
        """Flip codeword bits (check bit j is bit width + j) and load what a cleared leaf flag reaches."""
        width = image.item_width(address)
        if len(set(bits)) != (2 if kind == "dbe" else 1) or not all(0 <= b < width + 7 for b in bits):
            raise ValueError(f"bits {bits} for a {kind} in item {address:#06x}")
        flip_data = sum(1 << b for b in bits if b < width)
        flip_check = sum(1 << (b - width) for b in bits if b >= width)
        self.injections[name][address] = (flip_data, flip_check)
        if kind != "dbe":
            return
        data = self.models[name][address]
        for element, flag in self.leaf_flags(address):
            if not flip_data >> flag & 1:
                continue
            under = self.below(address, element)
            if data >> flag & 1 and under not in self.models[name]:
                self.models[name][under] = self.two_leaves(under)
            if below and under in self.models[name] and under not in self.injections[name]:
                self.flip_bits(name, under, below, self.draw_bits(under, below))

    @staticmethod
    def leaf_flags(address):
        """(element, data bit) of every leaf flag in an item."""
        offset = (address - image.ENGINE_BASE) % image.ENGINE_STRIDE
        if address < image.ENGINE_BASE or offset >= image.LEAF or offset < image.ROOT:
            return []
        if offset < image.ROOT + image.TREES:
            return [(0, 22)]
        return [(0, 22), (1, 45)]

    @staticmethod
    def node_level(address):
        """Tree level of the nodes in an item: 0 a root word, 1 to 5 a pair, 6 a leaf pair."""
        offset = (address - image.ENGINE_BASE) % image.ENGINE_STRIDE
        if offset >= image.LEAF:
            return 6
        for level in range(5, 0, -1):
            if offset >= image.LEVEL[level]:
                return level
        return 0

    @staticmethod
    def below(address, element):
        """The pair under a node: element of a root word or of a pair of levels 1 to 5."""
        engine = address - (address - image.ENGINE_BASE) % image.ENGINE_STRIDE
        offset = address - engine
        if offset < image.ROOT + image.TREES:
            return engine + image.LEVEL[1] + offset - image.ROOT
        for level in range(5, 0, -1):
            if offset >= image.LEVEL[level]:
                under = image.LEAF if level == 5 else image.LEVEL[level + 1]
                return engine + under + 2 * (offset - image.LEVEL[level]) + element
        raise ValueError(f"item {address:#06x} holds no node")

    def two_leaves(self, address):
        """Known words for a pair that only a corrupt leaf flag reaches."""
        low, high = (int(v) for v in self.rng.integers(-400, 401, size=2))
        if image.item_width(address) == 32:
            return (low & 0xFFFF) | ((high & 0xFFFF) << 16)
        return image.node_word(True, 0, low) | (image.node_word(True, 0, high) << 23)

    # Host operations

    def add(self, *args, **kwargs):
        self.ops.append(Op(*args, **kwargs))

    def load_ops(self, name, setup, start=0, count=None, refused_first=False, diff_from=None,
                 diff_errors=False):
        items = self.models[name]
        inject = self.injections.get(name, {})
        addresses = sorted(items)
        if diff_from:
            other = self.models[diff_from]
            other_inject = self.injections.get(diff_from, {}) if diff_errors else inject
            addresses = [a for a in addresses
                         if other.get(a) != items[a] or other_inject.get(a) != inject.get(a)]
        if count is not None:
            addresses = addresses[start:start + count]
        next_address = None
        high = None
        for address in addresses:
            data = items[address]
            if address != next_address:
                self.add("W", system.MODEL_ADDR, address, setup=setup, expect=0)
            if image.item_width(address) == 46 and (data >> 32) != high:
                high = data >> 32
                self.add("W", system.MODEL_WDATA_HI, high, setup=setup, expect=0)
            if address in inject:
                flip_data, flip_check = inject[address]
                self.add("W", system.MODEL_INJECT_LO, flip_data & 0xFFFFFFFF, setup=setup, expect=0)
                self.add("W", system.MODEL_INJECT_HI, (flip_data >> 32) | (flip_check << 16),
                         setup=setup, expect=0)
            expect = 2 if refused_first else 0
            self.add("W", system.MODEL_DATA, data & 0xFFFFFFFF, setup=setup, expect=expect)
            if refused_first:
                # Send the item again, because the refused write leaves MODEL_ADDR where it was
                refused_first = False
                self.add("W", system.MODEL_DATA, data & 0xFFFFFFFF, setup=setup, expect=0)
            next_address = address + 1

    def menu_ops(self, setup):
        for bit, entry in enumerate(self.menu_values()):
            ctrl, thresh, prescale = entry
            self.add("W", regmap.TRIG_CTRL(bit), ctrl, setup=setup, expect=0)
            self.add("W", regmap.TRIG_THRESH(bit), thresh, setup=setup, expect=0)
            self.add("W", regmap.TRIG_PRESCALE(bit), prescale, setup=setup, expect=0)

    def menu_values(self, menu=None):
        menu = self.spec.get("menu", []) if menu is None else menu
        values = [(0, 0, 0)] * 8
        for entry in menu:
            ctrl = (entry.get("enable", 1) | (entry.get("class", 0) << 1)
                    | (entry.get("source", 0) << 3) | (entry.get("veto_mask", 0) << 8))
            if "quantile" in entry:
                thresh = self.quantile(entry)
            else:
                thresh = number(entry.get("thresh", 0)) & 0xFFFF
            values[entry["bit"]] = (ctrl, thresh, number(entry.get("prescale", 256)))
        return values

    def quantile(self, entry):
        """Threshold at a quantile of the live model's results on the stream."""
        if not hasattr(self, "_live_results"):
            decoded = batch.Decoded.from_items(self.models[self.spec["live"]])
            self._live_results = batch.evaluate_many(decoded, self.stream_words()[:120], 0xFFFF)
        key = "scores" if entry.get("source", 0) else "outputs"
        values = [result[key][entry.get("class", 0)] for result in self._live_results]
        return int(np.quantile(values, entry["quantile"])) & 0xFFFF

    def register_ops(self, setup):
        spec = self.spec
        self.add("W", system.RX_OFFSET, self.rx, setup=setup, expect=0)
        self.add("W", system.LATENCY, self.latency, setup=setup, expect=0)
        lock = spec.get("lock_cfg", [4, 2])
        self.add("W", system.LOCK_CFG, lock[0] | (lock[1] << 8), setup=setup, expect=0)
        self.add("W", system.LANE_ENABLE, number(spec.get("lane_enable", 0xFFFF)), setup=setup, expect=0)
        self.add("W", system.DEFAULT_DECISION, number(spec.get("default_decision", 0x1A5)),
                 setup=setup, expect=0)
        self.add("W", system.IRQ_ENABLE, number(spec.get("irq_enable", 0x7FF)), setup=setup, expect=0)

    def setup_ops(self):
        self.add("R", system.ID, setup=True)
        self.add("R", system.LMIN, setup=True)
        self.register_ops(True)
        self.load_ops(self.spec["live"], True)
        self.add("W", system.SWAP_CTRL, 1 << 31, setup=True, expect=0)
        if self.spec.get("shadow"):
            self.load_ops(self.spec["shadow"], True)
            for address in sorted(self.injections.get(self.spec["shadow"], {})):
                self.add("W", system.MODEL_ADDR, address, setup=True, expect=0)
                self.add("R", system.MODEL_DATA, setup=True)
                self.add("R", system.MODEL_RDATA_HI, setup=True)
        self.menu_ops(True)
        self.add("W", system.MENU_COMMIT, 1, setup=True, expect=0)
        playback_case.setup_ops(self)
        self.add("W", system.CTRL, 0, setup=True, expect=0)
        self.add("SETUP_END", setup=False)

    def action_ops(self):
        for action in self.spec.get("actions", []):
            slot = action.get("slot")
            phase = action.get("phase", 10 if action["do"] == "release" else 3)
            if action["do"] in ("soft_reset", "relock", "hrst") and "phase" not in action:
                phase = self.reset_phase(0 if action["do"] == "hrst" else 1)
            expect = RESPONSES.get(action.get("expect"))
            timed = dict(slot=slot, phase=phase) if slot is not None else {}
            if action.get("prompt"):
                if slot is not None:
                    raise ValueError("a prompt action follows the previous response and has no slot")
                timed = dict(prompt=True)
            do = action["do"]
            if do == "arm":
                xid = (self.stream[slot].true_xid + action["ahead"]) % 4096
                self.add("W", system.SWAP_CTRL, (1 << 30) | xid, expect=expect, note="arm", **timed)
            elif do == "write":
                self.add("W", register(action["reg"]), number(action["data"]), expect=expect, **timed)
            elif do == "read":
                self.add("R", register(action["reg"]), **timed)
            elif do == "write_read":
                if register(action["reg"]) == system.SWAP_CTRL:
                    raise ValueError("a write presented with a read may not be a SWAP_CTRL command")
                if register(action["reg"]) == system.CTRL and slot is None:
                    raise ValueError("a CTRL write presented with a read must be timed")
                self.add("W", register(action["reg"]), number(action["data"]), expect=expect, **timed)
                self.add("R", register(action["read"]), together=True, phase=action.get("delay", 0))
            elif do == "soft_reset":
                self.add("W", system.CTRL, 1, expect=0, **timed)
            elif do == "relock":
                self.add("W", system.CTRL, 2, expect=0, **timed)
            elif do == "release":
                self.add("W", system.CTRL, 0, expect=0, **timed)
            elif do == "hrst" and "after" in action:
                if slot is not None:
                    raise ValueError("a reset placed after an access has no slot")
                self.add("HRST", cycles=action.get("cycles", 20), after=action["after"])
            elif do == "hrst":
                self.add("HRST", cycles=action.get("cycles", 20), **timed)
            elif do == "setup":
                self.add("R", system.STATUS)
                self.register_ops(False)
                if action.get("load"):
                    self.load_ops(action["load"], False)
                if action.get("swap_now", True):
                    self.add("W", system.SWAP_CTRL, 1 << 31, expect=0)
                self.menu_ops(False)
                self.add("W", system.MENU_COMMIT, 1, expect=0)
            elif do == "load":
                self.load_ops(action["model"], False, action.get("start", 0), action.get("count"),
                              action.get("refused_first", False), action.get("diff_from"),
                              action.get("diff_errors", False))
            elif do == "swap_now":
                self.add("W", system.SWAP_CTRL, 1 << 31, expect=expect)
            elif do == "menu":
                for bit, (ctrl, thresh, prescale) in enumerate(self.menu_values(action["menu"])):
                    self.add("W", regmap.TRIG_CTRL(bit), ctrl, expect=0)
                    self.add("W", regmap.TRIG_THRESH(bit), thresh, expect=0)
                    self.add("W", regmap.TRIG_PRESCALE(bit), prescale, expect=0)
            elif do == "commit":
                self.add("W", system.MENU_COMMIT, 1, expect=0, **timed)
            elif do == "readback":
                self.add("W", system.MODEL_ADDR, number(action["addr"]), expect=0)
                for _ in range(action.get("count", 1)):
                    self.add("R", system.MODEL_DATA)
                    self.add("R", system.MODEL_RDATA_HI)
            elif do in gen_monitor.ACTIONS:
                gen_monitor.add(self, action, timed, expect)
            elif do.startswith("pb_"):
                playback_case.action_ops(self, action, timed, expect)
            else:
                raise ValueError(do)

    def reset_phase(self, delay):
        """A phase whose reset falls well clear of every decision and its beats."""
        offset = (self.rx + 10 + self.latency) % 11
        return next(p for p in range(1, 9) if 4 <= (p + delay - offset) % 11 <= 8)

    def final_ops(self):
        phase = self.reset_phase(1)
        last = self.slots - 2
        self.add("R", system.LANE_LOCKED, slot=last - 4, phase=2)
        self.add("R", system.STATUS, slot=last - 2, phase=2)
        self.add("W", system.CTRL, 1, slot=last, phase=phase, expect=0)
        for name in ("STATUS", "LANE_LOCKED", "SBE_COUNT", "DBE_COUNT", "MISSING_COUNT",
                     "MARKER_ERRORS", "IRQ_STATUS", "ERR_STICKY", "SWAP_STATUS", "MENU_STATUS",
                     "GEN_ACTIVE", "CONFIG"):
            self.add("R", REGISTERS[name])
        for address in sorted(system.LANE_ERR_AT):
            self.add("R", address)
        playback_case.final_ops(self)
        self.add("END")

    # Output

    def write(self, folder):
        folder.mkdir(parents=True, exist_ok=True)
        with open(folder / "xings.txt", "w") as out:
            out.write(f"H {self.rx} {self.latency} {self.slots}\n")
            shift = 0
            for k, record in enumerate(self.stream):
                if record.shift != shift:
                    shift = record.shift
                    out.write(f"P {shift}\n")
                out.write(f"S {k} {record.true_xid:03x} {record.marker_kind} "
                          f"{record.marker_xid:03x} {record.veto:x}\n")
                for lane, (skew, fault, words) in enumerate(record.lanes):
                    fields = " ".join(f"{w & events.MASK48:012x}" for w in words)
                    out.write(f"L {lane} {skew} {fault} {fields}\n")
                for extra in sorted(record.extra, key=lambda e: (e.lane, e.offset)):
                    fields = " ".join(f"{w & events.MASK48:012x}" for w in extra.words)
                    out.write(f"E {extra.lane} {extra.offset} {int(system.KIND_XID in extra.kinds)} "
                              f"{int(system.KIND_CRC in extra.kinds)} {extra.valid:03x} {fields}\n")
        with open(folder / "axi.txt", "w") as out:
            for op in self.ops:
                slot = "-1" if op.setup or op.op == "SETUP_END" else (
                    ("&" if op.together else "+" if op.prompt else "*") if op.slot is None else str(op.slot))
                phase = op.phase if op.slot is not None or op.together else 0
                if op.after is not None:
                    slot, phase = "^", op.after
                if op.op == "W":
                    out.write(f"{slot} {phase} W {op.addr:04x} {op.data:08x} {op.resp:x}\n")
                elif op.op == "R":
                    out.write(f"{slot} {phase} R {op.addr:04x} {op.read & op.mask:08x} "
                              f"{op.mask:08x} {op.resp:x}\n")
                elif op.op == "HRST":
                    out.write(f"{slot} {phase} HRST {op.cycles}\n")
                else:
                    out.write(f"{slot} {phase} {op.op}\n")
        with open(folder / "notes.txt", "w") as out:
            for line, op in enumerate(self.ops, 1):
                if op.note:
                    out.write(f"axi.txt:{line} {op.note}\n")
        with open(folder / "expect.txt", "w") as out:
            for slot, word, mon0, mon1, mon2, beats in self.block.expect:
                cut = f" {beats}" if beats < 3 else ""
                out.write(f"{slot} {word:08x} {mon0:016x} {mon1:016x} {mon2:016x}{cut}\n")
        with open(folder / "irq.txt", "w") as out:
            for cycle, index, anchor, status, enable in self.block.irq_trace:
                if index is None:
                    out.write(f"I {cycle} {status:04x} {enable:04x}\n")
                else:
                    out.write(f"{anchor} {index + 1} {cycle} {status:04x} {enable:04x}\n")
        self.write_cover(folder)
        with open(folder / "regs.txt", "w") as out:
            for name, address in register_table().items():
                out.write(f"{name} {address:04x}\n")

    def write_cover(self, folder):
        with open(folder / "cover.txt", "w") as out:
            for crossing in self.block.released:
                mode, order, classes, leaves, depths, windows = crossing.shape
                fields = [getattr(crossing, name, 0) for name in ("candidates", "passed", "spy_causes")]
                out.write(f"D {crossing.slot} {mode} {order} {classes} {leaves:x} {depths:x} {windows:x} "
                          f"{fields[0]:x} {fields[1]:x} {fields[2]:x} {getattr(crossing, 'rate_end', 0)} "
                          f"{getattr(crossing, 'partner', 0)}\n")

    def generate(self, folder):
        self.build_stream()
        self.build_models()
        self.setup_ops()
        self.action_ops()
        self.final_ops()
        self.block = system.Block(self.stream, self.rx, self.latency)
        self.block.retimed = retimed(self.spec, self.ops)
        self.block.run(self.ops)
        self.write(folder)
        return self.summary()

    def summary(self):
        flagged = sum(1 for e in self.block.expect if (e[1] >> 12) & 0xFF)
        accepted = sum(1 for e in self.block.expect if (e[1] >> 8) & 1 and not (e[1] >> 12) & 0xFF)
        writes = sum(1 for op in self.ops if op.op == "W")
        refused = sum(1 for op in self.ops if op.resp == 2)
        return (f"{self.name}: {self.slots} slots, {len(self.block.expect)} decisions, "
                f"{flagged} flagged, {accepted} accepted, {writes} writes, {refused} refused")


def main():
    if len(sys.argv) != 3:
        print(__doc__.strip())
        return 2
    path = pathlib.Path(sys.argv[1])
    spec = json.loads(path.read_text())
    if "cascade" in spec or path.stem.startswith("casc_"):
        import gen_cascade
        case = gen_cascade.CascadeCase(spec, path.stem)
    else:
        case = Case(spec, path.stem)
    try:
        print(case.generate(pathlib.Path(sys.argv[2])))
    except system.ModelError as error:
        where = f", line {error.line} of axi.txt ({error.access})" if error.line is not None else ""
        chip = f", chip {error.chip}" if getattr(error, "chip", None) else ""
        print(f"{path.stem}: refused{chip}{where}: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
