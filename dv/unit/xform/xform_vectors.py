#!/usr/bin/env python3
"""Stimulus and expected results for the transform unit testbench."""

import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from ashl_ref import xform  # noqa: E402

FLAG_MODEL = 3
FLAG_XFORM = 6
ALL_FLAGS = 0xFF
MASK20 = (1 << 20) - 1

OWNED = ([xform.ITEM_XF_CTRL, xform.ITEM_LOG_SHAPE, xform.ITEM_EXP_SHAPE]
         + [base + k for base in (xform.ITEM_LOG_NUM, xform.ITEM_LOG_DEN,
                                  xform.ITEM_EXP_NUM, xform.ITEM_EXP_DEN)
            for k in range(xform.TERMS)])
NOT_OWNED = [0x0000, 0x0087, 0x008B, 0x008F, 0x0097, 0x009F, 0x00A7, 0x00AF,
             0x00B0, 0x0188, 0x1088, 0x8090]


def s16(value):
    return xform.sign_extend(value, 16)


def used_items(data):
    """Items a crossing of this bank reads: control, its shape, its coefficients."""
    cfg = xform.decode_items(data)
    used = {xform.ITEM_XF_CTRL}
    if cfg["mode"]:
        used.add(xform.ITEM_EXP_SHAPE)
        bases = (xform.ITEM_EXP_NUM, xform.ITEM_EXP_DEN)
    else:
        used.add(xform.ITEM_LOG_SHAPE)
        bases = (xform.ITEM_LOG_NUM, xform.ITEM_LOG_DEN)
    for base in bases:
        used.update(base + k for k in range(cfg["order"] + 1))
    return used


class Writer:
    def __init__(self, path, seed):
        self.file = open(path, "w")
        self.rng = random.Random(seed)
        self.banks = [dict(), dict()]     # item data as written, before errors
        self.errors = [dict(), dict()]    # item -> "sbe" or "dbe"
        self.xid = 0
        self.crossings = 0

    def write(self, bank, addr, data, flip_data=0, flip_check=0, kind=None):
        self.file.write(f"W {bank} {addr:04x} {data:08x} {flip_data:08x} {flip_check:02x}\n")
        if addr in OWNED:
            self.banks[bank][addr] = data
            self.errors[bank].pop(addr, None)
            if kind:
                self.errors[bank][addr] = kind

    def load(self, bank, items):
        for addr in OWNED:
            self.write(bank, addr, items.get(addr, 0))

    def read(self, bank, addr):
        self.file.write(f"R {bank} {addr:04x} {int(addr in OWNED)}\n")

    def idle(self, cycles):
        self.file.write(f"I {cycles}\n")

    def soft_reset(self, cycles):
        self.file.write(f"D {cycles}\n")

    def crossing(self, bank, scores, tag="X", flags=None, sbe=None):
        rng = self.rng
        flags = rng.choice([0, 0, 0, rng.randrange(256)]) if flags is None else flags
        sbe = rng.choice([0, 0, 0, 1]) if sbe is None else sbe
        gen = rng.randrange(1 << 16)
        xid = self.xid
        self.xid = (self.xid + 1) & 0xFFF
        data = self.banks[bank]
        used = used_items(data)
        hit = {self.errors[bank][a] for a in used if a in self.errors[bank]}
        outputs, scores_out, bad = xform.transform([s16(v) for v in scores], data)
        exp_flags = flags | (1 << FLAG_XFORM if bad else 0)
        exp_sbe = sbe | int("sbe" in hit)
        check_out = 1
        mask = ALL_FLAGS
        if "dbe" in hit:
            exp_flags |= 1 << FLAG_MODEL
            check_out = 0
            mask &= ~(1 << FLAG_XFORM)
        fields = [bank, xid, flags, sbe, gen] + [v & 0xFFFF for v in scores]
        fields += [exp_flags, mask, exp_sbe, check_out]
        fields += outputs + [v & 0xFFFF for v in scores_out]
        self.file.write(tag + " " + " ".join(f"{v:x}" for v in fields) + "\n")
        self.crossings += 1

    def burst(self, bank, count, softmax):
        """Random crossings of one bank once its load has settled, then a drain."""
        self.idle(6)
        for _ in range(count):
            self.crossing(bank, random_scores(self.rng, softmax))
        self.idle(40)

    def close(self):
        self.file.close()


