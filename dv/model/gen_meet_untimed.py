#!/usr/bin/env python3
"""Write the retimed access cases: python3 gen_meet_untimed.py <case> [<case.json>], or --all into dv/tests/cases."""

import json
import sys

import case_cli
import gen_soak

MODEL = {"kind": "random", "depth": 4, "windows": "mixed", "classes": 2}
MENU = [{"bit": 0, "class": 0, "quantile": 0.5}, {"bit": 1, "class": 1, "quantile": 0.3},
        {"bit": 3, "class": 0, "quantile": 0.7, "veto_mask": 5},
        {"bit": 6, "class": 1, "source": 1, "quantile": 0.4, "prescale": 384}]


def write(reg, data, **at):
    return {**at, "do": "write", "reg": reg, "data": data, "expect": "OKAY"}


def read(reg, **at):
    return {**at, "do": "read", "reg": reg}


def retimed(spec, name):
    """Time every untimed access that the model refuses, with delays 0 to 10 in turn."""
    entries = {}
    while True:
        for key, lines in entries.items():
            target = spec if key is None else spec["chips"][key]
            target["retime"] = [{"line": line, "access": access, "delay": delay}
                                for line, (access, delay) in sorted(lines.items())]
        error = gen_soak.refusal(json.loads(json.dumps(spec)), name)
        if error is None:
            return spec
        if error.line is None:
            raise SystemExit(f"{name}: {error}")
        lines = entries.setdefault(getattr(error, "chip", None), {})
        lines[error.line] = (error.access, sum(len(group) for group in entries.values()) % 11)


def rate_read():
    # Releases fall in phase 10, so the timed snapshot reads land on both sides of each interval end
    actions = [write("RATE_INTERVAL", 1, slot=4, phase=4), {"slot": 12, "phase": 5, "do": "rate_read"},
               write("RATE_INTERVAL", 2, slot=50, phase=4), {"slot": 56, "phase": 8, "do": "rate_read"},
               write("RATE_INTERVAL", 0, slot=95, phase=4), {"slot": 97, "phase": 2, "do": "rate_read"}]
    spec = {"seed": 4411, "slots": 150, "rx_offset": 8, "latency": 80, "skew": "random", "irq_enable": "0x800",
            "models": {"A": dict(MODEL, generation=83)}, "live": "A", "menu": MENU,
            "faults": [{"slot": 16, "lane": 3, "fault": "crc"}, {"slot": 19, "lane": 9, "fault": "missing"},
                       {"slot": 60, "lane": 5, "fault": "crc"}],
            "actions": actions}
    return retimed(spec, "meet_untimed_rate_read")


def casc_counts():
    actions = [write("IRQ_STATUS", "0x3FFF", slot=18, phase=3), read("CASCADE_ERRORS", slot=20, phase=3)]
    for k in range(10):
        actions += [read("CASCADE_ERRORS"), read("IRQ_STATUS")]
        if k % 3 == 2:
            actions.append(write("IRQ_STATUS", "0x3FFF"))
    actions.append(read("CASCADE_ERRORS", slot=60, phase=3))
    for _ in range(6):
        actions += [read("SBE_COUNT"), read("CASCADE_ERRORS")]
    edits = [{"do": "drop", "slot": 21}, {"do": "flags", "slot": 23, "flags": 1},
             {"do": "generation", "slot": 25, "xor": 3}, {"do": "drop_beat", "slot": 28, "beat": 1},
             {"do": "xid", "slot": 30, "offset": 100}, {"do": "drop", "slot": 32},
             {"do": "flags", "slot": 34, "flags": 2}, {"do": "delay", "slot": 36, "cycles": 6},
             {"do": "drop", "slot": 60}, {"do": "generation", "slot": 62, "xor": 1}, {"do": "drop", "slot": 64}]
    spec = {"seed": 4417, "slots": 110, "rx_offset": 8, "latency": 82, "skew": "random",
            "models": {"P": dict(MODEL, base=[0, 0, 0, 0], generation=52), "A": dict(MODEL, generation=52)},
            "inject": [{"model": "A", "kind": "sbe", "count": 2}],
            "faults": [{"slot": 27, "lane": 4, "fault": "crc"}],
            "cascade": {"mode": "partner", "delay": 1, "edits": edits},
            "chips": {"a": {"live": "A", "wait": 2, "irq_enable": "0x3FFF", "actions": actions},
                      "partner": {"live": "P", "ignore": 1}}}
    return retimed(spec, "casc_meet_untimed_counts")


BUILDERS = {"meet_untimed_rate_read": rate_read, "casc_meet_untimed_counts": casc_counts}


def case_text(name):
    return lambda: json.dumps(BUILDERS[name](), indent=2) + "\n"


if __name__ == "__main__":
    sys.exit(case_cli.main({name: case_text(name) for name in BUILDERS}, __doc__))
