#!/usr/bin/env python3
"""Write the meet_soft_reset_events cases: python3 gen_meet_reset.py <case> [<case.json>], or --all into dv/tests/cases."""

import functools
import json
import sys

import case_cli

SLOT = 11
RX = 8
LATENCY = 80
RELEASE = RX + 10 + LATENCY
LOCK_LOST_AT = RX + 10 + 3
MARKER_CHECK_AT = 12
DRAIN_DONE_AT = 144
CLEAR_ALL = "0x3FFF"
UNMAPPED = "0x0068"

# Longest access spans
SPAN = 9
MODEL_SPAN = 14


class Timeline:
    """Actions in cycles from the marker of slot 0, with the generator's spacing rules."""

    def __init__(self):
        self.actions = []
        self.faults = []
        self.markers = []
        self.free = 0

    def at(self, cycle, do, span=SPAN, **fields):
        if cycle < self.free:
            raise ValueError(f"{do} at {cycle} before the previous access completes ({self.free})")
        self.actions.append({"slot": cycle // SLOT, "phase": cycle % SLOT, "do": do, **fields})
        self.free = cycle + span
        return cycle

    def then(self, do, span=SPAN, **fields):
        self.actions.append({"do": do, **fields})
        self.free += span

    def prompt(self, do, **fields):
        self.actions.append({"do": do, "prompt": True, **fields})
        self.free += SPAN

    def clear(self, cycle):
        return self.at(cycle, "write", reg="IRQ_STATUS", data=CLEAR_ALL, expect="OKAY")

    def slot_after(self, cycle, phase=3):
        """The first cycle in the given phase at or after cycle."""
        slot = -(-(cycle - phase) // SLOT)
        return slot * SLOT + phase


def release_of(slot):
    return slot * SLOT + RELEASE


def soft_reset(line, first, reads=(), after=(), release=True):
    """A soft reset from cycle first with reads and writes in it, giving the marker cycle of the next lock."""
    line.at(first - 2, "soft_reset")
    for reg in ("IRQ_STATUS",) + tuple(reads):
        line.then("read", reg=reg)
    for action in after:
        line.then(**action)
    line.then("write", reg="IRQ_STATUS", data=CLEAR_ALL, expect="OKAY")
    if release:
        return release_at(line, line.free + 2)
    return None


def release_at(line, cycle):
    start = line.at(line.slot_after(cycle), "release")
    return start - 3 + SLOT


def hold(line, lock):
    """A soft reset once the lanes have settled, with IRQ_STATUS cleared in it."""
    line.at(line.slot_after(max(line.free, settled(lock) * SLOT), 5), "soft_reset")
    line.then("write", reg="IRQ_STATUS", data=CLEAR_ALL, expect="OKAY")


def relock(line, first, reads=(), after=()):
    """A RELOCK from cycle first with timed accesses after it, giving the marker cycle of the next lock."""
    line.at(first - 2, "relock")
    lock = first - first % SLOT + SLOT if first % SLOT else first + SLOT
    for reg in ("IRQ_STATUS",) + tuple(reads):
        line.at(line.free, "read", reg=reg)
    for action in after:
        line.at(line.free, **action)
    line.clear(max(line.free, lock + 2))
    return lock


def settled(lock):
    """First slot whose crossings find every lane locked again, GOOD being 2."""
    return lock // SLOT + 3


def decided_slot(line, lock, lead):
    """A settled slot whose decision leaves at least lead cycles after the last access."""
    return max(settled(lock) + 3, -(-(line.free + lead - RELEASE) // SLOT))


# Link, lock, marker, sequencer and refusal sources

def link_case():
    line = Timeline()
    lock = 2 * SLOT
    lane = 0

    # LINK_ERROR at T0 + L of a crossing with a CRC error
    for resetter in (soft_reset, relock):
        for offset in (-1, 0, 1):
            k = settled(lock) + 1
            lane = (lane + 5) % 16
            line.faults.append({"slot": k, "lane": lane, "fault": "crc"})
            line.clear(line.slot_after(max(line.free, (k + 3) * SLOT), 4))
            lock = resetter(line, release_of(k) + offset, reads=(f"LANE_ERR_{lane}_0",))

    # LOCK_LOST at T0 + 3, with the lane counted in the same cycle
    for resetter in (soft_reset, relock):
        for offset in (-1, 0, 1):
            k = settled(lock) + 1
            lane = (lane + 5) % 16
            line.faults.append({"slot": k, "lane": lane, "fault": "crc"})
            line.clear(line.slot_after(max(line.free, (k - 1) * SLOT), 4))
            lock = resetter(line, k * SLOT + LOCK_LOST_AT + offset,
                            reads=(f"LANE_ERR_{lane}_0", "LANE_LOCKED"))

    # MARKER_ERROR at M + 12 of a slot whose marker carries another ID
    for resetter in (soft_reset, relock):
        for offset in (-1, 0, 1):
            k = settled(lock) + 1
            line.markers.append({"slot": k, "kind": "wrong"})
            line.clear(line.slot_after(max(line.free, (k - 2) * SLOT), 4))
            lock = resetter(line, k * SLOT + MARKER_CHECK_AT + offset, reads=("MARKER_ERRORS",))

    # SEQ_LOCKED at M + 1. A soft reset holds the sequencer, so each placement starts
    # from one, with a missing marker that keeps the sequencer waiting for the next
    hold(line, lock)
    for resetter in (soft_reset, relock):
        for offset in (-1, 0, 1):
            k = release_at(line, line.free + 2) // SLOT + 1
            line.markers.append({"slot": k - 1, "kind": "missing"})
            if resetter is soft_reset:
                soft_reset(line, k * SLOT + 1 + offset, reads=("STATUS",), release=False)
            else:
                hold(line, relock(line, k * SLOT + 1 + offset, reads=("STATUS",)))
    lock = release_at(line, line.free + 2)

    # REFUSED in the cycle before the response of an access after the reset
    first = line.slot_after(max(line.free + SPAN, settled(lock) * SLOT), 5) + 2
    line.clear(first - 2 - SPAN)
    line.at(first - 2, "soft_reset")
    line.prompt("read", reg=UNMAPPED)
    line.then("read", reg="IRQ_STATUS")
    line.then("read", reg="ERR_STICKY")
    line.then("write", reg="ERR_STICKY", data="0xFFFFFFFF", expect="OKAY")
    line.then("write", reg="IRQ_STATUS", data=CLEAR_ALL, expect="OKAY")
    lock = release_at(line, line.free + 2)
    first = line.slot_after(max(line.free + SPAN, settled(lock) * SLOT), 5) + 2
    line.clear(first - 2 - SPAN)
    line.at(first - 2, "relock")
    line.at(first - 2 + SPAN, "write", reg="LATENCY", data=LATENCY, expect="SLVERR")
    line.at(line.free, "read", reg="IRQ_STATUS")
    line.at(line.free, "read", reg="ERR_STICKY")
    return line, {"models": {"A": {"kind": "random", "depth": 4, "windows": "mixed", "generation": 500}},
                  "live": "A"}


# REFUSED from a read presented with a CTRL write

def with_read(line, cycle, data, read, delay=0):
    """A CTRL write in cycle with a read presented delay cycles later. The read counts as
    accepted in A + 2 when presented with the write and in A + 3 or its own cycle otherwise."""
    line.at(cycle, "write_read", span=SPAN + 3 + delay, reg="CTRL", data=data, read=read,
            delay=delay, expect="OKAY")


def refused_case():
    line = Timeline()
    lock = 2 * SLOT

    # A refused read with the write that starts a soft reset, REFUSED in F + 1 to F + 3
    for delay in (0, 1, 2, 3, 4):
        start = line.slot_after(max(line.free + SPAN, settled(lock) * SLOT), 3)
        line.clear(start - SPAN)
        with_read(line, start, 1, UNMAPPED, delay)
        line.then("read", reg="IRQ_STATUS")
        line.then("read", reg="ERR_STICKY")
        line.then("write", reg="ERR_STICKY", data="0xFFFFFFFF", expect="OKAY")
        line.then("write", reg="IRQ_STATUS", data=CLEAR_ALL, expect="OKAY")
        lock = release_at(line, line.free + 2)

    # The same with RELOCK, accepted in a marker cycle so the next lock comes after the read
    for delay in (0, 3):
        start = line.slot_after(max(line.free + SPAN, settled(lock) * SLOT), 0)
        line.clear(start - SPAN)
        with_read(line, start, 2, UNMAPPED, delay)
        lock = start + SLOT
        line.at(max(line.free, lock + 2), "read", reg="IRQ_STATUS")
        line.at(line.free, "read", reg="ERR_STICKY")
        line.at(line.free, "write", reg="ERR_STICKY", data="0xFFFFFFFF", expect="OKAY")

    # Reads in A + 2 of the clearing write, the first cycle after the soft reset. In phase 9
    # the marker in A + 2 locks the sequencer, and in phase 0 the refused read ends before
    # the next marker
    for entry, read, phase in (("CTRL", "STATUS", 9), ("STATUS", "CTRL", 9), ("CTRL", UNMAPPED, 0)):
        start = line.slot_after(max(line.free + SPAN, settled(lock) * SLOT), 3)
        line.clear(start - SPAN)
        with_read(line, start, 1, entry)
        line.then("write", reg="ERR_STICKY", data="0xFFFFFFFF", expect="OKAY")
        line.then("write", reg="IRQ_STATUS", data=CLEAR_ALL, expect="OKAY")
        release = line.slot_after(line.free + 2, phase)
        with_read(line, release, 0, read)
        lock = release + 2 if phase == 9 else release + SLOT
        line.at(max(line.free, lock + 2), "read", reg="IRQ_STATUS")
        line.at(line.free, "read", reg="ERR_STICKY")
    return line, {"models": {"A": {"kind": "random", "depth": 4, "windows": "mixed", "generation": 530}},
                  "live": "A"}


# Model error, transform and swap sources

def swap_then(line, lock, resetter, offset, at_done=False):
    """Arm a swap once the lanes have settled, and reset around its first decision or its SWAP_DONE."""
    arm = line.slot_after(max(line.free, settled(lock) * SLOT), 3)
    k = arm // SLOT + 6
    line.at(arm, "arm", ahead=6, expect="OKAY")
    event = k * SLOT + (DRAIN_DONE_AT if at_done else RELEASE)
    line.clear(line.slot_after(max(line.free, event - 3 * SLOT), 4))
    reads = ("SWAP_STATUS", "SBE_COUNT", "DBE_COUNT")
    back = () if at_done else ({"do": "swap_now", "expect": "OKAY"},)
    if resetter is soft_reset:
        return soft_reset(line, event + offset, reads=reads, after=back)
    lock = relock(line, event + offset, reads=reads)
    if at_done:
        return lock

    # Back to the clean bank before the first decision after the relock
    line.at(line.free, "soft_reset")
    line.then("swap_now", expect="OKAY")
    line.then("write", reg="IRQ_STATUS", data=CLEAR_ALL, expect="OKAY")
    return release_at(line, line.free + 2)


def model_case():
    line = Timeline()
    lock = 2 * SLOT

    # SWAP_DONE at M + 144 of the swap slot, between two clean banks
    for resetter, offsets in ((soft_reset, (-2, -1, 0, 1)), (relock, (-1, 0, 1))):
        for offset in offsets:
            lock = swap_then(line, lock, resetter, offset, at_done=True)

    # Seven swaps leave B active, so NOW brings A back, and the shadow bank then takes
    # each error model in turn
    hold(line, lock)
    line.then("read", reg="SWAP_STATUS")
    line.then("swap_now", expect="OKAY")
    line.then("read", reg="GEN_ACTIVE")
    previous = "B"
    for shadow in ("S", "D", "X"):
        line.then("load", span=20 * MODEL_SPAN, model=shadow, diff_from=previous, diff_errors=True)
        lock = release_at(line, line.free + 2)
        for resetter in (soft_reset, relock):
            for offset in (-1, 0, 1):
                lock = swap_then(line, lock, resetter, offset)
        hold(line, lock)
        previous = shadow
    release_at(line, line.free + 2)

    base = {"kind": "random", "depth": 4, "windows": "mixed", "generation": 501}
    models = {
        "A": base,
        "B": {"derive": "A", "generation": 502},
        "S": {"derive": "A", "generation": 503},
        "D": {"derive": "A", "generation": 504},
        "X": {"derive": "A", "generation": 505, "log_den": [-1.0]},
    }
    inject = [{"model": "S", "kind": "sbe", "items": ["BASE0"], "bits": [3]},
              {"model": "D", "kind": "dbe", "items": ["BASE0"], "bits": [2, 9]}]
    return line, {"models": models, "live": "A", "shadow": "B", "inject": inject}


# Rate counter and spy buffer sources

def monitor_case():
    line = Timeline()
    lock = 2 * SLOT

    # RATE_DONE with N = 1 and N = 2, the interval started just before the crossings
    # that end it so the event of the crossing before never sets the bit
    for interval in (1, 2):
        for resetter in (soft_reset, relock):
            for offset in (-1, 0, 1):
                k = decided_slot(line, lock, 4 * SLOT)
                event = release_of(k)
                line.clear(line.slot_after(max(line.free, event - 4 * SLOT), 4))
                line.at(event - 12 if interval == 1 else event - 20, "write", reg="RATE_INTERVAL",
                        data=interval, expect="OKAY")
                stop = {"do": "write", "reg": "RATE_INTERVAL", "data": 0, "expect": "OKAY"}
                if resetter is soft_reset:
                    lock = soft_reset(line, event + offset, reads=("RATE_STATUS",),
                                      after=({"do": "rate_read", "span": 22 * SPAN}, stop))
                else:
                    lock = relock(line, event + offset, reads=("RATE_STATUS",), after=(stop,))
                    line.at(line.free, "rate_read")
                    line.free += 22 * SPAN

    # SPY_FROZEN as the crossing whose ID triggers a capture with SPY_POST 0 is released
    line.at(line.slot_after(line.free), "write", reg="SPY_POST", data=0, expect="OKAY")
    for resetter in (soft_reset, relock):
        for offset in (-1, 0, 1):
            k = decided_slot(line, lock, 8 * SLOT)
            event = release_of(k)
            line.at(line.slot_after(max(line.free, (k - 4) * SLOT)), "spy_trig", match_slot=k,
                    expect="OKAY")
            line.at(line.free, "write", reg="SPY_CTRL", data=1, expect="OKAY")
            line.clear(line.slot_after(max(line.free, event - 4 * SLOT), 4))
            lock = resetter(line, event + offset, reads=("SPY_CTRL", "SPY_STATUS"))
    line.at(line.slot_after(max(line.free, settled(lock) * SLOT)), "write", reg="SPY_CTRL", data=4,
            expect="OKAY")
    return line, {"models": {"A": {"kind": "random", "depth": 4, "windows": "mixed", "generation": 511}},
                  "live": "A"}


# CASCADE_ERROR on the cascade top, from partner words that the driver drops

def cascade_case():
    line = Timeline()
    lock = 2 * SLOT
    drops = []
    for resetter in (soft_reset, relock):
        for offset in (-1, 0, 1):
            k = decided_slot(line, lock, 4 * SLOT)
            event = release_of(k)
            drops.append({"do": "drop", "slot": k})
            line.clear(line.slot_after(max(line.free, event - 3 * SLOT), 4))
            lock = resetter(line, event + offset, reads=("CASCADE_ERRORS",))
    model = {"kind": "random", "depth": 4, "windows": "mixed", "classes": 2, "generation": 520}
    chips = {"a": {"live": "A", "irq_enable": CLEAR_ALL, "lock_cfg": [2, 1], "actions": line.actions},
             "partner": {"live": "P", "ignore": 1}}
    return line, {"models": {"P": dict(model, base=[0, 0, 0, 0]), "A": model},
                  "cascade": {"mode": "partner", "delay": 0, "edits": drops}, "chips": chips}


# REFUSED around a soft reset of chip a of a cascade pair, facing a model partner

def casc_refused_case():
    line, _ = refused_case()
    model = {"kind": "random", "depth": 4, "windows": "mixed", "classes": 2, "generation": 531}
    chips = {"a": {"live": "A", "irq_enable": CLEAR_ALL, "lock_cfg": [2, 1], "actions": line.actions},
             "partner": {"live": "P", "ignore": 1}}
    return line, {"models": {"P": dict(model, base=[0, 0, 0, 0]), "A": model},
                  "cascade": {"mode": "partner", "delay": 0, "edits": []}, "chips": chips}


def case_text(seed, build):
    line, extra = build()
    last = max(a["slot"] for a in line.actions if "slot" in a)
    spec = {"seed": seed, "slots": last + 30, "rx_offset": RX, "latency": LATENCY, "skew": "random",
            "lock_cfg": [2, 1], "irq_enable": CLEAR_ALL}
    spec.update(extra)
    if "chips" in spec:
        del spec["lock_cfg"], spec["irq_enable"]
    else:
        spec["menu"] = [{"bit": 0, "class": 0, "quantile": 0.5}]
        spec["actions"] = line.actions
    spec["faults"] = line.faults
    spec["markers"] = line.markers
    lines = []
    for key, value in spec.items():
        if key == "chips":
            rows = []
            for chip, fields in value.items():
                inner = [f'      "{k}": {json.dumps(v)}' for k, v in fields.items() if k != "actions"]
                if "actions" in fields:
                    actions = [f"        {json.dumps(row)}" for row in fields["actions"]]
                    inner.append('      "actions": [\n' + ",\n".join(actions) + "\n      ]")
                rows.append(f'    "{chip}": {{\n' + ",\n".join(inner) + "\n    }")
            lines.append(f'  "{key}": {{\n' + ",\n".join(rows) + "\n  }")
        elif key == "cascade":
            edits = [f"      {json.dumps(row)}" for row in value["edits"]]
            head = [f'    "{k}": {json.dumps(v)}' for k, v in value.items() if k != "edits"]
            edit_list = '    "edits": [\n' + ",\n".join(edits) + "\n    ]" if edits else '    "edits": []'
            lines.append(f'  "{key}": {{\n' + ",\n".join(head + [edit_list]) + "\n  }")
        elif isinstance(value, dict):
            rows = [f'    "{k}": {json.dumps(v)}' for k, v in value.items()]
            lines.append(f'  "{key}": {{\n' + ",\n".join(rows) + "\n  }")
        elif isinstance(value, list) and value and isinstance(value[0], dict):
            rows = [f"    {json.dumps(row)}" for row in value]
            lines.append(f'  "{key}": [\n' + ",\n".join(rows) + "\n  ]")
        elif value != []:
            lines.append(f'  "{key}": {json.dumps(value)}')
    return "{\n" + ",\n".join(lines) + "\n}\n"


BUILDERS = {
    "meet_soft_reset_events_link": (601, link_case),
    "meet_soft_reset_events_model": (602, model_case),
    "meet_soft_reset_events_monitor": (603, monitor_case),
    "casc_meet_soft_reset_events": (604, cascade_case),
    "meet_soft_reset_refused": (605, refused_case),
    "casc_meet_soft_reset_refused": (606, casc_refused_case),
}


if __name__ == "__main__":
    sys.exit(case_cli.main({name: functools.partial(case_text, seed, build)
                            for name, (seed, build) in BUILDERS.items()}, __doc__))
