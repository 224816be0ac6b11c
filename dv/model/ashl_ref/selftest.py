"""Self-test of the reference model: python3 -m ashl_ref.selftest (from dv/model)."""

import sys

import numpy as np

from . import (batch, cascade, crc, datapath, events, image, models, monitor, playback, regmap,
               secded, system, xform)

results = []


def check(name, condition, detail=""):
    results.append(bool(condition))
    if not condition:
        print(f"FAIL {name} {detail}")


def test_crc():
    check("crc check value", crc.crc16_bytes(b"123456789") == 0x29B1)


def test_secded():
    rng = np.random.default_rng(3)
    for width in (32, 46):
        for _ in range(6):
            data = int(rng.integers(0, 1 << 62)) & ((1 << width) - 1)
            check_bits = secded.encode(data, width)
            check("secded clean", secded.decode(data, check_bits, width) == (data, 0))
            codeword = data | (check_bits << width)
            total = width + 7
            for i in range(total):
                flipped = codeword ^ (1 << i)
                decoded = secded.decode(flipped & ((1 << width) - 1), flipped >> width, width)
                check(f"secded single {width}/{i}", decoded == (data, 1), decoded)
            doubles_ok = True
            for i in range(total):
                for j in range(i + 1, total):
                    flipped = codeword ^ (1 << i) ^ (1 << j)
                    status = secded.decode(flipped & ((1 << width) - 1), flipped >> width, width)[1]
                    doubles_ok &= status == 2
            check(f"secded double {width}", doubles_ok)


def test_pade():
    for func in ("logistic", "exp"):
        for order in range(xform.ORDER_MIN, xform.ORDER_MAX + 1):
            spread = xform.pade_crosscheck(func, order)
            check(f"pade cross-check {func} {order}", spread < 1e-9, spread)
            num, den = xform.pade_coefficients(func, order)
            check(f"pade zeros {func} {order}", all(c == 0 for c in num[order + 1:] + den[order + 1:]))
            check(f"pade range {func} {order}", all(abs(c) < 1 << 19 for c in num + den))
            for centre in range(-4000, 4001, 250):
                for range_code in (4000, 6000, 8191):
                    codes = []
                    for solver in (xform.pade_solve, xform.pade_scipy):
                        try:
                            codes.append(xform.pade_coefficients(func, order, centre, range_code, solver))
                        except OverflowError:
                            codes.append(None)
                    check(f"pade codes {func} {order} {centre} {range_code}", codes[0] == codes[1])


def test_horner_headroom():
    for func, sign in (("logistic", 1), ("exp", -1)):
        num, den = xform.pade_coefficients(func, 4)
        centre = xform.LOG_CENTRE if func == "logistic" else xform.EXP_CENTRE
        clamped = True
        for magnitude in range(0, 8192, 7):
            s_code = xform.sat((sign * magnitude - centre) * 16, 18)
            for coefficients in (num, den):
                p = coefficients[6]
                for k in range(5, -1, -1):
                    p = ((p * s_code + (1 << 16)) >> 17) + coefficients[k]
                    clamped &= abs(p) < 8 << 16
        check(f"horner headroom {func}", clamped)


def test_accuracy():
    error, saturated = xform.logistic_error(4)
    print(f"logistic order 4: max error {error:.3e} = {error * 1024:.3f} x 2**-10 over |x| < 8")
    check("logistic accuracy", error <= 2 ** -10, error)
    check("logistic saturation", saturated)


