"""Tracks in a six-layer barrel, stub digitization, a pattern bank and linearized fit constants."""

import itertools

import numpy as np

from . import core, spec

# Geometry in mm, tesla and GeV
RADII = np.array([230.0, 358.0, 510.0, 685.0, 865.0, 1080.0])
FIELD = 3.8
PHI_RANGE = 0.5
PHI_LSB = PHI_RANGE / 65536
Z_LSB = 1.0
SIGMA_RPHI = 0.026
# Pixel-strip modules in the three inner layers, strip-strip modules outside
SIGMA_Z = np.array([0.45, 0.45, 0.45, 14.4, 14.4, 14.4])

# The region: q/pT up to 0.2 (pT above 5 GeV), one azimuth and one eta sector
QPT_MAX = 0.2
PHI0_RANGE = (0.17, 0.33)
COT_RANGE = (0.1, 0.6)
Z0_MAX = 100.0

# Output formats: curv in 2**-16 / GeV, phi0 in two phi LSBs less 16384, cot in 2**-9, z0 in 1/2 mm
CURV_LSB = 2.0 ** -16
PHI0_LSB = 2 * PHI_LSB
COT_LSB = 2.0 ** -9
Z0_LSB = 0.5
PHI0_OFFSET = 16384

PHI_SHIFT = 12
# One residual standard deviation in residual units. The pixel layers measure z to about half
# an LSB, so a larger scale would need z coefficients above the 16-bit range.
RESIDUAL_SCALE = 4.0
CHI2_CUT = 480
COEFFICIENT_LIMIT = 32767


def set_of(qpt):
    """Constant set by curvature region: eight equal bins of q/pT."""
    index = np.floor((np.asarray(qpt) + QPT_MAX) / (2 * QPT_MAX / spec.SETS)).astype(np.int64)
    return np.clip(index, 0, spec.SETS - 1)


def set_range(set_index):
    width = 2 * QPT_MAX / spec.SETS
    return -QPT_MAX + width * set_index, -QPT_MAX + width * (set_index + 1)


class Tracks:
    """Track parameters and digitized stub coordinates, one row per track."""

    def __init__(self, qpt, phi0, cot, z0, rng, smear=True):
        self.qpt, self.phi0, self.cot, self.z0 = (np.asarray(v, dtype=np.float64) for v in (qpt, phi0, cot, z0))
        curvature = 0.0003 * FIELD * self.qpt
        self.phi = self.phi0[:, None] - np.arcsin(RADII[None, :] * curvature[:, None] / 2)
        self.z = self.z0[:, None] + RADII[None, :] * self.cot[:, None]
        if smear:
            self.phi = self.phi + rng.normal(0.0, 1.0, self.phi.shape) * (SIGMA_RPHI / RADII)[None, :]
            self.z = self.z + rng.normal(0.0, 1.0, self.z.shape) * SIGMA_Z[None, :]
        self.iphi = np.clip(np.floor(self.phi / PHI_LSB), 0, 65535).astype(np.int64)
        self.iz = np.clip(np.round(self.z / Z_LSB), -2048, 2047).astype(np.int64)

    def __len__(self):
        return len(self.qpt)

    def truth(self):
        """Parameters in the output formats, as floats, (n, 4): curv, phi0, cot, z0."""
        return np.stack([self.qpt / CURV_LSB, self.phi0 / PHI0_LSB - PHI0_OFFSET, self.cot / COT_LSB,
                         self.z0 / Z0_LSB], axis=1)


def draw(rng, count, qpt_range=(-QPT_MAX, QPT_MAX), smear=True, phi0_range=PHI0_RANGE):
    qpt = rng.uniform(*qpt_range, count)
    phi0 = rng.uniform(*phi0_range, count)
    cot = rng.uniform(*COT_RANGE, count)
    z0 = rng.uniform(-Z0_MAX, Z0_MAX, count)
    return Tracks(qpt, phi0, cot, z0, rng, smear)


