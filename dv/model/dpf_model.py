"""Reference model of Dahlia-PF at the ports.

The model replays a stimulus cycle by cycle for everything that depends on time (timing lock, link frames, event ID
learning, APB, commits and resets) and then evaluates every event with plain stage functions over Python objects.
Unit testbenches can call one stage (regionize, vertex, link_region, puppi_region, sort_event, frame) on their own.
"""

import bisect
import math
import os
import sys
import zlib
from collections import namedtuple

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "common"))

import regfile_model as regs  # noqa: E402
import stimulus  # noqa: E402

# Schedule
BX_CYCLES = stimulus.BX_CYCLES
APB_SPACING = stimulus.APB_SPACING
SLOT_BX = 6
SLOT_CYCLES = 66
LINK_WINDOW = 16
MAX_LINK_OBJ = 64
DEADLINE = 79
FRAME_WORDS = 66

# Sizes
N_LINKS = 5
N_HAD = 16
N_EM = 12
N_MU = 4
N_OUT = 64
N_REGION_CANDS = 32
MAX_REGIONS = 9
DELTA_CAP = 127
CFG_WORDS = 256
LINK_TYPE = (1, 1, 2, 3, 4)
LINK_KIND = ("trk", "trk", "had", "em", "mu")

# Candidate types
CT_CHARGED = 1
CT_ELECTRON = 2
CT_MUON = 3
CT_PHOTON = 4
CT_NEUTRAL = 5

# Registers
REG_ID = 0x000
REG_BUILD0 = 0x004
REG_BUILD1 = 0x008
REG_CTRL = 0x00C
REG_STATUS = 0x010
REG_EXPECTED_CRC = 0x014
REG_LAST_CRC = 0x018
REG_IRQ_STATUS = 0x020
REG_IRQ_MASK = 0x024
REG_CNT_EVENTS = 0x040
REG_CNT_DROPS = 0x044
REG_CNT_OUTSIDE = 0x048
REG_CNT_REGZ_TRUNC = 0x04C
REG_CNT_REGION_TRUNC = 0x050
REG_CNT_SECTOR_TRUNC = 0x054
REG_CNT_PILEUP = 0x058
REG_CNT_TIMING = 0x05C
REG_CNT_APPLIED = 0x060
REG_CNT_REJECTED = 0x064
REG_CNT_LINK_BASE = 0x068
REG_CNT_BOUNDARY = 0x07C
SHADOW_BASE = 0x400
LIVE_BASE = 0x800
BLOCK_ID = 0x44504601

EVENT_COUNTERS = {
    REG_CNT_EVENTS: "events",
    REG_CNT_DROPS: "drops",
    REG_CNT_OUTSIDE: "outside",
    REG_CNT_REGZ_TRUNC: "regz_trunc",
    REG_CNT_REGION_TRUNC: "region_trunc",
    REG_CNT_SECTOR_TRUNC: "sector_trunc",
    REG_CNT_PILEUP: "pileup",
    REG_CNT_BOUNDARY: "boundary",
}
for _link in range(N_LINKS):
    EVENT_COUNTERS[REG_CNT_LINK_BASE + 4 * _link] = "link%d" % _link

COPY_WORDS = 256
LEARN_SHOWN = regs.LEARN_SHOWN

# IRQ_STATUS bits
IRQ_APPLIED = 0x1
IRQ_REJECTED = 0x2
IRQ_LINK = 0x4
IRQ_TIMING = 0x8


class ModelAmbiguity(Exception):
    """The stimulus asks for a result that the specification does not fix."""


# Constant tables

RECIP = [round(65536.0 / (64 + k + 0.5)) for k in range(64)]
LOG2 = [round(4096.0 * math.log2(1.0 + (k + 0.5) / 128)) for k in range(128)]
WEIGHT_DEFAULT = [round(256.0 * math.erf(((i + 0.5) / 64.0) / math.sqrt(2.0))) for i in range(256)]


class Build:
    def __init__(self, n_regions=6, n_trk=24, orbit_bx=3564):
        if not 4 <= n_regions <= 9:
            raise ValueError("N_REGIONS out of range")
        if not 16 <= n_trk <= 32:
            raise ValueError("N_TRK out of range")
        if orbit_bx % 6 or orbit_bx < 36:
            raise ValueError("ORBIT_BX must be a multiple of 6, at least 36")
        self.n_regions = n_regions
        self.n_trk = n_trk
        self.orbit_bx = orbit_bx
        self.lanes = (n_regions + 5) // 6
        self.lane_regions = (n_regions + self.lanes - 1) // self.lanes
        self.out_offset = 5 + 11 * (self.lane_regions - 1) + 48 + 48 + 24 + 65
        self.orbit_cycles = orbit_bx * BX_CYCLES

    def last_cycle(self, start):
        return start + DEADLINE + self.out_offset


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def leading_one(value):
    return value.bit_length() - 1 if value else 0


# Configuration words

def word_mask(index):
    if index == 0:
        return 0xFFFF
    if index in (1, 2, 3):
        return 0x3FFF
    if index == 4:
        return 0xFFFFFFFF
    if index == 5:
        return 0xFF
    if index == 6:
        return 0x3FF
    if index == 7:
        return 0x3FFF3FFF
    if index in (8, 9):
        return 0xFFFF
    if 16 <= index < 16 + 4 * MAX_REGIONS:
        return (0x03FF03FF, 0x03FF03FF, 0xFFFFFFFF, 0)[(index - 16) % 4]
    if 64 <= index < 128:
        return 0xFFFFFFFF
    if 128 <= index < 256:
        return 0x01FF01FF
    return 0


def res_default(kind):
    table = []
    for eta_bin in range(4):
        for e_bin in range(16):
            if kind == "had":
                table.append(((1 << e_bin) >> 1) + 16 + 4 * eta_bin)
            else:
                table.append(((1 << e_bin) >> 2) + 8 + 2 * eta_bin)
    return table


