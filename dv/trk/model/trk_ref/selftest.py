"""Self-test of the track trigger model: python3 -m trk_ref.selftest (from dv/trk/model)."""

import sys
import time

import numpy as np

from . import bank, block, core, datapath, default_frame, irq, meet, physics, spec, synthetic, timed
from .classifier import crc, secded

results = []


def check(name, condition, detail=""):
    results.append(bool(condition))
    if not condition:
        print(f"FAIL {name} {detail}")


def test_crc():
    check("crc check value", crc.crc16_bytes(b"123456789") == 0x29B1)
    slots = [0] * 11
    words = core.frame_words(1, 0x123, 0x10, 3, 0xBEEF, 1, slots)
    value = crc.INIT
    for word in words[:10] + [words[10] & core.MASK48]:
        value = crc.crc16_bits(word, 64, value)
    check("frame crc", words[10] >> 48 == value)
    check("frame control", [w >> 48 for w in words[:4]] == [0x1123, 0x1103, 0x1EEF, 0x180B])


def test_secded():
    rng = np.random.default_rng(3)
    for width, check_bits in ((32, 7), (57, 7), (192, 9)):
        check(f"secded width {width}", secded.check_width(width) == check_bits)
        for _ in range(3):
            data = int.from_bytes(rng.bytes(24), "little") & ((1 << width) - 1)
            check_word = secded.encode(data, width)
            check(f"secded clean {width}", secded.decode(data, check_word, width) == (data, 0))
            codeword = data | (check_word << width)
            total = width + check_bits
            singles = all(secded.decode((codeword ^ 1 << i) & ((1 << width) - 1), (codeword ^ 1 << i) >> width,
                                        width) == (data, 1) for i in range(total))
            check(f"secded single {width}", singles)
            doubles = True
            for i in range(total):
                for j in range(i + 1, total):
                    flipped = codeword ^ (1 << i) ^ (1 << j)
                    doubles &= secded.decode(flipped & ((1 << width) - 1), flipped >> width, width)[1] == 2
            check(f"secded double {width}", doubles)


def test_superstrip_example():
    ss_phi = (8 << 16) | 1000
    ss_z = (8 << 12) | (-512 & 0xFFF)
    check("superstrip example", core.superstrip(5000, 100, ss_phi, ss_z) == 62)
    check("superstrip below", core.superstrip(999, 100, ss_phi, ss_z) is None)
    check("superstrip z bin 4", core.superstrip(5000, -512 + 1024, ss_phi, ss_z) is None)
    check("superstrip phi bin 64", core.superstrip(1000 + (64 << 8), 0, ss_phi, ss_z) is None)
    check("superstrip phi bin 63", core.superstrip(1000 + (64 << 8) - 1, -512, ss_phi, ss_z) == 252)
    # phi minus an offset above it is a negative 17-bit difference
    check("superstrip wide phi", core.superstrip(0, 0, (0 << 16) | 65535, ss_z) is None)


def stub_lists(entries):
    lists = [[] for _ in range(6)]
    for layer, strip in entries:
        lists[layer].append((strip, 100 * len(lists[layer]), 0))
    return lists


def test_combination_example():
    road = core.Road(0, (10, 20, 30, 40, 50, 60), (0,) * 6, 0, 0x3F)
    entries = [(0, 10), (0, 10), (1, 20), (2, 30), (2, 30), (3, 40), (4, 50), (5, 60), (5, 60)]
    slots, causes = core.combine([road], stub_lists(entries))
    chosen = [tuple(s.stubs[l] for l in (0, 2, 5)) for s in slots]
    check("combination example", chosen == [(0, 0, 0), (1, 0, 0), (0, 1, 0), (1, 1, 0)], chosen)
    check("combination causes", causes == {spec.CAUSE_COMBS}, causes)
    check("combination variant", all(s.variant == 0 for s in slots))

    # Don't-care pair, a third candidate and an empty layer
    road = core.Road(0, (8, 20, 30, 40, 50, 60), (1, 0, 0, 0, 0, 0), 0, 0x1F)
    entries = [(0, 12), (0, 8), (1, 20), (2, 30), (3, 40), (3, 40), (3, 40), (4, 50)]
    slots, causes = core.combine([road], stub_lists(entries))
    check("don't-care candidates", [s.stubs for s in slots] == [(0, 0, 0, 0, 0, None), (1, 0, 0, 0, 0, None),
                                                                (0, 0, 0, 1, 0, None), (1, 0, 0, 1, 0, None)])
    check("three candidates", causes == {spec.CAUSE_STUBS}, causes)
    check("variant of an empty layer", slots[0].variant == 6)

    # Fit slots: six roads of four combinations fill 22 slots and drop two
    roads = [core.Road(r, (r, 20, 30, 40, 50, 60), (0,) * 6, 0, 0x3F) for r in range(6)]
    entries = [(0, r) for r in range(6) for _ in range(2)] + [(1, 20), (1, 20), (2, 30), (3, 40), (4, 50), (5, 60)]
    slots, causes = core.combine(roads, stub_lists(entries))
    check("fit slots", len(slots) == 22 and causes == {spec.CAUSE_FITS}, (len(slots), causes))
    check("last slot", (slots[-1].road, slots[-1].comb) == (5, 1))


