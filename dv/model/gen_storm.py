#!/usr/bin/env python3
"""Write the drawn stress cases: python3 gen_storm.py <case> [<case.json>], or --all into dv/tests/cases."""

import json
import pathlib
import random
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import case_cli  # noqa: E402
import gen_soak  # noqa: E402
from ashl_ref import system  # noqa: E402

SLOT_CYCLES = system.SLOT_CYCLES
ATTEMPTS = 60
STREAM = {"rx_offset": 8, "latency": 80, "skew": "random"}
EDITS = ("delay", "delay", "copy", "copy", "xid", "drop", "generation", "flags", "drop_beat", "gap")
RATE_READS = ("RATE_STATUS", "RATE_PRE0", "RATE_POST0", "RATE_PRE1", "RATE_POST1", "RATE_PRE_ACCEPT",
              "RATE_POST_ACCEPT", "RATE_FLAGGED", "RATE_INTERVAL")


# Actions

def write(slot, phase, reg, data):
    return {"slot": slot, "phase": phase, "do": "write", "reg": reg, "data": data, "expect": "OKAY"}


def read(slot, phase, reg):
    return {"slot": slot, "phase": phase, "do": "read", "reg": reg}


def drawn_cycles(rng, first, last, longest):
    """Slot and phase of host accesses 10 to longest cycles apart, from slot first to slot last."""
    cycle = first * SLOT_CYCLES
    while cycle < last * SLOT_CYCLES:
        cycle += rng.randint(10, longest)
        yield divmod(cycle, SLOT_CYCLES)


def irq_actions(rng, last, masks, reads):
    actions = []
    for slot, phase in drawn_cycles(rng, 3, last, 18):
        draw = rng.random()
        if draw < 0.4:
            actions.append(write(slot, phase, "IRQ_ENABLE", hex(rng.getrandbits(14) & rng.choice(masks))))
        elif draw < 0.8:
            actions.append(write(slot, phase, "IRQ_STATUS", hex(rng.getrandbits(14))))
        else:
            actions.append(read(slot, phase, reads[draw >= 0.9]))
    return actions


def single_model(depth, generation):
    return {"A": {"kind": "random", "depth": depth, "windows": "mixed", "classes": 2, "generation": generation}}


# Refusals

def settle(spec, name, remove):
    """Run the case generator, and take out what each refusal names until it takes the case."""
    for _ in range(ATTEMPTS):
        reason = gen_soak.refusal(json.loads(json.dumps(spec)), name)
        if reason is None:
            return spec
        reason = str(reason)
        print(f"{name}: {reason}")
        if not remove(spec, reason):
            break
    raise SystemExit(f"{name}: refused")


def drop_edit(spec, reason):
    match = re.search(r"collide in cycle \d+ \(slot (\d+)\)", reason)
    if match:
        edits = spec["cascade"]["edits"]
        edits[:] = [edit for edit in edits if edit["slot"] != int(match[1])]
    return match is not None


def drop_action(spec, reason):
    match = re.search(r"slot (\d+) phase (\d+)", reason)
    if not match:
        return False
    timing = (int(match[1]), int(match[2]))
    for action in spec["actions"]:
        if (action.get("slot"), action.get("phase", 10 if action["do"] == "release" else 3)) == timing:
            spec["actions"].remove(action)
            return True
    return False


# Cascade cases

def partner_edits(rng):
    edits = []
    for slot in range(12, 150):
        if rng.random() < 0.35:
            continue
        kind = rng.choice(EDITS)
        if kind == "delay":
            cycles = rng.choice([-44, -43, -33, -22, -11, -5, -1, 1, 2])
            edits.append({"do": "delay", "slot": slot, "cycles": cycles})
        elif kind == "copy":
            edit = {"do": "copy", "slot": slot, "cycles": rng.choice([-20, -9, -5, -4, 4, 5, 9, 14])}
            if rng.random() < 0.7:
                edit["sum0"] = rng.choice([-5000, -1, 1, 333, 7000])
            edits.append(edit)
        elif kind == "xid":
            edits.append({"do": "xid", "slot": slot, "offset": rng.choice([-2, -1, 1, 2, 3, 4])})
        elif kind == "drop":
            edits.append({"do": "drop", "slot": slot})
        elif kind == "generation":
            edits.append({"do": "generation", "slot": slot, "xor": rng.choice([1, 0x8000])})
        elif kind == "flags":
            edits.append({"do": "flags", "slot": slot, "flags": rng.choice([1, 2, 4, 8, 0x10, 0x20, 0x40, 0x80])})
        elif kind == "drop_beat":
            edits.append({"do": "drop_beat", "slot": slot, "beat": rng.choice([0, 1, 2])})
        else:
            edits.append({"do": "gap", "slot": slot, "after": rng.choice([0, 1])})
    return edits