def test_transform():
    items = xform.make_xform_items(order=4, mode=0, classes=2)
    outputs, scores, flag = xform.transform([0, -1024, 500, 600], items)
    check("logistic at zero", abs(outputs[0] - 32768) <= 32, outputs)
    check("logistic of -1", abs(outputs[1] / 65536 - 1 / (1 + np.e)) < 2 ** -10, outputs)
    check("inactive classes", outputs[2:] == [0, 0] and scores[2:] == [0, 0] and not flag)
    items = xform.make_xform_items(order=5, mode=1, classes=3)
    outputs, _, flag = xform.transform([100, 100, 100, 7], items)
    check("softmax equal", max(outputs[:3]) - min(outputs[:3]) == 0 and abs(outputs[0] - 21845) < 40,
          outputs)
    reference = np.exp(np.array([1.0, 0.0, -2.0]))
    reference /= reference.sum()
    outputs, _, _ = xform.transform([1024, 0, -2048, 0], items)
    check("softmax values", np.max(np.abs(np.array(outputs[:3]) / 65536 - reference)) < 2e-3, outputs)
    bad = dict(items)
    bad[xform.ITEM_EXP_DEN] = (-(1 << 18)) & 0xFFFFF
    for k in range(1, 7):
        bad[xform.ITEM_EXP_DEN + k] = 0
    check("xform flag", xform.transform([0, 0, 0, 0], bad)[2])


def test_datapath():
    slots = [(0, 0, 0, 0, 0)] * 44
    slots[5] = (1, 100, 0, 0, 1)
    slots[2] = (1, 100, 0, 0, 2)
    slots[9] = (1, 300, 0, 0, 3)
    ranked = datapath.top_objects(slots)
    check("sorter ties", [obj[4] for obj in ranked[:3]] == [3, 2, 1] and ranked[3] is None, ranked)

    items = {}
    word_a, word_b = image.featdef_words(source=0, obj_type=0, rank=0, field=0, shift=3,
                                         scale=-5, offset=7, default=-9)
    items[image.FEATDEF] = word_a
    items[image.FEATDEF + 1] = word_b
    word_a, word_b = image.featdef_words(source=0, obj_type=1, rank=0, default=-9)
    items[image.FEATDEF + 2] = word_a
    items[image.FEATDEF + 3] = word_b
    for index in range(2, 64):
        items[image.FEATDEF + 2 * index], items[image.FEATDEF + 2 * index + 1] = \
            image.featdef_words(source=3, offset=index)
    for obj_type in range(4):
        items[image.OBJ_THRESH + obj_type] = 0
    types = [slots] + [[(0, 0, 0, 0, 0)] * 44] * 3
    values = datapath.features(items.__getitem__, types)
    check("feature rounding", values[0] == ((300 * -5 + 4) >> 3) + 7, values[:2])
    check("feature default", values[1] == -9)

    entries = datapath.local_file(image.windows_word(60, 50, 5, 30), list(range(100, 164)))
    check("windows wrap", entries[0] == 160 and entries[4] == 100 and entries[50] == 105
          and entries[63] == 118)


def test_trees():
    def chain(level):
        if level == 6:
            return ("leaf", 7 if level else 0)
        low = ("leaf", 100 + level)
        high = chain(level + 1) if level < 5 else ("leaf", 9)
        if level == 5:
            return ("split", 5, 10, ("leaf", 7), ("leaf", 9))
        return ("split", level, 10, low, high)

    tree = image.Tree(("split", 0, 0, ("leaf", 5), chain(1)), 2)
    items = {}
    image.encode_tree(items, 3, 4, tree)
    view = datapath.BankView(image.stored(items))
    use = datapath.Use(view)
    cases = [([1, 20, 20, 20, 20, 20], 9), ([1, 20, 20, 20, 20, 0], 7), ([-1] + [20] * 5, 5),
             ([0, 20, 9, 20, 20, 20], 102)]
    for values, expected in cases:
        entries = values + [0] * 58
        check(f"tree {values}", datapath.tree_value(use, 3, 4, entries) == (2, expected),
              datapath.tree_value(use, 3, 4, entries))


def test_batch():
    rng = np.random.default_rng(5)
    sample = events.event_mix(rng, 60, {"background": 0.4, "signal": 0.3, "ties": 0.1, "empty": 0.1,
                                        "full": 0.1})
    spec = {"kind": "random", "featdefs": "random", "windows": ["narrow", "full", "overflow", "overlap"],
            "depth": 6, "leaf_prob": 0.1, "classes": 3, "mode": 1, "order": 5}
    items, _ = models.build_model(spec, 9, sample)
    inject = {}
    pairs = sorted(a for a in items if image.item_width(a) == 46)
    for index, address in enumerate(pairs[::97]):
        deep = (address - image.ENGINE_BASE) % image.ENGINE_STRIDE >= image.LEVEL[4]
        inject[address] = (3, 0) if deep and index % 2 == 0 else (1 << (index % 40), 0)
    view = datapath.BankView(image.stored(items, inject))
    words = np.array([lanes for _, lanes in sample], dtype=np.int64)
    for enable in (0xFFFF, 0x7DBE):
        many = batch.evaluate_many(batch.Decoded.from_stored(view.stored), words, enable)
        same = all(datapath.evaluate(view, lanes, enable) == result
                   for (_, lanes), result in zip(sample, many))
        check(f"batch matches scalar {enable:#06x}", same)


