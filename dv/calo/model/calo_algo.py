"""Fixed-point reference model of the calorimeter trigger's event algorithm."""

import math
import zlib

# Grid and ring
HALO = 7
RING_TOWERS = 64
TOWER_COUNTS = 16
LINKS = 4
TOWERS_PER_WORD = 3
ET_SATURATED = 1023
ET_MASK = 0x3FF

# Finder radii
CLUSTER_RADIUS = 2
COVER_HALO = 3
JET_RADIUS = 4
STRIP_INNER = 5
STRIP_OUTER = 7
PAD = STRIP_OUTER

# Formats
PT_MAX = 0xFFFF
POSITION_SHIFT = 4
SCALAR_MAX = (1 << 19) - 1
VECTOR_MAX = (1 << 19) - 1
VECTOR_MIN = -(1 << 19)
Q_HOE = 0
Q_ISOLATED = 1
Q_EDGE = 0
Q_SATURATED = 2

# Calibration
ETA_BINS = 16
ET_BINS = 8
ET_EDGES = ET_BINS - 1
CALIB_SHIFT = 7
CALIB_ONE = 256

COUNT_NAMES = ("masked", "saturated", "em_sent", "em_failed", "had_sent", "jets_found", "jets_below", "jets_sent",
               "jets_truncated")


def round_half_up(value):
    return math.floor(value + 0.5)


COS = tuple(round_half_up(2048 * math.cos(2 * math.pi * (t + 0.5) / RING_TOWERS)) for t in range(RING_TOWERS))
SIN = tuple(round_half_up(2048 * math.sin(2 * math.pi * (t + 0.5) / RING_TOWERS)) for t in range(RING_TOWERS))


def columns(n_core):
    return n_core + 2 * HALO


def core_columns(n_core):
    return range(HALO, HALO + n_core)


def ring_tower(sector_tower, column):
    return (sector_tower + column - HALO) % RING_TOWERS


def eta_bin(n_eta, row):
    half = n_eta // 2
    return row - half if row >= half else half - 1 - row


