"""Bit-exact reference model of the track finder at its ports, with the pure stage functions the unit benches use."""

import math
import os
import sys
import zlib
from collections import namedtuple

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "common"))

import block_model  # noqa: E402
import stimulus  # noqa: E402

# Geometry and formats
N_LAYERS = 6
N_LANES = 2
LANE_TRACKS = 64
RADII_MM = (230, 350, 500, 680, 880, 1080)
K_FIELD = 0.57
PHI_COUNTS = 1 << 17
X_UNITS = 1 << 16
STUB_TYPE_BASE = 8
TRACK_TYPE = 1
CHI2_TERM_MAX = (1 << 20) - 1

# Schedule, cycles from the slot start S
BX_CYCLES = block_model.BX_CYCLES
APB_SPACING = block_model.APB_SPACING
SLOT_BX = block_model.SLOT_BX
SLOT_CYCLES = block_model.SLOT_CYCLES
LINK_WINDOW = block_model.LINK_WINDOW
LEARN_SHOWN = block_model.LEARN_SHOWN
DEADLINE = block_model.DEADLINE
HEADER_CYCLE = 199
MAX_LINK_OBJ = block_model.MAX_LINK_OBJ

# Configuration words
CFG_WORDS = 512
W_KR = 0
W_R_T = 1
W_X_STEP = 2
W_CONTROL = 3
W_CHI2_CUT = 4
W_Z0_MAX = 5
W_SECTOR_PHI = 6
W_E_SHIFT = 7
W_F_SHIFT = 8
W_WINDOW = 16
W_WEIGHT = 64
N_PATTERNS = 22
N_WEIGHTS = 4 * N_LAYERS
BEND_ENTRIES = 16

# Registers
REG_ID = block_model.REG_ID
REG_BUILD0 = block_model.REG_BUILD0
REG_BUILD1 = block_model.REG_BUILD1
REG_CTRL = block_model.REG_CTRL
REG_STATUS = block_model.REG_STATUS
REG_EXPECTED_CRC = block_model.REG_EXPECTED_CRC
REG_LAST_CRC = block_model.REG_LAST_CRC
REG_IRQ_STATUS = block_model.REG_IRQ_STATUS
REG_IRQ_MASK = block_model.REG_IRQ_MASK
REG_CNT_EVENTS = 0x040
REG_CNT_DROPPED = 0x044
REG_CNT_OVERFLOW = 0x048
REG_CNT_CANDIDATES = 0x04C
REG_CNT_TRUNCATED = 0x050
REG_CNT_REJECTED = 0x054
REG_CNT_DUPLICATES = 0x058
REG_CNT_TRACKS = 0x05C
REG_CNT_TIMING = 0x060
REG_CNT_APPLIED = 0x064
REG_CNT_COMMITS_REJECTED = 0x068
REG_CNT_LINK_BASE = 0x06C
SHADOW_BASE = 0x800
LIVE_BASE = 0x1000
BLOCK_ID = 0x44505401

EVENT_COUNTERS = {
    REG_CNT_EVENTS: "events",
    REG_CNT_DROPPED: "dropped",
    REG_CNT_OVERFLOW: "overflow",
    REG_CNT_CANDIDATES: "candidates",
    REG_CNT_TRUNCATED: "truncated",
    REG_CNT_REJECTED: "rejected",
    REG_CNT_DUPLICATES: "duplicates",
    REG_CNT_TRACKS: "tracks",
}
for _layer in range(N_LAYERS):
    EVENT_COUNTERS[REG_CNT_LINK_BASE + 4 * _layer] = "link%d" % _layer

# IRQ_STATUS bits
IRQ_APPLIED = block_model.IRQ_APPLIED
IRQ_REJECTED = block_model.IRQ_REJECTED
IRQ_LINK = block_model.IRQ_LINK
IRQ_TIMING = block_model.IRQ_TIMING

