#!/usr/bin/env python3
"""Toy barrel tracker: geometry, tracks, module tables, pattern bank and fit constants."""

import argparse
import os
import sys

import numpy as np

# Geometry
RADII = np.array([25.0, 32.0, 40.0, 50.0, 62.0, 75.0, 88.0, 100.0])  # cm
Z_LAYERS = (2, 4, 6)
PHI_WEDGES = 16
WEDGE = 0.06  # rad
COT_EDGES = np.array([-0.4, -0.2, 0.0, 0.2, 0.4])
ETA_BINS = len(COT_EDGES) - 1
SECTORS = PHI_WEDGES * ETA_BINS
MODULES = SECTORS  # one module per sector on every layer
LAYERS = 8

LSB_PHI = 1e-4  # cm (1 um)
LSB_Z = 4e-4
SIGMA_PHI = 20e-4
SIGMA_Z = 80e-4

# Track population
CURV_MAX = 1.5e-4  # 1/cm, half the inverse radius
D0_MAX = 0.1
Z0_MAX = 2.0

# Output units of p0..p4: curvature, phi0, d0, z0, cot(theta)
PARAM_NAMES = ("curvature", "phi0", "d0", "z0", "cot_theta")
PARAM_UNITS = np.array([2.0**-23, 2.0**-17, 2.0**-11, 2.0**-10, 2.0**-16])

# Superstrips
STRIPS_PER_MODULE = 64
GEOMETRY_SEED = 2026

COORD_MIN = -32768
COORD_MAX = 32767
CONST_MAX = (1 << 17) - 1
RES_FRAC = 6


def is_z_layer(layer):
    return layer in Z_LAYERS


def module_id(iphi, ieta):
    return iphi * ETA_BINS + ieta


def sector_id(iphi, ieta):
    return iphi * ETA_BINS + ieta


class Detector:
    """Fixed toy geometry with per-module radius stagger and coordinate origin offsets."""

    def __init__(self, seed=GEOMETRY_SEED):
        rng = np.random.default_rng(seed)
        self.radius = np.zeros((LAYERS, MODULES))
        self.shift = np.zeros((LAYERS, MODULES), dtype=np.int64)
        for layer in range(LAYERS):
            for iphi in range(PHI_WEDGES):
                for ieta in range(ETA_BINS):
                    m = module_id(iphi, ieta)
                    stagger = 0.3 if iphi % 2 else -0.3
                    self.radius[layer, m] = RADII[layer] + stagger + rng.uniform(-0.1, 0.1)
                    self.shift[layer, m] = int(rng.integers(-200, 201))
        self.lsb = np.array([LSB_Z if is_z_layer(l) else LSB_PHI for l in range(LAYERS)])
        self.sigma = np.array([SIGMA_Z if is_z_layer(l) else SIGMA_PHI for l in range(LAYERS)])
        self.sigma_lsb = self.sigma / self.lsb

    def module_centre(self, layer, m):
        iphi, ieta = divmod(m, ETA_BINS)
        phi = (iphi + 0.5) * WEDGE
        cot = 0.5 * (COT_EDGES[ieta] + COT_EDGES[ieta + 1])
        return phi, cot * self.radius[layer, m]

    def module_half_width(self, layer, m):
        if is_z_layer(layer):
            return 0.5 * (COT_EDGES[1] - COT_EDGES[0]) * self.radius[layer, m] / self.lsb[layer]
        return 0.5 * WEDGE * self.radius[layer, m] / self.lsb[layer]

    def coordinate_range(self, layer, m):
        half = self.module_half_width(layer, m)
        low = int(np.floor(-half)) + int(self.shift[layer, m])
        high = int(np.ceil(half)) + int(self.shift[layer, m])
        return low, high

    def reference(self, sector):
        iphi, ieta = divmod(sector, ETA_BINS)
        cot = 0.5 * (COT_EDGES[ieta] + COT_EDGES[ieta + 1])
        return np.array([0.0, (iphi + 0.5) * WEDGE, 0.0, 0.0, cot])

    def linear_model(self, sector):
        """x = x0 + D (p - p_ref) in coordinate LSBs for the sector's modules."""
        m = sector
        x0 = np.zeros(LAYERS)
        d = np.zeros((LAYERS, 5))
        for layer in range(LAYERS):
            r = self.radius[layer, m]
            lsb = self.lsb[layer]
            x0[layer] = self.shift[layer, m]
            if is_z_layer(layer):
                d[layer] = [0.0, 0.0, 0.0, 1.0 / lsb, r / lsb]
            else:
                d[layer] = [-r * r / lsb, r / lsb, -1.0 / lsb, 0.0, 0.0]
        return x0, d

    def hit(self, layer, params):
        """Module and exact local coordinate (LSBs) of a helix on one layer."""
        curv, phi0, d0, z0, cot = params
        r = RADII[layer]
        # iterate once on the staggered radius of the module first crossed
        for _ in range(2):
            arg = curv * r + d0 / r
            if abs(arg) >= 1.0:
                return None
            phi = phi0 - np.arcsin(arg)
            arc = np.arcsin(curv * r) / curv if curv != 0.0 else r
            z = z0 + cot * arc
            iphi = int(np.floor(phi / WEDGE))
            ieta = int(np.searchsorted(COT_EDGES, z / r, side="right")) - 1
            if not (0 <= iphi < PHI_WEDGES and 0 <= ieta < ETA_BINS):
                return None
            m = module_id(iphi, ieta)
            r = self.radius[layer, m]
        phi_c, z_c = self.module_centre(layer, m)
        if is_z_layer(layer):
            local = (z - z_c) / self.lsb[layer]
        else:
            local = r * (phi - phi_c) / self.lsb[layer]
        return m, local + self.shift[layer, m]