def test_dbe_words():
    rng = np.random.default_rng(11)
    sample = events.event_mix(rng, 40, {"background": 0.5, "signal": 0.5})
    items, _ = models.build_model({"kind": "random", "depth": 3, "classes": 2}, 13, sample)
    split = ("split", 0, 0, ("leaf", 5), ("split", 1, 10, ("leaf", 20), ("leaf", 30)))
    image.encode_tree(items, 1, 2, image.Tree(split, 1))
    image.encode_tree(items, 2, 0, image.Tree(split, 1))
    image.encode_tree(items, 3, 1, image.Tree(("leaf", 40), 0))
    cleared = image.engine_base(1) + image.LEVEL[1] + 2
    set_flag = image.engine_base(2) + image.LEVEL[1] + 0
    root = image.engine_base(3) + image.ROOT + 1
    for address in (image.engine_base(1) + image.LEVEL[2] + 4, image.engine_base(3) + image.LEVEL[1] + 1):
        items[address] = image.node_word(True, 0, -7) | (image.node_word(True, 0, 9) << 23)
    # The leaf flag of element 0 cleared with a feature bit, element 1 made a leaf of value 11,
    # a root leaf made a split on feature 0 at 41, and single-bit errors in the pairs below
    inject = {cleared: (1 << 22 | 1 << 16, 0), set_flag: (1 << 45 | 1 << 23, 0), root: (1 << 22 | 1, 0),
              image.engine_base(2) + image.LEVEL[2] + 1: (1 << 3, 0),
              image.engine_base(3) + image.LEVEL[1] + 1: (1 << 40, 0)}
    view = datapath.BankView(image.stored(items, inject))
    cases = [(1, 2, [-1, 6], 9, 2), (1, 2, [-1, 4], -7, 2), (2, 0, [1, 30], 11, 2), (2, 0, [-1, 0], 5, 2),
             (3, 1, [50, 0], 9, 3), (3, 1, [41, 0], 9, 3), (3, 1, [40, 0], -7, 3)]
    for engine, slot, values, expected, status in cases:
        use = datapath.Use(view)
        found = datapath.tree_value(use, engine, slot, values + [0] * 62)
        check(f"dbe tree {engine}.{slot} {values}", found[1] == expected and use.status == status,
              (found, use.status))
    words = np.array([lanes for _, lanes in sample], dtype=np.int64)
    many = batch.evaluate_many(batch.Decoded.from_stored(view.stored), words, 0xFFFF)
    check("dbe batch matches scalar", all(datapath.evaluate(view, lanes, 0xFFFF) == result
                                          for (_, lanes), result in zip(sample, many)))
    check("dbe flags every crossing", all(result["dbe"] for result in many))


