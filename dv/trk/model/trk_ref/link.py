"""Link and marker stimulus, cycle by cycle, and what the receiver makes of it."""

import numpy as np

from . import spec
from .classifier import crc, system

FAULTS = {"none": system.FAULT_NONE, "crc": system.FAULT_CRC, "missing": system.FAULT_MISSING,
          "late": system.FAULT_LATE, "early": system.FAULT_EARLY, "xid": system.FAULT_XID,
          "length": system.FAULT_LENGTH}
MARKERS = {"normal": system.MARKER_NORMAL, "missing": system.MARKER_MISSING,
           "mistimed": system.MARKER_MISTIMED, "wrong": system.MARKER_WRONG_ID}
# The wrong-ID marker flips these bits of the slot's ID, and a frame with an XID fault bit 0
WRONG_ID_FLIP = 0x10


def slot_record(xid, lane_words, skews):
    """A slot of the classifier's stream: lane_words is 16 x 11 stub fields."""
    lanes = [(skews[lane], system.FAULT_NONE, list(lane_words[lane])) for lane in range(spec.NUM_LANES)]
    return system.SlotRecord(xid, system.MARKER_NORMAL, xid, 0, lanes, "trk")


def set_fault(record, lane, fault):
    skew, _, words = record.lanes[lane]
    record.lanes[lane] = (skew, FAULTS[fault], words)


def set_marker(record, kind):
    record.marker_kind = MARKERS[kind]
    record.marker_xid = record.true_xid ^ WRONG_ID_FLIP if kind == "wrong" else record.true_xid


def receive(stream, rx_offset):
    """Failed checks per slot and lane, and the 16 x 11 words of every slot as received."""
    return system.lane_results(stream, rx_offset)


def frame_start(record, lane, marker, rx_offset):
    skew, fault, _ = record.lanes[lane]
    if fault == system.FAULT_LATE:
        return marker + rx_offset + 1
    if fault == system.FAULT_EARLY:
        return marker + rx_offset - 9
    return marker + rx_offset - skew


def render(stream, rx_offset, first_marker, rng):
    """Traffic lines (marker, xid, valid, sof, sixteen words) from cycle 0, placed as the classifier's
    link source places frames: a later frame on a lane cuts the one before it."""
    cells = [{} for _ in range(spec.NUM_LANES)]
    markers = {}
    for k, record in enumerate(stream):
        marker = first_marker + spec.SLOT_CYCLES * k
        if record.marker_kind in (system.MARKER_NORMAL, system.MARKER_WRONG_ID):
            markers[marker] = record.marker_xid
        elif record.marker_kind == system.MARKER_MISTIMED:
            markers[marker + system.MISTIMED_PHASE] = record.marker_xid
        for lane in range(spec.NUM_LANES):
            skew, fault, objects = record.lanes[lane]
            if fault == system.FAULT_MISSING:
                continue
            xid = record.true_xid ^ 1 if fault == system.FAULT_XID else record.true_xid
            words = crc.frame_words(lane, xid, objects, fault == system.FAULT_CRC)
            start = frame_start(record, lane, marker, rx_offset)
            if start < 0:
                raise ValueError(f"slot {k} lane {lane}: frame before traffic cycle 0")
            for cycle in range(start, start + spec.FRAME_WORDS + 1):
                cells[lane].pop(cycle, None)
            for w, word in enumerate(words):
                cycle = start + w + (1 if fault == system.FAULT_LENGTH and w > 5 else 0)
                cells[lane][cycle] = (word, w == 0)

    last = max([max(c) for c in cells if c] + list(markers))
    lines = []
    for cycle in range(last + 1):
        noise = rng.integers(0, 1 << 32, size=2 * spec.NUM_LANES + 1, dtype=np.uint64)
        valid = sof = 0
        words = []
        for lane in range(spec.NUM_LANES):
            if cycle in cells[lane]:
                word, start = cells[lane][cycle]
                valid |= 1 << lane
                sof |= int(start) << lane
            else:
                word = (int(noise[2 * lane]) << 32) | int(noise[2 * lane + 1])
            words.append(word)
        marker = cycle in markers
        xid = markers[cycle] if marker else int(noise[-1]) & 0xFFF
        lines.append((int(marker), xid, valid, sof, words))
    return lines


def lock_states(kinds, enable, lock_good, lock_bad, slots, locked=None, good=None, bad=None):
    """Lane lock per slot by the classifier's rule: the LOCK flag of each slot and the slots in which
    a lane lost its lock. kinds[k][lane] holds the failed checks."""
    good_needed = max(lock_good, 1)
    bad_needed = max(lock_bad, 1)
    locked = list(locked or [False] * spec.NUM_LANES)
    good = list(good or [0] * spec.NUM_LANES)
    bad = list(bad or [0] * spec.NUM_LANES)
    flags, losses = [], []
    for k in range(slots):
        unlocked = False
        lost = False
        for lane in range(spec.NUM_LANES):
            if not enable >> lane & 1:
                locked[lane], good[lane], bad[lane] = False, 0, 0
                continue
            failed = bool(kinds[k][lane])
            if locked[lane]:
                bad[lane] = bad[lane] + 1 if failed else 0
                if bad[lane] >= bad_needed:
                    locked[lane], good[lane] = False, 0
                    lost = True
            else:
                good[lane] = 0 if failed else good[lane] + 1
                if good[lane] >= good_needed:
                    locked[lane], bad[lane] = True, 0
            unlocked |= not locked[lane]
        flags.append(unlocked)
        losses.append(lost)
    return flags, losses, (locked, good, bad)