_DETECTOR = None


def detector():
    global _DETECTOR
    if _DETECTOR is None:
        _DETECTOR = Detector()
    return _DETECTOR


# Constant packing

def _put(bits, lsb, width, value):
    bits |= (int(value) & ((1 << width) - 1)) << lsb
    return bits


def _get(bits, lsb, width, signed):
    value = (bits >> lsb) & ((1 << width) - 1)
    if signed and value >> (width - 1):
        value -= 1 << width
    return value


def pack(c, e, o, r, q):
    bits = 0
    for row in range(8):
        for layer in range(8):
            bits = _put(bits, 18 * (8 * row + layer), 18, c[row][layer])
        bits = _put(bits, 1152 + 5 * row, 5, e[row])
        bits = _put(bits, 1192 + 18 * row, 18, o[row])
    for layer in range(8):
        bits = _put(bits, 1336 + 18 * layer, 18, r[layer])
        bits = _put(bits, 1480 + 6 * layer, 6, q[layer])
    return [(bits >> (64 * i)) & ((1 << 64) - 1) for i in range(24)]


def unpack(words):
    bits = 0
    for i, word in enumerate(words):
        bits |= (int(word) & ((1 << 64) - 1)) << (64 * i)
    c = np.array([[_get(bits, 18 * (8 * row + layer), 18, True) for layer in range(8)]
                  for row in range(8)], dtype=np.int64)
    e = np.array([_get(bits, 1152 + 5 * row, 5, False) for row in range(8)], dtype=np.int64)
    o = np.array([_get(bits, 1192 + 18 * row, 18, True) for row in range(8)], dtype=np.int64)
    r = np.array([_get(bits, 1336 + 18 * layer, 18, False) for layer in range(8)], dtype=np.int64)
    q = np.array([_get(bits, 1480 + 6 * layer, 6, False) for layer in range(8)], dtype=np.int64)
    return {"C": c, "e": e, "O": o, "R": r, "q": q}


def _exponent(rows):
    largest = np.max(np.abs(rows))
    if largest == 0.0:
        return 31
    return int(min(31, np.floor(np.log2(CONST_MAX / largest))))