def test_lanes():
    def record(faults):
        lanes = [(0, faults.get(n, 0), [0] * 11) for n in range(16)]
        return system.SlotRecord(0, 0, 0, 0, lanes, "empty")

    stream = [record({}), record({}), record({3: system.FAULT_EARLY}), record({4: system.FAULT_LATE}),
              record({5: system.FAULT_LENGTH}), record({}), record({})]
    kinds, _ = system.lane_results(stream, 8)
    check("early frame", kinds[1][3] == {system.KIND_LENGTH} and kinds[2][3] == {system.KIND_TIMING})
    check("late frame", kinds[3][4] == {system.KIND_TIMING} and kinds[4][4] == set())
    check("length", kinds[4][5] == {system.KIND_LENGTH} and kinds[5][5] == set())

    # Two frames in one window, A from M + R - 6 and B from M + R - 3 without its word 1
    words_a = [0xA00 + j for j in range(11)]
    words_b = [0xB00 + j for j in range(11)]
    stream = [record({}) for _ in range(4)]
    stream[1].lanes[2] = (6, 0, words_a)
    stream[1].extra = [system.ExtraFrame(2, -3, [system.KIND_CRC], 0x7FD, words_b)]
    kinds, data = system.lane_results(stream, 8)
    check("recut words", data[1][2] == [0xB00, 0xA01] + words_b[2:], data[1][2])
    check("recut checks", kinds[1][2] == {system.KIND_LENGTH}, kinds[1][2])

    # A cut frame with another ID, then a third frame that ends the window cleanly
    stream[1].extra = [system.ExtraFrame(2, -4, [system.KIND_XID], 0x7FF, words_b),
                       system.ExtraFrame(2, -1, [], 0x7FF, [0xC00 + j for j in range(11)])]
    kinds, data = system.lane_results(stream, 8)
    check("third frame", data[1][2] == [0xC00 + j for j in range(11)], data[1][2])
    check("xid on a cut frame", kinds[1][2] == {system.KIND_LENGTH, system.KIND_XID}, kinds[1][2])

    # A late frame cuts the last in-window frame, which keeps its words 0 to 8, and
    # counts as a timing error of the same crossing
    stream[1].extra = [system.ExtraFrame(2, 1, [system.KIND_CRC], 0x7FF, words_b)]
    stream[1].lanes[2] = (8, 0, words_a)
    kinds, data = system.lane_results(stream, 8)
    check("late cut", data[1][2] == words_a[:9] + [0, 0]
          and kinds[1][2] == {system.KIND_LENGTH, system.KIND_TIMING}
          and kinds[2][2] == set(), (data[1][2], kinds[1][2], kinds[2][2]))


def test_cascade():
    cascade.selftest(check)


class StubBlock:
    """Just enough of the block for the injector's register and view checks."""

    def __init__(self, stream):
        self.stream = stream
        self.rx = 8
        self.now = 100
        self.refused = 0
        self.refreshed = 0
        self.locked = True
        self.soft_reset = 0
        self.irq = 0
        self.events = []

    def refuse(self):
        self.refused += 1
        return system.SLVERR

    def refresh_lanes(self):
        self.refreshed += 1

    def push(self, time, kind, payload):
        self.events.append((time, kind, payload))