def to_physics(curv, phi0, cot, z0):
    return curv * CURV_LSB, (phi0 + PHI0_OFFSET) * PHI0_LSB, cot * COT_LSB, z0 * Z0_LSB


# Superstrips

def superstrip_items():
    """SS_PHI and SS_Z items per layer. The region's z range of each layer falls in bins 1 and 2."""
    ss_phi, ss_z = [], []
    for l in range(spec.LAYERS):
        low = -Z0_MAX + COT_RANGE[0] * RADII[l]
        high = Z0_MAX + COT_RANGE[1] * RADII[l]
        shift = int(np.ceil(np.log2((high - low) / 2 / Z_LSB)))
        centre = int(round((low + high) / 2 / Z_LSB))
        offset = centre - 2 * (1 << shift)
        ss_phi.append(PHI_SHIFT << 16)
        ss_z.append((offset & 0xFFF) | (shift << 12))
    return ss_phi, ss_z


def strips_of(tracks, ss_phi, ss_z):
    """Superstrips (n, 6), -1 where a stub is out of range."""
    out = np.full((len(tracks), spec.LAYERS), -1, dtype=np.int64)
    for l in range(spec.LAYERS):
        phi_offset, phi_shift, z_offset, z_shift = core.superstrip_params(ss_phi[l], ss_z[l])
        dphi = tracks.iphi[:, l] - phi_offset
        dz = tracks.iz[:, l] - z_offset
        phi_bin = dphi >> phi_shift
        z_bin = dz >> z_shift
        ok = (dphi >= 0) & (dz >= 0) & (phi_bin < 64) & (z_bin < 4)
        out[:, l] = np.where(ok, (phi_bin << 2) | z_bin, -1)
    return out


# Pattern bank

def build_patterns(rng, count, samples=100000, pair_share=0.25):
    """Pattern words from simulated tracks, most used first.

    Each pattern starts from the most common superstrip sequence not yet covered. Where the
    sequence with the other azimuth bin of an aligned pair in layer l carries at least pair_share
    of its tracks, the pattern gets the don't-care bit of layer l. The constant set is the most
    common curvature region of the tracks it covers. Returns (words, coverage).
    """
    ss_phi, ss_z = superstrip_items()
    tracks = draw(rng, samples)
    strips = strips_of(tracks, ss_phi, ss_z)
    inside = np.all(strips >= 0, axis=1)
    strips = strips[inside]
    sets = set_of(tracks.qpt[inside])
    keys, inverse, counts = np.unique(strips, axis=0, return_inverse=True, return_counts=True)
    inverse = inverse.reshape(-1)
    set_counts = np.zeros((len(keys), spec.SETS), dtype=np.int64)
    np.add.at(set_counts, (inverse, sets), 1)
    index = {tuple(int(v) for v in key): i for i, key in enumerate(keys)}
    covered = np.zeros(len(keys), dtype=bool)
    words, weights = [], []
    for i in np.argsort(-counts, kind="stable"):
        if len(words) == count:
            break
        if covered[i]:
            continue
        base = tuple(int(v) for v in keys[i])
        dont_care = [0] * spec.LAYERS
        for l in range(spec.LAYERS):
            sibling = list(base)
            sibling[l] ^= 4
            j = index.get(tuple(sibling))
            if j is not None and not covered[j] and counts[j] >= pair_share * counts[i]:
                dont_care[l] = 1
        members = []
        for flips in itertools.product(*[(0, 4) if d else (0,) for d in dont_care]):
            j = index.get(tuple(s ^ f for s, f in zip(base, flips)))
            if j is not None and not covered[j]:
                members.append(j)
        covered[members] = True
        set_index = int(np.argmax(set_counts[members].sum(axis=0)))
        words.append(core.pattern_word(base, dont_care, set_index))
        weights.append(int(counts[members].sum()))
    return words, sum(weights) / len(strips)


# Fit constants

