#!/usr/bin/env python3
"""Write the playback edge cases: python3 gen_meet.py <case> [<case.json>], or --all into dv/tests/cases."""

import json
import sys

import case_cli

# Lanes and injector both at skew 3 with R = 8, so B of a run started in slot s is
# phase 5 of slot s + 4 and E of a three-crossing run is phase 4 of slot s + 7.
# With L = 85 a decision is due in E of every run, so a reset that begins in E
# also begins in that decision's cycle.
SKEW = 3
B_PHASE = 5
E_PHASE = 4
COUNT = 3
PLAIN_CFG = {"frames": 3, "skew": SKEW, "count": COUNT}
CFG_WORD = 3 | (SKEW << 4) | (COUNT << 16)
IRQ_ALL = "0x3FFF"

STREAM = {"rx_offset": 8, "latency": 85, "skew": SKEW, "xid0": "0xFFA", "irq_enable": IRQ_ALL}
MODELS = {"A": {"kind": "random", "depth": 4, "windows": "mixed", "classes": 2, "generation": 88}}
MENU = [{"bit": 0, "class": 0, "quantile": 0.5}, {"bit": 1, "class": 1, "quantile": 0.3},
        {"bit": 2, "class": 0, "quantile": 0.8, "prescale": 384}]
IMAGE = {"P": {"frames": 3, "mix": {"signal": 0.5, "background": 0.5}}}


def timed(slot, phase, do, **fields):
    return {"slot": slot, "phase": phase, "do": do, **fields}


def write(reg, data, expect="OKAY", **at):
    return {**at, "do": "write", "reg": reg, "data": hex(data), "expect": expect}


def read(reg, **at):
    return {**at, "do": "read", "reg": reg}


def base_spec(seed, slots, actions):
    return {"seed": seed, "slots": slots, **STREAM, "models": MODELS, "live": "A", "menu": MENU,
            "images": IMAGE, "image_setup": [{"image": "P"}], "pb_cfg": PLAIN_CFG, "actions": actions}


def clear_errors():
    return [read("ERR_STICKY"), read("IRQ_STATUS"), write("ERR_STICKY", 1), write("IRQ_STATUS", 0x3FFF)]


def placed(slot, phase, actions):
    """Time the actions 10 cycles apart from slot and phase, and give the slot after them."""
    cycle = slot * 11 + phase
    for action in actions:
        action["slot"], action["phase"] = divmod(cycle, 11)
        cycle += 10
    return actions, cycle // 11 + 1


# Accesses around B and E

KINDS = ("PB_CTRL", "PB_CFG", "PB_ADDR", "PB_DATA_LO", "PB_DATA_HI")


def edge_access(kind, side, offset, slot, run):
    """An access of kind accepted offset cycles from B or E, which lies in slot."""
    phase = (B_PHASE if side == "B" else E_PHASE) + offset
    if kind == "PB_CTRL":
        return read("PB_CTRL", slot=slot, phase=phase)
    expect = "OKAY" if side == "E" and offset >= 0 else "SLVERR"
    at = {"slot": slot, "phase": phase}
    if kind == "PB_CFG":
        # A performed value is played by the next run, with fewer frames
        data = (1 + run % 2) | (SKEW << 4) | (COUNT << 16) if side == "E" else 0x00070185
        return write("PB_CFG", data, expect, **at)
    if kind == "PB_ADDR":
        return write("PB_ADDR", 0xABC00000 | (run << 12) | (run * 3 + (7 if side == "E" else 3)), expect, **at)
    if kind == "PB_DATA_LO":
        return write("PB_DATA_LO", 0x5A000000 | (run << 16) | (0xE0 if side == "E" else 0xB0), expect, **at)
    # Bit 15 is the object's valid bit, so the word is a high-pT object that ranks first
    return write("PB_DATA_HI", (0xFF00 if side == "E" else 0xFE00) | run, expect, **at)


def image_target(run):
    """PB_ADDR for a run's image writes: a word of frame 0 or 1 that every run plays."""
    lane = (run * 7) % 16
    word = 11 * (run % 2) + 1 + run % 9
    return (lane << 12) | word


