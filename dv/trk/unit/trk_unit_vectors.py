#!/usr/bin/env python3
"""Vectors for the unit testbenches of the track matcher, combination builder and fitter."""

import argparse
import os
import random
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
from trk_ref import core, physics, spec, synthetic  # noqa: E402
from trk_ref.classifier import secded  # noqa: E402

FLAG_ECC = 1 << spec.FLAG_ECC
FLAG_TRUNC = 1 << spec.FLAG_TRUNC
PATTERN_CHECK_W = 7
LOAD_DATA_W = 192
CTX_FIELDS = ("xid", "bank", "copy", "flags", "sbe", "trunc", "stubs", "drop_layer", "drop_range",
              "drop_list", "roads", "fits")

# Item addresses that other units own, all of them accepted by the model store
SCALAR_ADDRESSES = list(spec.SCALARS)
PATTERN_ADDRESSES = [0x0000, 0x0001, 0x0007, 0x003F, 0x0040, 0x0041, 0x01FF, 0x0200, 0x0201, 0x057F]
CONST_ADDRESSES = [spec.const_address(t, s, v, c) for t, s, v, c in
                   ((0, 0, 0, 0), (0, 7, 6, 6), (1, 3, 2, 1), (2, 5, 4, 3), (2, 0, 0, 0), (1, 7, 6, 6))]


def hex_tokens(values):
    return " ".join(f"{v:x}" for v in values)


class Writer:
    """Vector file, with an index of crossings for reading a failure."""

    def __init__(self, folder, seed):
        os.makedirs(folder, exist_ok=True)
        self.file = open(os.path.join(folder, "vectors.txt"), "w")
        self.index = open(os.path.join(folder, "crossings.txt"), "w")
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.crossings = 0
        self.name = ""
        self.xid = self.rng.randrange(4096)

    def section(self, name):
        self.name = name
        self.file.write(f"# {name}\n")

    def line(self, text):
        self.file.write(text + "\n")

    def idle(self, cycles):
        self.line(f"I {cycles}")

    def gap(self, cycles):
        self.line(f"G {cycles}")

    def dp_reset(self, cycles):
        self.line(f"D {cycles}")

    def hw_reset(self, cycles):
        self.line(f"H {cycles}")

    def hold(self, on):
        self.line(f"J {0 if on else 1}")

    def note(self, text):
        self.index.write(f"{self.crossings} {self.name} {text}\n")
        self.crossings += 1

    def context(self, bank, causes, **fixed):
        """Crossing context from upstream, with truncation by the given earlier causes only."""
        rng = self.rng
        trunc = 0
        for cause in causes:
            if rng.random() < 0.1:
                trunc |= 1 << cause
        flags = 0
        for flag in (spec.FLAG_LINK, spec.FLAG_LOCK, spec.FLAG_MARKER, spec.FLAG_ECC):
            if rng.random() < 0.15:
                flags |= 1 << flag
        ctx = dict(xid=self.xid, bank=bank, copy=rng.randrange(4), flags=flags, sbe=int(rng.random() < 0.15),
                   trunc=trunc, stubs=rng.randrange(177), drop_layer=rng.randrange(256),
                   drop_range=rng.randrange(256), drop_list=rng.randrange(256), roads=0, fits=0)
        self.xid = (self.xid + 1) & 0xFFF
        ctx.update(fixed)
        return self.consistent(ctx)

    @staticmethod
    def consistent(ctx):
        ctx["flags"] = (ctx["flags"] & ~FLAG_TRUNC) | (FLAG_TRUNC if ctx["trunc"] else 0)
        return ctx

    @staticmethod
    def ctx_tokens(ctx):
        return hex_tokens(ctx[f] for f in CTX_FIELDS)

    def close(self):
        self.line(f"E {self.crossings}")
        self.file.close()
        self.index.close()


# Pattern matcher

class PatternStore:
    """Pattern codewords of one bank as the bench wrote them."""

    def __init__(self):
        self.data = [0] * spec.PATTERNS
        self.check = [0] * spec.PATTERNS
        self._table = None

    def put(self, p, word, flip_data=0, flip_check=0):
        self.data[p] = word ^ flip_data
        self.check[p] = secded.encode(word, spec.PATTERN_W) ^ flip_check
        self._table = None

    def table(self):
        if self._table is None:
            words, status = [], []
            for data, check in zip(self.data, self.check):
                value, state = secded.decode(data, check, spec.PATTERN_W)
                words.append(value)
                status.append(state)
            self.status = status
            self._table = core.PatternTable(words, [s != 2 for s in status])
        return self._table