def partner_base(seed=912):
    return {
        "seed": seed, "slots": 190, "rx_offset": 8, "latency": 176, "skew": "random",
        "mix": {"full": 0.5, "signal": 0.3, "background": 0.2},
        "irq_enable": "0x3FFF",
        "cascade": {"mode": "partner", "delay": 15, "edits": partner_edits(random.Random(seed))},
        "models": {
            "A1": {"kind": "random", "depth": 5, "windows": "mixed", "classes": 4, "generation": 121},
            "A2": {"derive": "A1", "base": [300, -300, 100, -100], "classes": 4, "generation": 122},
            "P1": {"kind": "random", "depth": 5, "windows": "mixed", "classes": 4, "base": [0, 0, 0, 0],
                   "generation": 121},
            "P2": {"derive": "P1", "base": [0, 0, 0, 0], "classes": 4, "generation": 122},
        },
        "chips": {
            "a": {"live": "A1", "shadow": "A2", "wait": 15,
                  "actions": [{"slot": 60, "phase": 4, "do": "arm", "ahead": 20, "expect": "OKAY"},
                              read(100, 2, "CASCADE_ERRORS"), read(120, 2, "DBE_COUNT")]},
            "partner": {"live": "P1", "shadow": "P2", "ignore": 1,
                        "actions": [{"slot": 60, "phase": 6, "do": "arm", "ahead": 20, "expect": "OKAY"}]},
        },
    }


def partner_storm(seed):
    return settle(partner_base(seed), "cm_casc_partner_storm", drop_edit)


def casc_irq_storm(seed):
    # Edits drawn from the partner storm's seed, not this case's
    spec = partner_base()
    spec.update(seed=seed, latency=93)
    chip, partner = spec["chips"]["a"], spec["chips"]["partner"]
    del chip["shadow"], partner["shadow"]
    chip["actions"] = irq_actions(random.Random(seed), 160, (0x3FFF, 0xB1, 0x91, 0x80),
                                  ("IRQ_STATUS", "CASCADE_ERRORS"))
    chip["irq_enable"] = "0x0"
    partner["actions"] = []
    return settle(spec, "cm_casc_irq_storm", drop_edit)


# Standalone cases

def irq_storm(seed):
    rng = random.Random(seed)
    actions = [write(2, 4, "RATE_INTERVAL", 3)]
    actions += irq_actions(rng, 250, (0x3FFF, 0x0A5B, 0x35A4, 0x0FFF), ("IRQ_STATUS", "IRQ_STATUS"))
    markers = [{"slot": slot, "kind": rng.choice(["missing", "mistimed", "wrong"])}
               for slot in sorted(rng.sample(range(15, 240), 8))]
    return {
        "seed": seed, "slots": 280, **STREAM, "irq_enable": "0x0", "lock_cfg": [2, 3],
        "models": single_model(4, 141), "live": "A",
        "inject": [{"model": "A", "kind": "sbe", "count": 2},
                   {"model": "A", "kind": "dbe", "count": 1, "share": [0.03, 0.08]}],
        "menu": [{"bit": 0, "class": 0, "quantile": 0.5}],
        "faults": [{"range": [12, 240], "rate": 0.01, "kinds": ["crc", "missing", "xid", "length", "late"]}],
        "markers": markers,
        "actions": actions,
    }


def rate_storm(seed):
    rng = random.Random(seed)
    actions = []
    for slot, phase in drawn_cycles(rng, 2, 230, 16):
        draw = rng.random()
        if draw < 0.2:
            actions.append(write(slot, phase, "RATE_INTERVAL", rng.choice([1, 2, 3, 4, 7, 0, "0x01000002"])))
        elif draw < 0.35:
            actions.append(write(slot, phase, "IRQ_STATUS", "0x800"))
        else:
            actions.append(read(slot, phase, rng.choice(RATE_READS)))
    return {
        "seed": seed, "slots": 260, **STREAM, "irq_enable": "0x800",
        "models": single_model(4, 161), "live": "A",
        "menu": [{"bit": 0, "class": 0, "quantile": 0.5}, {"bit": 1, "class": 1, "quantile": 0.3, "prescale": 384},
                 {"bit": 5, "class": 0, "source": 1, "quantile": 0.6, "veto_mask": 5}],
        "faults": [{"range": [12, 220], "rate": 0.01, "kinds": ["crc", "missing", "length"]}],
        "markers": [{"slot": slot, "kind": "missing"} for slot in (40, 90, 150)],
        "actions": actions,
    }