def test_match():
    hits = np.zeros((6, 256), dtype=bool)
    for l in range(6):
        hits[l, 40 + l] = True
    words = [core.pattern_word([40 + l for l in range(6)], set_index=2),
             core.pattern_word([40, 41, 42, 43, 44, 99], set_index=1),
             core.pattern_word([44, 41 ^ 4, 42, 43, 99, 45], (1, 1, 0, 0, 0, 0), 3),
             core.pattern_word([40, 41, 42, 43, 44, 45])]
    roads, matches = core.match(hits, words, 4, 5)
    check("match five of six", [(r.index, r.mask, r.set) for r in roads] == [(0, 0x3F, 2), (1, 0x1F, 1), (2, 0x2F, 3),
                                                                             (3, 0x3F, 0)], roads)
    roads, matches = core.match(hits, words, 4, 7)
    check("match min 6", [r.index for r in roads] == [0, 3])
    roads, matches = core.match(hits, words, 3, 0)
    check("pattern count", matches == 3)
    roads, matches = core.match(hits, words, 4, 5, usable=[True, False, True, True])
    check("uncorrectable pattern", [r.index for r in roads] == [0, 2, 3])
    check("pattern count cap", core.pattern_count_value(0x7FF) == 1408 and core.pattern_count_value(1408) == 1408)
    many = [words[0]] * 20
    roads, matches = core.match(hits, many, 20, 5)
    check("road limit", len(roads) == 16 and matches == 20)


def test_stub_former():
    ss_phi = [(12 << 16)] * 6
    ss_z = [(10 << 12) | (-2048 & 0xFFF)] * 6
    words = [core.stub_word(0, 100 + i, 0) for i in range(33)]
    words += [core.stub_word(6, 0, 0), core.stub_word(7, 0, 0), core.stub_word(1, 5, 0, valid=False)]
    lists = core.superstrips(words, ss_phi, ss_z)
    check("list of 32", len(lists.lists[0]) == 32 and lists.drop_list == 1 and lists.drop_layer == 2)
    check("valid stubs", lists.valid == 35 and lists.dropped == 3)
    check("hit map", lists.hits[0, 2] and lists.hits.sum() == 1)


def test_select():
    def entry(road, comb, chi2, curv, stubs, set_index=0, usable=True):
        slot = core.Slot(road, comb, stubs, 0, set_index)
        result = core.Fit(curv, 0, 0, 0, [0] * 8, chi2, usable, False, None)
        return slot, result, core.Road(road, (0,) * 6, (0,) * 6, set_index, 0x3F)
    cuts = [100] * 8
    # Best combination per road, ties to the lower combination
    fits = [entry(0, 0, 50, 10, (0, 0, 0, 0, 0, 0)), entry(0, 1, 40, 11, (1, 0, 0, 0, 0, 0)),
            entry(0, 2, 40, 12, (0, 1, 0, 0, 0, 0)), entry(1, 0, 101, 5, (2, 2, 2, 2, 2, 2)),
            entry(2, 0, 7, -3, (3, 3, 3, 3, 3, 3), usable=False)]
    tracks, _ = core.select(fits, cuts, 0)
    check("best combination", [(t.road, t.comb) for t in tracks] == [(0, 1)], tracks)
    # Empty layers are not shared stubs
    a = entry(0, 0, 10, 1, (0, 1, 2, 3, 4, None))
    b = entry(1, 0, 5, 2, (0, 1, 2, 9, 9, None))
    tracks, _ = core.select([a, b], cuts, 4)
    check("empty layer not shared", len(tracks) == 2)
    tracks, _ = core.select([a, b], cuts, 3)
    check("shared stubs removed", [t.road for t in tracks] == [1])
    # B removes A whether or not B is removed
    fits = [entry(0, 0, 30, 1, (0, 0, 0, 0, 7, 7)), entry(1, 0, 20, 2, (0, 0, 0, 0, 1, 1)),
            entry(2, 0, 10, 3, (5, 5, 0, 0, 1, 1))]
    tracks, _ = core.select(fits, cuts, 4)
    check("chain", [t.road for t in tracks] == [2], tracks)
    # Ranking by |curv| with -32768 last, and the track limit
    fits = [entry(r, 0, 1, c, (r,) * 6) for r, c in enumerate([-32768, 32767, 5, -5] + list(range(10, 18)))]
    tracks, truncated = core.select(fits, cuts, 0)
    check("ranking", [t.road for t in tracks][:4] == [2, 3, 4, 5] and truncated and len(tracks) == 11)
    check("curv -32768 last", 0 not in [t.road for t in tracks] and tracks[-1].road == 1)
    check("dup min off", core.dup_min_value(7) is None and core.dup_min_value(1) is None
          and core.dup_min_value(6) == 6)