class MatchVectors(Writer):
    def __init__(self, folder, seed):
        super().__init__(folder, seed)
        self.banks = [PatternStore(), PatternStore()]
        self.scalars = [dict(count=spec.PATTERNS, match_min=5, err=0), dict(count=spec.PATTERNS, match_min=5, err=0)]

    def random_pattern(self, dc_share=0.3):
        rng = self.rng
        strips = [rng.randrange(256) for _ in range(spec.LAYERS)]
        dont_care = [int(rng.random() < dc_share) for _ in range(spec.LAYERS)]
        return core.pattern_word(strips, dont_care, rng.randrange(8))

    def write_pattern(self, bank, p, word, flip_data=0, flip_check=0):
        self.banks[bank].put(p, word, flip_data, flip_check)
        # Bits above the pattern's width carry junk, which the matcher must ignore
        data = self.banks[bank].data[p] | (self.rng.getrandbits(LOAD_DATA_W - spec.PATTERN_W) << spec.PATTERN_W)
        check = self.banks[bank].check[p] | (self.rng.getrandbits(2) << PATTERN_CHECK_W)
        self.line(f"W {bank} {p:x} {data:048x} {check:03x}")

    def write_other(self, bank, address):
        data = self.rng.getrandbits(LOAD_DATA_W)
        self.line(f"W {bank} {address:x} {data:048x} {self.rng.getrandbits(9):03x}")

    def read(self, bank, address):
        if address < spec.PATTERNS:
            data, check = self.banks[bank].data[address], self.banks[bank].check[address]
        else:
            data, check = 0, 0
        self.line(f"R {bank} {address:x} {data:048x} {check:03x}")

    def set_scalars(self, bank, count=None, match_min=None, err=None):
        values = self.scalars[bank]
        if count is not None:
            values["count"] = count
        if match_min is not None:
            values["match_min"] = match_min
        if err is not None:
            values["err"] = err
        # err: bit 0 match_sbe, bit 1 match_dbe, bits 7:2 the other units' marks
        self.line(f"S {bank} {values['count']:x} {values['match_min']:x} {values['err'] & 1:x} "
                  f"{values['err'] >> 1 & 1:x} {values['err'] >> 2:x}")

    def load_bank(self, bank, words):
        for p, word in enumerate(words):
            self.write_pattern(bank, p, word)

    def expected(self, bank, hits):
        table = self.banks[bank].table()
        values = self.scalars[bank]
        roads, matches = core.match(hits, table, values["count"], values["match_min"])
        read = self.banks[bank].status[:core.pattern_count_value(values["count"])]
        return roads, matches, 1 in read, 2 in read

    def crossing(self, bank, hits, note=""):
        roads, matches, corrected, uncorrectable = self.expected(bank, hits)
        values = self.scalars[bank]
        ctx = self.context(bank, (spec.CAUSE_LIST,))
        out = dict(ctx)
        out["roads"] = len(roads)
        if matches > spec.ROAD_LIMIT:
            out["trunc"] |= 1 << spec.CAUSE_ROADS
        if uncorrectable or values["err"] & 2:
            out["flags"] |= FLAG_ECC
        if corrected or values["err"] & 1:
            out["sbe"] = 1
        self.consistent(out)
        maps = " ".join(f"{int(''.join('1' if b else '0' for b in hits[l][::-1]), 2):064x}"
                        for l in range(spec.LAYERS))
        road_text = " ".join(f"{r.index:x} {core.pattern_word(r.ss, r.dc, r.set):x} {r.mask:x}" for r in roads)
        self.line(f"X {bank} {self.ctx_tokens(ctx)} {maps} {self.ctx_tokens(out)} {len(roads):x} {road_text}".rstrip())
        self.note(f"bank {bank} xid {ctx['xid']:03x} count {values['count']} match_min {values['match_min']} "
                  f"matches {matches} roads {len(roads)} {note}".rstrip())
        return roads, matches

    # Hit maps

    def noise(self, most=40):
        hits = np.zeros((spec.LAYERS, 256), dtype=bool)
        for l in range(spec.LAYERS):
            count = self.rng.randint(0, most)
            if count:
                hits[l, self.np_rng.choice(256, count, replace=False)] = True
        return hits

    def plant(self, hits, word, layers, sibling=None):
        """Set the bits that make a pattern hit the given layers; sibling forces the ss ^ 4 bit."""
        strips, dont_care, _ = core.pattern_fields(word)
        for l in layers:
            use_sibling = dont_care[l] and (self.rng.random() < 0.5 if sibling is None else sibling)
            hits[l, strips[l] ^ 4 if use_sibling else strips[l]] = True

    def planted(self, bank, indices, most=40, layers_hit=None):
        table = self.banks[bank].table()
        hits = self.noise(most)
        needed = core.match_min_value(self.scalars[bank]["match_min"])
        for p in indices:
            count = layers_hit if layers_hit is not None else self.rng.choice((needed, 6))
            layers = self.rng.sample(range(spec.LAYERS), count)
            self.plant(hits, table.words[p], layers)
        return hits

    def exact(self, bank, wanted, pool, most=30, tries=60):
        """Hit maps with exactly wanted matches, planted on patterns drawn from pool."""
        for _ in range(tries):
            hits = self.planted(bank, self.rng.sample(pool, wanted), most)
            if self.expected(bank, hits)[1] == wanted:
                return hits
            most = max(0, most - 4)
        raise RuntimeError(f"no hit maps with exactly {wanted} matches")