def spy_storm(seed):
    rng = random.Random(seed)
    actions = []
    faults = []
    slot = 3
    while slot < 380:
        # Capture settings
        post = rng.choice([0, 1, 2, 3, 7, 15])
        actions.append(write(slot, 4, "SPY_POST", post))
        trigger = rng.choice(["mask", "error", "match", "force"])
        arm = slot + 2
        fields = {}
        if trigger == "mask":
            fields["mask"] = rng.choice([1, 2, 3])
        elif trigger == "error":
            fields["error"] = 1
        elif trigger == "match":
            fields["match_slot"] = arm + rng.randint(-8, 30)
        actions.append({"slot": slot + 1, "phase": 4, "do": "spy_trig", **fields, "expect": "OKAY"})
        actions.append(write(arm, rng.randint(0, 10), "SPY_CTRL", 1))
        trigger_slot = arm + rng.randint(1, 20)
        if trigger == "error":
            for offset in range(rng.randint(1, 3)):
                faults.append({"slot": trigger_slot + offset, "lane": rng.randint(0, 15),
                               "fault": rng.choice(["crc", "xid", "length"])})

        # Commands while the capture runs
        command_slot = arm + 1
        for _ in range(rng.randint(1, 3)):
            command_slot += rng.randint(1, 6)
            command = rng.choice(["force", "force", "read_ctrl", "read_status", "irq_clear", "stop"])
            phase = rng.randint(0, 10)
            if command == "force":
                actions.append(write(command_slot, phase, "SPY_CTRL", 2))
            elif command == "stop":
                actions.append(write(command_slot, phase, "SPY_CTRL", 4))
            elif command == "read_ctrl":
                actions.append(read(command_slot, phase, "SPY_CTRL"))
            elif command == "read_status":
                actions.append(read(command_slot, phase, "SPY_STATUS"))
            else:
                actions.append(write(command_slot, phase, "IRQ_STATUS", "0x1000"))

        # Readout
        end = max(command_slot, trigger_slot) + post + 12
        actions.append(read(end, 4, "SPY_CTRL"))
        actions.append({"slot": end + 1, "phase": 4, "do": "spy_dump", "records": [15, 15], "word": 36})
        actions.append({"slot": end + 7, "phase": 4, "do": "spy_dump", "records": [0, 0], "word": 36})
        slot = end + 13

    # Push each access back until the one before has completed, because the episodes overlap
    actions.sort(key=lambda action: action["slot"] * SLOT_CYCLES + action["phase"])
    free = 0
    for action in actions:
        cycle = max(action["slot"] * SLOT_CYCLES + action["phase"], free)
        action["slot"], action["phase"] = divmod(cycle, SLOT_CYCLES)
        free = cycle + (70 if action["do"] == "spy_dump" else 10)
    return {
        "seed": seed, "slots": actions[-1]["slot"] + 50, **STREAM, "irq_enable": "0x1000",
        "models": single_model(3, 131), "live": "A",
        "menu": [{"bit": 0, "class": 0, "quantile": 0.7}, {"bit": 1, "class": 1, "quantile": 0.9}],
        "faults": faults,
        "actions": actions,
    }


def pb_storm(seed):
    rng = random.Random(seed)
    actions = []
    slot = 8
    while slot < 300:
        actions.append({"slot": slot, "phase": rng.randint(0, 10), "do": "pb_cfg",
                        "frames": rng.choice([0, 1, 3, 8, 9, 15]), "skew": rng.choice([0, 2, 5, 8, 12]),
                        "count": rng.choice([0, 1, 5, 9, 16])})
        ahead = rng.randint(4, 12)
        actions.append({"slot": slot + 1, "phase": rng.randint(0, 10), "do": "pb_start", "ahead": ahead})
        run = slot + 1 + ahead
        end = run + rng.randint(3, 18)

        # How the run ends
        draw = rng.random()
        if draw < 0.35:
            actions.append({"slot": run + rng.randint(1, 5), "phase": rng.randint(0, 10), "do": "pb_stop",
                            "ahead": rng.randint(4, 8)})
            end += 8
        elif draw < 0.55:
            actions.append({"slot": run + rng.randint(0, 6), "phase": rng.randint(0, 10), "do": "soft_reset"})
            actions.append({"do": "read", "reg": "PB_CTRL"})
            actions.append({"slot": run + 9, "do": "release"})
            end = run + 12
        elif draw < 0.7:
            actions.append({"slot": run + rng.randint(0, 6), "phase": rng.randint(0, 10), "do": "relock"})
            end = run + 9
        else:
            end = run + 25

        actions.append(read(end, 4, "IRQ_STATUS"))
        actions.append({"slot": end + 1, "phase": 4, "do": "write", "reg": "IRQ_STATUS", "data": "0x2000"})
        slot = end + 3
    spec = {
        "seed": seed, "slots": slot + 40, **STREAM, "irq_enable": "0x2000",
        "models": single_model(3, 171), "live": "A",
        "menu": [{"bit": 0, "class": 0, "quantile": 0.5}],
        "images": {"P": {"frames": 8}},
        "image_setup": [{"image": "P"}],
        "actions": actions,
    }
    return settle(spec, "cm_pb_storm", drop_action)


STORMS = {
    "cm_casc_partner_storm": (partner_storm, 912),
    "cm_casc_irq_storm": (casc_irq_storm, 918),
    "cm_irq_storm": (irq_storm, 914),
    "cm_rate_storm": (rate_storm, 916),
    "cm_spy_storm": (spy_storm, 913),
    "cm_pb_storm": (pb_storm, 917),
}


def case_text(name):
    build, seed = STORMS[name]
    return lambda: json.dumps(build(seed), indent=2) + "\n"


if __name__ == "__main__":
    sys.exit(case_cli.main({name: case_text(name) for name in STORMS}, __doc__))