def test_fit_chain():
    """Integer chain against float64 on random and extreme constants and coordinates."""
    rng = np.random.default_rng(11)
    mismatches = 0
    total = 0
    for trial in range(4000):
        if trial % 4 == 0:
            columns = [[int(v) for v in rng.choice([-32768, 32767, -1, 1, 0], size=12)] for _ in range(7)]
        else:
            columns = [[int(v) for v in rng.integers(-32768, 32768, size=12)] for _ in range(7)]
        phi = [int(v) for v in rng.choice([0, 65535, int(rng.integers(0, 65536))], size=6)]
        z = [int(v) for v in rng.choice([-2048, 2047, int(rng.integers(-2048, 2048))], size=6)]
        result = core.fit(phi, z, columns)
        parameters, residuals, chi2 = core.fit_float(phi, z, columns)
        total += 1
        if (parameters != [result.curv, result.phi0, result.cot, result.z0] or residuals != result.residuals
                or chi2 != result.chi2):
            mismatches += 1
    check("integer chain against float64", mismatches == 0, f"{mismatches} of {total}")
    # Halves round up, also below zero
    columns = synthetic.variant_columns(0)
    phi = [1000, 1000, 1005, 1000, 1000, 1000]
    check("half up", core.fit(phi, [0, 0, 0, 0, 0, 5], columns).residuals[1] == 3
          and core.fit(phi, [0, 0, 0, 0, 0, 5], columns).cot == 3)
    phi[2] = 995
    check("half up below zero", core.fit(phi, [0, 0, 0, 0, 0, -5], columns).residuals[1] == -2
          and core.fit(phi, [0, 0, 0, 0, 0, -5], columns).cot == -2)
    # Saturation of residuals, parameters and the chi-square
    phi = [30000, 30000 + 2048, 30000, 30000 - 2049, 30000 + 127, 30000 + 20000]
    result = core.fit(phi, [1024, -1025, 2047, -2048, 0, 0], columns)
    check("residual saturation", result.residuals == [2047, 0, -2048, 127, 2047, -2048, 2047, -2048], result)
    check("curv saturation", result.curv == 32767 and result.chi2 == 16383)
    result = core.fit([1000, 1000 + 127, 1000 + 30, 1005, 1002, 1000], [0] * 6, columns)
    check("chi-square 16383", result.chi2 == 16383 and result.residuals[:4] == [127, 15, 5, 2])


def test_physics(report):
    """Fit quality on simulated tracks, through the integer chain."""
    rng = np.random.default_rng(21)
    started = time.time()
    words, coverage = physics.build_patterns(rng, spec.PATTERNS)
    table = physics.derive_constants(np.random.default_rng(22))
    check("pattern bank size", len(words) == spec.PATTERNS)
    check("pattern coverage", coverage > 0.95, coverage)
    dont_care = sum(1 for w in words if core.pattern_fields(w)[1] != (0,) * 6)
    check("don't-care bits used", dont_care > 100, dont_care)

    omitted = all(table[(s, v)][v - 1] == [0] * 12 and all(table[(s, v)][c][k] == 0 for c in range(7) for k in (5, 11))
                  for s in range(spec.SETS) for v in range(1, spec.VARIANTS))
    check("variants omit their layer", omitted)

    tracks = physics.draw(np.random.default_rng(23), 3000)
    sets = physics.set_of(tracks.qpt)
    fitted, chi2, five = [], [], []
    for i in range(len(tracks)):
        result = core.fit(list(tracks.iphi[i]), list(tracks.iz[i]), table[(int(sets[i]), 0)])
        fitted.append([result.curv, result.phi0, result.cot, result.z0])
        chi2.append(result.chi2)
        # Five-layer fit without layer i % 6
        layer = i % 6
        phi = [0 if l == layer else int(tracks.iphi[i, l]) for l in range(6)]
        z = [0 if l == layer else int(tracks.iz[i, l]) for l in range(6)]
        result = core.fit(phi, z, table[(int(sets[i]), layer + 1)])
        five.append([result.curv, result.phi0, result.cot, result.z0])
    truth = tracks.truth()
    errors = np.array(fitted) - truth
    units = np.array([physics.CURV_LSB, physics.PHI0_LSB, physics.COT_LSB, physics.Z0_LSB])
    sigma = errors.std(axis=0) * units
    sigma_five = (np.array(five) - truth).std(axis=0) * units
    bias = np.abs(errors.mean(axis=0))
    chi2 = np.array(chi2) / physics.RESIDUAL_SCALE ** 2
    check("q/pT resolution", sigma[0] < 5e-4, sigma[0])
    check("phi0 resolution", sigma[1] < 2e-4, sigma[1])
    check("cot resolution", sigma[2] < 1e-2, sigma[2])
    check("z0 resolution", sigma[3] < 3.0, sigma[3])
    check("parameter bias", np.all(bias < 2.0), bias)
    check("chi-square per track", 6 < chi2.mean() < 11, chi2.mean())
    check("chi-square cut efficiency", np.mean(chi2 * physics.RESIDUAL_SCALE ** 2 <= physics.CHI2_CUT) > 0.98)
    check("five-layer fits", np.all(sigma_five < 4 * sigma), sigma_five)
    if report:
        print(f"physics: {len(words)} patterns ({dont_care} with don't-care bits) cover {coverage:.1%} of tracks")
        print(f"physics: resolution q/pT {sigma[0]:.2e} /GeV, phi0 {sigma[1] * 1e6:.0f} urad, "
              f"cot {sigma[2]:.2e}, z0 {sigma[3]:.2f} mm over {len(tracks)} tracks")
        print(f"physics: five-layer fits q/pT {sigma_five[0]:.2e} /GeV, phi0 {sigma_five[1] * 1e6:.0f} urad, "
              f"cot {sigma_five[2]:.2e}, z0 {sigma_five[3]:.2f} mm")
        print(f"physics: mean chi-square {chi2.mean():.2f} for 8 degrees of freedom, "
              f"{np.mean(chi2 * 16 > physics.CHI2_CUT):.2%} above the cut, {time.time() - started:.1f} s")