def match_vectors(folder, seed):
    out = MatchVectors(folder, seed)
    rng = out.rng
    limit = spec.PATTERNS

    out.section("startup")
    out.hw_reset(4)
    for bank in (0, 1):
        out.load_bank(bank, [out.random_pattern() for _ in range(limit)])
    out.set_scalars(0, limit, 5, 0)
    out.set_scalars(1, limit, 6, 0)

    out.section("readback")
    for bank in (0, 1):
        for p in [0, 1, 127, 128, 129, 1279, 1280, 1407] + rng.sample(range(limit), 24):
            out.read(bank, p)
        for address in SCALAR_ADDRESSES[:6] + CONST_ADDRESSES:
            out.read(bank, address)
    # Writes to other units' items leave the patterns alone, even where the low address bits agree
    for bank in (0, 1):
        for address in SCALAR_ADDRESSES + CONST_ADDRESSES + [0x1040, 0x1200]:
            out.write_other(bank, address)
    for bank in (0, 1):
        for p in [0, 1, 2, 3, 8, 9, 0x10, 0x18, 0x1D, 0x40, 0x47, 0x1FF, 0x200, 0x206]:
            out.read(bank, p)

    out.section("random")
    bank = 0
    for _ in range(360):
        if rng.random() < 0.4:
            bank ^= 1
        if rng.random() < 0.1:
            out.gap(rng.choice((12, 13, 16, 22, 33, 40)))
        hits = out.planted(bank, rng.sample(range(limit), rng.randint(0, 22)), rng.randint(0, 40))
        out.crossing(bank, hits)

    out.section("roads")
    for wanted in (0, 1, 2, 15, 16, 17, 18):
        for bank in (0, 1):
            pool = range(limit) if rng.random() < 0.5 else range(0, 200)
            out.crossing(bank, out.exact(bank, wanted, list(pool)), f"exactly {wanted} matches")
    for bank in (0, 1):
        out.crossing(bank, out.planted(bank, rng.sample(range(limit), 30), 0), "30 planted matches")
        out.crossing(bank, out.planted(bank, rng.sample(range(limit), 64), 0), "64 planted matches")
    for bank in (0, 1, 1, 0):
        out.crossing(bank, np.ones((spec.LAYERS, 256), dtype=bool), "full hit maps")
        out.crossing(bank, np.zeros((spec.LAYERS, 256), dtype=bool), "empty hit maps")
    # The road list ends at the 16th match wherever it is in the bank
    for bank in (0, 1):
        tail = list(range(limit - 17, limit))
        out.crossing(bank, out.planted(bank, tail, 0, 6), "17 matches at the end of the bank")
        out.crossing(bank, out.planted(bank, tail[1:], 0, 6), "16 matches at the end of the bank")
        lanes = [128 * k + rng.randrange(128) for k in range(11)] + [127, 128, 255, 256, 1279, 1280]
        out.crossing(bank, out.planted(bank, lanes, 0, 6), "one match in every beat")

    out.section("pattern_count")
    for count in (0, 1, 2, 16, 17, 127, 128, 129, 700, 1279, 1280, 1406, 1407, 1408, 1409, 1500, 2047):
        out.set_scalars(1, count, rng.choice((0, 5, 6, 7)))
        used = min(count, limit)
        near = [p for p in range(used - 3, used + 3) if 0 <= p < limit]
        for _ in range(2):
            low = rng.sample(range(max(used, 1)), min(used, 6)) if used else []
            out.crossing(1, out.planted(1, near + low, 10, 6), f"matches next to PATTERN_COUNT {count}")
            out.crossing(0, out.planted(0, rng.sample(range(limit), 8), 20))
        out.crossing(1, np.ones((spec.LAYERS, 256), dtype=bool), f"full hit maps, PATTERN_COUNT {count}")
        out.crossing(0, np.ones((spec.LAYERS, 256), dtype=bool), "full hit maps")
    out.set_scalars(1, limit, 6)

    out.section("match_min")
    for match_min in range(8):
        out.set_scalars(0, limit, match_min)
        out.set_scalars(1, limit, 7 - match_min)
        for _ in range(3):
            for bank in (0, 1):
                picks = rng.sample(range(limit), 18)
                hits = out.noise(6)
                table = out.banks[bank].table()
                for k, p in enumerate(picks):
                    out.plant(hits, table.words[p], rng.sample(range(spec.LAYERS), 4 + k % 3))
                out.crossing(bank, hits, "patterns with 4, 5 and 6 hit layers")

    out.section("dont_care")
    # Bank 1 gets patterns whose don't-care bits are known, and only the ss ^ 4 bits are hit
    out.set_scalars(0, limit, 5)
    out.set_scalars(1, 96, 5)
    words = []
    for p in range(96):
        strips = [rng.randrange(256) for _ in range(spec.LAYERS)]
        dont_care = [(p >> l) & 1 for l in range(spec.LAYERS)]
        words.append(core.pattern_word(strips, dont_care, p & 7))
        out.write_pattern(1, p, words[-1])
    for _ in range(12):
        hits = out.noise(4)
        for p in rng.sample(range(96), 24):
            strips, dont_care, _ = core.pattern_fields(words[p])
            for l in range(spec.LAYERS):
                hits[l, strips[l] ^ 4] = True
        out.crossing(1, hits, "only sibling superstrips hit")
        out.crossing(0, out.planted(0, rng.sample(range(limit), 10), 20))
    for _ in range(8):
        hits = out.noise(4)
        for p in rng.sample(range(96), 20):
            out.plant(hits, words[p], rng.sample(range(spec.LAYERS), 5), sibling=rng.random() < 0.5)
        out.crossing(1, hits, "mixed superstrips and siblings")
    for p in range(96):
        out.write_pattern(1, p, out.random_pattern())
    out.set_scalars(1, limit, 6)

    out.section("ecc")
    base = [out.banks[1].table().words[p] for p in range(limit)]
    faults = [
        (5, 1 << 3, 0),                      # superstrip bit, corrected
        (6, 1 << 50, 0),                     # don't-care bit, corrected
        (7, 1 << 55, 0),                     # constant set bit, corrected
        (40, 0, 1 << 2),                     # Hamming check bit
        (100, 0, 1 << 6),                    # overall parity bit
        (200, (1 << 0) | (1 << 30), 0),      # two data bits
        (300, 1 << 12, 1 << 4),              # data and check bit
        (1000, 0, (1 << 1) | (1 << 6)),      # two check bits
        (1300, 1 << 9, 0),                   # corrected, read only with a large PATTERN_COUNT
        (1400, (1 << 20) | (1 << 21), 0),    # uncorrectable, likewise
    ]
    for p, flip_data, flip_check in faults:
        out.write_pattern(1, p, base[p], flip_data, flip_check)
    for p, _, _ in faults:
        out.read(1, p)
    faulty = [p for p, _, _ in faults]
    for count in (5, 6, 8, 41, 150, 250, 301, 1001, 1300, 1301, 1401, 1408, 2047):
        out.set_scalars(1, count, rng.choice((5, 6)))
        for _ in range(2):
            hits = out.planted(1, [p for p in faulty if p < count] + rng.sample(range(min(count, limit)), 3), 8, 6)
            out.crossing(1, hits, f"flipped patterns, PATTERN_COUNT {count}")
            out.crossing(0, out.planted(0, rng.sample(range(limit), 6), 16))
    # The stored word of an uncorrectable pattern would match, but it must not
    out.set_scalars(1, limit, 6)
    for p in (200, 300, 1000, 1400):
        hits = out.noise(0)
        stored = out.banks[1].data[p]
        out.plant(hits, stored, range(spec.LAYERS), sibling=False)
        out.plant(hits, base[p], range(spec.LAYERS), sibling=False)
        out.crossing(1, hits, f"uncorrectable pattern {p}, stored and intended words hit")
    for p in faulty:
        out.write_pattern(1, p, base[p])
    out.crossing(1, out.planted(1, faulty, 10, 6), "flips repaired")

    out.section("item_marks")
    for err in (0, 1, 2, 3, 0xFC, 0xFD, 0xFE, 0xAA, 0x55):
        out.set_scalars(0, limit, 5, err)
        out.set_scalars(1, limit, 6, rng.randrange(256))
        for bank in (0, 1, 0, 1):
            out.crossing(bank, out.planted(bank, rng.sample(range(limit), 4), 20))
    out.set_scalars(0, limit, 5, 0)
    out.set_scalars(1, limit, 6, 0)

    out.section("traffic")
    # Crossings of one bank back to back while the other is rewritten and read back in the gaps
    for active in (0, 1):
        shadow = active ^ 1
        words = [out.random_pattern(0.5) for _ in range(limit)]
        p = 0
        while p < limit:
            out.crossing(active, out.planted(active, rng.sample(range(limit), rng.randint(0, 20)), 30))
            for _ in range(9):
                if p < limit:
                    out.write_pattern(shadow, p, words[p])
                    p += 1
            out.read(shadow, rng.randrange(limit))
        out.idle(30)
        for _ in range(30):
            out.crossing(shadow, out.planted(shadow, rng.sample(range(limit), rng.randint(0, 20)), 30))

    out.section("reset")
    for cycles in (1, 3, 20):
        for _ in range(3):
            out.crossing(0, out.planted(0, rng.sample(range(limit), 10), 20))
        out.read(1, rng.randrange(limit))
        out.dp_reset(cycles)
        for bank in (0, 1, 0):
            out.crossing(bank, out.planted(bank, rng.sample(range(limit), 10), 20))
    # A hardware reset keeps the stored patterns
    out.crossing(1, out.planted(1, rng.sample(range(limit), 10), 20))
    out.hw_reset(4)
    for bank in (0, 1, 1, 0, 0, 1):
        out.crossing(bank, out.planted(bank, rng.sample(range(limit), 12), 20))
    for bank in (0, 1):
        out.read(bank, rng.randrange(limit))

    # The count stage still holds the last beat of a finished crossing when this
    # reset comes, so a valid left high through the reset would end a road list
    out.section("reset when idle")
    out.crossing(0, out.planted(0, rng.sample(range(limit), 10), 20))
    out.idle(40)
    out.dp_reset(2)
    for bank in (1, 0):
        out.crossing(bank, out.planted(bank, rng.sample(range(limit), 10), 20))
    out.close()
    return out.crossings


