"""Case actions for the rate counters and the spy buffer."""

from ashl_ref import monitor, regmap

ACTIONS = ("rate_read", "spy_dump", "spy_trig")


def add(case, action, timed, expect):
    do = action["do"]
    if do == "rate_read":
        # Status before and after, so a set that straddles an interval end shows up
        case.add("R", monitor.RATE_STATUS, note="rate status before", **timed)
        for address in monitor.SNAPSHOTS:
            case.add("R", address)
        case.add("R", monitor.RATE_INTERVAL)
        case.add("R", monitor.RATE_STATUS, note="rate status after")
    elif do == "spy_dump":
        first, last = action.get("records", [0, 15])
        word = action.get("word", 0)
        case.add("W", monitor.SPY_ADDR, regmap.SPY_ADDR_VALUE(first, word), expect=0, **timed)
        record = first
        for _ in range((last - first + 1) * monitor.WORDS - word):
            case.add("R", monitor.SPY_DATA, note=f"spy record {record} word {word}")
            word += 1
            if word == monitor.WORDS:
                word, record = 0, (record + 1) % monitor.RECORDS
        case.add("R", monitor.SPY_ADDR)
        case.add("R", monitor.SPY_STATUS)
    elif do == "spy_trig":
        value = action.get("mask", 0) | (action.get("error", 0) << 8)
        if "match_slot" in action:
            xid = case.stream[action["match_slot"]].true_xid
            value |= (1 << 9) | (xid << 16)
        case.add("W", monitor.SPY_TRIG, value, expect=expect, **timed)
    else:
        raise ValueError(do)