def quantize_row(coefficients, offset, coordinates):
    """Integer coefficients (x 4096) and offset for one row.

    The coordinates span tens of thousands of LSBs, so plain rounding of each coefficient leaves
    a bias that follows the track's position. We pick, among the roundings within one step, the
    one whose error has the least variance over the sample, and fold the mean error into the offset.
    """
    ideal = np.asarray(coefficients) * 4096.0
    base = np.round(ideal)
    covariance = np.atleast_2d(np.cov(coordinates, rowvar=False))
    steps = np.array(list(itertools.product((-1, 0, 1), repeat=len(ideal))), dtype=np.float64)
    errors = base[None, :] + steps - ideal[None, :]
    spread = np.einsum("ij,jk,ik->i", errors, covariance, errors)
    chosen = base + steps[int(np.argmin(spread))]
    mean_error = float(np.mean(coordinates @ (ideal - chosen))) / 4096.0
    return [int(v) for v in chosen], int(np.floor(offset + mean_error + 0.5))


def view_rows(coordinates, sigma, truth):
    """Real-valued rows of one view: two parameter rows by least squares and the residual rows by
    principal components of the whitened coordinates, smallest variance first.
    Returns a list of (coefficients, offset)."""
    count, used = coordinates.shape
    design = np.hstack([coordinates, np.ones((count, 1))])
    rows = []
    for p in range(2):
        solution, *_ = np.linalg.lstsq(design, truth[:, p], rcond=None)
        rows.append((solution[:used], solution[used]))
    mean = coordinates.mean(axis=0)
    whitened = (coordinates - mean) / sigma
    values, vectors = np.linalg.eigh(np.cov(whitened, rowvar=False))
    for i in range(used - 2):
        scale = RESIDUAL_SCALE / np.sqrt(values[i])
        coefficients = vectors[:, i] / sigma * scale
        rows.append((coefficients, -float(coefficients @ mean)))
    return rows


def derive_constants(rng, sets=range(spec.SETS), samples=6000):
    """Columns per (set, variant): seven lists of twelve signed 16-bit values."""
    table = {}
    sigma_phi = SIGMA_RPHI / RADII / PHI_LSB
    # Digitization adds its own spread, one LSB wide
    sigma_phi = np.sqrt(sigma_phi ** 2 + 1 / 12)
    sigma_z = np.sqrt(SIGMA_Z ** 2 + Z_LSB ** 2 / 12) / Z_LSB
    for set_index in sets:
        low, high = set_range(set_index)
        width = high - low
        tracks = draw(rng, samples, (low - 0.1 * width, high + 0.1 * width))
        truth = tracks.truth()
        for variant in range(spec.VARIANTS):
            layers = [l for l in range(spec.LAYERS) if l != variant - 1]
            columns = [[0] * spec.ROWS for _ in range(spec.COLUMNS)]
            for view, coordinates, sigma, first in ((0, tracks.iphi, sigma_phi, 0),
                                                    (1, tracks.iz, sigma_z, 6)):
                used = coordinates[:, layers].astype(np.float64)
                rows = view_rows(used, sigma[layers], truth[:, 2 * view:2 * view + 2])
                for k, (coefficients, offset) in enumerate(rows):
                    integers, constant = quantize_row(coefficients, offset, used)
                    for c, value in zip(layers, integers):
                        columns[c][first + k] = value
                    columns[6][first + k] = constant
            for c in range(spec.COLUMNS):
                for k in range(spec.ROWS):
                    if not -32768 <= columns[c][k] <= COEFFICIENT_LIMIT:
                        raise OverflowError(f"set {set_index} variant {variant} column {c} row {k}: "
                                            f"{columns[c][k]}")
            table[(set_index, variant)] = columns
    return table


# Stubs of a track

def track_stubs(tracks, i, layers=range(spec.LAYERS)):
    """Stub fields (layer, phi, z) of track i in the given layers."""
    return [(l, int(tracks.iphi[i, l]), int(tracks.iz[i, l])) for l in layers]