# Combination builder

class CombVectors(Writer):
    def crossing(self, roads, lists, extra=None, note="", copy=None):
        """roads: core.Road list; lists: six lists of (ss, phi, z); extra: entries past each count."""
        extra = extra or [[] for _ in range(spec.LAYERS)]
        slots, causes = core.combine(roads, lists)
        fixed = dict(roads=len(roads))
        if copy is not None:
            fixed["copy"] = copy
        earlier = (spec.CAUSE_LIST, spec.CAUSE_ROADS) if len(roads) == spec.ROAD_LIMIT else (spec.CAUSE_LIST,)
        ctx = self.context(self.rng.randrange(2), earlier, **fixed)
        out = dict(ctx)
        out["fits"] = len(slots)
        for cause in causes:
            out["trunc"] |= 1 << cause
        self.consistent(out)
        road_text = " ".join(f"{r.index:x} {core.pattern_word(r.ss, r.dc, r.set):x} {r.mask:x}" for r in roads)
        list_text = []
        for l in range(spec.LAYERS):
            entries = list(lists[l]) + list(extra[l])
            if len(entries) > spec.LIST_SIZE:
                raise RuntimeError(f"layer {l} list of {len(entries)} entries")
            list_text.append(f"{len(lists[l]):x} {len(entries):x} "
                             + " ".join(f"{ss:x} {phi:x} {z & 0xFFF:x}" for ss, phi, z in entries))
        slot_text = []
        for slot in slots:
            road = roads[slot.road]
            valid = sum(1 << l for l in range(spec.LAYERS) if slot.stubs[l] is not None)
            stubs = [n if n is not None else 0 for n in slot.stubs]
            phi = [lists[l][n][1] if n is not None else 0 for l, n in enumerate(slot.stubs)]
            z = [lists[l][n][2] & 0xFFF if n is not None else 0 for l, n in enumerate(slot.stubs)]
            slot_text.append(hex_tokens([slot.road, slot.comb, slot.set, slot.variant, road.index, road.mask, valid]
                                        + stubs + phi + z))
        self.line(" ".join(["X", self.ctx_tokens(ctx), f"{len(roads):x}", road_text] + list_text
                           + [self.ctx_tokens(out), f"{len(slots):x}"] + slot_text))
        names = "".join(" " + spec.CAUSE_NAMES[c] for c in sorted(causes))
        self.note(f"xid {ctx['xid']:03x} copy {ctx['copy']} roads {len(roads)} slots {len(slots)}{names} {note}")
        return slots, causes

    # Roads and lists by figure

    def strips(self, count, used):
        """count superstrips whose pair siblings are free too."""
        picks = []
        while len(picks) < count:
            s = self.rng.randrange(256)
            if s not in used and s ^ 4 not in used:
                used.update((s, s ^ 4))
                picks.append(s)
        return picks

    def entry(self, ss):
        return (ss, self.rng.getrandbits(16), self.rng.randint(-2048, 2047))

    def build(self, figures, dc_use=0.0, noise=0, sibling_traps=False, shuffle=True):
        """Roads with the given candidate counts per layer (figures: one tuple of six per road)."""
        rng = self.rng
        used = [set() for _ in range(spec.LAYERS)]
        lists = [[] for _ in range(spec.LAYERS)]
        roads = []
        index = rng.randrange(40)
        for figure in figures:
            strips, dont_care = [], []
            for l in range(spec.LAYERS):
                ss = self.strips(1, used[l])[0]
                dc = int(rng.random() < dc_use)
                strips.append(ss)
                dont_care.append(dc)
                for _ in range(figure[l]):
                    lists[l].append(self.entry(ss ^ 4 if dc and rng.random() < 0.5 else ss))
                if sibling_traps and not dc:
                    lists[l].append(self.entry(ss ^ 4))
            mask = sum(1 << l for l in range(spec.LAYERS) if figure[l])
            roads.append(core.Road(index, tuple(strips), tuple(dont_care), rng.randrange(8), mask))
            index += rng.randint(1, 80)
        for l in range(spec.LAYERS):
            for _ in range(noise):
                if len(lists[l]) < spec.LIST_SIZE:
                    lists[l].append(self.entry(self.strips(1, used[l])[0]))
            if shuffle:
                rng.shuffle(lists[l])
        if index >= spec.PATTERNS:
            roads = [r._replace(index=r.index % spec.PATTERNS) for r in roads]
            roads.sort(key=lambda r: r.index)
        return roads, lists

    def random_crossing(self):
        """Lists drawn from a few superstrips, so that roads often share and double their stubs."""
        rng = self.rng
        pool = [rng.sample(range(256), rng.randint(2, 14)) for _ in range(spec.LAYERS)]
        lists = []
        for l in range(spec.LAYERS):
            size = rng.choice((0, rng.randint(0, 32), rng.randint(8, 32), 32))
            lists.append([self.entry(rng.choice(pool[l])) for _ in range(size)])
        roads = []
        index = rng.randrange(100)
        for _ in range(rng.choice((0, rng.randint(1, 16), rng.randint(8, 16), 16))):
            empty = rng.randrange(spec.LAYERS) if rng.random() < 0.4 else None
            strips, dont_care = [], []
            for l in range(spec.LAYERS):
                dc = int(rng.random() < 0.3)
                if l == empty or not lists[l]:
                    ss = rng.choice([s for s in range(256) if s not in pool[l] and s ^ 4 not in pool[l]])
                else:
                    ss = rng.choice(lists[l])[0] ^ (4 if dc and rng.random() < 0.5 else 0)
                strips.append(ss)
                dont_care.append(dc)
            road = core.Road(index, tuple(strips), tuple(dont_care), rng.randrange(8), 0)
            mask = sum(1 << l for l in range(spec.LAYERS) if core.candidates(road, lists[l], l))
            if bin(mask).count("1") < spec.LAYERS - 1:
                continue
            roads.append(road._replace(mask=mask))
            index += rng.randint(1, 70)
            if index >= spec.PATTERNS:
                break
        return roads, lists


