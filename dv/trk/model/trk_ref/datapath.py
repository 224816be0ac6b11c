"""One crossing through the stub former, matcher, combination builder, fitters and selector."""

from . import core, spec


class FitMismatch(Exception):
    """The integer chain and the float64 chain disagree."""


class CrossingResult:
    def __init__(self):
        self.lists = None
        self.roads = []
        self.matches = 0
        self.slots = []
        self.fits = []
        self.tracks = []
        self.causes = set()
        self.sbe = False
        self.ecc = False

    @property
    def stats(self):
        """Per-crossing additions to STUBS, DROPPED, ROADS and FITS."""
        return [self.lists.valid, self.lists.dropped, len(self.roads), len(self.slots)]


def stub_order(lane_words, enable):
    """Stub fields in arrival order from 16 x 11 lane words, disabled lanes left out."""
    return [lane_words[lane][w] for w in range(spec.FRAME_WORDS) for lane in range(spec.NUM_LANES)
            if enable >> lane & 1]


def process(words, view):
    """Run one crossing. words: stub fields in arrival order; view: the BankView of its bank."""
    result = CrossingResult()
    result.sbe = view.sbe
    result.ecc = view.ecc

    lists = core.superstrips(words, view.ss_phi, view.ss_z)
    result.lists = lists
    if lists.drop_list:
        result.causes.add(spec.CAUSE_LIST)

    roads, matches = core.match(lists.hits, view.patterns, view.scalar[spec.PATTERN_COUNT],
                                view.scalar[spec.MATCH_MIN])
    result.roads = roads
    result.matches = matches
    if matches > spec.ROAD_LIMIT:
        result.causes.add(spec.CAUSE_ROADS)

    slots, causes = core.combine(roads, lists.lists)
    result.slots = slots
    result.causes |= causes

    fits = []
    # Fitter 0 takes the even slots and fitter 1 the odd ones
    for index, slot in enumerate(slots):
        columns, usable, corrected = view.columns(slot.set, slot.variant, index % spec.FITTERS)
        phi = [lists.lists[l][n][1] if n is not None else 0 for l, n in enumerate(slot.stubs)]
        z = [lists.lists[l][n][2] if n is not None else 0 for l, n in enumerate(slot.stubs)]
        outcome = core.fit(phi, z, columns, usable, corrected)
        parameters, residuals, chi2 = core.fit_float(phi, z, columns)
        if (parameters != [outcome.curv, outcome.phi0, outcome.cot, outcome.z0]
                or residuals != outcome.residuals or chi2 != outcome.chi2):
            raise FitMismatch(f"slot {slot}: integer {outcome[:6]} float {parameters} {residuals} {chi2}")
        result.sbe |= corrected
        result.ecc |= not usable
        fits.append((slot, outcome, roads[slot.road]))
    result.fits = fits

    tracks, truncated = core.select(fits, view.cuts, view.scalar[spec.DUP_MIN])
    result.tracks = tracks
    if truncated:
        result.causes.add(spec.CAUSE_TRACKS)
    return result