def sector_constants(sector, det=None):
    """Least-squares constants of one sector as its 24 load words."""
    det = det or detector()
    x0, d = det.linear_model(sector)
    p_ref = det.reference(sector)
    weight = np.diag(1.0 / det.sigma_lsb)

    # parameter rows: weighted pseudo-inverse in output units
    dw = weight @ d
    param_rows = np.linalg.pinv(dw) @ weight / PARAM_UNITS[:, None]

    # residual rows: orthonormal left null space of the whitened model
    u, _, _ = np.linalg.svd(dw)
    residual_rows = u[:, 5:].T @ weight

    c = np.zeros((8, 8), dtype=np.int64)
    e = np.zeros(8, dtype=np.int64)
    o = np.zeros(8, dtype=np.int64)

    e_res = _exponent(residual_rows)
    for j in range(3):
        c[j] = np.round(residual_rows[j] * 2.0**e_res)
        e[j] = e_res
        o[j] = np.round(-(c[j] @ x0) * 2.0**(RES_FRAC - e_res))
    for k in range(5):
        e[3 + k] = _exponent(param_rows[k])
        c[3 + k] = np.round(param_rows[k] * 2.0**e[3 + k])
        o[3 + k] = np.round(p_ref[k] / PARAM_UNITS[k] - (c[3 + k] @ x0) * 2.0**-e[3 + k])

    assert np.all(np.abs(c) <= CONST_MAX) and np.all(np.abs(o) <= CONST_MAX)
    assert e_res >= RES_FRAC

    # reciprocals: R * 2^-q ~= 2^(4 + e - 6) / sum_j C[j][m]^2
    r = np.zeros(8, dtype=np.int64)
    q = np.zeros(8, dtype=np.int64)
    for layer in range(8):
        norm = float(np.sum(c[:3, layer].astype(np.float64) ** 2))
        if norm == 0.0:
            continue
        value = 2.0 ** (4 + e_res - RES_FRAC) / norm
        shift = 17 - int(np.floor(np.log2(value)))
        mantissa = int(np.round(value * 2.0**shift))
        if mantissa >= 1 << 18:
            mantissa >>= 1
            shift -= 1
        assert 0 <= shift < 64 and (1 << 17) <= mantissa < (1 << 18)
        r[layer], q[layer] = mantissa, shift
    return pack(c, e, o, r, q)


_CONSTANTS = None


def all_constants(det=None):
    global _CONSTANTS
    if det is not None:
        return [sector_constants(s, det) for s in range(SECTORS)]
    if _CONSTANTS is None:
        _CONSTANTS = [sector_constants(s) for s in range(SECTORS)]
    return [list(words) for words in _CONSTANTS]


def load_constants(path):
    sets = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = [int(w, 16) for w in line.split()]
            assert len(words) == 24, "constant set needs 24 words"
            sets.append(words)
    return sets


# Double-precision fit with the quantized constants

_UNPACKED = {}


def double_fit(words, x, layers, majority, missing):
    key = tuple(int(w) for w in words)
    if key not in _UNPACKED:
        _UNPACKED[key] = unpack(key)
    k = _UNPACKED[key]
    c = k["C"].astype(np.float64)
    e = k["e"]
    o = k["O"].astype(np.float64)
    used = np.array([(layers >> l) & 1 and not (majority and l == missing)
                     for l in range(8)], dtype=bool)
    xs = np.where(used, np.asarray(x, dtype=np.float64), 0.0)
    sums = c @ xs

    h = np.maximum(e[:3] - RES_FRAC, 0)
    res_scale = 2.0 ** -h.astype(np.float64)
    x_rest = 0.0
    if majority:
        a = sums[:3] * res_scale + o[:3]
        g = c[:3, missing] * res_scale
        norm = float(g @ g)
        x_rest = -float(g @ a) / norm if norm > 0.0 else 0.0
        sums = sums + c[:, missing] * x_rest

    s = sums[:3] * res_scale + o[:3]
    chi2 = float(s @ s)
    params = sums[3:] * 2.0 ** -e[3:].astype(np.float64) + o[3:]
    return params, chi2, x_rest