def comb_vectors(folder, seed):
    out = CombVectors(folder, seed)
    rng = out.rng
    ones = (1,) * spec.LAYERS

    out.section("startup")
    out.hw_reset(4)
    out.hold(True)

    out.section("random")
    for _ in range(400):
        if rng.random() < 0.1:
            out.gap(rng.choice((12, 14, 22, 35)))
        out.crossing(*out.random_crossing())

    out.section("variants")
    for empty in range(spec.LAYERS):
        figure = tuple(0 if l == empty else 1 for l in range(spec.LAYERS))
        out.crossing(*out.build([figure], noise=4), note=f"layer {empty} empty")
        doubled = tuple(0 if l == empty else 2 if l == (empty + 1) % 6 else 1 for l in range(spec.LAYERS))
        out.crossing(*out.build([figure, doubled, ones], noise=2), note=f"layer {empty} empty in two roads")
    out.crossing(*out.build([]), note="no roads")
    out.crossing(*out.build([], noise=20), note="no roads, full lists")
    out.crossing(*out.build([ones]), note="one road")

    out.section("stubs")
    for count in (2, 3, 4):
        for layer in range(spec.LAYERS):
            figure = tuple(count if l == layer else 1 for l in range(spec.LAYERS))
            out.crossing(*out.build([figure], noise=3), note=f"{count} candidates in layer {layer}")
    out.crossing(*out.build([(32, 1, 1, 1, 1, 1)]), note="32 candidates")
    out.crossing(*out.build([(3, 3, 3, 3, 3, 3), ones]), note="3 candidates everywhere")
    # Candidates at the last two places of a full list
    roads, lists = out.build([ones], noise=0, shuffle=False)
    for l in range(spec.LAYERS):
        target = lists[l][0]
        filler = [out.entry(s) for s in out.strips(30, {target[0], target[0] ^ 4})]
        lists[l] = filler + [target, out.entry(target[0])]
    out.crossing(roads, lists, note="candidates at list places 30 and 31")

    out.section("combs")
    for doubles in ((0,), (0, 1), (2, 5), (0, 2, 5), (1, 3, 4), (0, 1, 2, 3), (0, 1, 2, 3, 4, 5)):
        figure = tuple(2 if l in doubles else 1 for l in range(spec.LAYERS))
        out.crossing(*out.build([figure, ones], noise=2), note=f"doubled layers {doubles}")
        missing = tuple(0 if l == 3 and l not in doubles else f for l, f in enumerate(figure))
        out.crossing(*out.build([missing, figure]), note=f"doubled layers {doubles}, one layer empty")

    out.section("fits")
    four = (2, 2, 1, 1, 1, 1)
    two = (1, 2, 1, 1, 1, 1)
    eight = (2, 2, 2, 1, 1, 1)
    for figures, note in (
            ([four] * 5 + [two], "22 slots"),
            ([four] * 5 + [two, ones], "23 combinations"),
            ([four] * 5 + [ones, ones], "22 slots from seven roads"),
            ([four] * 5 + [ones, ones, ones], "23 combinations from eight roads"),
            ([four] * 5 + [four], "road cut after two of four"),
            ([four] * 5 + [four, ones, two], "roads past the last slot"),
            ([eight] * 5 + [two], "eight combinations kept as four, 22 slots"),
            ([eight] * 6, "six roads of eight"),
            ([four] * 16, "16 roads of four"),
            ([ones] * 16, "16 roads of one"),
            ([two] * 11, "11 roads of two"),
            ([two] * 11 + [ones], "12 roads, the last one dropped"),
            ([ones] * 10 + [four, four, four], "10 single roads then three of four")):
        out.crossing(*out.build(figures), note=note)

    out.section("dont_care")
    for _ in range(12):
        figures = [tuple(rng.choice((0, 1, 1, 2, 2, 3)) if l == 0 else rng.choice((1, 2)) for l in range(6))
                   for _ in range(rng.randint(1, 6))]
        out.crossing(*out.build(figures, dc_use=0.6, sibling_traps=True, noise=2), note="siblings")

    out.section("beyond_count")
    # Entries past rd_count hold the roads' own superstrips and must be ignored
    for _ in range(8):
        roads, lists = out.build([rng.choice((ones, two, four)) for _ in range(4)], noise=2)
        extra = [[out.entry(r.ss[l]) for r in roads[:max(0, min(4, 32 - len(lists[l])))]]
                 for l in range(spec.LAYERS)]
        out.crossing(roads, lists, extra, note="matching entries past the count")

    out.section("copies")
    for _ in range(40):
        out.crossing(*out.random_crossing(), copy=rng.randrange(4))

    out.section("strobe")
    # Road list and context carry junk outside the strobe cycle
    out.hold(False)
    for _ in range(60):
        out.crossing(*out.random_crossing())
    out.hold(True)

    out.section("reset")
    for cycles in (1, 2, 9):
        for _ in range(3):
            out.crossing(*out.random_crossing())
        out.dp_reset(cycles)
        for _ in range(3):
            out.crossing(*out.random_crossing())
    out.close()
    return out.crossings


# Track fitter

class ColumnStore:
    """Column codewords of one bank, per fitter, as the bench wrote them."""

    def __init__(self):
        self.words = [{}, {}]

    def put(self, target, key, data, flip_data=0, flip_check=0):
        stored = (data ^ flip_data, secded.encode(data, spec.COLUMN_W) ^ flip_check)
        for fitter in ((0, 1) if target == 0 else (target - 1,)):
            self.words[fitter][key] = stored

    def columns(self, fitter, set_index, variant):
        values, usable, corrected = [], True, False
        for c in range(spec.COLUMNS):
            data, check = self.words[fitter][(set_index, variant, c)]
            value, status = secded.decode(data, check, spec.COLUMN_W)
            usable &= status != 2
            corrected |= status == 1
            values.append(core.column_values(value))
        return values, usable, corrected


# Constant flavours. "fine" and "wide" tie row k to the phi of layer k and row 6 + k to the z of
# layer k, so a slot can put every row on a chosen value and a chosen rounding.
FINE_UP = ([(1, 32760), (1, 32760)] + [(1, 2040)] * 4, [(4096, 32767), (2048, 32000)] + [(2048, 1500)] * 4)
FINE_DOWN = ([(-1, -32760), (-1, -32760)] + [(-1, -2040)] * 4,
             [(4096, -32767), (-2048, -32000)] + [(2048, -1500)] * 4)
WIDE = ([(4100, -32768), (4096, -32768)] + [(512, -4096)] * 4,
        [(16384, 0), (-32768, 0), (4096, -2047), (4096, 2047), (4096, 0), (4096, 0)])