def row_centre(n_eta, row):
    return TOWER_COUNTS * (row - n_eta // 2) + TOWER_COUNTS // 2


def tower_centre(tower):
    return TOWER_COUNTS * tower + TOWER_COUNTS // 2


def sat20(value):
    return max(VECTOR_MIN, min(VECTOR_MAX, value))


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


# Configuration words

# name, word, lsb, width
SCALAR_FIELDS = (
    ("ecal_thr", 0, 0, 10),
    ("hcal_thr", 0, 16, 10),
    ("em_seed_thr", 1, 0, 10),
    ("had_seed_thr", 1, 16, 11),
    ("jet_seed_thr", 2, 0, 11),
    ("hoe_max", 3, 0, 8),
    ("iso_max", 3, 16, 8),
    ("jet_thr", 4, 0, 16),
    ("ht_min", 5, 0, 16),
    ("ht_eta_max", 5, 16, 5),
    ("sector_tower", 6, 0, 6),
)
CFG_WORDS = 128
W_EDGE = 8
EDGE_W = 18
W_MASK = 16
MASK_ROWS = 32
MASK_W = 22
W_CALIB = 64
CALIB_W = 10

DEFAULTS = {
    "ecal_thr": 1, "hcal_thr": 1, "em_seed_thr": 4, "had_seed_thr": 6, "jet_seed_thr": 10, "hoe_max": 16,
    "iso_max": 32, "jet_thr": 60, "ht_min": 120, "ht_eta_max": 15, "sector_tower": 0,
}
EDGE_DEFAULTS = (20, 40, 60, 80, 120, 160, 240)


def _field_mask(width, lsb):
    return ((1 << width) - 1) << lsb


def word_mask(index):
    mask = 0
    for _, word, lsb, width in SCALAR_FIELDS:
        if word == index:
            mask |= _field_mask(width, lsb)
    if W_EDGE <= index < W_EDGE + ET_EDGES:
        mask = _field_mask(EDGE_W, 0)
    elif W_MASK <= index < W_MASK + MASK_ROWS:
        mask = _field_mask(MASK_W, 0)
    elif W_CALIB <= index < CFG_WORDS:
        mask = _field_mask(CALIB_W, 0) | _field_mask(CALIB_W, 16)
    return mask


def words_crc(words):
    # dpf_model.words_crc applies Dahlia-PF's word masks, so the calorimeter map needs its own two lines
    data = b"".join((w & word_mask(i)).to_bytes(4, "little") for i, w in enumerate(words))
    return zlib.crc32(data) & 0xFFFFFFFF


class CaloConfig:
    """One decoded configuration bank; a fresh object holds the reset defaults."""

    def __init__(self, **fields):
        for name, value in DEFAULTS.items():
            setattr(self, name, value)
        self.et_edge = list(EDGE_DEFAULTS)
        self.mask = [0] * MASK_ROWS
        self.calib = [[CALIB_ONE] * ET_BINS for _ in range(ETA_BINS)]
        for name, value in fields.items():
            if not hasattr(self, name):
                raise AttributeError("no configuration field %s" % name)
            setattr(self, name, value)

    @classmethod
    def from_words(cls, words):
        w = [v & word_mask(i) for i, v in enumerate(words)]
        cfg = cls()
        for name, word, lsb, width in SCALAR_FIELDS:
            setattr(cfg, name, (w[word] >> lsb) & ((1 << width) - 1))
        cfg.et_edge = [w[W_EDGE + k] for k in range(ET_EDGES)]
        cfg.mask = [w[W_MASK + e] for e in range(MASK_ROWS)]
        cfg.calib = [[(w[W_CALIB + 4 * b + k // 2] >> (16 * (k % 2))) & ((1 << CALIB_W) - 1) for k in range(ET_BINS)]
                     for b in range(ETA_BINS)]
        return cfg

    def to_words(self):
        words = [0] * CFG_WORDS
        for name, word, lsb, width in SCALAR_FIELDS:
            words[word] |= (getattr(self, name) & ((1 << width) - 1)) << lsb
        for k in range(ET_EDGES):
            words[W_EDGE + k] = self.et_edge[k]
        for e in range(MASK_ROWS):
            words[W_MASK + e] = self.mask[e]
        for b in range(ETA_BINS):
            for k in range(ET_BINS):
                words[W_CALIB + 4 * b + k // 2] |= (self.calib[b][k] & ((1 << CALIB_W) - 1)) << (16 * (k % 2))
        return [v & word_mask(i) for i, v in enumerate(words)]

    def copy(self, **fields):
        cfg = CaloConfig.from_words(self.to_words())
        for name, value in fields.items():
            setattr(cfg, name, value)
        return cfg

    def masked(self, row, column):
        return row < MASK_ROWS and (self.mask[row] >> column) & 1 == 1


def default_words():
    return CaloConfig().to_words()


CaloConfig.default_words = staticmethod(default_words)
CaloConfig.words_crc = staticmethod(words_crc)


# Software configuration
SOFTWARE = {
    "ecal_thr": 2, "hcal_thr": 2, "em_seed_thr": 4, "had_seed_thr": 6, "jet_seed_thr": 10, "hoe_max": 32,
    "iso_max": 96, "jet_thr": 60, "ht_min": 120, "ht_eta_max": 15, "sector_tower": 0,
}
SOFTWARE_EDGES = (20, 40, 60, 80, 120, 160, 240)


# Jet response after the strip subtraction by Et bin, measured on generated central jets under pile-up 200; the
# lowest bin is calibrated by at most 1.5 so that pile-up fluctuations are not lifted over jet_thr
SOFTWARE_RESPONSE = (0.67, 0.75, 0.9, 0.9, 0.9, 0.88, 0.87, 0.87)


def software_calib(n_eta):
    """The response rises slowly with |eta| because a hadron of the same Et carries cosh(eta) times the energy."""
    table = []
    for b in range(ETA_BINS):
        if b >= n_eta // 2:
            table.append([CALIB_ONE] * ET_BINS)
            continue
        abs_eta = (TOWER_COUNTS * b + TOWER_COUNTS // 2) * 2 * math.pi / 1024
        rise = 1.0 + 0.05 * (math.cosh(abs_eta) - 1.0)
        table.append([round_half_up(CALIB_ONE / (response * rise)) for response in SOFTWARE_RESPONSE])
    return table


def software_words(n_eta, n_core, overrides=None):
    """Words software writes for physics: zero suppression at 1 GeV, loose shape cuts for pile-up 200, and a jet
    calibration by |eta| bin and Et bin. overrides maps field names or word indices to values."""
    cfg = CaloConfig(**SOFTWARE)
    cfg.et_edge = list(SOFTWARE_EDGES)
    cfg.calib = software_calib(n_eta)
    for key, value in (overrides or {}).items():
        if isinstance(key, str):
            setattr(cfg, key, value)
    words = cfg.to_words()
    for key, value in (overrides or {}).items():
        if not isinstance(key, str):
            words[key] = value & word_mask(key)
    return words


CaloConfig.software_words = staticmethod(software_words)


# Tower links

def link_columns(link, half):
    first = TOWERS_PER_WORD * (2 * link + half)
    return range(first, first + TOWERS_PER_WORD)


def tower_words(ecal_in, hcal_in, n_eta, n_core):
    """The object words of the four links for one grid; towers past the last column are sent as 0."""
    width = columns(n_core)
    links = []
    for link in range(LINKS):
        words = []
        for row in range(n_eta):
            for half in range(2):
                word = 0
                for s, column in enumerate(link_columns(link, half)):
                    if column < width:
                        word |= (ecal_in[row][column] & ET_MASK) << (20 * s)
                        word |= (hcal_in[row][column] & ET_MASK) << (20 * s + 10)
                words.append(word)
        links.append(words)
    return links


def _delivered(flags, index):
    if flags is None:
        return True
    if isinstance(flags, int):
        return index < flags
    return index < len(flags) and bool(flags[index])


def words_to_grid(link_words, delivered, n_eta, n_core):
    """Raw grid from the delivered object words. delivered[l] is the number of words the event builder delivered on
    link l from the first, a sequence of per-word flags, or None for all."""
    width = columns(n_core)
    ecal_in = [[0] * width for _ in range(n_eta)]
    hcal_in = [[0] * width for _ in range(n_eta)]
    for link in range(LINKS):
        flags = None if delivered is None else delivered[link]
        for index, word in enumerate(link_words[link][:2 * n_eta]):
            if not _delivered(flags, index):
                continue
            row, half = divmod(index, 2)
            for s, column in enumerate(link_columns(link, half)):
                if column < width:
                    ecal_in[row][column] = (word >> (20 * s)) & ET_MASK
                    hcal_in[row][column] = (word >> (20 * s + 10)) & ET_MASK
    return ecal_in, hcal_in


# Planes

class Plane:
    """Tower values with saturation flags, zero padded by PAD on every side, so that a position outside the grid
    reads as zero energy without saturation."""

    def __init__(self, values, saturated, n_eta, width):
        self.n_eta = n_eta
        self.width = width
        padded = width + 2 * PAD
        self.values = [[0] * padded for _ in range(PAD)]
        self.values += [[0] * PAD + list(row) + [0] * PAD for row in values]
        self.values += [[0] * padded for _ in range(PAD)]
        flags = [[0] * padded for _ in range(PAD)]
        flags += [[0] * PAD + [int(f) for f in row] + [0] * PAD for row in saturated]
        flags += [[0] * padded for _ in range(PAD)]
        self.flags = flags
        self._sum = self._integral(self.values)
        self._sat = self._integral(flags)

    @staticmethod
    def _integral(rows):
        out = [[0] * (len(rows[0]) + 1)]
        for row in rows:
            line = [0]
            running = 0
            above = out[-1]
            for k, value in enumerate(row):
                running += value
                line.append(above[k + 1] + running)
            out.append(line)
        return out

    def at(self, row, column):
        return self.values[row + PAD][column + PAD]

    def box(self, row_lo, row_hi, col_lo, col_hi):
        """Sum and saturation flag of rows row_lo..row_hi and columns col_lo..col_hi, inclusive."""
        r0, r1 = row_lo + PAD, row_hi + PAD + 1
        c0, c1 = col_lo + PAD, col_hi + PAD + 1
        total = self._sum[r1][c1] - self._sum[r0][c1] - self._sum[r1][c0] + self._sum[r0][c0]
        flags = self._sat[r1][c1] - self._sat[r0][c1] - self._sat[r1][c0] + self._sat[r0][c0]
        return total, flags > 0

    def square(self, row, column, radius):
        return self.box(row - radius, row + radius, column - radius, column + radius)

    def is_seed(self, row, column, radius, threshold):
        value = self.at(row, column)
        if value < threshold:
            return False
        lo, hi = column - radius + PAD, column + radius + PAD + 1
        centre = column + PAD
        earlier = [0]
        later = [0]
        for r in range(row - radius, row):
            earlier.extend(self.values[r + PAD][lo:hi])
        own = self.values[row + PAD]
        earlier.extend(own[lo:centre])
        later.extend(own[centre + 1:hi])
        for r in range(row + 1, row + radius + 1):
            later.extend(self.values[r + PAD][lo:hi])
        return value > max(earlier) and value >= max(later)

    def shifts(self, row, column):
        """Position shift towards the larger neighbour in eta and in phi, 0 on a tie."""
        def toward(high, low):
            return POSITION_SHIFT if high > low else -POSITION_SHIFT if high < low else 0
        return (toward(self.at(row + 1, column), self.at(row - 1, column)),
                toward(self.at(row, column + 1), self.at(row, column - 1)))


# Towers

class Towers:
    """Grid towers after mask and thresholds."""

    def __init__(self, ecal_in, hcal_in, cfg, n_eta, n_core):
        self.n_eta = n_eta
        self.n_core = n_core
        self.width = width = columns(n_core)
        self.e = [[0] * width for _ in range(n_eta)]
        self.h = [[0] * width for _ in range(n_eta)]
        self.sat_e = [[False] * width for _ in range(n_eta)]
        self.sat_h = [[False] * width for _ in range(n_eta)]
        self.masked = 0
        self.saturated = 0
        for row in range(n_eta):
            for column in range(width):
                if cfg.masked(row, column):
                    self.masked += 1
                    continue
                ecal = ecal_in[row][column] & ET_MASK
                hcal = hcal_in[row][column] & ET_MASK
                self.e[row][column] = ecal if ecal >= cfg.ecal_thr else 0
                self.h[row][column] = hcal if hcal >= cfg.hcal_thr else 0
                self.sat_e[row][column] = ecal == ET_SATURATED
                self.sat_h[row][column] = hcal == ET_SATURATED
                self.saturated += int(ecal == ET_SATURATED or hcal == ET_SATURATED)
        self.t = [[e + h for e, h in zip(er, hr)] for er, hr in zip(self.e, self.h)]
        self.sat_t = [[a or b for a, b in zip(ar, br)] for ar, br in zip(self.sat_e, self.sat_h)]
        self.plane_e = Plane(self.e, self.sat_e, n_eta, width)
        self.plane_h = Plane(self.h, self.sat_h, n_eta, width)
        self.plane_t = Plane(self.t, self.sat_t, n_eta, width)


# Objects

def object_word(pt, eta, phi, quality=0, z0=0):
    return ((pt & 0xFFFF) | ((eta & 0x3FF) << 16) | ((phi & 0x3FF) << 26) | ((z0 & 0x3FF) << 36)
            | ((quality & 0xF) << 46))


def object_fields(word):
    """pT, eta (signed), phi, z0 (signed) and quality of an object word."""
    return (word & 0xFFFF, sext(word >> 16, 10), (word >> 26) & 0x3FF, sext(word >> 36, 10), (word >> 46) & 0xF)


class Cluster:
    def __init__(self, kind, row, column, tower, pt, eta, phi, quality, sums):
        self.kind = kind
        self.row = row
        self.column = column
        self.tower = tower
        self.pt = pt
        self.eta = eta
        self.phi = phi
        self.quality = quality
        self.sums = sums
        self.word = object_word(pt, eta, phi, quality)

    def __repr__(self):
        return "%s(row %d, column %d, tower %d, pt %d, eta %d, phi %d, q %d)" % (
            self.kind, self.row, self.column, self.tower, self.pt, self.eta, self.phi, self.quality)


class Jet:
    def __init__(self, row, column, tower, raw, pu, sub, eta_bin, et_bin, pt, eta, phi, quality, saturated):
        self.row = row
        self.column = column
        self.tower = tower
        self.raw = raw
        self.pu = pu
        self.sub = sub
        self.eta_bin = eta_bin
        self.et_bin = et_bin
        self.pt = pt
        self.eta = eta
        self.phi = phi
        self.quality = quality
        self.saturated = saturated
        self.word = object_word(pt, eta, phi, quality)

    def __repr__(self):
        return "jet(row %d, column %d, tower %d, raw %d, pu %d, pt %d, q %d)" % (
            self.row, self.column, self.tower, self.raw, self.pu, self.pt, self.quality)


# EM clusters

def cover_columns(n_core):
    """Columns whose EM clusters cover towers: the core and three halo columns on each side."""
    return range(HALO - COVER_HALO, HALO + n_core + COVER_HALO)


def em_clusters(towers, cfg, columns=None):
    """EM clusters passing H/E in raster order, in the core unless columns says otherwise, and the count of seeds
    that failed H/E."""
    sent = []
    failed = 0
    for row in range(towers.n_eta):
        for column in (core_columns(towers.n_core) if columns is None else columns):
            if not towers.plane_e.is_seed(row, column, CLUSTER_RADIUS, cfg.em_seed_thr):
                continue
            e3, e3_saturated = towers.plane_e.square(row, column, 1)
            h3, _ = towers.plane_h.square(row, column, 1)
            t5, _ = towers.plane_t.square(row, column, 2)
            if 64 * h3 > cfg.hoe_max * e3:
                failed += 1
                continue
            isolated = 64 * (t5 - e3) <= cfg.iso_max * e3
            quality = (1 << Q_HOE) | (int(isolated) << Q_ISOLATED) | (int(e3_saturated) << Q_SATURATED)
            sent.append(_cluster("em", towers, cfg, towers.plane_e, row, column, e3, e3_saturated, quality,
                                 {"e3": e3, "h3": h3, "t5": t5}))
    return sent, failed


def _cluster(kind, towers, cfg, plane, row, column, total, saturated, quality, sums):
    d_eta, d_phi = plane.shifts(row, column)
    tower = ring_tower(cfg.sector_tower, column)
    pt = PT_MAX if saturated else 2 * total
    return Cluster(kind, row, column, tower, pt, row_centre(towers.n_eta, row) + d_eta, tower_centre(tower) + d_phi,
                   quality, sums)


# Hadronic clusters

def residual_plane(towers, em_sent):
    covered = [[False] * towers.width for _ in range(towers.n_eta)]
    for cluster in em_sent:
        for row in range(max(0, cluster.row - 1), min(towers.n_eta, cluster.row + 2)):
            for column in range(cluster.column - 1, cluster.column + 2):
                covered[row][column] = True
    values = []
    flags = []
    for row in range(towers.n_eta):
        values.append([towers.h[row][j] if covered[row][j] else towers.t[row][j] for j in range(towers.width)])
        flags.append([towers.sat_h[row][j] or (not covered[row][j] and towers.sat_e[row][j])
                      for j in range(towers.width)])
    return Plane(values, flags, towers.n_eta, towers.width), covered


def had_clusters(towers, cfg, em_sent):
    plane, _ = residual_plane(towers, em_sent)
    sent = []
    for row in range(towers.n_eta):
        for column in core_columns(towers.n_core):
            if not plane.is_seed(row, column, CLUSTER_RADIUS, cfg.had_seed_thr):
                continue
            r3, saturated = plane.square(row, column, 1)
            quality = int(saturated) << Q_SATURATED
            sent.append(_cluster("had", towers, cfg, plane, row, column, r3, saturated, quality, {"r3": r3}))
    return sent


# Jets

def jet_strips(plane, row, column):
    inner, outer, radius = STRIP_INNER, STRIP_OUTER, JET_RADIUS
    return (plane.box(row + inner, row + outer, column - radius, column + radius)[0],
            plane.box(row - outer, row - inner, column - radius, column + radius)[0],
            plane.box(row - radius, row + radius, column + inner, column + outer)[0],
            plane.box(row - radius, row + radius, column - outer, column - inner)[0])


def find_jets(towers, cfg):
    """Every jet seed in raster order, kept or below jet_thr."""
    plane = towers.plane_t
    jets = []
    for row in range(towers.n_eta):
        for column in core_columns(towers.n_core):
            if not plane.is_seed(row, column, JET_RADIUS, cfg.jet_seed_thr):
                continue
            raw, saturated = plane.square(row, column, JET_RADIUS)
            strips = jet_strips(plane, row, column)
            pu = sum(strips) - max(strips)
            sub = raw - pu if raw > pu else 0
            b = eta_bin(towers.n_eta, row)
            k = sum(1 for edge in cfg.et_edge if edge <= sub)
            pt = PT_MAX if saturated else min(PT_MAX, (sub * cfg.calib[b][k] + 64) >> CALIB_SHIFT)
            edge = row < STRIP_OUTER or row > towers.n_eta - 1 - STRIP_OUTER
            quality = (int(edge) << Q_EDGE) | (int(saturated) << Q_SATURATED)
            tower = ring_tower(cfg.sector_tower, column)
            jets.append(Jet(row, column, tower, raw, pu, sub, b, k, pt, row_centre(towers.n_eta, row),
                            tower_centre(tower), quality, saturated))
    return jets


def sort_jets(kept):
    return sorted(kept, key=lambda jet: (-jet.pt, jet.row, jet.column))


# Sums

def sums_word(scalar, x, y, flag):
    return (scalar | ((x & 0xFFFFF) << 19) | ((y & 0xFFFFF) << 39) | (int(flag) << 59))


def sums_fields(word):
    """Scalar, x, y (signed) and flag of an HT or ET word."""
    return word & 0x7FFFF, sext(word >> 19, 20), sext(word >> 39, 20), (word >> 59) & 1


def ht_jets(kept, cfg):
    return [jet for jet in kept if jet.pt >= cfg.ht_min and jet.eta_bin <= cfg.ht_eta_max]


def ht_sums(kept, cfg):
    jets = ht_jets(kept, cfg)
    total = sum(jet.pt for jet in jets)
    x = sum(jet.pt * COS[jet.tower] for jet in jets)
    y = sum(jet.pt * SIN[jet.tower] for jet in jets)
    ht = min(SCALAR_MAX, (total + 1) >> 1)
    return ht, sat20(-round_shift(x, 12)), sat20(-round_shift(y, 12)), any(jet.saturated for jet in jets)


def column_sums(towers, cfg):
    """Per core column: ring tower, sum of T and whether a tower has a saturated part."""
    out = []
    for column in core_columns(towers.n_core):
        total = sum(towers.t[row][column] for row in range(towers.n_eta))
        saturated = any(towers.sat_t[row][column] for row in range(towers.n_eta))
        out.append((ring_tower(cfg.sector_tower, column), total, saturated))
    return out


def et_sums(columns_t):
    et = min(SCALAR_MAX, sum(total for _, total, _ in columns_t))
    x = sum(total * COS[tower] for tower, total, _ in columns_t)
    y = sum(total * SIN[tower] for tower, total, _ in columns_t)
    return et, sat20(-round_shift(x, 11)), sat20(-round_shift(y, 11)), any(flag for _, _, flag in columns_t)


# Event

class CaloResult:
    def __init__(self):
        self.towers = None
        self.em_clusters = []
        self.had_clusters = []
        self.found = []
        self.jets = []
        self.sent_jets = []
        self.column_sums = []
        self.ht = None
        self.et = None
        self.counts = dict.fromkeys(COUNT_NAMES, 0)

    @property
    def em_words(self):
        return [c.word for c in self.em_clusters]

    @property
    def had_words(self):
        return [c.word for c in self.had_clusters]

    @property
    def jet_words(self):
        return [jet.word for jet in self.sent_jets]

    @property
    def ht_word(self):
        return sums_word(*self.ht)

    @property
    def et_word(self):
        return sums_word(*self.et)


def evaluate_event(ecal_in, hcal_in, cfg, n_eta, n_core, n_jets):
    result = CaloResult()
    towers = Towers(ecal_in, hcal_in, cfg, n_eta, n_core)
    result.towers = towers

    em_sent, em_failed = em_clusters(towers, cfg)
    result.em_clusters = em_sent
    em_cover, _ = em_clusters(towers, cfg, cover_columns(n_core))
    result.had_clusters = had_clusters(towers, cfg, em_cover)

    result.found = find_jets(towers, cfg)
    kept = [jet for jet in result.found if jet.pt >= cfg.jet_thr]
    result.jets = sort_jets(kept)
    result.sent_jets = result.jets[:n_jets]

    result.ht = ht_sums(result.jets, cfg)
    result.column_sums = column_sums(towers, cfg)
    result.et = et_sums(result.column_sums)

    counts = result.counts
    counts["masked"] = towers.masked
    counts["saturated"] = towers.saturated
    counts["em_sent"] = len(em_sent)
    counts["em_failed"] = em_failed
    counts["had_sent"] = len(result.had_clusters)
    counts["jets_found"] = len(result.found)
    counts["jets_below"] = len(result.found) - len(kept)
    counts["jets_sent"] = len(result.sent_jets)
    counts["jets_truncated"] = len(result.jets) - len(result.sent_jets)
    return result
