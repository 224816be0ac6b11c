"""Hand-made constants whose results follow the stubs one for one, to place residuals, parameters
and chi-squares at their limits."""

from . import core, scenarios, spec

PHI_SHIFT = 12
Z_SHIFT = 10
Z_OFFSET = -2048

# (layer, row, coefficient x 4096) of variant 0, all offsets zero
TERMS = [
    (5, 0, 8192), (0, 0, -8192),      # curv = 2 (phi5 - phi0)
    (0, 1, 4096),                     # phi0 = phi0 - 32768
    (1, 2, 4096), (0, 2, -4096),      # res0 = phi1 - phi0
    (2, 3, 2048), (0, 3, -2048),      # res1 = (phi2 - phi0) / 2
    (3, 4, 4096), (0, 4, -4096),      # res2 = phi3 - phi0
    (4, 5, 4096), (0, 5, -4096),      # res3 = phi4 - phi0
    (5, 6, 2048),                     # cot = z5 / 2
    (4, 7, 4096),                     # z0 = z4
    (0, 8, 8192),                     # res4 = 2 z0
    (1, 9, 8192),                     # res5 = 2 z1
    (2, 10, 4096),                    # res6 = z2
    (3, 11, 4096),                    # res7 = z3
]
PHI0_OFFSET = -32768


def superstrip_items():
    ss_phi = [PHI_SHIFT << 16] * spec.LAYERS
    ss_z = [(Z_OFFSET & 0xFFF) | (Z_SHIFT << 12)] * spec.LAYERS
    return ss_phi, ss_z


def variant_columns(variant):
    columns = [[0] * spec.ROWS for _ in range(spec.COLUMNS)]
    for layer, row, value in TERMS:
        columns[layer][row] = value
    columns[6][1] = PHI0_OFFSET
    if variant:
        for k in range(spec.ROWS):
            columns[variant - 1][k] = 0
        for c in range(spec.COLUMNS):
            columns[c][5] = columns[c][11] = 0
    return columns


def constants(sets):
    return {s: {v: variant_columns(v) for v in range(spec.VARIANTS)} for s in sets}


class Context(scenarios.Context):
    def synthetic_track(self, phi_base, residuals, curv=0, cot_z=0, z0=0, half=False):
        """Stubs whose fit gives the wanted rounded values before saturation: residuals res0 to res7
        (res4 and res5 even), curv (even), cot as z5 / 2 and z0. half makes res1 a rounding of x.5."""
        phi = [phi_base, phi_base + residuals[0], phi_base + 2 * residuals[1] - int(half),
               phi_base + residuals[2], phi_base + residuals[3], phi_base + curv // 2]
        z = [residuals[4] // 2, residuals[5] // 2, residuals[6], residuals[7], z0, cot_z]
        if residuals[4] % 2 or residuals[5] % 2 or curv % 2:
            raise ValueError("res4, res5 and curv of a synthetic track must be even")
        if not all(0 <= p <= 0xFFFF for p in phi) or not all(-2048 <= v <= 2047 for v in z):
            raise ValueError(f"synthetic stubs out of the formats: {phi} {z}")
        stubs = [core.stub_word(l, phi[l], z[l], self.junk()) for l in range(spec.LAYERS)]
        strips = tuple(core.superstrip(phi[l], z[l], self.ss_phi[l], self.ss_z[l]) for l in range(spec.LAYERS))
        return stubs, strips


def synthetic_crossing(ctx, knobs):
    """Tracks given by their wanted results; the check compares chi-squares and the track count."""
    stubs, patterns, wanted = [], [], []
    for track in knobs["tracks"]:
        track_stubs, strips = ctx.synthetic_track(track["phi"], track["res"], track.get("curv", 0),
                                                  track.get("cot_z", 0), track.get("z0", 0),
                                                  track.get("half", False))
        stubs += track_stubs
        patterns.append(core.pattern_word(strips, set_index=track["set"]))
        wanted.append(track.get("chi2"))

    def check(r):
        message = scenarios.check_all(scenarios.roads_are(len(wanted)),
                                      scenarios.tracks_are(knobs["expect_tracks"]))(r)
        if message:
            return message
        for slot, result, _ in r.fits:
            if wanted[slot.road] is not None and result.chi2 != wanted[slot.road]:
                return f"road {slot.road}: chi-square {result.chi2}, wanted {wanted[slot.road]}"
        return None
    return scenarios.Draw(stubs, patterns, check=check, note=knobs.get("note", "synthetic"))


KINDS = {"synthetic": synthetic_crossing}