# Tracks and combinations

def _sector_of(sector_words):
    if isinstance(sector_words, (int, np.integer)):
        return int(sector_words)
    target = [int(w) for w in sector_words]
    for sector, words in enumerate(all_constants()):
        if words == target:
            return sector
    raise ValueError("constant set does not belong to the toy geometry")


def random_params(rng, sector, det=None):
    det = det or detector()
    iphi, ieta = divmod(sector, ETA_BINS)
    return np.array([
        rng.uniform(-CURV_MAX, CURV_MAX),
        rng.uniform(iphi * WEDGE, (iphi + 1) * WEDGE),
        rng.uniform(-D0_MAX, D0_MAX),
        rng.uniform(-Z0_MAX, Z0_MAX),
        rng.uniform(COT_EDGES[ieta], COT_EDGES[ieta + 1]),
    ])


def track_hits(params, det=None):
    """Module and exact local coordinate per layer, or None off the tower."""
    det = det or detector()
    hits = []
    for layer in range(LAYERS):
        hit = det.hit(layer, params)
        if hit is None:
            return None
        hits.append(hit)
    return hits


def measure(rng, local, layer, det=None):
    det = det or detector()
    value = local + rng.normal(0.0, det.sigma_lsb[layer])
    return int(np.clip(np.round(value), COORD_MIN, COORD_MAX))


def sector_track(rng, sector, det=None):
    """Parameters and measured coordinates of a track with every hit in the sector."""
    det = det or detector()
    while True:
        params = random_params(rng, sector, det)
        hits = track_hits(params, det)
        if hits is None or any(m != sector for m, _ in hits):
            continue
        x = [measure(rng, local, layer, det) for layer, (_, local) in enumerate(hits)]
        return params, x


def gen_combinations(sector_words, n, seed, full_scale_fraction=0.0, majority_fraction=0.5):
    """Yield (x[8], layers, majority, missing) for tracks of one sector.

    sector_words is the sector's 24-word constant set or its sector number. A majority
    combination has its missing coordinate set to 0. A full-scale combination has two to
    eight coordinates replaced by the extremes of the 16-bit range.
    """
    det = detector()
    sector = _sector_of(sector_words)
    rng = np.random.default_rng(seed)
    for _ in range(n):
        _, x = sector_track(rng, sector, det)
        if rng.random() < full_scale_fraction:
            count = int(rng.integers(2, 9))
            for layer in rng.choice(LAYERS, size=count, replace=False):
                x[layer] = COORD_MAX if rng.random() < 0.5 else COORD_MIN
        majority = int(rng.random() < majority_fraction)
        missing = int(rng.integers(0, LAYERS)) if majority else 0
        if majority:
            x[missing] = 0
        yield x, 0xFF, majority, missing


def gen_event(seed, tracks=4, noise=8, sectors=None):
    """Hits of one event per layer as (coordinate, module) lists, tracks then noise, shuffled."""
    det = detector()
    rng = np.random.default_rng(seed)
    hits = [[] for _ in range(LAYERS)]
    choices = list(range(SECTORS)) if sectors is None else list(sectors)
    for _ in range(tracks):
        sector = int(rng.choice(choices))
        _, x = sector_track(rng, sector, det)
        for layer in range(LAYERS):
            hits[layer].append((x[layer], sector))
    for layer in range(LAYERS):
        for _ in range(noise):
            m = int(rng.integers(0, MODULES))
            low, high = det.coordinate_range(layer, m)
            hits[layer].append((int(rng.integers(low, high + 1)), m))
        rng.shuffle(hits[layer])
    return hits


# Module table and pattern bank

def module_table(det=None):
    """Per (layer, module): origin, shift, base, count, in_sector, valid."""
    det = det or detector()
    rows = []
    for layer in range(LAYERS):
        for m in range(MODULES):
            low, high = det.coordinate_range(layer, m)
            span = high - low + 1
            shift = max(0, int(np.ceil(np.log2(span / STRIPS_PER_MODULE))))
            count = (span + (1 << shift) - 1) >> shift
            rows.append((layer, m, low, shift, m * STRIPS_PER_MODULE, count, 1, 1))
    return rows