def default_words(n_regions):
    words = [0] * CFG_WORDS
    words[0] = 40 | (40 << 8)
    words[1] = 400
    words[2] = 256
    words[3] = 1600
    words[4] = 8 | (400 << 16)
    words[5] = 1 | (3 << 4)
    words[6] = 20
    words[7] = 4096 | (16 << 16)
    words[8] = -8192 & 0xFFFF
    words[9] = 4
    for r in range(n_regions):
        words[16 + 4 * r] = (-256 & 0x3FF) | (255 << 16)
        words[17 + 4 * r] = (1024 * r // n_regions) | ((1024 * (r + 1) // n_regions - 1) << 16)
        words[18 + 4 * r] = 4096 | (2048 << 16)
    for j, table in ((64, res_default("had")), (96, res_default("em")), (128, WEIGHT_DEFAULT)):
        for i in range(len(table) // 2):
            words[j + i] = table[2 * i] | (table[2 * i + 1] << 16)
    return words


def words_crc(words):
    data = b"".join((w & word_mask(i)).to_bytes(4, "little") for i, w in enumerate(words))
    return zlib.crc32(data) & 0xFFFFFFFF


RegionBounds = namedtuple("RegionBounds", "eta_lo eta_hi phi_lo phi_hi median inv_rms")


class Config:
    """One decoded configuration bank."""

    def __init__(self, words):
        w = [v & word_mask(i) for i, v in enumerate(words)]
        self.words = tuple(w)
        self.halo_eta = w[0] & 0xFF
        self.halo_phi = (w[0] >> 8) & 0xFF
        self.cone_mu = w[1]
        self.cone_em = w[2]
        self.cone_had = w[3]
        self.vtx_pt_min = w[4] & 0xFFFF
        self.vtx_pt_max = w[4] >> 16
        self.vtx_qual_min = w[5] & 0xF
        self.vtx_window = (w[5] >> 4) & 0xF
        self.dz_cut = w[6]
        self.cone_pu = w[7] & 0x3FFF
        self.dr2_min = w[7] >> 16
        self.alpha_floor = sext(w[8], 16)
        self.min_wpt = w[9]
        self.regions = []
        for r in range(MAX_REGIONS):
            base = 16 + 4 * r
            self.regions.append(RegionBounds(
                sext(w[base], 10), sext(w[base] >> 16, 10),
                w[base + 1] & 0x3FF, (w[base + 1] >> 16) & 0x3FF,
                sext(w[base + 2], 16), w[base + 2] >> 16))
        self.res_had = self._pairs(w, 64, 32, 0xFFFF)
        self.res_em = self._pairs(w, 96, 32, 0xFFFF)
        self.weight = self._pairs(w, 128, 128, 0x1FF)

    @staticmethod
    def _pairs(words, base, count, mask):
        table = []
        for j in range(count):
            table.append(words[base + j] & mask)
            table.append((words[base + j] >> 16) & mask)
        return table


# Objects and candidates

Obj = namedtuple("Obj", "pt eta phi z0 qual link index")


def decode(word, link, index):
    return Obj(word & 0xFFFF, sext(word >> 16, 10), (word >> 26) & 0x3FF, sext(word >> 36, 10),
               (word >> 46) & 0xF, link, index)


def encode(pt, eta, phi, z0=0, qual=0):
    return (pt & 0xFFFF) | ((eta & 0x3FF) << 16) | ((phi & 0x3FF) << 26) | ((z0 & 0x3FF) << 36) | \
        ((qual & 0xF) << 46)


def header_word(link, count, bx, event_id):
    return (count & 0xFF) | ((bx & 0xFFF) << 32) | ((event_id & 0xFFFF) << 44) | (LINK_TYPE[link] << 60)


class Cand:
    """members holds (link, index, home) of every object the candidate represents, its position object first."""

    __slots__ = ("ctype", "pt", "eta", "phi", "z0", "nobj", "halo", "removed", "slot", "members")

    def __init__(self, ctype, pt, eta, phi, z0, nobj, slot, halo=False, members=None):
        self.ctype = ctype
        self.pt = pt
        self.eta = eta
        self.phi = phi
        self.z0 = z0
        self.nobj = nobj
        self.slot = slot
        self.halo = halo
        self.removed = False
        self.members = members

    def __repr__(self):
        return "Cand(t%d pt%d eta%d phi%d z%d n%d s%d%s%s)" % (
            self.ctype, self.pt, self.eta, self.phi, self.z0, self.nobj, self.slot,
            " halo" if self.halo else "", " removed" if self.removed else "")


def dr2(eta_a, phi_a, eta_b, phi_b):
    d_eta = min(abs(eta_a - eta_b), DELTA_CAP)
    d_phi = min(abs(sext(phi_a - phi_b, 10)), DELTA_CAP)
    return d_eta * d_eta + d_phi * d_phi


# Regionizer

def in_core(obj, bounds):
    return (bounds.eta_lo <= obj.eta <= bounds.eta_hi and
            ((obj.phi - bounds.phi_lo) & 0x3FF) <= ((bounds.phi_hi - bounds.phi_lo) & 0x3FF))


def in_extended(obj, bounds, halo_eta, halo_phi):
    return (bounds.eta_lo - halo_eta <= obj.eta <= bounds.eta_hi + halo_eta and
            ((obj.phi - bounds.phi_lo + halo_phi) & 0x3FF) <=
            ((bounds.phi_hi - bounds.phi_lo) & 0x3FF) + 2 * halo_phi)


class Region:
    """Kept entries of one region, each list in object-index order, with a home flag per entry."""

    def __init__(self):
        self.tracks = []
        self.home = []
        self.had = []
        self.had_home = []
        self.em = []
        self.em_home = []
        self.mu = []
        self.mu_home = []

    def entries(self, kind):
        return self.tracks if kind == "trk" else getattr(self, kind)

    def home_flags(self, kind):
        # Entries without a flag are home objects, as in benches that fill only the track flags
        flags = self.home if kind == "trk" else getattr(self, kind + "_home")
        return [flags[i] if i < len(flags) else True for i in range(len(self.entries(kind)))]


def canonical(link_objects):
    """Objects of the accepted frames in canonical order."""
    objects = []
    depth = max((len(objs) for objs in link_objects), default=0)
    for i in range(depth):
        for link in range(N_LINKS):
            if i < len(link_objects[link]):
                objects.append(link_objects[link][i])
    return objects


def home_region(obj, cfg, n_regions):
    for r in range(n_regions):
        if in_core(obj, cfg.regions[r]):
            return r
    return None


def regionize(objects, cfg, build):
    """Returns the regions, the outside count and the regionizer truncations per region."""
    n_regions = build.n_regions
    bounds = cfg.regions[:n_regions]
    entries = [{"trk": [], "had": [], "em": [], "mu": []} for _ in range(n_regions)]
    outside = 0
    for obj in objects:
        kind = LINK_KIND[obj.link]
        home = home_region(obj, cfg, n_regions)
        if home is None:
            outside += 1
        else:
            entries[home][kind].append((obj, True))
        for r in range(n_regions):
            if r != home and in_extended(obj, bounds[r], cfg.halo_eta, cfg.halo_phi):
                entries[r][kind].append((obj, False))

    regions = []
    regz_trunc = [0] * n_regions
    limits = {"trk": build.n_trk, "had": N_HAD, "em": N_EM, "mu": N_MU}
    for r in range(n_regions):
        region = Region()
        for kind, limit in limits.items():
            # home entries first, then pT; the stable sort keeps canonical order on ties
            ordered = sorted(entries[r][kind], key=lambda entry: (not entry[1], -entry[0].pt))
            regz_trunc[r] += sum(1 for _, home in ordered[limit:] if home)
            kept = ordered[:limit]
            if kind == "trk":
                region.tracks = [obj for obj, _ in kept]
                region.home = [home for _, home in kept]
            else:
                setattr(region, kind, [obj for obj, _ in kept])
                setattr(region, kind + "_home", [home for _, home in kept])
        regions.append(region)
    return regions, outside, regz_trunc


# Vertex

def vertex(tracks, cfg):
    """Vertex z0 of all tracks of the accepted frames, 0 when empty."""
    bins = [0] * 64
    for trk in tracks:
        if trk.pt >= cfg.vtx_pt_min and trk.qual >= cfg.vtx_qual_min:
            bins[(trk.z0 + 512) >> 4] += min(trk.pt, cfg.vtx_pt_max)
    if not any(bins):
        return 0
    width = max(cfg.vtx_window, 1)
    best_sum = -1
    best_bin = 0
    for b in range(64 - width + 1):
        total = sum(bins[b:b + width])
        if total > best_sum:
            best_sum = total
            best_bin = b
    return 16 * best_bin + 8 * width - 512


# Linker

def threshold(table, pt, eta):
    eta_bin = min(abs(eta) >> 7, 3)
    return table[16 * eta_bin + leading_one(pt)]


def best_match(obj, targets, indices, cone):
    best = None
    best_d = None
    for i in indices:
        d = dr2(obj.eta, obj.phi, targets[i].eta, targets[i].phi)
        if d <= cone and (best_d is None or d < best_d):
            best = i
            best_d = d
    return best, best_d


def make_cand(ctype, pt, z0, slot, position, *linked):
    """Candidate placed at its position object; position and linked are (obj, home) pairs."""
    members = tuple((obj.link, obj.index, home) for obj, home in (position,) + linked)
    nobj = sum(1 for _, _, home in members if home)
    obj = position[0]
    return Cand(ctype, pt, obj.eta, obj.phi, z0, nobj, slot, halo=not position[1], members=members)


def absorb(cand, cluster):
    cand.members = cand.members + ((cluster[0].link, cluster[0].index, cluster[1]),)
    cand.nobj += int(cluster[1])


def link_region(region, cfg, build):
    """Candidates of one region keyed by slot. Home and halo entries link alike."""
    n_trk = build.n_trk
    tracks = region.tracks
    every_track = range(len(tracks))
    trk = list(zip(tracks, region.home_flags("trk")))
    had = list(zip(region.had, region.home_flags("had")))
    em = list(zip(region.em, region.home_flags("em")))
    mu = list(zip(region.mu, region.home_flags("mu")))
    had_base = n_trk
    em_base = n_trk + N_HAD
    mu_base = n_trk + N_HAD + N_EM
    cands = {}

    # muons
    mu_claims = {}
    for m, (muon, _) in enumerate(mu):
        t, d = best_match(muon, tracks, every_track, cfg.cone_mu)
        if t is not None and (t not in mu_claims or d < mu_claims[t][0]):
            mu_claims[t] = (d, m)
    mu_track = {m: t for t, (_, m) in mu_claims.items()}
    for m, muon in enumerate(mu):
        if m in mu_track:
            t = mu_track[m]
            cands[t] = make_cand(CT_MUON, tracks[t].pt, tracks[t].z0, t, trk[t], muon)
        else:
            cands[mu_base + m] = make_cand(CT_MUON, muon[0].pt, 0, mu_base + m, muon)

    # EM clusters
    em_claims = {}
    for e, (cluster, _) in enumerate(em):
        t, d = best_match(cluster, tracks, every_track, cfg.cone_em)
        if t is None or t in mu_claims:
            continue
        if t not in em_claims or d < em_claims[t][0]:
            em_claims[t] = (d, e)
    em_track = {e: t for t, (_, e) in em_claims.items()}
    for e, cluster in enumerate(em):
        slot = em_base + e
        pt = cluster[0].pt
        if e in em_track:
            t = em_track[e]
            excess = pt - tracks[t].pt
            if excess > threshold(cfg.res_em, pt, cluster[0].eta):
                cands[slot] = make_cand(CT_PHOTON, excess, 0, slot, cluster)
                cands[t] = make_cand(CT_CHARGED, tracks[t].pt, tracks[t].z0, t, trk[t])
            else:
                cands[t] = make_cand(CT_ELECTRON, tracks[t].pt, tracks[t].z0, t, trk[t], cluster)
        else:
            cands[slot] = make_cand(CT_PHOTON, pt, 0, slot, cluster)

    # remaining tracks and hadronic clusters
    pickers = {}
    for t in every_track:
        if t in mu_claims or t in em_claims:
            continue
        cands[t] = make_cand(CT_CHARGED, tracks[t].pt, tracks[t].z0, t, trk[t])
        h, _ = best_match(tracks[t], region.had, range(len(region.had)), cfg.cone_had)
        if h is not None:
            pickers.setdefault(h, []).append(t)
    for h, cluster in enumerate(had):
        slot = had_base + h
        pt = cluster[0].pt
        if h in pickers:
            excess = pt - sum(tracks[t].pt for t in pickers[h])
            if excess > threshold(cfg.res_had, pt, cluster[0].eta):
                cands[slot] = make_cand(CT_NEUTRAL, excess, 0, slot, cluster)
            else:
                absorb(cands[min(pickers[h])], cluster)
        else:
            cands[slot] = make_cand(CT_NEUTRAL, pt, 0, slot, cluster)
    return cands


# Pile-up weighting

def norm(value):
    lead = value.bit_length() - 1
    if lead >= 9:
        return value >> (lead - 9), lead - 9
    return value << (9 - lead), lead - 9


def pt2_term(pt, d, dr2_min):
    if pt == 0:
        return 0
    pm, pe = norm(pt)
    sm, se = norm(pm * pm)
    dm, de = norm(max(d, dr2_min, 1))
    prod = sm * RECIP[(dm >> 3) - 64]
    shift = se + 2 * pe - de - 3
    return prod << shift if shift >= 0 else prod >> -shift


def log_alpha(acc):
    """Alpha with 10 fraction bits from a sum with 16 fraction bits (acc > 0)."""
    lead = acc.bit_length() - 1
    k2 = (acc >> (lead - 7) if lead >= 7 else acc << (7 - lead)) & 0x7F
    l2 = 4096 * (lead - 16) + LOG2[k2]
    return (2839 * l2) >> 14


def alpha(neutral, charged, cfg):
    acc = 0
    for c in charged:
        d = dr2(neutral.eta, neutral.phi, c.eta, c.phi)
        if d <= cfg.cone_pu:
            acc += pt2_term(c.pt, d, cfg.dr2_min)
    if acc == 0:
        return cfg.alpha_floor
    return log_alpha(acc)


def weight(alpha_value, bounds, table):
    diff = alpha_value - bounds.median
    if diff <= 0:
        return 0
    x = (min(diff, 65535) * bounds.inv_rms) >> 12
    return table[min(x >> 4, 255)]


def is_charged(cand, n_trk):
    return cand.ctype in (CT_CHARGED, CT_ELECTRON) or (cand.ctype == CT_MUON and cand.slot < n_trk)


def puppi_region(cands, vertex_z0, cfg, region_index, build, trace=None):
    """Removes pile-up in place and returns the pile-up removals of the region."""
    pileup = 0
    charged = [c for c in cands.values() if is_charged(c, build.n_trk)]
    for c in charged:
        if abs(c.z0 - vertex_z0) > cfg.dz_cut:
            c.removed = True
            if not c.halo:
                pileup += c.nobj
    compatible = [c for c in charged if not c.removed]
    bounds = cfg.regions[region_index]
    for n in cands.values():
        if n.ctype not in (CT_PHOTON, CT_NEUTRAL):
            continue
        a = alpha(n, compatible, cfg)
        w = weight(a, bounds, cfg.weight)
        weighted = min((n.pt * w) >> 8, 0xFFFF)
        if trace is not None:
            trace.append((region_index, n.slot, n.pt, a, w, weighted))
        if weighted == 0 or weighted < cfg.min_wpt:
            n.removed = True
            if not n.halo:
                pileup += n.nobj
        else:
            n.pt = weighted
    return pileup


# Sorter

def sort_event(region_cands, build):
    """Returns the output list of (region, cand) and the region and sector truncations per region."""
    n_regions = build.n_regions
    region_trunc = [0] * n_regions
    sector_trunc = [0] * n_regions
    kept = []
    for r in range(n_regions):
        live = [c for c in region_cands[r].values() if not c.halo and not c.removed]
        live.sort(key=lambda c: (-c.pt, c.slot))
        region_trunc[r] = sum(c.nobj for c in live[N_REGION_CANDS:])
        kept.extend((r, c) for c in live[:N_REGION_CANDS])
    kept.sort(key=lambda rc: (-rc[1].pt, rc[0], rc[1].slot))
    for r, c in kept[N_OUT:]:
        sector_trunc[r] += c.nobj
    return kept[:N_OUT], region_trunc, sector_trunc


def boundary_counts(region_cands):
    """Objects linked across a boundary per region: the home objects carried by halo candidates."""
    return [sum(c.nobj for c in cands.values() if c.halo) for cands in region_cands]


# Output frame

def candidate_word(region_index, cand):
    return ((cand.pt & 0xFFFF) | ((cand.eta & 0x3FF) << 16) | ((cand.phi & 0x3FF) << 26) |
            ((cand.z0 & 0x3FF) << 36) | (cand.ctype << 46) | (region_index << 49) | (cand.nobj << 53))


def frame(output, tag, counts, build):
    words = [candidate_word(r, c) for r, c in output]
    words += [0] * (N_OUT - len(words))
    # Callers that build their own counts (the sorter bench) may leave out the boundary count
    lost = sum(counts[k] for k in ("drops", "outside", "regz_trunc", "pileup", "region_trunc", "sector_trunc"))
    lost += counts.get("boundary", 0)
    if lost > 1023:
        raise ModelAmbiguity("lost count %d does not fit the trailer" % lost)
    flags = 0
    for link in range(N_LINKS):
        for bit, set_ in enumerate(tag["flags"][link]):
            if set_:
                flags |= 1 << (3 * link + bit)
    first = ((tag["event_id"] & 0xFFFF) | ((tag["bx"] & 0xFFF) << 16) | ((tag["epoch"] & 0xFF) << 28) |
             (flags << 36) | (int(tag["timing_err"]) << 51) | (lost << 52) | (int(tag["learned"]) << 62))
    second = 0
    for r in range(build.n_regions):
        total = counts["regz"][r] + counts["region"][r] + counts["sector"][r]
        second |= min(total, 127) << (7 * r)
    return words + [first, second]


def evaluate(link_objects, cfg, build, trace=None):
    """Runs the datapath stages on one event. Returns the output list and the per-event counts."""
    objects = canonical(link_objects)
    regions, outside, regz = regionize(objects, cfg, build)
    vz = vertex(link_objects[0] + link_objects[1], cfg)
    region_cands = []
    pileup = 0
    for r, region in enumerate(regions):
        cands = link_region(region, cfg, build)
        pileup += puppi_region(cands, vz, cfg, r, build, trace)
        region_cands.append(cands)
    output, region_trunc, sector_trunc = sort_event(region_cands, build)
    boundary = boundary_counts(region_cands)
    counts = {
        "outside": outside, "pileup": pileup, "regz": regz, "region": region_trunc, "sector": sector_trunc,
        "regz_trunc": sum(regz), "region_trunc": sum(region_trunc), "sector_trunc": sum(sector_trunc),
        "boundary": sum(boundary), "boundary_regions": boundary, "vertex": vz,
    }
    counts["fates"] = check_identity(objects, cfg, build, regions, region_cands, output, counts)
    return output, counts


class BalanceError(AssertionError):
    """An accepted object is lost, counted twice, or credited to a region other than its home."""


def check_identity(objects, cfg, build, regions, region_cands, output, counts):
    """Follows every accepted object by link and index to exactly one output candidate of its home region or
    exactly one cause, and checks the counts against those fates. Returns the fate of each object as
    {(link, index): (cause, region)}, the cause being "out" for an output candidate."""
    n_regions = build.n_regions
    home_of = {}
    fates = {}
    for obj in objects:
        key = (obj.link, obj.index)
        if key in home_of:
            raise BalanceError("object %s appears twice" % (key,))
        home_of[key] = home_region(obj, cfg, n_regions)
        fates[key] = [] if home_of[key] is not None else [("outside", None)]

    output_region = {id(c): r for r, c in output}
    for r, region in enumerate(regions):
        # kept entries and their flags
        kept = {}
        for kind in ("trk", "had", "em", "mu"):
            for obj, home in zip(region.entries(kind), region.home_flags(kind)):
                key = (obj.link, obj.index)
                if key in kept:
                    raise BalanceError("region %d keeps object %s twice" % (r, key))
                if home != (home_of[key] == r):
                    raise BalanceError("region %d flags object %s home=%s, its home is %s" % (r, key, home,
                                                                                             home_of[key]))
                kept[key] = home
        for key, home in home_of.items():
            if home == r and key not in kept:
                fates[key].append(("regz", r))

        # region sort, redone here so the truncation causes are told apart
        live = [c for c in region_cands[r].values() if not c.halo and not c.removed]
        live.sort(key=lambda c: (-c.pt, c.slot))
        region_kept = {id(c) for c in live[:N_REGION_CANDS]}

        carried = dict.fromkeys(kept, 0)
        for slot, cand in region_cands[r].items():
            members = cand.members
            if cand.slot != slot or not members:
                raise BalanceError("region %d slot %d holds %r without members" % (r, slot, cand))
            if cand.halo != (not members[0][2]):
                raise BalanceError("region %d slot %d: halo flag disagrees with its position object" % (r, slot))
            if cand.nobj != sum(1 for _, _, home in members if home):
                raise BalanceError("region %d slot %d: object count %d for members %s" % (r, slot, cand.nobj,
                                                                                      members))
            for link, index, home in members:
                key = (link, index)
                if kept.get(key) != home:
                    raise BalanceError("region %d slot %d carries %s, which the region does not hold so" %
                                       (r, slot, key))
                carried[key] += 1
                if not home:
                    continue
                if cand.halo:
                    fate = "boundary"
                elif cand.removed:
                    fate = "pileup"
                elif id(cand) in output_region:
                    if output_region[id(cand)] != r:
                        raise BalanceError("candidate of region %d is output as region %d" %
                                           (r, output_region[id(cand)]))
                    fate = "out"
                elif id(cand) in region_kept:
                    fate = "sector"
                else:
                    fate = "region"
                fates[key].append((fate, r))
        for key, times in carried.items():
            if times != 1:
                raise BalanceError("region %d: kept object %s is carried by %d candidates" % (r, key, times))

    tally = {}
    for key, found in fates.items():
        if len(found) != 1:
            raise BalanceError("object %s (home %s) has %d fates: %s" % (key, home_of[key], len(found), found))
        tally[found[0]] = tally.get(found[0], 0) + 1
    if tally.get(("outside", None), 0) != counts["outside"]:
        raise BalanceError("outside count %d, objects without a home %d" % (counts["outside"],
                                                                         tally.get(("outside", None), 0)))
    pileup = 0
    for r in range(n_regions):
        for fate, key in (("regz", "regz"), ("region", "region"), ("sector", "sector"),
                          ("boundary", "boundary_regions")):
            if tally.get((fate, r), 0) != counts[key][r]:
                raise BalanceError("region %d: %s count %d, objects with that fate %d" % (
                    r, fate, counts[key][r], tally.get((fate, r), 0)))
        pileup += tally.get(("pileup", r), 0)
    if pileup != counts["pileup"]:
        raise BalanceError("pile-up count %d, objects removed %d" % (counts["pileup"], pileup))
    out = sum(c.nobj for _, c in output)
    if out != sum(tally.get(("out", r), 0) for r in range(n_regions)):
        raise BalanceError("output candidates represent %d objects, %d traced" % (out, sum(
            tally.get(("out", r), 0) for r in range(n_regions))))
    return {key: found[0] for key, found in fates.items()}


# Stimulus replay

class Event:
    """One processed slot as seen at the links."""

    def __init__(self, slot, start, bx, learned, expected_id, options):
        self.slot = slot
        self.start = start
        self.bx = bx
        self.learned = learned
        self.expected_id = expected_id
        self.options = list(options)
        self.objects = [[] for _ in range(N_LINKS)]
        self.words = [[] for _ in range(N_LINKS)]
        self.drops = 0
        self.short = [False] * N_LINKS
        self.long = [False] * N_LINKS
        self.accepted = [False] * N_LINKS
        self.misaligned = [False] * N_LINKS
        self.wellformed = {}
        self.window_used = [False] * N_LINKS
        self.last_input = -1
        self.fate = "F"
        self.cut = False
        self.bank = 0
        self.timing_err = False
        self.results = {}

    @property
    def event_id(self):
        return self.expected_id if self.learned else self.slot & 0xFFFF

    def flags(self):
        return [(self.short[l], self.long[l], self.misaligned[l] or not self.accepted[l]) for l in range(N_LINKS)]

    def input_count(self):
        return sum(len(objs) for objs in self.objects) + self.drops


class Frame:
    __slots__ = ("event", "accepted", "n", "count", "taken", "deadline")

    def __init__(self, event, accepted, count):
        self.event = event
        self.accepted = accepted
        self.count = count
        self.n = min(count, MAX_LINK_OBJ)
        self.taken = 0
        self.deadline = event.start + DEADLINE


class Apb(stimulus.Apb):
    """One APB transfer, given by its setup cycle."""

    @property
    def access(self):
        return self.cycle + 1


class Stimulus(stimulus.Stimulus):
    apb_class = Apb

    def header_lines(self):
        b = self.build
        return ["P N_REGIONS %d" % b.n_regions, "P N_TRK %d" % b.n_trk, "P ORBIT_BX %d" % b.orbit_bx,
                "P OUT_OFFSET %d" % b.out_offset]


class Model(regs.TimingSteps, regs.CommitSteps):
    """Replays a stimulus and produces the expected frames and APB results."""

    def __init__(self, stim):
        self.stim = stim
        self.build = stim.build
        self.default_cfg = Config(default_words(self.build.n_regions))
        self.cfg_cache = {}
        self.events = []
        self.marker_errors = []
        self.count_from = []
        self.decisions = []
        self.learns = []
        self.shadow = default_words(self.build.n_regions)
        self.expected_crc = 0
        self.irq_mask = 0
        self.mask_changes = []
        self.irq_clears = {}
        self.core_cycles = []
        self.irq_starts = []
        self.irq_states = []
        self._core_reset()

    # state

    def _core_reset(self):
        self.locked = False
        self.lock_cycle = None
        self.links = [None] * N_LINKS
        self.learned = False
        self.learned_shown = None
        self.expected_next = 0
        self.prev_majority = None
        self.relearn_run = 0
        self.relearn_last = None
        defaults = tuple(default_words(self.build.n_regions))
        self.live = [defaults, defaults]
        self.active = 0
        self.epoch = 0
        self.commit = None
        self.current = None
        self.slot_count = 0
        self.rejected_bit = 0
        self.last_crc = 0

    def _config(self, words):
        cfg = self.cfg_cache.get(words)
        if cfg is None:
            cfg = Config(words)
            self.cfg_cache[words] = cfg
        return cfg

    # main loop

    def run(self):
        stim = self.stim
        build = self.build
        resets = sorted(stim.resets)
        reset_index = 0
        core = apb_rst = 1
        transfers = regs.Transfers(stim.apb)
        end = stim.end
        previous_core = 1
        for cycle in range(end + 1):
            while reset_index < len(resets) and resets[reset_index][0] <= cycle:
                _, core, apb_rst = resets[reset_index]
                reset_index += 1
            if core and not previous_core:
                self._lose_in_flight(cycle)
            previous_core = core
            self.core_level = core

            op = transfers.decode(cycle, apb_rst)
            if op is not None:
                self._apb(op, cycle, core)

            if apb_rst:
                self._apb_reset(cycle)
            if core:
                self.core_cycles.append(cycle)
                self._core_reset()
                self.count_from.append(cycle + 1)
                continue
            self._core_cycle(cycle)
            self._commit_cycle(cycle)

        transfers.check_done()
        for event in self.events:
            if event.fate == "F" and build.last_cycle(event.start) > end - 2:
                event.fate = "O" if build.last_cycle(event.start) <= end else "lost"
        self._finish_events()
        self._irq_timeline()
        self._finish_reads()

    def _lose_in_flight(self, cycle):
        for event in self.events:
            last = self.build.last_cycle(event.start)
            if event.start < cycle <= last:
                event.cut = True
            if event.fate != "F":
                continue
            if last >= cycle - 2:
                event.fate = "O" if last <= cycle + 2 else "lost"

    # timing and slots

    def _core_cycle(self, cycle):
        stim = self.stim
        timing = self._timing_cycle(cycle, *stim.markers(cycle))
        if timing is None:
            return
        offset, _ = timing
        if offset % SLOT_CYCLES == 0 and offset >= SLOT_CYCLES:
            self._slot_start(cycle)
        if self.current is not None and cycle == self.current.start + LINK_WINDOW:
            self._learn(self.current, cycle)
        if self.current is not None:
            words = stim.words.get(cycle, {})
            for link in range(N_LINKS):
                if link in words or self.links[link] is not None:
                    self._link_cycle(link, cycle, words.get(link))

    def _slot_start(self, cycle):
        slot = self.slot_count
        self.slot_count += 1
        bx = ((slot + 1) * SLOT_BX) % self.build.orbit_bx
        event = Event(slot, cycle, bx, self.learned, self.expected_next if self.learned else None,
                      [(self.epoch, self.live[self.active])])
        event.bank = self.active
        self.events.append(event)
        self.current = event

    # commits

    def _drain_end(self, access):
        """An event of the inactive bank is in flight from the cycle after its slot start to its last word."""
        inactive = 1 - self.active
        spans = [(event.start + 1, self.build.last_cycle(event.start)) for event in self.events[-12:]
                 if event.bank == inactive and not event.cut]
        return regs.drain_end(access, spans)

    def _learn(self, event, cycle):
        counts = {}
        for value in event.wellformed.values():
            counts[value] = counts.get(value, 0) + 1
        majority = None
        for value, count in counts.items():
            if count >= 3:
                majority = value
        was_learned = self.learned
        if not self.learned:
            if majority is not None and self.prev_majority is not None and \
                    majority == (self.prev_majority + 1) & 0xFFFF:
                self.learned = True
                self.expected_next = (majority + 1) & 0xFFFF
                self.relearn_run = 0
        else:
            expected = event.expected_id
            self.expected_next = (expected + 1) & 0xFFFF
            if majority is not None and majority != expected:
                if self.relearn_run and majority == (self.relearn_last + 1) & 0xFFFF:
                    self.relearn_run += 1
                else:
                    self.relearn_run = 1
                self.relearn_last = majority
                if self.relearn_run >= 4:
                    self.expected_next = (majority + 1) & 0xFFFF
                    self.relearn_run = 0
            else:
                self.relearn_run = 0

        # STATUS bit 1 lags the learned state by three cycles
        if self.learned and not was_learned:
            self.learned_shown = event.start + LEARN_SHOWN
            self.learns.append(self.learned_shown)
        self.prev_majority = majority

    # links

    def _close(self, link):
        fr = self.links[link]
        self.links[link] = None
        if fr.accepted and fr.taken < fr.n:
            fr.event.short[link] = True

    def _link_cycle(self, link, cycle, sample):
        fr = self.links[link]
        if fr is not None and cycle > fr.deadline:
            self._close(link)
            fr = None
        if fr is not None:
            if sample is None:
                self._close(link)
                return
            eoe, word = sample
            event = fr.event
            if fr.accepted:
                event.objects[link].append(decode(word, link, fr.taken))
            else:
                event.drops += 1
            event.last_input = max(event.last_input, cycle)
            fr.taken += 1
            if eoe:
                self._close(link)
            elif fr.taken == fr.n:
                if fr.accepted:
                    event.long[link] = True
                self._close(link)
            return
        if sample is None:
            return
        eoe, word = sample
        event = self.current
        event.last_input = max(event.last_input, cycle)
        if (word >> 60) != LINK_TYPE[link]:
            event.drops += 1
            event.misaligned[link] = True
            return
        count = word & 0xFF
        word_bx = (word >> 32) & 0xFFF
        word_id = (word >> 44) & 0xFFFF
        in_window = cycle - event.start < LINK_WINDOW
        first = in_window and not event.window_used[link]
        if in_window:
            event.window_used[link] = True
        wellformed = first and word_bx == event.bx
        if wellformed:
            event.wellformed[link] = word_id
        accepted = wellformed and (not event.learned or word_id == event.expected_id)
        fr = Frame(event, accepted, count)
        if accepted:
            event.accepted[link] = True
            if count > MAX_LINK_OBJ:
                event.long[link] = True
        else:
            event.misaligned[link] = True
        self.links[link] = fr
        if eoe or fr.n == 0:
            if accepted and fr.n == 0 and not eoe:
                event.long[link] = True
            self._close(link)

    # APB

    def _apb_reset(self, cycle):
        self.shadow = default_words(self.build.n_regions)
        self.expected_crc = 0
        self.irq_mask = 0
        if not self.mask_changes or self.mask_changes[-1][1] != 0:
            self.mask_changes.append((cycle + 1, 0))
        self.commit = None

    def _apb(self, op, cycle, core):
        addr = op.addr
        build = self.build
        op.query = None
        if op.write:
            err = self._apb_write(op, cycle, core)
            if op.given_err is not None and op.given_err != err:
                raise ModelAmbiguity("write in cycle %d expects err %d, model says %d" % (op.cycle, op.given_err, err))
            op.err = err
            return
        err = 0
        data = None
        if addr == REG_ID:
            data = BLOCK_ID
        elif addr == REG_BUILD0:
            data = build.n_trk | (N_HAD << 8) | (N_EM << 16) | (N_MU << 24)
        elif addr == REG_BUILD1:
            data = build.n_regions | (N_OUT << 8) | (build.orbit_bx << 16)
        elif addr == REG_CTRL:
            data = 0
        elif addr == REG_STATUS:
            data = self._status(cycle, core)
        elif addr == REG_EXPECTED_CRC:
            data = self.expected_crc
        elif addr == REG_LAST_CRC:
            data = self.last_crc
        elif addr == REG_IRQ_STATUS:
            op.query = (addr, cycle)
        elif addr == REG_IRQ_MASK:
            data = self.irq_mask
        elif addr in EVENT_COUNTERS or addr in (REG_CNT_TIMING, REG_CNT_APPLIED, REG_CNT_REJECTED):
            if core:
                err, data = 1, 0
            else:
                op.query = (addr, cycle)
        elif SHADOW_BASE <= addr < SHADOW_BASE + 4 * CFG_WORDS and addr % 4 == 0:
            data = self.shadow[(addr - SHADOW_BASE) // 4]
        elif LIVE_BASE <= addr < LIVE_BASE + 4 * CFG_WORDS and addr % 4 == 0:
            if core:
                err, data = 1, 0
            else:
                index = (addr - LIVE_BASE) // 4
                data = self.live[self.active][index] & word_mask(index)
        else:
            err = 1
            data = 0
        op.err = err
        op.data = data

    def _apb_write(self, op, cycle, core):
        addr = op.addr
        if addr == REG_CTRL:
            commit = bool(op.data & 1) and bool(op.strb & 1)
            clear = bool(op.data & 2) and bool(op.strb & 1)
            commit_bad = False
            if commit:
                if core:
                    commit_bad = True
                else:
                    commit_bad = self.commit is not None
            clear_bad = clear and bool(core)
            if commit_bad or clear_bad:
                return 1
            if commit:
                self.commit = regs.Commit(cycle, self.shadow, words_crc(self.shadow), self.expected_crc,
                                          self._drain_end(cycle), COPY_WORDS)

            # an increment in the cycle of the clear is kept
            if clear:
                self.count_from.append(cycle)
            return 0
        if addr in (REG_EXPECTED_CRC, REG_IRQ_MASK, REG_IRQ_STATUS) or \
                (SHADOW_BASE <= addr < SHADOW_BASE + 4 * CFG_WORDS and addr % 4 == 0):
            if addr == REG_IRQ_STATUS:
                if op.strb & 1 and op.data & 0xF:
                    self.irq_clears[cycle + 1] = op.data & 0xF
                return 0
            if addr != REG_IRQ_MASK and self.commit is not None:
                return 1
            mask = 0
            for byte in range(4):
                if op.strb >> byte & 1:
                    mask |= 0xFF << (8 * byte)
            if addr == REG_EXPECTED_CRC:
                self.expected_crc = (self.expected_crc & ~mask) | (op.data & mask)
            elif addr == REG_IRQ_MASK:
                self.irq_mask = ((self.irq_mask & ~mask) | (op.data & mask)) & 0xF
                self.mask_changes.append((cycle + 1, self.irq_mask))
            else:
                index = (addr - SHADOW_BASE) // 4
                value = (self.shadow[index] & ~mask) | (op.data & mask)
                self.shadow[index] = value & word_mask(index)
            return 0
        return 1

    def _status(self, cycle, core):
        return regs.status_word(cycle, core, self.locked, self.learned_shown, self.commit, self.active,
                                self.rejected_bit, self.epoch)

    # results

    def _finish_events(self):
        build = self.build
        errors = self.marker_errors
        for event in self.events:
            if event.fate == "lost":
                continue
            position = bisect.bisect_left(errors, event.start)
            event.timing_err = position < len(errors) and errors[position] <= event.start + SLOT_CYCLES - 1
            for epoch, words in event.options:
                output, counts = evaluate(event.objects, self._config(words), build)
                counts["drops"] = event.drops
                tag = {"event_id": event.event_id, "bx": event.bx, "epoch": epoch, "flags": event.flags(),
                       "timing_err": event.timing_err, "learned": event.learned}
                words_out = frame(output, tag, counts, build)
                nobj = sum(c.nobj for _, c in output)
                lost = (words_out[64] >> 52) & 0x3FF
                if nobj + lost != event.input_count():
                    raise AssertionError("object balance broken in slot at %d" % event.start)
                counts["events"] = 1
                for link in range(N_LINKS):
                    counts["link%d" % link] = int(any(tag["flags"][link]))
                event.results[epoch] = (words_out, counts)

    def _irq_timeline(self):
        """IRQ_STATUS as (value, unknown bits) from each cycle in irq_starts on."""
        end = self.stim.end
        core_cycles = self.core_cycles

        # each change is filed under the first cycle that sees it, the one after the edge that makes it
        resets = set(cycle + 1 for cycle in core_cycles)
        sets = {}
        for event in self.events:
            if event.fate == "lost":
                continue
            bits = (IRQ_LINK if any(any(flags) for flags in event.flags()) else 0) | \
                (IRQ_TIMING if event.timing_err else 0)
            if not bits:
                continue
            last = self.build.last_cycle(event.start)
            # a core reset from the slot start to the last word takes the event's bits with it
            position = bisect.bisect_left(core_cycles, event.start)
            if position < len(core_cycles) and core_cycles[position] <= last:
                continue
            sets[last + 1] = sets.get(last + 1, 0) | bits

        for decided, good in self.decisions:
            sets[decided + 1] = sets.get(decided + 1, 0) | (IRQ_APPLIED if good else IRQ_REJECTED)

        points = resets | set(sets) | set(self.irq_clears)
        value, unknown = 0, 0xF
        self.irq_starts = [0]
        self.irq_states = [(value, unknown)]
        for cycle in sorted(c for c in points if 0 < c <= end):
            if cycle in resets:
                value, unknown = 0, 0
                self.irq_starts.append(cycle)
                self.irq_states.append((value, unknown))
                continue

            # a clear loses against a set made by the same edge
            clear = self.irq_clears.get(cycle, 0)
            value &= ~clear
            unknown &= ~clear
            value |= sets.get(cycle, 0)
            unknown &= ~sets.get(cycle, 0)
            self.irq_starts.append(cycle)
            self.irq_states.append((value, unknown))

    def _irq_at(self, cycle):
        position = bisect.bisect_right(self.irq_starts, cycle) - 1
        return self.irq_states[position]

    def _irq_status(self, cycle):
        value, unknown = self._irq_at(cycle)
        if unknown:
            raise ModelAmbiguity("IRQ_STATUS read in cycle %d before the first core reset" % cycle)
        return value

    def irq_pin(self):
        """Cycle ranges [first, last] with the level of irq, back to back from the first known cycle to the end."""
        end = self.stim.end
        mask_cycles = [c for c, _ in self.mask_changes]
        changes = sorted(c for c in set(self.irq_starts) | set(mask_cycles) if c <= end)
        levels = []
        for cycle in changes:
            value, unknown = self._irq_at(cycle)
            position = bisect.bisect_right(mask_cycles, cycle) - 1
            if position < 0:
                level = 0 if value | unknown == 0 else None
            elif unknown & self.mask_changes[position][1]:
                level = None
            else:
                level = int(bool(value & self.mask_changes[position][1]))
            if levels and levels[-1][1] == level:
                continue
            levels.append((cycle, level))
        ranges = []
        for index, (first, level) in enumerate(levels):
            last = levels[index + 1][0] - 1 if index + 1 < len(levels) else end
            if level is None:
                if ranges:
                    raise ModelAmbiguity("irq in cycles %d to %d waits on the boundary a commit takes" %
                                         (first, last))
                continue
            ranges.append((first, last, level))
        return ranges

    def _finish_reads(self):
        for op in self.stim.apb:
            if op.query is None:
                continue
            addr, cycle = op.query
            op.data = self._irq_status(cycle) if addr == REG_IRQ_STATUS else self._counter(addr, cycle)

    def _counter(self, addr, cycle):
        """Increments made from the last clear or core reset to the cycle before the read."""
        first = regs.count_first(self.count_from, cycle)
        if addr == REG_CNT_TIMING:
            return regs.count_sorted(self.marker_errors, first, cycle)
        if addr in (REG_CNT_APPLIED, REG_CNT_REJECTED):
            wanted = addr == REG_CNT_APPLIED
            return sum(1 for decided, good in self.decisions if good == wanted and first <= decided < cycle)
        key = EVENT_COUNTERS[addr]
        total = 0
        for event in self.events:
            last = self.build.last_cycle(event.start)
            if not event.cut and event.fate != "lost" and first <= last < cycle:
                (_, counts), = event.results.values()
                total += counts[key]
        return min(total, 0xFFFFFFFF)

    def expected_lines(self):
        lines = []
        f_events = 0
        for event in self.events:
            last = self.build.last_cycle(event.start)
            if event.fate == "O":
                lines.append("O %d %d" % (event.start, last))
            elif event.fate == "F":
                f_events += 1
                for epoch in sorted(event.results):
                    words, _ = event.results[epoch]
                    lines.append("F %d %d %d %d %d %s" % (
                        event.start, last, event.last_input, event.input_count(), epoch,
                        " ".join("%016x" % w for w in words)))
        for first, last, level in self.irq_pin():
            lines.append("I %d %d %d" % (first, last, level))
        lines.append("E %d" % f_events)
        return lines