def test_playback():
    rng = np.random.default_rng(12)
    skews = [0, 8, 3]

    def record(k):
        lanes = [(skews[n % 3], 0, [int(v) for v in rng.integers(0, 1 << 47, size=11)])
                 for n in range(16)]
        return system.SlotRecord((0x7FE + k) % 4096, 0, (0x7FE + k) % 4096, 0, lanes, "background")

    stream = [record(k) for k in range(12)]
    block = StubBlock(stream)
    injector = playback.Playback(block)

    # Image writes
    injector.write(playback.PB_ADDR, (5 << 12) | 86)
    for value in (1, 2, 3):
        injector.write(playback.PB_DATA_LO, value)
        injector.write(playback.PB_DATA_HI, value << 8)
    check("pb image wrap", injector.image[5][86] == 0x100_00000001
          and injector.image[5][0] == 0x300_00000003
          and injector.read(playback.PB_ADDR)[0] == (5 << 12) | 1)
    injector.write(playback.PB_ADDR, 88)
    check("pb word 88 refused", injector.write(playback.PB_DATA_HI, 0) == system.SLVERR
          and injector.read(playback.PB_ADDR)[0] == 88 and block.refused == 1)

    # Frames 0 to 3, frame 2 lane 4 with a bad CRC and frame 3 lane 6 with a wrong ID
    for lane in range(16):
        for f in range(4):
            objects = [int(v) for v in rng.integers(0, 1 << 47, size=11)]
            xid = stream[4 + f].true_xid ^ (0x10 if (lane, f) == (6, 3) else 0)
            words = crc.frame_words(lane, xid, objects, crc_error=(lane, f) == (4, 2))
            injector.image[lane][11 * f:11 * f + 11] = words

    def play(cfg):
        span = playback.Span(4, cfg, [list(lane) for lane in injector.image], 8)
        injector.spans = [span]
        return system.lane_results(stream, 8, injector.view)

    kinds, data = play(3 | (3 << 4) | (4 << 16))
    length, timing = {system.KIND_LENGTH}, {system.KIND_TIMING}
    check("pb equal skew", all(not kinds[k][2] for k in range(12)), [kinds[k][2] for k in range(12)])
    check("pb late lane cut at entry",
          kinds[3][0] == length and all(not kinds[k][0] for k in range(12) if k != 3),
          [kinds[k][0] for k in range(12)])
    check("pb early lane cut at entry, missing at exit",
          kinds[4][1] == length and kinds[8][1] == timing
          and all(not kinds[k][1] for k in range(12) if k not in (4, 8)), [kinds[k][1] for k in range(12)])
    check("pb rewrites ID and CRC", not kinds[6][4] and not kinds[7][6])
    played = [[w & events.MASK48 for w in injector.image[9][11 * (k % 3):11 * (k % 3) + 11]]
              for k in range(4)]
    check("pb frame k mod F", all(data[4 + k][9] == played[k] for k in range(4)))
    kinds, _ = play(4 | (3 << 4) | (1 << 8) | (4 << 16))
    check("pb keep", kinds[6][4] == {system.KIND_CRC} and kinds[7][6] == {system.KIND_XID}
          and not kinds[5][4] and not kinds[6][6], (kinds[6][4], kinds[7][6]))
    kinds, _ = play(4 | (3 << 4) | (1 << 8) | (8 << 16))
    check("pb keep, IDs of another slot", all(system.KIND_XID in kinds[k][2] for k in range(8, 12)))

    # Arm and stop from slot 1 phase 3, then from slot 6 phase 4
    injector.spans = []
    block.now = 14

    def control(bits, ahead):
        xid = stream[block.now // 11].true_xid + ahead
        return injector.write(playback.PB_CTRL, bits | (xid % 4096))

    start, stop = 1 << 30, 1 << 31
    outcomes = [control(start, 3), control(start, 2048), control(stop, 6), control(start | stop, 6),
                control(start, 2047)]
    check("pb start refusals", outcomes == [2, 2, 2, 2, 0], outcomes)
    injector.current = None
    injector.spans = []
    injector.cfg = 4 | (3 << 4)
    outcomes = [control(start, 4), control(start, 6), control(stop, 6), injector.read(playback.PB_CTRL)[0],
                injector.write(playback.PB_CFG, 0)]
    check("pb armed refusals", outcomes == [0, 2, 2, 1, 2], outcomes)
    span = injector.current
    check("pb span", span.first_slot == 5 and span.first == 60 and span.end is None)
    block.now = 6 * 11 + 4
    outcomes = [injector.read(playback.PB_CTRL)[0], control(stop, 3), control(stop, 5), control(stop, 7)]
    check("pb stop", outcomes == [2, 2, 0, 2] and span.last_slot == 10 and span.end == 125
          and block.events[-1][0] == 125, (outcomes, span.last_slot, span.end))
    injector.on_event((span, span.end))
    block.now = span.end + 3
    check("pb done", block.irq == 1 << playback.IRQ_PB_DONE
          and injector.read(playback.PB_CTRL)[0] == 0 and injector.write(playback.PB_CFG, 1) == 0)


class MonitorHost:
    """Just enough of a block for the monitor: a clock, interrupts and refusals."""

    def __init__(self):
        self.now = 0
        self.irq = 0
        self.refused = 0

    def refuse(self):
        self.refused += 1
        return system.SLVERR


class Released:
    def __init__(self, xid, flags=0, candidates=0, trig=0):
        self.slot = xid
        self.xid = xid
        self.flags = flags
        self.candidates = candidates
        accept = int(trig != 0) if not flags else 1
        word = (xid << 20) | (flags << 12) | (accept << 8) | trig
        mon0 = xid | (flags << 16) | ((0x5000 + xid) << 32)
        mon1 = 0 if flags else (xid << 48) | 0x0001_0002_0003_0004
        mon2 = 0 if flags else 0x7FFF_0000_1234_0000 | xid
        self.word = (word, mon0, mon1, mon2)
        self.spy_features = [(xid * 64 + f) - 2048 for f in range(64)]
        self.discarded = False


def test_monitor():
    host = MonitorHost()
    unit = monitor.Monitor(host)

    def release(crossing):
        host.now += 11
        unit.release(crossing)

    def write(addr, data):
        host.now += 5
        return unit.write(addr, data)

    def read(addr):
        host.now += 5
        return unit.read(addr)

    # Three intervals of 4, the second with a flagged crossing
    write(monitor.RATE_INTERVAL, 4)
    pattern = [Released(1, candidates=0b11, trig=0b01), Released(2, candidates=0b10),
               Released(3), Released(4, candidates=0b100, trig=0b100)]
    for crossing in pattern:
        release(crossing)
    check("rate snapshot", [read(monitor.RATE_PRE + 8 * b)[0] for b in range(3)] == [1, 2, 1]
          and [read(monitor.RATE_POST + 8 * b)[0] for b in range(3)] == [1, 0, 1]
          and read(monitor.RATE_PRE_ACCEPT)[0] == 3 and read(monitor.RATE_POST_ACCEPT)[0] == 2
          and read(monitor.RATE_STATUS)[0] == 1 and host.irq == 1 << monitor.IRQ_RATE_DONE)
    release(Released(5, flags=1, trig=0xA5))
    for crossing in pattern[:3]:
        release(crossing)
    check("rate flagged", read(monitor.RATE_FLAGGED)[0] == 1 and read(monitor.RATE_PRE)[0] == 1
          and read(monitor.RATE_POST_ACCEPT)[0] == 1 and read(monitor.RATE_STATUS)[0] == 2)
    release(pattern[0])
    write(monitor.RATE_INTERVAL, 2)
    release(pattern[1])
    check("rate restart", read(monitor.RATE_STATUS)[0] == 2)
    release(pattern[2])
    check("rate new interval", read(monitor.RATE_STATUS)[0] == 3 and read(monitor.RATE_PRE_ACCEPT)[0] == 1)

    # Trigger on bit 2 with two crossings after it
    check("spy refused idle", read(monitor.SPY_DATA)[1] == system.SLVERR and host.refused == 1)
    check("spy two commands", write(monitor.SPY_CTRL, monitor.ARM | monitor.STOP) == system.SLVERR
          and write(monitor.SPY_ADDR, 38) == system.SLVERR and read(monitor.SPY_ADDR)[0] == 0
          and read(monitor.SPY_STATUS)[0] == 0)
    host.refused = 1
    write(monitor.SPY_POST, 2)
    write(monitor.SPY_TRIG, 0x04)
    write(monitor.SPY_CTRL, monitor.ARM)
    check("spy trig refused armed", write(monitor.SPY_TRIG, 0) == system.SLVERR
          and read(monitor.SPY_TRIG)[0] == 0x04)
    for xid in range(10, 30):
        release(Released(xid))
    release(Released(30, candidates=4, trig=4))
    check("spy triggered", read(monitor.SPY_CTRL)[0] == monitor.TRIGGERED)
    release(Released(31, flags=4))
    release(Released(32))
    check("spy frozen", read(monitor.SPY_CTRL)[0] == monitor.FROZEN
          and read(monitor.SPY_STATUS)[0] == 32 | (16 << 16)
          and host.irq >> monitor.IRQ_SPY_FROZEN & 1)
    release(Released(33))
    write(monitor.SPY_ADDR, (13 << 8) | 30)
    words = [read(monitor.SPY_DATA)[0] for _ in range(8)]
    features = Released(30).spy_features
    check("spy record words", words[:2] == [
        (features[60] & 0xFFFF) | (features[61] & 0xFFFF) << 16,
        (features[62] & 0xFFFF) | (features[63] & 0xFFFF) << 16]
        and words[2:7] == [0x00030004, 0x001F0002, 0x12340000 | 30, 0x7FFF0000, Released(30, trig=4).word[0]]
        and words[7] == 0x8000_0000 | (0x5000 + 30), [hex(w) for w in words])
    check("spy address", read(monitor.SPY_ADDR)[0] == 14 << 8)
    write(monitor.SPY_ADDR, (14 << 8) | 32)
    flagged = [read(monitor.SPY_DATA)[0] for _ in range(5)]
    check("spy flagged", flagged[:4] == [0, 0, 0, 0] and flagged[4] >> 12 & 0xFF == 4, flagged)
    write(monitor.SPY_ADDR, (15 << 8) | 37)
    check("spy wrap", read(monitor.SPY_DATA)[0] == 0x8000_0000 | (0x5000 + 32)
          and read(monitor.SPY_ADDR)[0] == 0)

    # Short capture across a soft reset
    write(monitor.SPY_POST, 0)
    write(monitor.SPY_TRIG, 1 << 8)
    write(monitor.SPY_CTRL, monitor.ARM)
    release(Released(40))
    release(Released(41, flags=1))
    unit.soft_reset()
    write(monitor.SPY_ADDR, (13 << 8) | 37)
    tail = [read(monitor.SPY_DATA) for _ in range(3)]
    check("spy short capture", read(monitor.SPY_CTRL)[0] == monitor.FROZEN
          and tail[0] == (0, 0) and tail[1][0] == 512 | 513 << 16 and unit.last_mask == monitor.FULL
          and read(monitor.SPY_STATUS)[0] == 41 | (2 << 16))
    write(monitor.SPY_CTRL, monitor.ARM)
    release(Released(42))
    unit.soft_reset()
    refused = host.refused
    check("spy soft reset armed", read(monitor.SPY_CTRL)[0] == monitor.IDLE
          and read(monitor.SPY_DATA)[1] == system.SLVERR and host.refused == refused + 1
          and read(monitor.SPY_ADDR)[0] == (14 << 8) | 2)

    # Force: a crossing released as the write is performed is not the trigger
    write(monitor.SPY_CTRL, monitor.ARM)
    host.now += 11
    unit.release(Released(50))
    host.now += 6
    unit.write(monitor.SPY_CTRL, monitor.FORCE)
    unit.release(Released(51))
    check("spy force waits", unit.state == monitor.ARMED)
    host.now += 11
    unit.release(Released(52))
    check("spy force", unit.state == monitor.FROZEN and unit.records[-1][0].xid == 52)

    # Receiver words: a length gap shifts the later words, an early frame cuts the one before
    def record(k, faults, skew):
        lanes = [(skew, faults.get(n, 0), [(1 << 47) | (100 * k + w) for w in range(11)])
                 for n in range(16)]
        return system.SlotRecord(k, 0, k, 0, lanes, "background")

    stream = [record(0, {}, 5), record(1, {2: system.FAULT_LENGTH}, 5), record(2, {}, 5),
              record(3, {7: system.FAULT_EARLY}, 5), record(4, {}, 5)]
    block = system.Block(stream, 8, 80)
    words = block.lane_words
    field = [(1 << 47) | (100 + w) for w in range(11)]
    check("received length gap", words[1][2].tolist() == field[:6] + [0] + field[6:10])
    check("received cut", words[2][7].tolist()[:7] == [(1 << 47) | (200 + w) for w in range(7)]
          and words[2][7].tolist()[7:] == [0] * 4 and not words[3][7].any()
          and words[2][6].tolist() == [(1 << 47) | (200 + w) for w in range(11)])


def test_release():
    """The slot that locks after a clearing write, and the refusal of an untimed one that could
    fall on either side of the lock bound."""

    class Sequencer(system.Block):
        def start_crossing(self, k, record):
            self.started.append(k)

    def timed(op, addr, data, cycle):
        return system.Op(op, addr, data, slot=cycle // 11, phase=cycle % 11)

    def run(reset_at, release_at=None):
        quiet = [(5, 0, [0] * 11)] * 16
        block = Sequencer([system.SlotRecord(k, 0, k, 0, quiet, "background") for k in range(12)], 8, 80)
        block.started = []
        release = system.Op("W", system.CTRL, 0)
        if release_at is not None:
            release = timed("W", system.CTRL, 0, release_at)
        ops = [system.Op("SETUP_END"), timed("W", system.CTRL, 0, 0),
               timed("W", system.CTRL, 1, reset_at), release, system.Op("END")]
        try:
            block.run(ops)
        except system.ModelError as error:
            return error
        return min(k for k in block.started if 11 * k > reset_at)

    # A soft reset accepted in 33 + p lets the untimed release be accepted in 36 + p to 42 + p,
    # and the marker of slot 4 in 44 locks for a release accepted by 42
    outcomes = [run(33 + phase) for phase in range(10)]
    check("untimed release before the lock bound", outcomes[0] == 4, outcomes[0])
    check("untimed release after the lock bound", outcomes[7:] == [5, 5, 5], outcomes[7:])
    check("untimed release across the lock bound refused",
          all(isinstance(error, system.ModelError) and error.line == 4 for error in outcomes[1:7]),
          outcomes[1:7])
    check("timed release in M - 2 and M - 1", [run(22, 42), run(22, 43)] == [4, 5])


def test_header():
    base, (lane_stride, kind_stride) = regmap.base_stride("LANE_ERR")
    check("header lane counters", all(base + lane * lane_stride + kind * kind_stride == address
                                      for address, (lane, kind) in system.LANE_ERR_AT.items()))
    check("header menu stride", regmap.base_stride("TRIG_CTRL") == (system.TRIG, (16,)))
    plain = [regmap.DEFINES[name] for name in regmap.REGISTER_NAMES if not callable(regmap.DEFINES[name])]
    addresses = set(system.LANE_ERR_AT) | set(system.TRIG_AT) | set(plain)
    check("header registers distinct and aligned", all(address % 4 == 0 for address in addresses)
          and len(addresses) == len(system.LANE_ERR_AT) + len(system.TRIG_AT) + len(plain))
    widths = {address: image.item_width(address) for address in range(0x10000)}
    check("header pair items", all((width == 46) == bool(regmap.ITEM_IS_PAIR(address))
                                   for address, width in widths.items() if width is not None))
    check("header pair address",
          regmap.ITEM_PAIR(2, 3, 4, 1) == image.engine_base(2) + image.LEVEL[3] + 4 * 4 + 1)

    check("identification values", system.CONFIG_VALUE == regmap.CONFIG_STANDALONE
          and system.CONFIG_VALUE | cascade.VARIANT == regmap.CONFIG_CASCADE
          and system.VERSION_VALUE == regmap.VERSION_VALUE,
          [hex(system.CONFIG_VALUE), hex(system.VERSION_VALUE)])

    # Unreadable header lines
    for bad in ("#define ASHL_BDT_X 0x10u ^ 1u", "#define ASHL_BDT_X(n) (4u * (uint32_t)(m))",
                "#define OTHER_X 1u", "#undef ASHL_BDT_ID", "#define ASHL_BDT_X",
                "#define ASHL_BDT_X sizeof(int)", "ASHL_BDT_X = 1",
                "#define ASHL_BDT_X(a) ((uint32_t)(a) & 0x7u == 1u)", "#define ASHL_BDT_X ((1u)"):
        try:
            regmap.parse(f"/* Register byte offsets */\n{bad}\n")
            check(f"header refuses '{bad}'", False)
        except regmap.HeaderError:
            check(f"header refuses '{bad}'", True)
    known, sections = regmap.parse("/* Register byte offsets */\n"
                                   "#define ASHL_BDT_A(b) (0x10u + 8u * (uint32_t)(b))\n"
                                   "#define ASHL_BDT_B \\\n  (ASHL_BDT_A(2) | (1u << 4))\n")
    check("header continuation", known["B"] == 0x30 and sections["Register byte offsets"] == ["A", "B"])


def main():
    test_header()
    for test in (test_crc, test_secded, test_pade, test_horner_headroom, test_accuracy,
                 test_transform, test_datapath, test_trees, test_batch, test_dbe_words, test_lanes,
                 test_monitor, test_cascade, test_release):
        test()
    test_playback()
    passed = sum(results)
    failed = len(results) - passed
    print(f"model: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