TIED = {"fine_up": FINE_UP, "fine_down": FINE_DOWN, "wide": WIDE}
EDGES_16 = (32767, 32768, 32766, -32768, -32769, -32767, 0, 1, -1, 65535, -65536)
EDGES_12 = (2047, 2048, 2046, -2048, -2049, -2047, 0, 1, -1, 4095, 4096, -4096, -4097)


def tied_columns(flavour):
    columns = [[0] * spec.ROWS for _ in range(spec.COLUMNS)]
    for view, rows in enumerate(flavour):
        for layer, (coefficient, offset) in enumerate(rows):
            columns[layer][6 * view + layer] = coefficient
            columns[6][6 * view + layer] = offset
    return columns


class FitVectors(Writer):
    def __init__(self, folder, seed):
        super().__init__(folder, seed)
        self.stores = [ColumnStore(), ColumnStore()]
        self.kinds = [{}, {}]
        self.physics = physics.derive_constants(np.random.default_rng(seed), range(spec.SETS))

    def random_columns(self, small):
        rng = self.rng
        if small:
            return [[rng.randint(-300, 300) for _ in range(spec.ROWS)] for _ in range(spec.COLUMNS)]
        return [[rng.randint(-32768, 32767) for _ in range(spec.ROWS)] for _ in range(spec.COLUMNS)]

    def flavour_columns(self, kind, set_index, variant):
        if kind == "physics":
            return self.physics[(set_index, variant)]
        if kind == "synthetic":
            return synthetic.variant_columns(variant)
        if kind == "fine_up":
            return tied_columns(FINE_UP)
        if kind == "fine_down":
            return tied_columns(FINE_DOWN)
        if kind == "wide":
            return tied_columns(WIDE)
        return self.random_columns(kind == "small")

    def write_column(self, bank, target, set_index, variant, column, values, flip_data=0, flip_check=0):
        data = core.column_word(values)
        self.stores[bank].put(target, (set_index, variant, column), data, flip_data, flip_check)
        stored = data ^ flip_data, secded.encode(data, spec.COLUMN_W) ^ flip_check
        address = spec.const_address(target, set_index, variant, column)
        self.line(f"W {bank} {address:x} {stored[0]:048x} {stored[1]:03x}")

    def load_set(self, bank, set_index, kind, target=0):
        self.kinds[bank][set_index] = kind
        for variant in range(spec.VARIANTS):
            columns = self.flavour_columns(kind, set_index, variant)
            for c in range(spec.COLUMNS):
                self.write_column(bank, target, set_index, variant, c, columns[c])

    def read_column(self, bank, target, set_index, variant, column):
        fitter = 1 if target == 2 else 0
        data, check = self.stores[bank].words[fitter][(set_index, variant, column)]
        address = spec.const_address(target, set_index, variant, column)
        self.line(f"R {bank} {address:x} {data:048x} {check:03x}")

    def read_other(self, bank, address):
        self.line(f"R {bank} {address:x} {0:048x} {0:03x}")

    def write_other(self, bank, address):
        self.line(f"W {bank} {address:x} {self.rng.getrandbits(LOAD_DATA_W):048x} {self.rng.getrandbits(9):03x}")

    # Slot coordinates

    @staticmethod
    def solve(kind, k, value, fraction=0):
        """Coordinate that puts row k of a tied flavour on 4096 * value + fraction, or None."""
        view, layer = divmod(k, 6)
        coefficient, offset = TIED[kind][view][layer]
        low, high = (0, 0xFFFF) if view == 0 else (-2048, 2047)
        total = 4096 * value + fraction - 4096 * offset
        if total % coefficient == 0 and low <= total // coefficient <= high:
            return total // coefficient
        return None

    def tied_coordinates(self, kind, targets=None):
        """phi and z that put each row of a tied flavour on an edge value, or on targets[k] when given."""
        rng = self.rng
        coordinate = [[0] * spec.LAYERS, [0] * spec.LAYERS]
        for k in range(spec.ROWS):
            view, layer = divmod(k, 6)
            if targets is not None and targets[k] is not None:
                choice = self.solve(kind, k, targets[k])
                if choice is None:
                    raise ValueError(f"row {k}: {targets[k]} cannot be reached")
            else:
                edges = EDGES_16 if k in (0, 1, 6, 7) else EDGES_12
                choice = None
                for _ in range(8):
                    fraction = rng.choice((-2048, -2049, 2047, 2048, 0, rng.randint(-2048, 2047)))
                    choice = self.solve(kind, k, rng.choice(edges), fraction)
                    if choice is not None:
                        break
                if choice is None:
                    choice = rng.randint(0, 0xFFFF) if view == 0 else rng.randint(-2048, 2047)
            coordinate[view][layer] = choice
        return coordinate

    def residual_targets(self, kind, values):
        """Rows for the given residual values, each placed where its tied row can reach it."""
        rng = self.rng
        values = list(values) + [0] * (8 - len(values))
        for _ in range(200):
            rows = list(core.RESIDUAL_ROWS)
            rng.shuffle(rows)
            signed_values = [v if rng.random() < 0.5 else -v for v in values]
            if all(self.solve(kind, k, v) is not None for k, v in zip(rows, signed_values)):
                targets = [None] * spec.ROWS
                for k, v in zip(rows, signed_values):
                    targets[k] = v
                return targets
        raise ValueError(f"residuals {values} cannot be placed")

    def coordinates(self, kind, set_index, variant):
        rng = self.rng
        if kind == "physics" or (kind == "small" and rng.random() < 0.5):
            qpt = physics.set_range(set_index)
            tracks = physics.draw(self.np_rng, 1, qpt)
            return [int(v) for v in tracks.iphi[0]], [int(v) for v in tracks.iz[0]]
        if kind == "synthetic":
            base = rng.randrange(4096, 60000)
            phi = [base + rng.randint(-3000, 3000) for _ in range(spec.LAYERS)]
            return phi, [rng.randint(-2048, 2047) for _ in range(spec.LAYERS)]
        if kind in ("fine_up", "fine_down", "wide"):
            return self.tied_coordinates(kind)
        return [rng.getrandbits(16) for _ in range(spec.LAYERS)], [rng.randint(-2048, 2047) for _ in range(6)]

    def slot(self, bank, set_index=None, variant=None, targets=None, kind=None):
        rng = self.rng
        set_index = rng.randrange(spec.SETS) if set_index is None else set_index
        variant = rng.choice((0, 0, 0, rng.randint(1, 6))) if variant is None else variant
        kind = kind or self.kinds[bank][set_index]
        if targets is not None:
            phi, z = self.tied_coordinates(kind, targets)
        else:
            phi, z = self.coordinates(kind, set_index, variant)
        mask = 0x3F & ~(1 << (variant - 1)) if variant else 0x3F
        return dict(valid=1, road=0, comb=0, set=set_index, variant=variant, pattern=rng.randrange(spec.PATTERNS),
                    hits=mask, stub_valid=mask, stub=[rng.randrange(32) for _ in range(6)], phi=phi, z=z)

    def invalid_slot(self, set_index=None, variant=None):
        rng = self.rng
        return dict(valid=0, road=rng.randrange(16), comb=rng.randrange(4),
                    set=rng.randrange(8) if set_index is None else set_index,
                    variant=rng.randrange(7) if variant is None else variant,
                    pattern=rng.randrange(2048), hits=rng.randrange(64), stub_valid=rng.randrange(64),
                    stub=[rng.randrange(32) for _ in range(6)], phi=[rng.getrandbits(16) for _ in range(6)],
                    z=[rng.randint(-2048, 2047) for _ in range(6)])

    def crossing(self, bank, slots, note="", empty_junk=False):
        """slots: up to 22 occupied slots in order; the rest are sent empty."""
        rng = self.rng
        slots = list(slots)
        # Roads and combinations in slot order, as the combination builder would number them
        road, comb = 0, 0
        for s in slots:
            s["road"], s["comb"] = road, comb
            if comb == 3 or rng.random() < 0.5:
                road, comb = min(road + 1, 15), 0
            else:
                comb += 1
        occupied = len(slots)
        while len(slots) < spec.FIT_SLOTS:
            slots.append(self.invalid_slot())
        earlier = (spec.CAUSE_LIST, spec.CAUSE_ROADS, spec.CAUSE_STUBS, spec.CAUSE_COMBS, spec.CAUSE_FITS)
        ctx = self.context(bank, earlier, roads=rng.randint(min(occupied, 1), 16), fits=occupied)
        out = dict(ctx)
        results = []
        for i, s in enumerate(slots):
            if not s["valid"]:
                results.append((0, 0, 0, 0, 0, 0))
                continue
            empty = s["variant"] - 1 if s["variant"] else None
            phi = [0 if l == empty else s["phi"][l] for l in range(6)]
            z = [0 if l == empty else s["z"][l] for l in range(6)]
            if empty is not None:
                s["phi"][empty] = rng.getrandbits(16) if empty_junk else 0
                s["z"][empty] = rng.randint(-2048, 2047) if empty_junk else 0
            columns, usable, corrected = self.stores[bank].columns(i % 2, s["set"], s["variant"])
            result = core.fit(phi, z, columns, usable, corrected)
            parameters, residuals, chi2 = core.fit_float(phi, z, columns)
            if (parameters != [result.curv, result.phi0, result.cot, result.z0] or residuals != result.residuals
                    or chi2 != result.chi2):
                raise RuntimeError(f"integer and float64 fits differ for slot {i}")
            if not usable:
                out["flags"] |= FLAG_ECC
            if corrected:
                out["sbe"] = 1
            results.append((int(not usable), result.curv & 0xFFFF, result.phi0 & 0xFFFF, result.cot & 0xFFFF,
                            result.z0 & 0xFFFF, result.chi2))
        tokens = ["X", f"{bank}", self.ctx_tokens(ctx)]
        for s in slots:
            tokens.append(hex_tokens([s["valid"], s["road"], s["comb"], s["set"], s["variant"], s["pattern"],
                                      s["hits"], s["stub_valid"]] + s["stub"] + s["phi"]
                                     + [v & 0xFFF for v in s["z"]]))
        tokens.append(self.ctx_tokens(out))
        tokens += [hex_tokens(r) for r in results]
        self.line(" ".join(tokens))
        marks = (" ECC" if out["flags"] & FLAG_ECC and not ctx["flags"] & FLAG_ECC else "") + \
                (" SBE" if out["sbe"] and not ctx["sbe"] else "")
        self.note(f"bank {bank} xid {ctx['xid']:03x} slots {occupied}{marks} {note}".rstrip())
        return results