# Scores

def random_scores(rng, softmax):
    kind = rng.randrange(6)
    if kind == 0:
        return [rng.randrange(1 << 16) for _ in range(4)]
    if kind == 1:
        return [rng.randint(-9000, 9000) & 0xFFFF for _ in range(4)]
    if kind == 2:
        edges = [0, 1, -1, 8190, 8191, 8192, -8191, -8192, 32767, -32768, 2560, -2560]
        return [rng.choice(edges) & 0xFFFF for _ in range(4)]
    if kind == 3 and softmax:
        base = rng.randint(-32768, 32767)
        return [base & 0xFFFF] * 4
    if kind == 4:
        base = rng.randint(-20000, 20000)
        return [(base + rng.randint(-3000, 3000)) & 0xFFFF for _ in range(4)]
    return [rng.randint(-2000, 2000) & 0xFFFF for _ in range(4)]


def random_items(rng):
    """Random coefficients and shapes, for the divider corners and the flags."""
    items = {
        xform.ITEM_XF_CTRL: rng.randrange(1 << 32),
        xform.ITEM_LOG_SHAPE: rng.randrange(1 << 32),
        xform.ITEM_EXP_SHAPE: rng.randrange(1 << 32),
    }
    positive = rng.random() < 0.5
    for base in (xform.ITEM_LOG_NUM, xform.ITEM_LOG_DEN, xform.ITEM_EXP_NUM, xform.ITEM_EXP_DEN):
        for k in range(xform.TERMS):
            if positive:
                value = rng.randrange(1 << rng.randint(1, 19))
            else:
                value = rng.randrange(1 << 20) | (rng.randrange(1 << 12) << 20)
            items[base + k] = value & 0xFFFFFFFF
    return items


def set_ctrl(items, order, mode, classes):
    items = dict(items)
    items[xform.ITEM_XF_CTRL] = (order & 7) | ((mode & 1) << 4) | ((classes & 7) << 8)
    return items


# Sections

def section_readback(out):
    rng = out.rng
    for bank in (0, 1):
        for addr in NOT_OWNED:
            out.write(bank, addr, rng.randrange(1 << 32))
    for bank in (0, 1):
        for addr in OWNED + NOT_OWNED:
            out.read(bank, addr)
    out.idle(8)


def section_sweep(out):
    """Every score code through the order-4 logistic, four classes a crossing."""
    codes = np.arange(-32768, 32768)
    for start in range(0, len(codes), 4):
        out.crossing(0, [int(c) & 0xFFFF for c in codes[start:start + 4]], tag="S",
                     flags=0, sbe=0)


def section_matrix(out):
    for mode in (0, 1):
        for order in (3, 4, 5, 6):
            items = xform.make_xform_items(order=order, mode=mode)
            for classes in (1, 2, 3, 4):
                out.load(1, set_ctrl(items, order, mode, classes))
                out.burst(1, 24, mode)
    # Out-of-range control fields and a stored order above the one used
    items6 = xform.make_xform_items(order=6, mode=0)
    for order, mode, classes in ((0, 0, 0), (1, 1, 5), (2, 0, 7), (7, 1, 6), (4, 0, 2), (3, 1, 4)):
        out.load(1, set_ctrl(items6, order, mode, classes))
        out.burst(1, 16, mode)


def section_random(out, count):
    rng = out.rng
    for _ in range(count):
        items = random_items(rng)
        out.load(1, items)
        out.burst(1, 24, (items[xform.ITEM_XF_CTRL] >> 4) & 1)
    # Zero exps make a zero softmax sum
    items = xform.make_xform_items(order=4, mode=1, classes=3)
    for k in range(xform.TERMS):
        items[xform.ITEM_EXP_NUM + k] = 0
    out.load(1, items)
    out.burst(1, 8, 1)