def test_bank():
    items = {spec.PATTERN_COUNT: 1, spec.MATCH_MIN: 5, spec.DUP_MIN: 3, spec.GENERATION: 0x1234,
             spec.PATTERN_BASE: core.pattern_word((1, 2, 3, 4, 5, 6))}
    for s in range(8):
        items[spec.CHI2_CUT + s] = 100
    for l in range(6):
        items[spec.SS_PHI + l] = 12 << 16
        items[spec.SS_Z + l] = 0
    address = spec.const_address(0, 0, 0, 3)
    items[address] = core.column_word(range(12))
    for c in range(7):
        items.setdefault(spec.const_address(0, 0, 0, c), 0)
    model = bank.Bank(items, {address: (1 << 100, 0), spec.GENERATION: (3, 0)})
    view = model.view()
    columns, usable, corrected = view.columns(0, 0)
    check("column corrected", corrected and usable and columns[3] == list(range(12)))
    check("generation used as stored", view.ecc and view.generation == 0x1237)
    check("read-back shows the flip", model.readback(address)[0] == core.column_word(range(12)) ^ (1 << 100))
    check("fitter 1 read-back", model.readback(spec.const_address(2, 0, 0, 3)) == model.readback(address))
    check("item kinds", spec.item_kind(0x0604) is None and spec.item_kind(0x1000 + 8 * 7) is None
          and spec.item_kind(0x1600) is None and spec.item_kind(0x14F6) is not None)


def test_crossing():
    """A whole crossing: a physics track with its own pattern leaves one track."""
    rng = np.random.default_rng(31)
    table = physics.derive_constants(np.random.default_rng(32), sets=range(8), samples=3000)
    ss_phi, ss_z = physics.superstrip_items()
    tracks = physics.draw(rng, 1)
    strips = physics.strips_of(tracks, ss_phi, ss_z)[0]
    set_index = int(physics.set_of(tracks.qpt[0]))
    items = {spec.PATTERN_BASE: core.pattern_word([int(s) for s in strips], set_index=set_index),
             spec.PATTERN_COUNT: 1, spec.MATCH_MIN: 5, spec.DUP_MIN: 3, spec.GENERATION: 1}
    for s in range(8):
        items[spec.CHI2_CUT + s] = physics.CHI2_CUT
    for l in range(6):
        items[spec.SS_PHI + l] = ss_phi[l]
        items[spec.SS_Z + l] = ss_z[l]
    for v in range(7):
        for c in range(7):
            items[spec.const_address(0, set_index, v, c)] = core.column_word(table[(set_index, v)][c])
    words = [core.stub_word(l, int(tracks.iphi[0, l]), int(tracks.iz[0, l])) for l in range(6)]
    result = datapath.process(words, bank.Bank(items).view())
    check("one track", len(result.tracks) == 1 and result.tracks[0].mask == 0x3F and not result.causes)
    track = result.tracks[0]
    qpt, phi0, cot, z0 = physics.to_physics(track.curv, track.phi0, track.cot, track.z0)
    check("track parameters", abs(qpt - tracks.qpt[0]) < 2e-3 and abs(phi0 - tracks.phi0[0]) < 1e-3
          and abs(cot - tracks.cot[0]) < 0.03 and abs(z0 - tracks.z0[0]) < 10,
          (qpt, tracks.qpt[0], phi0, tracks.phi0[0], cot, tracks.cot[0], z0, tracks.z0[0]))