BANK_KINDS = (
    ["physics", "synthetic", "random", "small", "fine_up", "fine_down", "wide", "physics"],
    ["wide", "random", "physics", "fine_down", "fine_up", "small", "synthetic", "random"],
)


def fit_vectors(folder, seed):
    out = FitVectors(folder, seed)
    rng = out.rng

    out.section("startup")
    out.hw_reset(4)
    out.hold(True)
    for bank in (0, 1):
        for set_index, kind in enumerate(BANK_KINDS[bank]):
            out.load_set(bank, set_index, kind)

    out.section("readback")
    for bank in (0, 1):
        for _ in range(12):
            out.read_column(bank, rng.randrange(3), rng.randrange(8), rng.randrange(7), rng.randrange(7))
        for address in PATTERN_ADDRESSES + SCALAR_ADDRESSES[:8]:
            out.read_other(bank, address)
    # Pattern and scalar writes whose low address bits name a column leave the constants alone
    for bank in (0, 1):
        for address in PATTERN_ADDRESSES + SCALAR_ADDRESSES:
            out.write_other(bank, address)
    for bank in (0, 1):
        for set_index, variant, column in ((0, 0, 0), (0, 0, 1), (0, 0, 6), (0, 5, 6), (3, 0, 0), (0, 1, 0)):
            out.read_column(bank, 0, set_index, variant, column)

    out.section("random")
    bank = 0
    for _ in range(300):
        if rng.random() < 0.5:
            bank ^= 1
        if rng.random() < 0.1:
            out.gap(rng.choice((12, 15, 22, 30)))
        count = rng.choice((22, 22, 22, rng.randint(0, 22)))
        out.crossing(bank, [out.slot(bank) for _ in range(count)])

    out.section("one_set")
    for bank in (0, 1):
        for set_index in range(spec.SETS):
            for variant in range(spec.VARIANTS):
                out.crossing(bank, [out.slot(bank, set_index, variant) for _ in range(22)],
                             f"set {set_index} variant {variant}")

    out.section("rounding")
    # Every row at and past its saturation, rounded from exactly one half and just below
    for bank in (0, 1):
        tied = [s for s, kind in enumerate(BANK_KINDS[bank]) if kind in ("fine_up", "fine_down", "wide")]
        for _ in range(10):
            out.crossing(bank, [out.slot(bank, rng.choice(tied), 0) for _ in range(22)])

    out.section("chi2")
    chi2_sets = [(127, 15, 5, 2), (128,), (127, 15, 5, 1, 1, 1, 1, 1), (127, 15, 5, 1, 1), (127, 15, 5, 1, 1, 1),
                 (127, 15, 4, 3), (90, 90, 2), (2047,) * 8, (2048,) * 8, (45,) * 8, (0,), (1,),
                 (63, 63, 63, 63, 2, 2, 1, 1), (64, 64, 64, 64), (4095,), (4096,), (4094, 2, 1), (2048, 3),
                 (2049,), (3000, 3000), (4096, 4096, 1), (1, 1, 1, 1, 1, 1, 1, 1)]
    for bank in (0, 1):
        wide = BANK_KINDS[bank].index("wide")
        slots = [out.slot(bank, wide, 0, out.residual_targets("wide", values)) for values in chi2_sets * 2]
        out.crossing(bank, slots[:22], "chi-square at and past 16383")
        out.crossing(bank, slots[22:] + slots[:22 - len(slots[22:])], "chi-square at and past 16383")

    out.section("empty_layer")
    # The empty layer of a variant carries junk coordinates in the slot, and the fit takes 0
    for bank in (0, 1):
        for _ in range(4):
            out.crossing(bank, [out.slot(bank, variant=rng.randint(1, 6)) for _ in range(22)], empty_junk=True)

    out.section("targets")
    # Fitter 0 and fitter 1 get different constants for set 6 of bank 1
    for target in (1, 2):
        out.load_set(1, 6, "random" if target == 1 else "small", target)
    for _ in range(6):
        out.crossing(1, [out.slot(1, 6) for _ in range(22)], "fitters with their own constants")
        out.crossing(0, [out.slot(0) for _ in range(22)])
    for target in (0, 1, 2):
        for variant in (0, 3, 6):
            out.read_column(1, target, 6, variant, rng.randrange(7))
    out.load_set(1, 6, "synthetic", 0)
    for target in (0, 1, 2):
        out.read_column(1, target, 6, 2, 6)
    out.crossing(1, [out.slot(1, 6) for _ in range(22)], "both fitters loaded again")

    out.section("ecc")
    # Bank 1 columns of sets 2 to 5 with single and double flips, some for one fitter only
    faults = [
        (1, 2, 0, 3, 1 << 17, 0, "fitter 0 corrected"),
        (2, 2, 1, 6, (1 << 3) | (1 << 150), 0, "fitter 1 uncorrectable"),
        (0, 3, 0, 0, 0, 1 << 4, "check bit corrected"),
        (0, 3, 2, 5, 0, 1 << 8, "parity bit corrected"),
        (0, 4, 0, 1, 1 << 191, 1 << 0, "uncorrectable"),
        (0, 5, 6, 2, 1 << 100, 1 << 1, "uncorrectable, empty slots only"),
        (2, 5, 5, 4, 1 << 64, 0, "corrected, empty slots only"),
    ]
    for target, set_index, variant, column, flip_data, flip_check, _ in faults:
        kind = BANK_KINDS[1][set_index]
        values = out.flavour_columns(kind, set_index, variant)[column]
        if kind in ("physics", "synthetic", "fine_up", "fine_down", "wide"):
            values = out.random_columns(False)[column]
        out.write_column(1, target, set_index, variant, column, values, flip_data, flip_check)
    for target, set_index, variant, column, _, _, _ in faults:
        out.read_column(1, target, set_index, variant, column)
    for target, set_index, variant, column, _, _, note in faults[:5]:
        for occupied in (1, 2, 22):
            slots = [out.slot(1, set_index, variant) for _ in range(occupied)]
            out.crossing(1, slots, note)
            out.crossing(0, [out.slot(0, set_index, variant) for _ in range(occupied)])
    for _, set_index, variant, _, _, _, note in faults[5:]:
        slots = [out.slot(1, 0, 0) for _ in range(4)]
        out.crossing(1, slots + [out.invalid_slot(set_index, variant) for _ in range(18)], note)
        slots = [out.slot(1, 0, 0) for _ in range(4)]
        out.crossing(1, slots, note)
    for _ in range(10):
        out.crossing(1, [out.slot(1, rng.randrange(2, 6)) for _ in range(22)], "mixed flips")
    for set_index in (2, 3, 4, 5):
        out.load_set(1, set_index, BANK_KINDS[1][set_index])
    out.crossing(1, [out.slot(1, rng.randrange(2, 6)) for _ in range(22)], "flips repaired")

    out.section("traffic")
    # Crossings of one bank back to back while the other bank is loaded and read in the gaps
    for active in (0, 1):
        shadow = active ^ 1
        writes = []
        kinds = list(BANK_KINDS[shadow])
        rng.shuffle(kinds)
        for set_index, kind in enumerate(kinds):
            out.kinds[shadow][set_index] = kind
            for variant in range(spec.VARIANTS):
                columns = out.flavour_columns(kind, set_index, variant)
                writes += [(set_index, variant, c, columns[c]) for c in range(spec.COLUMNS)]
        while writes:
            out.crossing(active, [out.slot(active) for _ in range(rng.choice((22, rng.randint(0, 22))))])
            for _ in range(9):
                if writes:
                    set_index, variant, column, values = writes.pop(0)
                    out.write_column(shadow, 0, set_index, variant, column, values)
            out.read_column(shadow, rng.randrange(3), rng.randrange(8), rng.randrange(7), rng.randrange(7))
        out.idle(30)
        for _ in range(20):
            out.crossing(shadow, [out.slot(shadow) for _ in range(22)])

    out.section("strobe")
    # Slots and context carry junk outside the strobe cycle
    out.hold(False)
    for _ in range(40):
        bank = rng.randrange(2)
        out.crossing(bank, [out.slot(bank) for _ in range(rng.choice((22, rng.randint(0, 22))))])
    out.hold(True)

    out.section("reset")
    for cycles in (1, 3, 15):
        for _ in range(3):
            out.crossing(0, [out.slot(0) for _ in range(22)])
        out.read_column(1, 0, rng.randrange(8), rng.randrange(7), rng.randrange(7))
        out.dp_reset(cycles)
        for bank in (0, 1, 0):
            out.crossing(bank, [out.slot(bank) for _ in range(22)])
    out.crossing(1, [out.slot(1) for _ in range(22)])
    out.hw_reset(4)
    for bank in (0, 1, 1, 0):
        out.crossing(bank, [out.slot(bank) for _ in range(22)], "after a hardware reset, constants kept")
    out.close()
    return out.crossings


UNITS = {"match": match_vectors, "comb": comb_vectors, "fit": fit_vectors}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", choices=sorted(UNITS))
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=20270311)
    args = parser.parse_args()
    crossings = UNITS[args.unit](args.folder, args.seed)
    print(f"trk_unit_vectors: {crossings} {args.unit} crossings written to {args.folder}")


if __name__ == "__main__":
    main()