def superstrip(table, layer, m, x):
    _, _, origin, shift, base, count, _, _ = table[layer * MODULES + m]
    offset = x - origin
    if offset < 0 or (offset >> shift) >= count:
        return None
    return (base + (offset >> shift)) & 0xFFFF


def module_word(row):
    _, _, origin, shift, base, count, in_sector, valid = row
    return ((origin & 0xFFFF) | (shift << 16) | (base << 20) | (count << 36)
            | (in_sector << 52) | (valid << 53))


def build_bank(det=None, tracks_per_sector=4000, per_sector=64, seed=7):
    """Most frequent patterns of each sector, at address rank * SECTORS + sector."""
    det = det or detector()
    table = module_table(det)
    rng = np.random.default_rng(seed)
    bank = {}
    for sector in range(SECTORS):
        counts = {}
        for _ in range(tracks_per_sector):
            params, x = sector_track(rng, sector, det)
            key = []
            for layer in range(LAYERS):
                ss = superstrip(table, layer, sector, x[layer])
                if ss is None:
                    break
                key.append(ss)
            if len(key) == LAYERS:
                counts[tuple(key)] = counts.get(tuple(key), 0) + 1
        ranked = sorted(counts.items(), key=lambda item: (-item[1], item[0]))[:per_sector]
        for rank, (key, _) in enumerate(ranked):
            words = []
            for ss in key:
                pick = rng.random()
                dc = 0 if pick < 0.75 else (1 if pick < 0.95 else 3)
                words.append((dc << 16) | (ss & ~dc & 0xFFFF))
            bank[rank * SECTORS + sector] = (sector, words)
    return bank


# Files

def write_cases(out_dir, command):
    det = detector()
    os.makedirs(out_dir, exist_ok=True)
    header = "# Generated by dv/toy/toy_detector.py (%s)." % command

    with open(os.path.join(out_dir, "toy_constants.txt"), "w") as f:
        f.write(header + " One sector per line, its 24 load words in hex, word 0 first.\n")
        for words in all_constants(det):
            f.write(" ".join("%016x" % w for w in words) + "\n")

    with open(os.path.join(out_dir, "toy_modules.txt"), "w") as f:
        f.write(header + " Columns: layer module origin shift base count in_sector valid"
                " load_word, at load address layer*256 + module, numbers decimal, word hex.\n")
        for row in module_table(det):
            f.write("%d %d %d %d %d %d %d %d %014x\n" % (row + (module_word(row),)))

    with open(os.path.join(out_dir, "toy_sectors.txt"), "w") as f:
        f.write(header + " Columns: sector module radius_per_layer[8] (cm) reference"
                " curvature phi0 d0 z0 cot_theta. Output units of p0..p4: "
                + " ".join("%s=%.9g" % (n, u) for n, u in zip(PARAM_NAMES, PARAM_UNITS))
                + ".\n")
        for sector in range(SECTORS):
            radii = " ".join("%.4f" % det.radius[l, sector] for l in range(LAYERS))
            ref = " ".join("%.9g" % v for v in det.reference(sector))
            f.write("%d %d %s %s\n" % (sector, sector, radii, ref))

    with open(os.path.join(out_dir, "toy_bank.txt"), "w") as f:
        f.write(header + " Columns: address sector word0..word7, hex, word l = "
                "don't-care[17:16] superstrip[15:0] of layer l. Addresses absent here are "
                "disabled.\n")
        for address, (sector, words) in sorted(build_bank(det).items()):
            f.write("%03x %02x %s\n" % (address, sector, " ".join("%05x" % w for w in words)))


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases", help="folder for the case files")
    args = parser.parse_args(argv)
    write_cases(args.out, "python3 dv/toy/toy_detector.py --out " + args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