def test_default_frame():
    """A spoiled result leaves an empty frame with the crossing's own ID and DEFAULT alone."""
    from types import SimpleNamespace
    lists = SimpleNamespace(drop_layer=0, drop_range=0, valid=12)
    result = SimpleNamespace(sbe=False, ecc=False, causes=set(), lists=lists, stats=[12, 0, 2, 2])
    crossing = block.Released(5, 0x123, 300, 1 << spec.FLAG_LOCK, result, None, 2)
    injections = default_frame.apply([crossing], [{"slot": 5, "kind": "wrong_id"}], 80)
    check("default injection line", injections[0].line() == "220 123 wrong_id 0e3", injections[0].line())
    frame = crossing.frame
    control = [[w >> 48 & 0xFFF for w in frame[lane][:10]] for lane in range(2)]
    check("default frame fields", all(c == [0x123, 0x200] + [0] * 8 for c in control)
          and all(w & ((1 << 48) - 1) == 0 for lane in frame for w in lane)
          and [w >> 60 for w in frame[1][:10]] == [1] * 10, control)
    check("default frame statistics", irq.crossing_stats(crossing) == [0] * 6 + [1], irq.crossing_stats(crossing))
    check("default frame keeps the figures", crossing.result.lists.valid == 12)


def test_timeline():
    """Swap rules against the bank swap tables, with the drain of 11 slots. The swap slot is slot 10,
    marker cycle M = 118, and the first marker is in cycle 8."""
    items = {spec.GENERATION: 0x1111, spec.PATTERN_COUNT: 0, spec.MATCH_MIN: 0}
    banks = [bank.Bank({**items, spec.GENERATION: 0x2222}), bank.Bank(items)]
    m = 8 + 11 * 10

    def run(*accesses):
        line = timed.Timeline(8, 0x100, 40, 2000, timed.Window(), banks)
        line.run(list(accesses))
        return line

    def arm(cycle, xid):
        return timed.Access(cycle, "W", "SWAP_CTRL", spec.SWAP_ARM | xid)

    def write(cycle):
        return timed.Access(cycle, "W", "MODEL_DATA", 0x33)

    def read(cycle, register):
        return timed.Access(cycle, "R", register)

    # Arms accepted around slot X = 10, as in the classifier's table
    for phase, ahead_4, ahead_2047 in ((-2, spec.OKAY, spec.SLVERR), (-1, spec.OKAY, spec.OKAY),
                                       (9, spec.OKAY, spec.OKAY), (10, spec.SLVERR, spec.OKAY)):
        near, far = arm(m + phase, 0x100 + 14), arm(m + phase, (0x100 + 10 + 2047) % 4096)
        run(near)
        run(far)
        check(f"arm in M {phase:+d}", (near.resp, far.resp) == (ahead_4, ahead_2047), (near.resp, far.resp))
    before_lock = arm(7, 0x110)
    run(before_lock)
    check("arm before the lock", before_lock.resp == spec.SLVERR)

    # Model writes near the swap of slot 10, armed in cycle 20
    outcomes = []
    for offset in (-3, -2, 118, 119):
        access = write(m + offset)
        line = run(arm(20, 0x100 + 10), access)
        outcomes.append((access.resp, access.respond - access.accept, len(line.completed()), line.sticky))
    shadow = spec.ERR_SHADOW_WRITE | spec.ERR_REFUSED
    wanted = [(spec.SLVERR, 5, 0, shadow), (spec.SLVERR, 5, 1, shadow), (spec.SLVERR, 5, 1, shadow),
              (spec.OKAY, 10, 1, 0)]
    check("model writes near the swap", outcomes == wanted, outcomes)

    # Reads that show the swap, the new generation, the drain's end and SWAP_DONE
    seen = []
    for offset, register in ((-2, "STATUS"), (-1, "STATUS"), (1, "GEN_ACTIVE"), (2, "GEN_ACTIVE"),
                             (118, "SWAP_STATUS"), (119, "SWAP_STATUS"), (121, "IRQ_STATUS"),
                             (122, "IRQ_STATUS")):
        access = read(m + offset, register)
        line = run(arm(20, 0x100 + 10), access)
        if register == "IRQ_STATUS":
            # The timeline leaves IRQ_STATUS to the interrupt model, as the case generator does
            found = [(line.first_marker + 1, spec.IRQ_SEQ_LOCKED)] + irq.host_events(line)
            access.data = irq.Interrupts(found, spec.IRQ_ALL, line.irq_clears, line.irq_enables,
                                         access.accept + 2).status[access.accept + 1]
        seen.append(access.data & access.mask)
    wanted = [spec.STATUS_LOCKED | spec.STATUS_ARMED | spec.STATUS_BANK,
              spec.STATUS_LOCKED | spec.STATUS_DRAINING, 0x1111, 0x2222, 0x010A0002, 0x010A0000,
              1 << spec.IRQ_SEQ_LOCKED, 1 << spec.IRQ_SEQ_LOCKED | 1 << spec.IRQ_SWAP_DONE]
    check("reads near the swap", seen == wanted, [hex(v) for v in seen])

    # The written item lands in the shadow bank and the crossings of the swap slot on use bank 0
    line = run(arm(20, 0x100 + 10), timed.Access(m + 130, "W", "MODEL_ADDR", spec.GENERATION),
               timed.Access(m + 140, "W", "MODEL_DATA", 0x4444))
    check("crossing tags", line.tags()[9:11] == [1, 0] and line.end_state()["last_swap"] == 0x10A)
    check("write to the old bank", line.bank_at(1, m + 200).items[spec.GENERATION] == 0x4444
          and line.bank_at(0, m + 200).items[spec.GENERATION] == 0x2222)


