"""Case generator parts for the playback injector: link states, images and host operations."""

import numpy as np

from . import crc, events, playback, system

LINK_STATES = {"idle": system.FAULT_MISSING, "garbage": system.FAULT_GARBAGE}
SLVERR = 2


def apply_links(case, stream):
    """Idle or garbage links over slot ranges, the quiet tail included."""
    for entry in case.spec.get("links", []):
        first, last = entry["range"]
        lanes = entry.get("lanes", range(16))
        for k in range(first, min(last, len(stream) - 1) + 1):
            for lane in lanes:
                skew, _, words = stream[k].lanes[lane]
                stream[k].lanes[lane] = (skew, LINK_STATES[entry["state"]], words)


def build_image(case, name):
    """Sixteen lanes of 88 words, with the slot IDs and good CRCs that KEEP needs when xid_slot is given."""
    spec = case.spec["images"][name]
    rng = np.random.default_rng(spec.get("seed", 100 + sum(map(ord, name))))
    mix = spec.get("mix", {"background": 0.4, "signal": 0.4, "ties": 0.1, "full": 0.1})
    frames = spec.get("frames", playback.IMAGE_FRAMES)
    kinds = events.event_mix(rng, frames, mix)
    image = [[None] * playback.IMAGE_WORDS for _ in range(16)]
    faults = {}
    for entry in spec.get("faults", []):
        if entry["fault"] not in ("crc", "xid"):
            raise ValueError(f"image {name}: faults are crc or xid")
        faults.setdefault((entry["frame"], entry["lane"]), set()).add(entry["fault"])
    for f in range(frames):
        _, lanes = kinds[f]
        for lane in range(16):
            if "xid_slot" in spec:
                # A wrong ID still gets a good CRC, so only the ID check fails
                xid = case.stream[spec["xid_slot"] + f].true_xid
                fault = faults.get((f, lane), set())
                words = crc.frame_words(lane, xid ^ (0x5 if "xid" in fault else 0), lanes[lane],
                                        crc_error="crc" in fault)
            else:
                # Random control bits, which the injector must replace or ignore
                words = [(int(rng.integers(0, 1 << 16)) << 48) | (lanes[lane][w] & events.MASK48)
                         for w in range(playback.FRAME_WORDS)]
            image[lane][11 * f:11 * f + 11] = words
    return image


def image(case, name):
    if not hasattr(case, "_images"):
        case._images = {}
    if name not in case._images:
        case._images[name] = build_image(case, name)
    return case._images[name]


def load_ops(case, action, setup, expect=None, **timed):
    """PB_ADDR once per lane, then PB_DATA_LO and PB_DATA_HI per word."""
    words = image(case, action["image"])
    lanes = action.get("lanes", range(16))
    frames = action.get("frames", range(case.spec["images"][action["image"]].get("frames", 8)))
    refused = expect == SLVERR
    for lane in lanes:
        first = 11 * frames[0]
        case.add("W", playback.PB_ADDR, (lane << 12) | first, setup=setup,
                 expect=2 if refused else 0, **timed)
        timed = {}
        for f in frames:
            for w in range(11 * f, 11 * f + 11):
                case.add("W", playback.PB_DATA_LO, words[lane][w] & 0xFFFFFFFF, setup=setup,
                         expect=2 if refused else 0)
                case.add("W", playback.PB_DATA_HI, words[lane][w] >> 32, setup=setup,
                         expect=2 if refused else 0)
                if refused:
                    return


def cfg_value(action):
    return (action.get("frames", 1) | (action.get("skew", 0) << 4) | (action.get("keep", 0) << 8)
            | (action.get("count", 0) << 16))


def setup_ops(case):
    for entry in case.spec.get("image_setup", []):
        load_ops(case, entry, True)
    if "pb_cfg" in case.spec:
        case.add("W", playback.PB_CFG, cfg_value(case.spec["pb_cfg"]), setup=True, expect=0)


def action_ops(case, action, timed, expect):
    do = action["do"]
    if do == "pb_load":
        load_ops(case, action, False, expect, **timed)
    elif do == "pb_cfg":
        case.add("W", playback.PB_CFG, cfg_value(action), expect=expect, **timed)
    elif do in ("pb_start", "pb_stop"):
        xid = (case.stream[action.get("xid_of", action.get("slot"))].true_xid + action["ahead"]) % 4096
        bits = int(str(action.get("bits", 1 << 30 if do == "pb_start" else 1 << 31)), 0)
        case.add("W", playback.PB_CTRL, bits | xid, expect=expect, note=do, **timed)
    else:
        raise ValueError(do)


def final_ops(case):
    if "images" in case.spec:
        for address in (playback.PB_CTRL, playback.PB_CFG, playback.PB_ADDR, playback.PB_DATA_LO):
            case.add("R", address)