def section_two_banks(out):
    """Different models in the two banks, crossings alternating at full rate."""
    rng = out.rng
    out.load(0, xform.make_xform_items(order=4, mode=0, classes=4))
    out.load(1, xform.make_xform_items(order=6, mode=1, classes=4, exp_centre=-2048,
                                       exp_range=6000))
    out.idle(6)
    for n in range(120):
        bank = n & 1
        out.crossing(bank, random_scores(rng, bank))
    for n in range(60):
        bank = (n // 5) & 1
        out.crossing(bank, random_scores(rng, bank))
    out.idle(40)
    out.load(1, xform.make_xform_items(order=3, mode=0, classes=2, log_centre=2048,
                                       coef_order=3))
    out.idle(6)
    for n in range(60):
        out.crossing(rng.randrange(2), random_scores(rng, 0))
    out.idle(40)


def section_errors(out):
    """Single and double flips in used and unused words of bank 1."""
    base = xform.make_xform_items(order=4, mode=0, classes=4)
    cases = [
        (xform.ITEM_LOG_NUM + 2, "sbe", 1 << 5, 0),
        (xform.ITEM_LOG_DEN + 0, "sbe", 0, 1 << 3),
        (xform.ITEM_XF_CTRL, "sbe", 1 << 9, 0),
        (xform.ITEM_LOG_SHAPE, "sbe", 1 << 31, 0),
        (xform.ITEM_LOG_DEN + 1, "dbe", (1 << 2) | (1 << 17), 0),
        (xform.ITEM_LOG_NUM + 4, "dbe", 1 << 0, 1 << 6),
        (xform.ITEM_LOG_NUM + 5, "dbe", 3, 0),          # above the order, unused
        (xform.ITEM_EXP_NUM + 0, "dbe", 1 << 12, 1),    # other mode, unused
        (xform.ITEM_EXP_DEN + 3, "sbe", 1 << 1, 0),     # other mode, unused
    ]
    for addr, kind, flip_data, flip_check in cases:
        out.load(1, base)
        out.write(1, addr, base[addr], flip_data, flip_check, kind)
        out.burst(1, 6, 0)
    out.load(1, base)
    out.burst(1, 4, 0)


def section_traffic(out):
    """Shadow loads and read-back while crossings run, then a soft reset."""
    rng = out.rng
    shadow = xform.make_xform_items(order=5, mode=1, classes=2)
    writes = [(addr, shadow.get(addr, 0)) for addr in OWNED]
    for n in range(40):
        out.crossing(0, random_scores(rng, 0))
        for _ in range(3):
            if writes:
                addr, data = writes.pop(0)
                out.write(1, addr, data)
        out.read(1, rng.choice(OWNED))
    out.idle(40)
    for _ in range(10):
        out.crossing(1, random_scores(rng, 1))
    out.idle(40)
    # Crossings still in flight when the soft reset comes must never appear
    for _ in range(3):
        out.crossing(0, random_scores(rng, 0), tag="Z")
    out.soft_reset(2)
    out.idle(4)
    for _ in range(10):
        out.crossing(0, random_scores(rng, 0))
    out.idle(40)


def section_reference(path):
    """Float64 logistic for every score code, as IEEE bit patterns."""
    codes = np.arange(-32768, 32768)
    reference = 1.0 / (1.0 + np.exp(-codes / 1024.0))
    with open(path, "w") as file:
        for code, value in zip(codes, reference.view(np.uint64)):
            file.write(f"{int(code) & 0xFFFF:04x} {int(value):016x}\n")


def main():
    folder = sys.argv[1] if len(sys.argv) > 1 else os.path.join("build", "xform")
    os.makedirs(folder, exist_ok=True)
    out = Writer(os.path.join(folder, "vectors.txt"), seed=20261220)
    out.load(0, xform.make_xform_items(order=4, mode=0, classes=4))
    out.load(1, xform.make_xform_items(order=4, mode=1, classes=4))
    section_readback(out)
    out.load(0, xform.make_xform_items(order=4, mode=0, classes=4))
    out.idle(6)
    section_sweep(out)
    out.idle(40)
    section_matrix(out)
    section_random(out, 40)
    section_two_banks(out)
    section_errors(out)
    out.load(0, xform.make_xform_items(order=4, mode=0, classes=4))
    out.idle(6)
    section_traffic(out)
    out.close()
    section_reference(os.path.join(folder, "logistic_ref.txt"))
    print(f"xform_vectors: {out.crossings} crossings written to {folder}")


if __name__ == "__main__":
    main()