def test_swap_reset():
    """Swaps that meet a soft reset, RELOCK or hardware reset, with the swap slot 10 at M = 118."""
    from . import swap_reset

    items = {spec.GENERATION: 0x1111, spec.PATTERN_COUNT: 0, spec.MATCH_MIN: 0}
    banks = [bank.Bank({**items, spec.GENERATION: 0x2222}), bank.Bank(items)]
    m = 8 + 11 * 10

    def run(*accesses, hard=()):
        line = swap_reset.ResetTimeline(8, 0x100, 40, 2000, timed.Window(), banks)
        line.hard_resets = list(hard)
        line.run(list(accesses))
        return line

    def ctrl(cycle, data):
        return timed.Access(cycle, "W", "CTRL", data)

    def swap_ctrl(cycle, data):
        return timed.Access(cycle, "W", "SWAP_CTRL", data)

    arm = swap_ctrl(20, spec.SWAP_ARM | 0x10A)

    # First reset cycle M + 1 cancels the swap, M + 2 ends its drain
    last = run(arm, ctrl(m - 1, spec.CTRL_SOFT_RESET))
    first = run(swap_ctrl(20, spec.SWAP_ARM | 0x10A), ctrl(m, spec.CTRL_SOFT_RESET))
    check("soft reset cancels the swap", not last.completed() and last.sticky & spec.ERR_SWAP_CANCELLED)
    check("soft reset ends the drain", len(first.completed()) == 1 and first.swap_done_events() == [m + 3]
          and not first.sticky)
    after = timed.Access(m + 63, "W", "MODEL_DATA", 0x33)
    relock = run(swap_ctrl(20, spec.SWAP_ARM | 0x10A), ctrl(m + 60, spec.CTRL_RELOCK), after)
    check("RELOCK ends the drain", relock.swap_done_events() == [m + 63] and after.resp == spec.OKAY)

    # In soft reset an arm is refused and NOW swaps at once
    refused = swap_ctrl(206, spec.SWAP_ARM | 0x120)
    now = swap_ctrl(212, spec.SWAP_NOW)
    line = run(ctrl(200, spec.CTRL_SOFT_RESET), refused, now, ctrl(220, 0))
    check("arm and NOW in soft reset", refused.resp == spec.SLVERR and now.resp == spec.OKAY
          and line.tags()[18:20] == [1, 0] and line.end_state()["active"] == 0)

    # A hardware reset drops the armed swap and leaves bank 0 active
    status = timed.Access(340, "R", "STATUS")
    line = run(swap_ctrl(20, spec.SWAP_ARM | 0x11E), status, hard=[(300, 17)])
    check("hardware reset and an armed swap", not line.completed() and not line.sticky
          and status.data & (spec.STATUS_ARMED | spec.STATUS_BANK) == 0 and line.end_state()["active"] == 0)

    # Several resets: a RELOCK ends the drain, a later soft reset leaves SWAP_DONE where it was, and a
    # hardware reset after a NOW makes bank 0 active again until the next swap
    line = run(swap_ctrl(20, spec.SWAP_ARM | 0x10A), ctrl(m + 60, spec.CTRL_RELOCK),
               ctrl(m + 100, spec.CTRL_SOFT_RESET), swap_ctrl(m + 110, spec.SWAP_NOW), ctrl(m + 120, 0),
               ctrl(m + 215, 0), swap_ctrl(m + 235, spec.SWAP_ARM | 0x123), hard=[(m + 200, 12)])
    tags = line.tags()
    check("several resets with a swap", line.swap_done_events() == [m + 63, 8 + 11 * 35 + 122]
          and tags[9:11] == [1, 0] and tags[20:23] == [0, 1, 1] and tags[28:30] == [1, 0]
          and tags[34:36] == [0, 1] and line.end_state()["last_swap"] == 0x123,
          (line.swap_done_events(), tags))
    # A hardware reset of one cycle in the drain, and one first low in M + 122, leave no SWAP_DONE
    outcomes = []
    for low in (m + 40, m + 122, m + 123):
        line = run(swap_ctrl(20, spec.SWAP_ARM | 0x10A), timed.Access(m + 160, "R", "STATUS"), hard=[(low, 1)])
        outcomes.append(line.swap_done_events())
    check("one-cycle hardware reset in a drain", outcomes == [[], [], [m + 122]], outcomes)


