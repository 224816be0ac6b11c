#!/usr/bin/env python3
"""Generate one track trigger case: python3 gen_case.py <case.json> <output folder>."""

import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from trk_ref import block, core, link, physics, scenarios, spec, synthetic  # noqa: E402
from trk_ref.bank import Bank, ModelError  # noqa: E402
from trk_ref.classifier import secded  # noqa: E402

FIRST_MARKER = 8
scenarios.KINDS.update(synthetic.KINDS)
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
                                       self.crossings if case.get("statistics", True) else 0)
        self.model = case.get("model", {})
        self.model_kind = self.model.get("kind", "physics")
        self._constants = {}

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

    def build_bank(self, patterns):
        model = self.model
        ss_phi, ss_z = self.superstrip_items()
        items = {spec.PATTERN_BASE + p: word for p, word in enumerate(patterns)}
        items[spec.PATTERN_COUNT] = number(model.get("pattern_count", len(patterns)))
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
        for (s, v), columns in self.constants(sets).items():
            for c in range(spec.COLUMNS):
                items[spec.const_address(0, s, v, c)] = core.column_word(columns[c])
        inject = {}
        for entry in self.case.get("inject", []):
            address = number(entry["address"]) if "address" in entry else spec.const_address(
                0, entry["set"], entry.get("variant", 0), entry["column"])
            width = spec.item_width(address)
            flips = [0, 0]
            for bit in entry["bits"]:
                if bit < width:
                    flips[0] |= 1 << bit
                else:
                    flips[1] |= 1 << (bit - width)
            inject[address] = tuple(flips)
        return Bank(items, inject)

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
                draw = scenarios.fill(ctx, fill)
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
            stream.append(link.slot_record((xid0 + k) % 4096, self.place(rng, draw, enable), skews))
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

        self.released, self.summary = block.run(stream, self.bank, self.settings, FIRST_MARKER)
        for k, (draw, crossing) in enumerate(zip(draws, self.released)):
            if draw.check:
                message = draw.check(crossing.result)
                if message:
                    raise Retry(f"crossing {k} ({draw.note}): {message}")
        self.lines = link.render(stream, self.rx, FIRST_MARKER, rng)
        self.attempt = attempt

    def generate(self):
        for attempt in range(ATTEMPTS):
            try:
                self.build(attempt)
                return
            except (Retry, scenarios.NoDraw) as retry:
                last = retry
        raise ModelError(f"{self.name}: no draw met every directed figure, last: {last}")

    # Host operations

    def load_ops(self, ops):
        bank = self.bank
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
               Op("W", spec.IRQ_ENABLE, number(self.case.get("irq_enable", spec.IRQ_ALL))),
               Op("W", spec.STAT_INTERVAL, settings.stat_interval)]
        self.load_ops(ops)
        ops += [Op("R", spec.STATUS, spec.STATUS_SOFT_RESET),
                Op("W", spec.SWAP_CTRL, spec.SWAP_NOW),
                Op("R", spec.STATUS, spec.STATUS_SOFT_RESET | spec.STATUS_BANK),
                Op("R", spec.GEN_ACTIVE, self.summary["generation"]),
                Op("W", spec.CTRL, 0)]
        return ops

    def readback_ops(self, ops, address):
        width = spec.item_width(address)
        data, check = self.bank.readback(address)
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
        ops = [Op("W", spec.CTRL, spec.CTRL_SOFT_RESET),
               Op("R", spec.STATUS, spec.STATUS_SOFT_RESET | spec.STATUS_BANK),
               Op("R", spec.LANE_LOCKED, 0),
               Op("R", spec.IRQ_STATUS, summary["irq"]),
               Op("R", spec.ERR_STICKY, 0)]
        counts = summary["counts"]
        # Slots after the traffic read every scalar and pattern again, so a bank-wide error would
        # count in them as well, a number of times that depends on the testbench's pace
        if not any(summary["bank_flags"]):
            ops += [Op("R", spec.SBE_COUNT, min(counts["sbe"], 0xFFFF)),
                    Op("R", spec.DBE_COUNT, min(counts["dbe"], 0xFFFF))]
        ops.append(Op("R", spec.DEFAULT_COUNT, 0))
        for cause in range(6):
            ops.append(Op("R", spec.TRUNC_COUNT(cause), min(summary["trunc"][cause], 0xFFFF)))
        ops += [Op("R", spec.DROP_LAYER, min(counts["drop_layer"], 0xFFFF)),
                Op("R", spec.DROP_RANGE, min(counts["drop_range"], 0xFFFF)),
                Op("R", spec.STAT_STATUS, summary["intervals"])]
        for i in range(spec.STATISTICS):
            value = summary["stats"][i] if summary["stats"] else 0
            ops.append(Op("R", spec.STAT(i), value & 0xFFFFFFFF))
        ops.append(Op("R", spec.GEN_ACTIVE, summary["generation"]))
        lanes = range(spec.NUM_LANES) if self.case.get("faults") else (0, spec.NUM_LANES - 1)
        for lane in lanes:
            for kind in (spec.KIND_CRC, spec.KIND_LENGTH, spec.KIND_XID):
                value = summary["lane_counts"].get((lane, kind), 0)
                ops.append(Op("R", spec.LANE_ERR(lane, kind), min(value, 0xFFFF)))
        ops += [Op("R", spec.SWAP_STATUS, spec.SWAP_STATUS_BANK),
                Op("W", spec.SWAP_CTRL, spec.SWAP_NOW),
                Op("R", spec.STATUS, spec.STATUS_SOFT_RESET),
                Op("R", spec.SWAP_STATUS, 0)]
        for address in self.readback_addresses():
            self.readback_ops(ops, address)
        if self.case.get("refused"):
            hole = spec.GENERATION + 1
            ops += [Op("W", spec.MODEL_ADDR, hole),
                    Op("R", spec.MODEL_DATA, 0, resp=spec.SLVERR),
                    Op("W", spec.MODEL_DATA, 0x1234, resp=spec.SLVERR),
                    Op("R", spec.MODEL_ADDR, hole),
                    Op("R", spec.ERR_STICKY, spec.ERR_REFUSED),
                    Op("R", spec.IRQ_STATUS, summary["irq"] | 1 << spec.IRQ_REFUSED)]
        return ops

    def readback_addresses(self):
        addresses = [spec.PATTERN_BASE, spec.SS_Z, spec.GENERATION]
        count = core.pattern_count_value(self.bank.items[spec.PATTERN_COUNT])
        if count > 1:
            addresses.append(spec.PATTERN_BASE + count - 1)
        first_set = min(s for s in range(spec.SETS) if spec.const_address(0, s, 0, 0) in self.bank.items)
        addresses += [spec.const_address(0, first_set, 0, 0), spec.const_address(2, first_set, 6, 6)]
        addresses += sorted(self.bank.inject)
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
            for crossing in self.released:
                words = crossing.frame[0] + crossing.frame[1]
                out.write(f"{crossing.cycle} " + " ".join(f"{w:016x}" for w in words) + "\n")
        with open(folder / "final.txt", "w") as out:
            out.writelines(op.line() + "\n" for op in self.final_ops())
        last = self.released[-1].cycle
        meta = {"name": self.name, "seed": self.seed, "cycles": len(self.lines), "frames": len(self.released),
                "latency": self.latency, "rx_offset": self.rx, "first_marker": FIRST_MARKER,
                "tail": last + spec.SLOT_CYCLES, "patterns": core.pattern_count_value(
                    self.bank.items[spec.PATTERN_COUNT]), "attempt": self.attempt,
                "tracks": sum(c.track_count for c in self.released),
                "truncated": sum(1 for c in self.released if c.flags >> spec.FLAG_TRUNC & 1)}
        with open(folder / "meta.txt", "w") as out:
            out.writelines(f"{key} {value}\n" for key, value in meta.items())
        with open(folder / "crossings.txt", "w") as out:
            for crossing, draw in zip(self.released, self.draws):
                result = crossing.result
                out.write(f"{crossing.slot} xid {crossing.xid:03x} flags {crossing.flags:02x} "
                          f"stubs {result.lists.valid} roads {len(result.roads)}/{result.matches} "
                          f"fits {len(result.slots)} tracks {crossing.track_count} causes "
                          f"{','.join(spec.CAUSE_NAMES[c] for c in sorted(result.causes)) or '-'} "
                          f"{draw.note}\n")
        return meta


def main():
    if len(sys.argv) != 3:
        print(__doc__.strip())
        return 2
    path = pathlib.Path(sys.argv[1])
    case = TrackCase(json.loads(path.read_text()), path.stem)
    case.generate()
    meta = case.write(pathlib.Path(sys.argv[2]))
    print(f"{case.name}: {meta['frames']} frames, {meta['tracks']} tracks, {meta['truncated']} truncated, "
          f"{meta['patterns']} patterns, {meta['cycles']} traffic cycles")
    return 0


if __name__ == "__main__":
    sys.exit(main())