def access_edges():
    actions = []
    slot = 10

    # Two runs with COUNT = 0 ended by STOP
    for run, (b_kind, b_cycle, e_kind, e_cycle) in enumerate(
            [("PB_CTRL", -1, "PB_CTRL", -1), ("PB_CFG", 1, "PB_DATA_HI", 0)]):
        setup, _ = placed(slot - 3, 3, [write("PB_ADDR", image_target(40 + run)),
                                        write("PB_DATA_LO", 0x12345600 | run), write("PB_CFG", 3 | (SKEW << 4))])
        actions += setup
        actions.append(timed(slot, 3, "pb_start", ahead=4, expect="OKAY"))
        b_slot = slot + 4
        actions.append(edge_access(b_kind, "B", b_cycle, b_slot, 40 + run))
        actions.append(timed(b_slot + 2, 3, "pb_stop", ahead=4, expect="OKAY"))
        e_slot = b_slot + 2 + 4
        actions.append(edge_access(e_kind, "E", e_cycle, e_slot, 40 + run))
        after, slot = placed(e_slot + 2, 3, [read("PB_CTRL"), read("PB_ADDR"), read("PB_CFG")] + clear_errors())
        actions += after
        slot += 4

    # One run per kind and cycle: B - 3 + i and E - 2 + i
    previous = None
    for index in range(25):
        kind, position = KINDS[index // 5], index % 5
        run = index
        setup = [write("PB_ADDR", image_target(run)), write("PB_DATA_LO", 0x0F0F0000 | (run << 8))]
        if previous != "PB_CFG":
            setup.append(write("PB_CFG", CFG_WORD))
        actions += placed(slot - 3, 3, setup)[0]
        actions.append(timed(slot, 3, "pb_start", ahead=4, expect="OKAY"))
        actions.append(edge_access(kind, "B", position - 3, slot + 4, run))
        actions.append(edge_access(kind, "E", position - 2, slot + 7, run))
        after = [read("PB_CTRL")]
        if kind != "PB_CTRL":
            after.append(read("PB_ADDR" if kind == "PB_DATA_HI" else kind))
        after, slot = placed(slot + 9, 3, after + clear_errors())
        actions += after
        previous = kind if position >= 2 else None
        slot += 4

    # A last run plays the image word written in E + 2
    actions += placed(slot - 3, 3, [write("PB_CFG", CFG_WORD)])[0]
    actions.append(timed(slot, 3, "pb_start", ahead=4, expect="OKAY"))
    actions += placed(slot + 9, 3, [read("PB_CTRL"), read("IRQ_STATUS")])[0]
    return base_spec(811, slot + 30, actions)


# Resets whose first cycle is E - 2 to E + 2

def bring_up(slot, cfg=PLAIN_CFG):
    return [{"do": "setup"}, {"do": "pb_cfg", **cfg, "expect": "OKAY"},
            timed(slot, 10, "release")]


def done_reset_runs(kinds, first_slot, cfg=PLAIN_CFG):
    """Actions for one run per reset kind and first cycle, and the slot after them."""
    actions = []
    slot = first_slot
    for kind in kinds:
        for offset in range(-2, 3):
            actions.append(timed(slot, 3, "pb_start", ahead=4, expect="OKAY"))
            e_slot = slot + 7
            first_phase = E_PHASE + offset
            if kind == "hrst":
                actions.append(timed(e_slot, first_phase, "hrst", cycles=22))
                actions += [read("PB_CTRL"), read("IRQ_STATUS"), read("PB_CFG")]
                actions += bring_up(e_slot + 34, cfg)
                after, slot = placed(e_slot + 36, 3, [read("PB_CTRL"), read("IRQ_STATUS"),
                                                      write("IRQ_STATUS", 0x3FFF)])
                actions += after
                slot += 2
                continue
            # The CTRL write is accepted two cycles ahead of the reset
            actions.append(timed(e_slot, first_phase - 2, kind))
            if kind == "soft_reset":
                actions += [read("PB_CTRL"), read("IRQ_STATUS"),
                            timed(e_slot + 5, 10, "release")]
                after = e_slot + 12
            else:
                after = e_slot + 8
            follow, slot = placed(after, 3, [read("PB_CTRL"), read("IRQ_STATUS"), write("IRQ_STATUS", 0x3FFF)])
            actions += follow
            slot += 2
    return actions, slot


def done_reset():
    actions, slot = done_reset_runs(("soft_reset", "relock", "hrst"), 8)
    return base_spec(812, slot + 20, actions)


# START and STOP accepted near B and E

def count_cfg(count):
    return 3 | (SKEW << 4) | (count << 16)


def ctrl_edges():
    actions = []
    slot = 10

    # START in B - 3 + i and E - 2 + i of a three-crossing run. One accepted
    # near E arms a second run, which plays out before the next.
    for position in range(5):
        actions.append(timed(slot, 3, "pb_start", ahead=4, expect="OKAY"))
        actions.append(timed(slot + 4, B_PHASE + position - 3, "pb_start", ahead=6, expect="SLVERR"))
        accepted = position >= 2
        actions.append(timed(slot + 7, E_PHASE + position - 2, "pb_start", ahead=6,
                             expect="OKAY" if accepted else "SLVERR"))
        if accepted:
            actions.append(read("PB_CTRL", slot=slot + 9, phase=3))
            slot += 9
        after, slot = placed(slot + 8, 8, [read("PB_CTRL")] + clear_errors())
        actions += after
        slot += 4

    # STOP in E - 2 + i of a three-crossing run, after the end set by COUNT
    for position in range(5):
        actions.append(timed(slot, 3, "pb_start", ahead=4, expect="OKAY"))
        actions.append(timed(slot + 7, E_PHASE + position - 2, "pb_stop", ahead=6,
                             expect="OKAY" if position < 2 else "SLVERR"))
        after, slot = placed(slot + 8, 8, [read("PB_CTRL")] + clear_errors())
        actions += after
        slot += 4

    # STOP in B - 3 + i of a COUNT = 0 run, then a second STOP that ends the
    # run in the same crossing. It is refused when the first was accepted.
    actions += placed(slot - 3, 3, [write("PB_CFG", count_cfg(0))])[0]
    for position in range(5):
        first_taken = position >= 2
        actions.append(timed(slot, 3, "pb_start", ahead=4, expect="OKAY"))
        actions.append(timed(slot + 4, B_PHASE + position - 3, "pb_stop", ahead=6,
                             expect="OKAY" if first_taken else "SLVERR"))
        actions.append(read("PB_CTRL", slot=slot + 5, phase=6))
        actions.append(timed(slot + 6, 6, "pb_stop", ahead=4, expect="SLVERR" if first_taken else "OKAY"))
        after, slot = placed(slot + 11, 3, [read("PB_CTRL")] + clear_errors())
        actions += after
        slot += 4

    actions += placed(slot - 3, 3, [write("PB_CFG", CFG_WORD), read("PB_CFG")])[0]
    return base_spec(813, slot + 30, actions)


def casc_done_reset():
    # The cascade setup loads no image, so chip a loads one frame by timed
    # writes, which take about 300 slots before the first run can start.
    cfg = dict(PLAIN_CFG, frames=1)
    load = [timed(2, 4, "pb_load", image="P"), {"do": "pb_cfg", **cfg, "expect": "OKAY"}]
    actions, slot = done_reset_runs(("soft_reset", "relock", "hrst"), 330, cfg)
    model = {"kind": "random", "depth": 4, "windows": "mixed", "classes": 2, "generation": 88}
    chips = {"a": {"live": "A", "wait": 2, "irq_enable": IRQ_ALL, "actions": load + actions},
             "b": {"live": "B", "ignore": 1, "irq_enable": IRQ_ALL}}
    return {"seed": 814, "slots": slot + 20, **{k: v for k, v in STREAM.items() if k != "irq_enable"},
            "images": {"P": {"frames": 1, "mix": {"signal": 0.5, "background": 0.5}}},
            "cascade": {"mode": "pair", "stages": [1, 1]},
            "models": {"A": model, "B": dict(model, base=[0, 0, 0, 0])}, "chips": chips}


BUILDERS = {"meet_pb_access_edges": access_edges, "meet_pb_done_reset": done_reset,
            "meet_pb_ctrl_edges": ctrl_edges, "casc_meet_pb_done_reset": casc_done_reset}


def case_text(name):
    return lambda: json.dumps(BUILDERS[name](), indent=2) + "\n"


if __name__ == "__main__":
    sys.exit(case_cli.main({name: case_text(name) for name in BUILDERS}, __doc__))