def test_case_files():
    """A small generated case, read back as the testbench reads it."""
    import importlib.util
    import pathlib
    import tempfile
    path = pathlib.Path(__file__).resolve().parents[1] / "gen_case.py"
    loader = importlib.util.spec_from_file_location("trk_gen_case", path)
    gen_case = importlib.util.module_from_spec(loader)
    loader.loader.exec_module(gen_case)
    case = {"seed": 5, "crossings": 24, "latency": 61, "rx_offset": 17, "skew": "split",
            "model": {"kind": "physics", "sets": [3, 4]}, "fill": {"tracks": [1, 2], "bank": True},
            "faults": [{"crossing": 6, "lane": 2, "fault": "length"}]}
    generator = gen_case.TrackCase(case, "selftest")
    generator.generate()
    with tempfile.TemporaryDirectory() as folder:
        folder = pathlib.Path(folder)
        generator.write(folder)
        meta = dict(line.split(" ", 1) for line in (folder / "meta.txt").read_text().splitlines())
        traffic = (folder / "traffic.txt").read_text().splitlines()
        expect = [line.split() for line in (folder / "expect.txt").read_text().splitlines()]
        setup = (folder / "setup.txt").read_text().splitlines()
        final = (folder / "final.txt").read_text().splitlines()
        timed_lines = (folder / "timed.txt").read_text().splitlines()
        cuts = [line.split() for line in (folder / "cuts.txt").read_text().splitlines()]
    tail = int(meta["tail"])
    check("case lines", int(meta["cycles"]) == len(traffic) and int(meta["frames"]) == len(expect) == 24 + tail)
    fields = [line.split() for line in traffic]
    check("traffic fields", all(len(f) == 20 and len(f[1]) == 3 and all(len(w) == 16 for w in f[4:]) for f in fields))
    markers = [i for i, f in enumerate(fields) if f[0] == "1"]
    check("markers", markers[0] >= 4 and all(b - a == 11 for a, b in zip(markers, markers[1:])) and len(markers) == 24)
    check("frames back to back", all(int(b[0]) - int(a[0]) == 11 for a, b in zip(expect, expect[1:])))
    check("latency", int(expect[0][0]) == markers[0] + 17 + 10 + 61)
    # The slots after the traffic run until the timed soft reset, which cuts the frame of its first cycle
    stop = int(timed_lines[-1].split()[0])
    check("final soft reset", timed_lines[-1] == f"{stop} {stop} {stop + 2} W 0008 00000001 0"
          and int(meta["final"]) > stop + 2, timed_lines[-1])
    check("tail", tail > 0 and int(expect[-1][0]) <= stop + 2 < int(expect[-1][0]) + 11
          and all(int(line[2], 16) >> 48 & 0xFFF == (1 << spec.FLAG_MARKER | 1 << spec.FLAG_LINK | 1 << spec.FLAG_LOCK) << 4 for line in expect[-2:]))
    check("tail cut", cuts == [[expect[-1][0], str(stop + 2 - int(expect[-1][0]) + 1)]]
          or (cuts == [] and int(expect[-1][0]) + 10 == stop + 2), cuts)
    crc_ok = True
    for line in expect:
        words = [int(w, 16) for w in line[1:]]
        for lane in range(2):
            lane_words = words[11 * lane:11 * lane + 11]
            value = crc.INIT
            for word in lane_words[:10] + [lane_words[10] & core.MASK48]:
                value = crc.crc16_bits(word, 64, value)
            crc_ok &= lane_words[10] >> 48 == value and all(w >> 60 == lane for w in lane_words[:10])
    check("expected frames", crc_ok)
    check("setup ends", setup[-1] == "W 0008 00000000 0" and setup[0].startswith("R 0000 4153544b"))
    check("final starts", final[0].startswith("R 000c 00000012"), final[0])