# Bend model of the stimulus generator: |bend| of a 3 GeV track per layer, bend = round(r x / k_l)
BEND_AT_3GEV = (4.0, 5.0, 6.0, 6.0, 6.0, 6.0)
BEND_K = tuple(r / 1000.0 / 3.0 / b for r, b in zip(RADII_MM, BEND_AT_3GEV))


# Arithmetic

def sat16(value):
    return max(-32768, min(32767, value))


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def round_half_up(value):
    return math.floor(value + 0.5)


# Constant tables

RECIP = tuple((2 * 2**27 + (513 + 2 * i)) // (2 * (513 + 2 * i)) for i in range(256))
ASINH_LO = tuple(round_half_up(math.asinh((8 * k + 4) / 4096.0) * 512.0 / math.pi) for k in range(1024))
ASINH_HI = tuple(round_half_up(math.asinh((8192 + 32 * k + 16) / 4096.0) * 512.0 / math.pi) for k in range(768))

PATTERNS = tuple(mask for mask in range(64) if bin(mask).count("1") >= 4)
PATTERN_INDEX = {mask: p for p, mask in enumerate(PATTERNS)}


def pattern_index(mask):
    """Position of a hit mask among the 22 masks with four or more layers, ascending; None for other masks."""
    return PATTERN_INDEX.get(mask)


def _line_weights(xs):
    # rows of (N^T N)^-1 N^T for rows (1, x): intercept and slope
    s0 = float(len(xs))
    s1 = sum(xs)
    s2 = sum(x * x for x in xs)
    det = s0 * s2 - s1 * s1
    return [(s2 - s1 * x) / det for x in xs], [(s0 * x - s1) / det for x in xs]


def default_weights(kr=6088, r_t=1160, radii_mm=RADII_MM):
    """W[p][0..23] per pattern: unweighted least squares at the nominal radii, rounded and clamped to 16 bits."""
    bend = [sat16((kr * (2 * radius - r_t)) >> 10) / 4096.0 for radius in radii_mm]
    table = []
    for mask in PATTERNS:
        layers = [l for l in range(N_LAYERS) if mask >> l & 1]
        b_rows, a_rows = _line_weights([-bend[l] for l in layers])
        c_rows, d_rows = _line_weights([float(radii_mm[l]) for l in layers])
        row = [0] * N_WEIGHTS
        for k, l in enumerate(layers):
            row[l] = sat16(round_half_up(a_rows[k] * 2**14))
            row[6 + l] = sat16(round_half_up(b_rows[k] * 2**14))
            row[12 + l] = sat16(round_half_up(c_rows[k] * 2**14))
            row[18 + l] = sat16(round_half_up(d_rows[k] * 2**20))
        table.append(row)
    return table


WEIGHT_DEFAULT = default_weights()


# Configuration words

def word_mask(index):
    """Bits that exist in configuration word index."""
    if index in (W_KR, W_X_STEP, W_Z0_MAX):
        return 0xFFFF
    if index == W_R_T:
        return 0xFFF
    if index == W_CONTROL:
        return 0x107
    if index == W_CHI2_CUT:
        return 0xFFFFFF
    if index == W_SECTOR_PHI:
        return 0x3FF
    if index in (W_E_SHIFT, W_F_SHIFT):
        return 0x3FFFFFFF
    if W_WINDOW <= index < W_WINDOW + N_LAYERS * BEND_ENTRIES // 2:
        return 0x1F1F1F1F
    if W_WEIGHT <= index < W_WEIGHT + N_PATTERNS * N_WEIGHTS // 2:
        return 0xFFFFFFFF
    return 0


def default_x_step(n_qpt):
    return (131072 + 3 * n_qpt // 2) // (3 * n_qpt)


def set_window(words, layer, bend, first, last):
    """Writes window[layer][bend + 8] into a word list."""
    entry = bend + 8
    index = W_WINDOW + 8 * layer + entry // 2
    shift = 16 * (entry % 2)
    words[index] = (words[index] & ~(0x1F1F << shift)) | ((first & 0x1F) << shift) | ((last & 0x1F) << (shift + 8))


def set_weights(words, table):
    for p, row in enumerate(table):
        for j in range(N_WEIGHTS // 2):
            words[W_WEIGHT + 12 * p + j] = (row[2 * j] & 0xFFFF) | ((row[2 * j + 1] & 0xFFFF) << 16)


def default_words(n_qpt):
    """The 512 reset words of the shadow and live banks for a build with n_qpt columns."""
    words = [0] * CFG_WORDS
    words[W_KR] = 6088
    words[W_R_T] = 1160
    words[W_X_STEP] = default_x_step(n_qpt)
    words[W_CONTROL] = 5 | (1 << 8)
    words[W_CHI2_CUT] = 128
    words[W_Z0_MAX] = 3200
    words[W_SECTOR_PHI] = 0
    for l in range(N_LAYERS):
        words[W_E_SHIFT] |= 11 << (5 * l)
        words[W_F_SHIFT] |= (8 if l < 3 else 16) << (5 * l)
        for bend in range(-8, 8):
            set_window(words, l, bend, 0, n_qpt - 1)
    set_weights(words, WEIGHT_DEFAULT)
    return words


def bend_columns(layer, bend, n_qpt, x_step, widen=1):
    """Columns whose x range meets the x values that give this bend on this layer in the generator's bend model,
    widened by widen columns on each side. Returns (first, last), or (31, 0) when no column qualifies."""
    half = n_qpt // 2
    scale = BEND_K[layer] / (RADII_MM[layer] / 1000.0) * X_UNITS
    low = -math.inf if bend == -8 else (bend - 0.5) * scale
    high = math.inf if bend == 7 else (bend + 0.5) * scale
    first = 0 if low == -math.inf else math.floor(low / x_step) + half
    last = n_qpt - 1 if high == math.inf else math.ceil(high / x_step) - 1 + half
    first = max(0, first - widen)
    last = min(n_qpt - 1, last + widen)
    if first > last:
        return 31, 0
    return first, last


def software_words(n_qpt, n_phi=32, widen=1, overrides=None):
    """The default configuration as software computes it.

    These are the reset words (default_words) with the bend windows narrowed from the stimulus generator's bend
    model: on layer l a track with q/pT = x gives bend round(r_l x / k_l) clamped to -8..7, with k_l from
    BEND_AT_3GEV (a 3 GeV track bends by 4, 5, 6, 6, 6 and 6 strips from the inner layer out). Bend b is given by
    the x values from (b - 0.5) k_l / r_l to (b + 0.5) k_l / r_l (to infinity for the clamped values -8 and 7),
    and its window is the range of columns that meets those x values, widened by widen columns on each side and
    clipped to the array. A bend whose range misses every column gets the empty window (31, 0). n_phi does not
    change the words and is taken for symmetry with the build. overrides is an optional {index: value}.
    """
    del n_phi
    words = default_words(n_qpt)
    x_step = words[W_X_STEP]
    for l in range(N_LAYERS):
        for bend in range(-8, 8):
            first, last = bend_columns(l, bend, n_qpt, x_step, widen)
            set_window(words, l, bend, first, last)
    for index, value in (overrides or {}).items():
        words[index] = value & word_mask(index)
    return words


def words_crc(words):
    """CRC-32 of the 2048 bytes of words 0 to 511 as read back, least significant byte first."""
    data = b"".join((w & word_mask(i)).to_bytes(4, "little") for i, w in enumerate(words))
    return zlib.crc32(data) & 0xFFFFFFFF


Config = namedtuple("Config", "words kr r_t x_step min_layers dup_enable chi2_cut z0_max sector_phi e_shift f_shift "
                              "window weight")
Config.__doc__ = """One decoded bank. window[l][bend + 8] is (first, last); weight[p] holds the 24 signed weights."""


def decode(words):
    """Decodes 512 configuration words (unused bits ignored) into a Config."""
    w = [words[i] & word_mask(i) if i < len(words) else 0 for i in range(CFG_WORDS)]
    window = []
    for l in range(N_LAYERS):
        entries = []
        for entry in range(BEND_ENTRIES):
            value = w[W_WINDOW + 8 * l + entry // 2] >> (16 * (entry % 2))
            entries.append((value & 0x1F, (value >> 8) & 0x1F))
        window.append(tuple(entries))
    weight = []
    for p in range(N_PATTERNS):
        row = []
        for j in range(N_WEIGHTS):
            row.append(sext(w[W_WEIGHT + 12 * p + j // 2] >> (16 * (j % 2)), 16))
        weight.append(tuple(row))
    return Config(
        words=tuple(w), kr=w[W_KR], r_t=w[W_R_T], x_step=w[W_X_STEP], min_layers=w[W_CONTROL] & 7,
        dup_enable=bool(w[W_CONTROL] >> 8 & 1), chi2_cut=w[W_CHI2_CUT], z0_max=w[W_Z0_MAX],
        sector_phi=w[W_SECTOR_PHI], e_shift=tuple((w[W_E_SHIFT] >> (5 * l)) & 0x1F for l in range(N_LAYERS)),
        f_shift=tuple((w[W_F_SHIFT] >> (5 * l)) & 0x1F for l in range(N_LAYERS)), window=tuple(window),
        weight=tuple(weight))


# Stubs

Stub = namedtuple("Stub", "id r phi z bend")
Stub.__doc__ = """One kept stub: ID on its layer, r (0.5 mm), phi (signed, 2 pi / 2^17), z (signed, mm), bend."""


def stub_fields(word):
    """(r, phi, z, bend) of a stub word."""
    return (word >> 14) & 0xFFF, sext(word, 14), sext(word >> 26, 12), sext(word >> 38, 4)


def stub_word(r, phi, z, bend):
    return (phi & 0x3FFF) | ((r & 0xFFF) << 14) | ((z & 0xFFF) << 26) | ((bend & 0xF) << 38)


# Hough fill

def row_shift(n_phi):
    return 4 + (16384 // n_phi).bit_length() - 1


def bend_terms(cfg, r):
    """(g, u) of a stub at radius r."""
    g = sat16((cfg.kr * (r - cfg.r_t)) >> 10)
    u = sat16((g * cfg.x_step) >> 12)
    return g, u


def stub_rows(cfg, n_qpt, n_phi, layer, stub):
    """{column: rows} that a stub fills, rows inside the array only."""
    half = n_qpt // 2
    shift = row_shift(n_phi)
    _, u = bend_terms(cfg, stub.r)
    first, last = cfg.window[layer][stub.bend + 8]
    edges = [((stub.phi << 4) + (e - half) * u + 131072) >> shift for e in range(n_qpt + 1)]
    fills = {}
    for c in range(n_qpt):
        if not first <= c <= last:
            continue
        lo = min(edges[c], edges[c + 1])
        rows = [lo] if max(edges[c], edges[c + 1]) == lo else [lo, lo + 1]
        rows = [w for w in rows if 0 <= w < n_phi]
        if rows:
            fills[c] = rows
    return fills


Candidate = namedtuple("Candidate", "column row hits ids")
Candidate.__doc__ = """A candidate cell: hits[l] is h of layer l, ids[l] is (id0, id1), 0 where unused."""

Lane = namedtuple("Lane", "candidates count truncated")
Lane.__doc__ = """Candidates of one lane in readout order (all of them; the first 64 are fitted), their number and
max(0, count - 64)."""

HoughResult = namedtuple("HoughResult", "cells overflow lanes")
HoughResult.__doc__ = """cells[c][w][l] is (h, id0, id1) with unused IDs 0, overflow the cell overflows of the
array, lanes the two Lane tuples."""


def min_layers_of(cfg):
    return max(4, min(cfg.min_layers, 6))


def hough(cfg, n_qpt, n_phi, stubs_per_layer):
    """Fills the Hough array with the kept stubs of one event and reads out its candidates.

    cfg is a decoded bank (decode), stubs_per_layer six lists of (id, r, phi, z, bend) in ID order.
    """
    filled = {}
    overflow = 0
    for layer in range(N_LAYERS):
        for stub in stubs_per_layer[layer]:
            stub = Stub(*stub)
            for c, rows in stub_rows(cfg, n_qpt, n_phi, layer, stub).items():
                for w in rows:
                    cell = filled.get((c, w))
                    if cell is None:
                        cell = filled[(c, w)] = [[0, 0, 0] for _ in range(N_LAYERS)]
                    entry = cell[layer]
                    if entry[0] == 0:
                        entry[0], entry[1] = 1, stub.id
                    elif entry[0] == 1:
                        entry[0], entry[2] = 2, stub.id
                    else:
                        entry[0] = 3
                        overflow += 1

    empty = ((0, 0, 0),) * N_LAYERS
    cells = [[empty] * n_phi for _ in range(n_qpt)]
    for (c, w), cell in filled.items():
        cells[c][w] = tuple(tuple(entry) for entry in cell)

    need = min_layers_of(cfg)
    half = n_qpt // 2
    lanes = []
    for lane in range(N_LANES):
        found = []
        for (c, w) in filled:
            if (c >= half) != bool(lane):
                continue
            layers = cells[c][w]
            if sum(1 for h, _, _ in layers if h) >= need:
                found.append(Candidate(c, w, tuple(h for h, _, _ in layers),
                                       tuple((id0, id1) for _, id0, id1 in layers)))
        # outward from q/pT = 0, then by row
        found.sort(key=lambda cand: (abs(2 * cand.column - n_qpt + 1), cand.row))
        lanes.append(Lane(found, len(found), max(0, len(found) - LANE_TRACKS)))
    return HoughResult(cells, overflow, lanes)


# Fit

FitResult = namedtuple("FitResult", "outcome g u rr selected rr_sel pattern pattern_index dx dphi z0 t e f chi2 "
                                    "x_fit phi_fit word")
FitResult.__doc__ = """Outcome 'kept', 'rejected' or 'duplicate' and every intermediate value, per layer where
listed: g[l], u[l] of the selected stub (0 outside P), rr[l] the rr of id0 and id1 as present (tuple), selected[l]
the selected ID or None, rr_sel[l] the selected rr (0 outside P), pattern the mask P, e[l] and f[l] (0 outside P).
word is the track word as it would be sent, computed for every outcome."""


def cell_centre(n_phi, row):
    rs = 16384 // n_phi
    return row * rs + rs // 2 - 8192


def fit(cfg, n_qpt, n_phi, candidate, stubs_per_layer):
    """Fits one candidate (a Candidate or (column, row, hits, ids)) with the stubs of its event."""
    column, row, hits, ids = candidate
    rs = 16384 // n_phi
    phi_c = cell_centre(n_phi, row)
    centre = 2 * column - n_qpt + 1
    by_id = [{Stub(*s).id: Stub(*s) for s in stubs_per_layer[l]} for l in range(N_LAYERS)]

    g_sel = [0] * N_LAYERS
    u_sel = [0] * N_LAYERS
    rr_all = []
    selected = [None] * N_LAYERS
    rr_sel = [0] * N_LAYERS
    z_sel = [0] * N_LAYERS
    r_sel = [0] * N_LAYERS
    mask = 0
    for l in range(N_LAYERS):
        h = hits[l]
        picks = [ids[l][0]] if h == 1 else list(ids[l]) if h >= 2 else []
        values = []
        best = None
        for stub_id in picks:
            stub = by_id[l][stub_id]
            g, u = bend_terms(cfg, stub.r)
            rr = sat16(((stub.phi - phi_c) << 4) + ((centre * u) >> 1))
            values.append(rr)
            if best is None or abs(rr) < abs(best[0]):
                best = (rr, stub, g, u)
        rr_all.append(tuple(values))
        if best is not None:
            mask |= 1 << l
            rr_sel[l], stub, g_sel[l], u_sel[l] = best
            selected[l] = stub.id
            z_sel[l] = stub.z
            r_sel[l] = stub.r

    p = pattern_index(mask)
    if p is None:
        raise ValueError("candidate with hit mask %02x has fewer than four layers" % mask)
    weights = cfg.weight[p]
    dx = sat16(sum(weights[l] * rr_sel[l] for l in range(N_LAYERS)) >> 14)
    dphi = sat16(sum(weights[6 + l] * rr_sel[l] for l in range(N_LAYERS)) >> 14)
    z0 = sat16(sum(weights[12 + l] * z_sel[l] for l in range(N_LAYERS)) >> 10)
    t = sat16(sum(weights[18 + l] * z_sel[l] for l in range(N_LAYERS)) >> 8)

    e = [0] * N_LAYERS
    f = [0] * N_LAYERS
    chi2 = 0
    for l in range(N_LAYERS):
        if not mask >> l & 1:
            continue
        e[l] = sat16(rr_sel[l] - dphi + ((g_sel[l] * dx) >> 12))
        f[l] = sat16((z_sel[l] << 4) - z0 - ((r_sel[l] * t) >> 9))
        chi2 += min((e[l] * e[l]) >> cfg.e_shift[l], CHI2_TERM_MAX) + min((f[l] * f[l]) >> cfg.f_shift[l],
                                                                             CHI2_TERM_MAX)

    x_c = (centre * cfg.x_step) >> 1
    x_fit = x_c + dx
    phi_fit = (phi_c << 4) + dphi
    if chi2 > cfg.chi2_cut or abs(z0) > cfg.z0_max:
        outcome = "rejected"
    else:
        x_lo = (column - n_qpt // 2) * cfg.x_step
        phi_lo = (row * rs - 8192) << 4
        inside = x_lo <= x_fit < x_lo + cfg.x_step and phi_lo <= phi_fit < phi_lo + 16 * rs
        outcome = "duplicate" if cfg.dup_enable and not inside else "kept"
    word = track_word(cfg, mask, chi2, x_fit, phi_fit, t, z0)
    return FitResult(outcome, tuple(g_sel), tuple(u_sel), tuple(rr_all), tuple(selected), tuple(rr_sel), mask, p,
                     dx, dphi, z0, t, tuple(e), tuple(f), chi2, x_fit, phi_fit, word)


# Track word

def pt_field(x_fit):
    """pT in 0.25 GeV counts from x_fit in 2^-16 GeV^-1."""
    n = min(abs(x_fit), 65536)
    if n == 0:
        return 65535
    p = n.bit_length() - 1
    i = ((n << (16 - p)) >> 8) % 256
    return min(65535, RECIP[i] >> p)


def eta_field(t):
    """Signed eta in 2 pi / 1024 counts from tan(lambda) in 2^-12."""
    a = min(abs(t), 32767)
    value = ASINH_LO[a >> 3] if a < 8192 else ASINH_HI[(a - 8192) >> 5]
    return -value if t < 0 else value


def phi_field(cfg, phi_fit, x_fit):
    """Global phi at r = 0 in 2 pi / 1024 counts; phi_fit is (phi_c << 4) + dphi."""
    krt = (cfg.kr * cfg.r_t) >> 10
    phi0 = phi_fit + ((krt * x_fit) >> 12)
    return (((phi0 + 1024) >> 11) + cfg.sector_phi) % 1024


def z0_field(z0):
    return max(-512, min(511, (z0 + 4) >> 3))


def quality_field(mask, chi2, chi2_cut):
    qc = 3 if chi2 <= chi2_cut >> 3 else 2 if chi2 <= chi2_cut >> 2 else 1 if chi2 <= chi2_cut >> 1 else 0
    return 4 * (bin(mask).count("1") - 3) + qc


def track_word(cfg, mask, chi2, x_fit, phi_fit, t, z0):
    """The output object word of a fitted track: cfg the event's bank, mask the hit pattern P, chi2, x_fit
    (2^-16 GeV^-1), phi_fit = (phi_c << 4) + dphi, t (2^-12) and z0 (1/16 mm)."""
    return (pt_field(x_fit) | ((eta_field(t) & 0x3FF) << 16) | (phi_field(cfg, phi_fit, x_fit) << 26) |
            ((z0_field(z0) & 0x3FF) << 36) | (quality_field(mask, chi2, cfg.chi2_cut) << 46) |
            (int(x_fit < 0) << 50) | ((mask & 0x3F) << 51))


def track_fields(word):
    """(pt, eta, phi, z0, quality, charge, mask) of a track word."""
    return (word & 0xFFFF, sext(word >> 16, 10), (word >> 26) & 0x3FF, sext(word >> 36, 10), (word >> 46) & 0xF,
            (word >> 50) & 1, (word >> 51) & 0x3F)


# One event through the datapath

EventResult = namedtuple("EventResult", "hough fits tracks counts")
EventResult.__doc__ = """hough the HoughResult, fits[k] the FitResult of the fitted candidates of lane k in order,
tracks[k] the kept track words of lane k, counts a dict of per-lane lists (candidates, truncated, rejected,
duplicates, tracks) and the overflow."""


def evaluate(cfg, n_qpt, n_phi, stubs_per_layer):
    """Hough fill, readout and fit of one event's kept stubs under one decoded bank."""
    result = hough(cfg, n_qpt, n_phi, stubs_per_layer)
    fits = []
    tracks = []
    counts = {"overflow": result.overflow, "candidates": [], "truncated": [], "rejected": [], "duplicates": [],
              "tracks": []}
    for lane in result.lanes:
        lane_fits = [fit(cfg, n_qpt, n_phi, cand, stubs_per_layer) for cand in lane.candidates[:LANE_TRACKS]]
        fits.append(lane_fits)
        tracks.append([f.word for f in lane_fits if f.outcome == "kept"])
        counts["candidates"].append(lane.count)
        counts["truncated"].append(lane.truncated)
        counts["rejected"].append(sum(1 for f in lane_fits if f.outcome == "rejected"))
        counts["duplicates"].append(sum(1 for f in lane_fits if f.outcome == "duplicate"))
        counts["tracks"].append(len(tracks[-1]))
    return EventResult(result, fits, tracks, counts)


# Timeline

COPY_WORDS = 512


class Build:
    """Build parameters of one test."""

    def __init__(self, n_qpt=16, n_phi=32, n_stubs=64, orbit_bx=72):
        if n_qpt % 2 or not 8 <= n_qpt <= 32:
            raise ValueError("N_QPT must be even, 8 to 32")
        if n_phi & (n_phi - 1) or not 16 <= n_phi <= 64:
            raise ValueError("N_PHI must be a power of two, 16 to 64")
        if not 16 <= n_stubs <= 64:
            raise ValueError("N_STUBS out of range")
        if orbit_bx % 6 or orbit_bx < 36:
            raise ValueError("ORBIT_BX must be a multiple of 6, at least 36")
        self.n_qpt = n_qpt
        self.n_phi = n_phi
        self.n_stubs = n_stubs
        self.orbit_bx = orbit_bx
        self.orbit_cycles = orbit_bx * BX_CYCLES


class Apb(stimulus.Apb):
    """One APB transfer, given by its access cycle."""


class Stimulus(stimulus.Stimulus):
    apb_class = Apb
    word_mask = 2**64 - 1

    def header_lines(self):
        b = self.build
        return ["P N_QPT %d" % b.n_qpt, "P N_PHI %d" % b.n_phi, "P N_STUBS %d" % b.n_stubs,
                "P ORBIT_BX %d" % b.orbit_bx]


class Event(block_model.Event):
    """One processed slot: its tag, bank and stubs as taken from the links."""

    def __init__(self, slot, start, bx, learned, expected_id, bank, epoch, words):
        super().__init__(slot, start, bx, learned, expected_id, bank, epoch, words, N_LAYERS, HEADER_CYCLE)
        self.stubs = [[] for _ in range(N_LAYERS)]


class Model(block_model.Model):
    """Replays a stimulus cycle by cycle and gives the expected lines and APB results."""

    N_LINKS = N_LAYERS
    MAJORITY = 4
    CFG_WORDS = CFG_WORDS
    BLOCK_ID = BLOCK_ID
    EVENT_COUNTERS = EVENT_COUNTERS
    REG_CNT_TIMING = REG_CNT_TIMING
    REG_CNT_APPLIED = REG_CNT_APPLIED
    REG_CNT_COMMITS_REJECTED = REG_CNT_COMMITS_REJECTED
    SHADOW_BASE = SHADOW_BASE
    LIVE_BASE = LIVE_BASE

    word_mask = staticmethod(word_mask)
    words_crc = staticmethod(words_crc)

    @classmethod
    def defaults_for(cls, build):
        return default_words(build.n_qpt)

    @classmethod
    def delay_for(cls, build):
        return HEADER_CYCLE

    @classmethod
    def frame_words_for(cls, build):
        return LANE_TRACKS

    @staticmethod
    def link_type(link):
        return STUB_TYPE_BASE + link

    def decode(self, words):
        return decode(words)

    def build_words(self):
        build = self.build
        return build.n_qpt | (build.n_phi << 8) | (build.n_stubs << 16), LANE_TRACKS | (build.orbit_bx << 16)

    def new_event(self, slot, start, bx, learned, expected_id, bank, epoch, words):
        return Event(slot, start, bx, learned, expected_id, bank, epoch, words)

    def take(self, event, link, index, word):
        if index >= self.build.n_stubs:
            return True
        event.stubs[link].append(Stub(index, *stub_fields(word)))
        return False

    def evaluate(self, event):
        return evaluate(self.config(event.words), self.build.n_qpt, self.build.n_phi, event.stubs)

    def event_counts(self, event):
        counts = event.result.counts
        values = {"events": 1, "dropped": event.dropped, "overflow": counts["overflow"]}
        for key in ("candidates", "truncated", "rejected", "duplicates", "tracks"):
            values[key] = sum(counts[key])
        for link, flags in enumerate(event.flags()):
            values["link%d" % link] = int(any(flags))
        return values

    # expected file

    def header_word(self, event, link):
        flags = event.flags()
        short = any(f[0] for f in flags)
        long_ = any(f[1] for f in flags)
        misaligned = any(f[2] for f in flags)
        return (len(event.result.tracks[link]) | (event.epoch << 8) | (int(not event.learned) << 16) |
                (int(short) << 17) | (int(long_) << 18) | (int(misaligned) << 19) | (int(event.timing_err) << 20) |
                (event.bx << 32) | (event.event_id << 44) | (TRACK_TYPE << 60))

    def status_fields(self, event):
        flags = 0
        for link, (short, long_, misaligned) in enumerate(event.flags()):
            flags |= (int(short) | (int(long_) << 1) | (int(misaligned) << 2)) << (3 * link)
        counts = event.result.counts
        return (event.event_id, event.bx, event.epoch, int(event.learned), flags, int(event.timing_err),
                event.dropped, counts["overflow"], counts["candidates"], counts["truncated"], counts["rejected"],
                counts["duplicates"], counts["tracks"])

    def frames(self, event):
        return [(self.header_word(event, link), event.result.tracks[link]) for link in range(N_LANES)]

    def status_text(self, event):
        (event_id, bx, epoch, learned, flags, timing_err, dropped, overflow, cand, trunc, rej, dup,
         trk) = self.status_fields(event)
        return "%d %d %d %d %05x %d %d %d %d %d %d %d %d %d %d %d %d %d" % (
            event_id, bx, epoch, learned, flags, timing_err, dropped, overflow, cand[0], cand[1], trunc[0], trunc[1],
            rej[0], rej[1], dup[0], dup[1], trk[0], trk[1])