def test_meet():
    """Counter reads and clears against an increment, and path-length writes against the CTRL writes
    that set and clear SOFT_RESET, as the concurrent requests table gives them."""
    counters = meet.Counters([], [], [], 8, [])
    counters.increments["SBE_COUNT"] = [(100, 1), (111, 1)]
    check("counter read sampled with the increment", [counters.read("SBE_COUNT", s) for s in (100, 101)] == [0, 1])
    outcomes = []
    for performed in (99, 100, 101):
        counters.increments["DROP_RANGE"] = [(100, 5)]
        counters.clears["DROP_RANGE"] = [performed]
        outcomes.append(counters.read("DROP_RANGE", 105))
    check("counter clear against an increment of 5", outcomes == [5, 5, 0], outcomes)

    def path(*accesses):
        line = timed.Timeline(8, 0x100, 40, 2000, timed.Window())
        line.run(list(accesses))
        return [a.resp for a in accesses if a.register != "CTRL"]

    write = timed.Access
    responses = path(write(47, "W", "RX_OFFSET", 20), write(50, "W", "CTRL", 1), write(53, "W", "RX_OFFSET", 72),
                     write(56, "W", "RX_OFFSET", 7), write(59, "W", "LATENCY", 177), write(62, "W", "LATENCY", 59),
                     write(65, "W", "CTRL", 0), write(68, "W", "LATENCY", 90))
    wanted = [spec.SLVERR, spec.OKAY, spec.SLVERR, spec.SLVERR, spec.OKAY, spec.SLVERR]
    check("path-length writes around the soft reset", responses == wanted, responses)

    # MODEL_DATA writes that meet a hardware reset in cycle 140
    kept = []
    for address, offset in ((spec.GENERATION, 3), (spec.GENERATION, 4), (spec.PATTERN_BASE, 5),
                            (spec.PATTERN_BASE, 6)):
        line = timed.Timeline(8, 0x100, 40, 2000, timed.Window())
        line.hard_resets = [(140, 16)]
        cut = write(140 - offset, "W", "MODEL_DATA", 0x2222)
        line.run([write(100, "W", "MODEL_ADDR", address), cut])
        stored = line.bank_at(0, 200)
        kept.append((cut.cut, stored is not None and stored.items.get(address) == 0x2222))
    check("model writes cut by a hardware reset", kept == [(True, False), (True, True), (True, False), (True, True)],
          kept)

    # A target-0 column cut by the same reset reaches both fitters or neither
    column = spec.const_address(0, 5, 2, 4)
    kept = []
    for offset in (5, 6):
        line = timed.Timeline(8, 0x100, 40, 2000, timed.Window())
        line.hard_resets = [(140, 16)]
        line.run([write(100, "W", "MODEL_ADDR", column), write(110, "W", "MODEL_WDATA_EXT[3]", 0x55),
                  write(140 - offset, "W", "MODEL_DATA", 0x2222)])
        stored = line.bank_at(0, 200)
        kept.append(stored is not None and all(stored.readback(spec.const_address(t, 5, 2, 4))[0]
                                               == 0x55 << 160 | 0x2222 for t in (1, 2)))
    check("column write cut by a hardware reset", kept == [False, True], kept)

    # A column read through target 1 against a hardware reset in cycle 140, then the window read back
    outcomes = []
    for offset in (1, 11, 12):
        line = timed.Timeline(8, 0x100, 40, 2000, timed.Window())
        line.hard_resets = [(140, 1)]
        read = write(140 - offset, "R", "MODEL_DATA")
        after = [write(160, "R", "MODEL_RDATA_EXT[3]"), write(166, "R", "MODEL_ADDR")]
        line.run([write(90, "W", "MODEL_ADDR", column), write(96, "W", "MODEL_WDATA_EXT[3]", 0x55),
                  write(102, "W", "MODEL_DATA", 0x2222), write(113, "W", "MODEL_ADDR", column + 0x200), read]
                 + after)
        outcomes.append((read.cut, read.respond - read.accept, [a.data for a in after]))
    wanted = [(True, 1, [0, 0]), (True, 11, [0, 0]), (False, 12, [0, 0])]
    check("model read cut by a hardware reset", outcomes == wanted, outcomes)
    outcomes = []
    for offset in (4, 5):
        line = timed.Timeline(8, 0x100, 40, 2000, timed.Window())
        line.hard_resets = [(140, 3)]
        read = write(140 - offset, "R", "SWAP_STATUS")
        line.run([read])
        outcomes.append((read.cut, read.respond - read.accept))
    check("model store register read cut by a hardware reset", outcomes == [(True, 4), (False, 5)], outcomes)

    # Statistics intervals of two crossings each, with hardware resets in cycles 150 and 300
    crossings = [irq.Tail(k, 100 + 11 * k, 0, False, False) for k in range(40)]
    intervals = irq.Intervals(crossings, 2, [], [300, 150])
    counts = [intervals.read(sample)[0] for sample in (150, 151, 200, 301, 330)]
    check("statistics reads across two hardware resets", counts == [2, 0, 3, 0, 1], counts)


def main():
    test_crc()
    test_secded()
    test_superstrip_example()
    test_combination_example()
    test_match()
    test_stub_former()
    test_select()
    test_fit_chain()
    test_bank()
    test_crossing()
    test_default_frame()
    test_timeline()
    test_meet()
    test_swap_reset()
    test_case_files()
    test_physics(report=True)
    passed = sum(results)
    failed = len(results) - passed
    print(f"trk_model: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
