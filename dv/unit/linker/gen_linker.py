#!/usr/bin/env python3
"""Write the stimulus and expected candidates of the linker unit testbench."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import dpf_model as m  # noqa: E402

N_HAD = m.N_HAD
N_EM = m.N_EM
N_MU = m.N_MU
LINK_SPACING = 11
VERTEX_LEAD_MAX = 28


def clamp(value, low, high):
    return max(low, min(high, value))


# Packing of the SystemVerilog structs

def pack_obj(obj):
    return ((obj.pt & 0xFFFF) | ((obj.eta & 0x3FF) << 16) | ((obj.phi & 0x3FF) << 26) | ((obj.z0 & 0x3FF) << 36) |
            ((obj.qual & 0xF) << 46))


def pack_robj(obj, home, valid=True):
    return (int(valid) << 51) | (int(home) << 50) | pack_obj(obj)


def pack_tag(tag):
    return ((tag["outside"] & 0x3FF) | ((tag["drops"] & 0x3FF) << 10) | ((tag["id_learned"] & 1) << 20) |
            ((tag["timing_err"] & 1) << 21) | ((tag["link_flags"] & 0x7FFF) << 22) | ((tag["epoch"] & 0xFF) << 37) |
            ((tag["bank"] & 1) << 45) | ((tag["bx"] & 0xFFF) << 46) | ((tag["event_id"] & 0xFFFF) << 58))


def pack_cand(cand, valid=True):
    return ((int(valid) << 53) | ((cand.ctype & 7) << 50) | (int(cand.halo) << 49) | (int(cand.removed) << 48) |
            ((cand.nobj & 3) << 46) | ((cand.pt & 0xFFFF) << 30) | ((cand.eta & 0x3FF) << 20) |
            ((cand.phi & 0x3FF) << 10) | (cand.z0 & 0x3FF))


def random_tag(rng, bank):
    return {
        "event_id": rng.randrange(1 << 16), "bx": rng.randrange(1 << 12), "bank": bank, "epoch": rng.randrange(256),
        "link_flags": rng.randrange(1 << 15), "timing_err": rng.randrange(2), "id_learned": rng.randrange(2),
        "drops": rng.randrange(1 << 10), "outside": rng.randrange(1 << 10),
    }


def make_obj(pt, eta, phi, z0=0, qual=0, link=0):
    return m.Obj(pt & 0xFFFF, clamp(eta, -512, 511), phi & 0x3FF, clamp(z0, -512, 511), qual & 0xF, link, 0)


def make_region(tracks=(), had=(), em=(), mu=()):
    """Region from (pt, eta, phi, z0, home) tracks and (pt, eta, phi[, home]) clusters, delivered as the regionizer
    does: home objects first, each group in descending pT with ties kept in the given order."""
    entries = {}
    for kind, items, link in (("trk", tracks, 0), ("had", had, 2), ("em", em, 3), ("mu", mu, 4)):
        objects = []
        for item in items:
            if kind == "trk":
                pt, eta, phi, z0, home = item
            else:
                pt, eta, phi = item[:3]
                z0, home = 0, item[3] if len(item) > 3 else 1
            objects.append((make_obj(pt, eta, phi, z0, link=link), bool(home)))
        entries[kind] = sorted(objects, key=lambda entry: (not entry[1], -entry[0].pt))
    return model_region(entries)


def model_region(entries):
    """Model region from per-type lists of (object, home) in object-index order."""
    region = m.Region()
    region.tracks = [obj for obj, _ in entries["trk"]]
    region.home = [home for _, home in entries["trk"]]
    for kind in ("had", "em", "mu"):
        setattr(region, kind, [obj for obj, _ in entries[kind]])
        setattr(region, kind + "_home", [home for _, home in entries[kind]])
    return region


def junk_robj(rng):
    return rng.randrange(1 << 50) | (rng.randrange(2) << 50)


def region_words(region, build, rng, junk):
    """Object entries of one region record, tracks then hadronic, EM and muon clusters."""
    words = []
    for kind, size in (("trk", build.n_trk), ("had", N_HAD), ("em", N_EM), ("mu", N_MU)):
        items = list(zip(region.entries(kind), region.home_flags(kind)))
        if len(items) > size:
            raise ValueError("region holds more %s entries than the build keeps" % kind)
        for i in range(size):
            if i < len(items):
                words.append(pack_robj(*items[i]))
            else:
                words.append(junk_robj(rng) if junk else 0)
    return words


# Configuration

def random_res(rng):
    style = rng.randrange(3)
    table = []
    for eta_bin in range(4):
        for e_bin in range(16):
            if style == 0:
                table.append(rng.randrange(1 << 16))
            elif style == 1:
                table.append(rng.randrange(64))
            else:
                table.append(clamp((1 << e_bin) // rng.choice([1, 2, 4, 8]) + rng.randrange(40), 0, 0xFFFF))
    return table


def set_table(words, base, table):
    for j in range(len(table) // 2):
        words[base + j] = table[2 * j] | (table[2 * j + 1] << 16)


def random_link_words(rng, build):
    words = m.default_words(build.n_regions)
    if rng.random() < 0.3:
        return words
    for index in (1, 2, 3):
        words[index] = rng.choice([words[index], rng.randrange(64), rng.randrange(800), rng.randrange(4000),
                                   rng.randrange(1 << 14)])
    if rng.random() < 0.5:
        set_table(words, 64, random_res(rng))
    if rng.random() < 0.5:
        set_table(words, 96, random_res(rng))
    return words


def solve_threshold(table, base, eta, delta):
    """Cluster pT p with p - base == threshold(p) + delta, or None."""
    for lead in range(16):
        p = base + m.threshold(table, 1 << lead, eta) + delta
        if 0 <= p < (1 << 16) and m.leading_one(p) == lead:
            return p
    return None


# Random regions

class RegionMaker:
    def __init__(self, rng, build):
        self.rng = rng
        self.build = build

    def pt(self):
        rng = self.rng
        return rng.choice([rng.randint(0, 16), rng.randint(0, 300), rng.randint(0, 3000), rng.randint(0, 65535)])

    def position(self, centers, spread, grid):
        rng = self.rng
        ce, cp = rng.choice(centers)
        eta = clamp(ce + rng.randint(-spread, spread), -512, 511)
        phi = (cp + rng.randint(-spread, spread)) & 0x3FF
        return eta // grid * grid, phi // grid * grid

    def region(self, cfg, full=False):
        rng = self.rng
        build = self.build
        n_centers = rng.randint(1, 4)
        centers = []
        for _ in range(n_centers):
            centers.append((rng.choice([rng.randint(-512, 511), rng.randint(-40, 40), rng.choice([-512, 511, 384])]),
                            rng.choice([rng.randrange(1024), rng.randint(1010, 1023), rng.randint(0, 12)])))
        spread = rng.choice([3, 8, 16, 30, 60, 200])
        grid = rng.choice([1, 1, 1, 2, 4, 8])
        home_p = {kind: rng.choice([1.0, 1.0, 0.9, 0.6, 0.3, 0.0]) for kind in ("trk", "had", "em", "mu")}

        def count(limit):
            return limit if full or rng.random() < 0.3 else rng.randint(0, limit)

        def home(kind):
            return int(rng.random() < home_p[kind])

        tracks = []
        for _ in range(count(build.n_trk)):
            eta, phi = self.position(centers, spread, grid)
            tracks.append((self.pt(), eta, phi, rng.randint(-512, 511), home("trk")))
        mu = []
        for _ in range(count(N_MU) if full or rng.random() < 0.6 else 0):
            eta, phi = self.position(centers, spread, grid)
            mu.append((self.pt(), eta, phi, home("mu")))
        em = []
        for _ in range(count(N_EM)):
            eta, phi = self.position(centers, spread, grid)
            pt = self.pt()
            if tracks and rng.random() < 0.4:
                trk = rng.choice(tracks)
                eta, phi = clamp(trk[1] + rng.randint(-2, 2), -512, 511), (trk[2] + rng.randint(-2, 2)) & 0x3FF
                pt = solve_threshold(cfg.res_em, trk[0], eta, rng.choice([-1, 0, 1])) or pt
            em.append((pt, eta, phi, home("em")))
        had = []
        for _ in range(count(N_HAD)):
            eta, phi = self.position(centers, spread, grid)
            pt = self.pt()
            if tracks and rng.random() < 0.4:
                near = [t for t in tracks if abs(t[1] - eta) < 10 and abs(m.sext(t[2] - phi, 10)) < 10]
                base = sum(t[0] for t in near)
                if base < (1 << 16):
                    pt = solve_threshold(cfg.res_had, base, eta, rng.choice([-1, 0, 1])) or pt
            had.append((pt, eta, phi, home("had")))
        return make_region(tracks, had, em, mu)


# Directed regions, each (name, region) on the default configuration unless the case gives its own banks

def thr_em(pt, eta=0):
    return m.threshold(m.res_default("em"), pt, eta)


def directed_cases(build):
    cases = []
    res_em = m.res_default("em")
    res_had = m.res_default("had")

    # equal dR2 ties
    cases.append(("em_tie_two_tracks", make_region(
        tracks=[(200, 3, 100, 5, 1), (150, -3, 100, 7, 1)], em=[(60, 0, 100)])))
    cases.append(("em_tie_eta_phi", make_region(
        tracks=[(200, 0, 104, 5, 1), (150, 4, 100, 7, 1), (90, 20, 20, 0, 1)], em=[(5000, 0, 100)])))
    cases.append(("mu_tie_two_tracks", make_region(
        tracks=[(300, 10, 500, 1, 1), (300, -10, 500, 2, 1)], mu=[(250, 0, 500)])))
    cases.append(("mu_tie_phi_wrap", make_region(
        tracks=[(300, 0, 1019, 1, 1), (280, 0, 5, 2, 1)], mu=[(250, 0, 0)])))

    # competing claims
    cases.append(("track_mu_and_em", make_region(
        tracks=[(400, 0, 300, 3, 1), (100, 8, 300, 4, 1)], em=[(500, 1, 300)], mu=[(420, 2, 300)])))
    cases.append(("two_mu_one_track", make_region(
        tracks=[(400, 0, 300, 3, 1)], mu=[(420, 5, 300), (410, 3, 300)])))
    cases.append(("two_mu_one_track_tie", make_region(
        tracks=[(400, 0, 300, 3, 1)], mu=[(420, 4, 300), (410, -4, 300)])))
    cases.append(("two_em_one_track", make_region(
        tracks=[(100, 0, 700, -3, 1)], em=[(900, 6, 700), (300, 2, 700)])))
    cases.append(("two_em_one_track_tie", make_region(
        tracks=[(100, 0, 700, -3, 1)], em=[(900, 0, 703), (300, 0, 697)])))

    # EM excess against the threshold
    trk = 40
    for name, delta in (("em_excess_above", 1), ("em_excess_at", 0), ("em_excess_below", -1)):
        p = solve_threshold(res_em, trk, 0, delta)
        cases.append((name, make_region(tracks=[(trk, 2, 50, 9, 1)], em=[(p, 0, 50)])))
    cases.append(("em_soft_track_hard_photon", make_region(tracks=[(10, 1, 60, 0, 1)], em=[(20000, 0, 60)])))
    cases.append(("em_excess_negative", make_region(tracks=[(3000, 1, 60, 0, 1)], em=[(100, 0, 60)])))
    p = solve_threshold(res_em, 500, -400, 1)
    cases.append(("em_excess_eta_bin3", make_region(tracks=[(500, -402, 60, 0, 1)], em=[(p, -400, 60)])))
    p = solve_threshold(res_em, 500, -400, 0)
    cases.append(("em_at_eta_bin3", make_region(tracks=[(500, -402, 60, 0, 1)], em=[(p, -400, 60)])))

    # hadronic cluster at its threshold, two tracks sharing it
    for name, delta in (("had_excess_above", 1), ("had_excess_at", 0), ("had_excess_below", -1)):
        p = solve_threshold(res_had, 300 + 200, 100, delta)
        cases.append((name, make_region(tracks=[(300, 105, 900, 1, 1), (200, 95, 905, 2, 1)], had=[(p, 100, 900)])))
    cases.append(("had_sum_wide", make_region(
        tracks=[(60000, 0, 400 + i, 0, 1) for i in range(4)], had=[(65535, 0, 400)])))
    cases.append(("had_zero_pt", make_region(tracks=[(0, 0, 400, 0, 1)], had=[(0, 2, 400)])))
    cases.append(("had_two_clusters", make_region(
        tracks=[(50, 0, 200, 0, 1), (40, 10, 200, 0, 1), (30, 20, 200, 0, 1)],
        had=[(2000, 4, 200), (1500, 18, 200)])))

    # empty, full and halo regions
    cases.append(("empty_region", make_region()))
    rng = random.Random(7)
    full = RegionMaker(rng, build).region(m.Config(m.default_words(build.n_regions)), full=True)
    cases.append(("full_region", full))
    cases.append(("halo_closer_than_home", make_region(
        tracks=[(500, 0, 100, 0, 0), (100, 6, 100, 0, 1), (400, 40, 140, 0, 0)],
        em=[(600, 0, 100)], mu=[(450, 40, 140)], had=[(800, 1, 101)])))
    cases.append(("halo_only", make_region(
        tracks=[(500 - i, i, 100, i, 0) for i in range(build.n_trk)],
        had=[(700, 0, 100)], em=[(300, 1, 100)], mu=[(200, 2, 100)])))
    cases.extend(boundary_cases(build))

    # cone edges on the default cones
    cases.append(("cone_em_edge", make_region(
        tracks=[(100, 16, 100, 0, 1), (90, 16, 301, 0, 1)], em=[(20, 0, 100), (20, 0, 300)])))
    cases.append(("cone_mu_edge", make_region(
        tracks=[(100, 0, 120, 0, 1), (90, 20, 303, 0, 1)], mu=[(20, 0, 100), (20, 0, 302)])))
    cases.append(("cone_had_edge", make_region(
        tracks=[(100, 40, 100, 0, 1), (90, 40, 301, 0, 1)], had=[(20, 0, 100), (20, 0, 300)])))
    return cases


def boundary_cases(build):
    """Particles whose objects have different homes, seen from one region."""
    cases = []
    res_em = m.res_default("em")
    res_had = m.res_default("had")
    below = solve_threshold(res_had, 300, 5, -1)
    above = solve_threshold(res_had, 300, 5, 5)

    # a track and its hadronic cluster on either side
    for name, trk_home, had_home, pt in (
            ("halo_track_absorbs_home_had", 0, 1, below), ("halo_track_home_had_excess", 0, 1, above),
            ("home_track_absorbs_halo_had", 1, 0, below), ("home_track_halo_had_excess", 1, 0, above),
            ("halo_track_absorbs_halo_had", 0, 0, below)):
        cases.append((name, make_region(tracks=[(300, 0, 100, 4, trk_home)], had=[(pt, 5, 100, had_home)])))

    # muon and track on either side
    for name, trk_home, mu_home in (("home_muon_halo_track", 0, 1), ("halo_muon_home_track", 1, 0),
                                    ("halo_muon_halo_track", 0, 0)):
        cases.append((name, make_region(tracks=[(400, 0, 300, 3, trk_home)], mu=[(420, 2, 300, mu_home)])))
    cases.append(("halo_muon_alone", make_region(mu=[(420, 2, 300, 0), (90, 100, 600, 1)])))

    # EM cluster and track on either side, as an electron and split into a photon and a charged hadron
    at = solve_threshold(res_em, 40, 0, 0)
    split = solve_threshold(res_em, 40, 0, 1)
    for trk_home, em_home, side in ((0, 1, "home_em_halo_track"), (1, 0, "halo_em_home_track"),
                                    (0, 0, "halo_em_halo_track")):
        for kind, pt in (("electron", at), ("split", split)):
            cases.append(("%s_%s" % (side, kind), make_region(
                tracks=[(40, 2, 50, 9, trk_home)], em=[(pt, 0, 50, em_home)])))
    cases.append(("halo_clusters_alone", make_region(
        had=[(700, 0, 100, 0), (650, 50, 200, 1)], em=[(300, 1, 400, 0), (250, 30, 500, 1)])))

    # equal dR2 between a home and a halo object: the home object has the lower index and wins
    cases.append(("tie_em_home_track_wins", make_region(
        tracks=[(500, 3, 100, 5, 0), (100, -3, 100, 7, 1)], em=[(60, 0, 100)])))
    cases.append(("tie_mu_home_muon_wins", make_region(
        tracks=[(400, 0, 300, 3, 1)], mu=[(500, 4, 300, 0), (100, -4, 300, 1)])))
    cases.append(("tie_had_home_cluster_wins", make_region(
        tracks=[(50, 0, 700, 0, 1)], had=[(3000, 6, 700, 0), (2000, -6, 700, 1)])))
    cases.append(("tie_em_home_cluster_wins", make_region(
        tracks=[(100, 0, 700, -3, 1)], em=[(900, 0, 703, 0), (300, 0, 697, 1)])))

    # one hadronic cluster picked by home and halo tracks, absorbed into the lowest track
    shared = solve_threshold(res_had, 600, 0, -1)
    cases.append(("shared_had_home_and_halo_tracks", make_region(
        tracks=[(100, 5, 900, 1, 1), (500, -5, 900, 2, 0)], had=[(shared, 0, 900, 1)])))
    cases.append(("shared_had_two_halo_tracks", make_region(
        tracks=[(100, 5, 900, 1, 0), (500, -5, 900, 2, 0)], had=[(shared, 0, 900, 1)])))
    cases.append(("shared_had_excess_halo_cluster", make_region(
        tracks=[(100, 5, 900, 1, 1), (500, -5, 900, 2, 0)],
        had=[(solve_threshold(res_had, 600, 0, 3), 0, 900, 0)])))

    # a muon wins a halo track that an EM cluster also picks
    cases.append(("halo_track_muon_and_em", make_region(
        tracks=[(400, 0, 300, 3, 0), (100, 8, 300, 4, 1)], em=[(500, 1, 300, 1)], mu=[(420, 2, 300, 1)])))

    # every type halo, and full lists with halo entries behind the home ones
    cases.append(("halo_every_type", make_region(
        tracks=[(300, 0, 100, 4, 0), (40, 2, 50, 9, 0), (400, 0, 300, 3, 0)],
        had=[(below, 5, 100, 0)], em=[(at, 0, 50, 0)], mu=[(420, 2, 300, 0)])))
    rng = random.Random(11)
    tracks = [(rng.randint(0, 3000), rng.randint(-60, 60), rng.randint(80, 200), rng.randint(-40, 40), t % 3 != 0)
              for t in range(build.n_trk)]
    had = [(rng.randint(0, 4000), rng.randint(-60, 60), rng.randint(80, 200), h % 2) for h in range(N_HAD)]
    em = [(rng.randint(0, 2000), rng.randint(-60, 60), rng.randint(80, 200), e % 4 != 1) for e in range(N_EM)]
    mu = [(rng.randint(0, 900), rng.randint(-60, 60), rng.randint(80, 200), u % 2) for u in range(N_MU)]
    cases.append(("full_home_and_halo", make_region(tracks, had, em, mu)))
    return cases


def saturation_cases(build):
    """Cones at the 14-bit maximum, with distances whose deltas saturate at 127."""
    words = m.default_words(build.n_regions)
    words[1] = words[2] = words[3] = (1 << 14) - 1
    edge = m.default_words(build.n_regions)
    edge[1] = edge[2] = edge[3] = 127 * 127
    cases = [
        ("sat_eta_links", make_region(tracks=[(100, -400, 100, 0, 1)], em=[(20, 400, 100)],
                                      mu=[(30, 300, 900)], had=[(40, -300, 900)]), 0),
        ("sat_both_outside", make_region(tracks=[(100, -400, 600, 0, 1), (80, 300, 80, 0, 1)],
                                         em=[(20, 400, 100)], had=[(40, -300, 900)]), 0),
        ("sat_phi_links", make_region(tracks=[(100, 0, 0, 0, 1)], em=[(20, 0, 512)], had=[(40, 5, 300)]), 0),
        ("sat_cap_edge", make_region(tracks=[(100, -300, 100, 0, 1), (50, 0, 700, 0, 1)],
                                     em=[(20, 300, 100)], had=[(40, 127, 701)]), 1),
    ]
    return words, edge, cases


# Schedule

def record_cycles(rng, n_events, lane_regions, mode):
    """Issue cycle of every record position, per event."""
    cycles = []
    now = 4
    for e in range(n_events):
        if mode == "slot" and e:
            now = max(now, cycles[-1][0] + m.SLOT_CYCLES)
        positions = []
        for i in range(lane_regions):
            positions.append(now)
            gap = 0
            if mode == "gaps":
                gap = rng.choice([0, 0, 1, 2, 5, 13, 40, 97])
            now += LINK_SPACING + gap
        cycles.append(positions)
    return cycles


class Writer:
    def __init__(self, build, rng):
        self.build = build
        self.rng = rng
        self.stim = []
        self.exp = []
        self.listing = []
        self.records = 0

    def phase(self, banks):
        self.stim.append("P")
        for bank, words in enumerate(banks):
            for index, word in enumerate(words):
                self.stim.append("W %d %02x %08x" % (bank, index, word & 0xFFFFFFFF))

    def end(self):
        self.stim.append("E")

    def write(self, prefix):
        with open(prefix + ".stim", "w") as f:
            f.write("\n".join(self.stim) + "\n")
        with open(prefix + ".exp", "w") as f:
            f.write("\n".join(self.exp) + "\n")
        with open(prefix + ".cases", "w") as f:
            f.write("\n".join(self.listing) + "\n")


def timeline(writer, events, mode, vertex=None):
    """Emits the steps of one phase. Each event is a list of per-region (payload callback) in region order."""
    build = writer.build
    rng = writer.rng
    lanes = build.lanes
    lane_regions = build.lane_regions
    cycles = record_cycles(rng, len(events), lane_regions, mode)
    actions = {}
    for e, event in enumerate(events):
        for i in range(lane_regions):
            for lane in range(lanes):
                r = lane + i * lanes
                if r >= build.n_regions:
                    continue
                last = r + lanes >= build.n_regions
                actions.setdefault(cycles[e][i], []).append(("R", lane, r, last, event, e))
        if vertex is not None:
            first = cycles[e][0]
            earliest = cycles[e - 1][0] + 1 if e else 1
            lead = rng.randint(1, max(1, min(VERTEX_LEAD_MAX, first - earliest)))
            if rng.random() < 0.3:
                lead = min(VERTEX_LEAD_MAX, first - earliest)
            actions.setdefault(first - lead, []).insert(0, ("V", e))
    previous = 0
    for cycle in sorted(actions):
        writer.stim.append("S %d" % (cycle - previous))
        previous = cycle
        for action in actions[cycle]:
            if action[0] == "V":
                vertex(action[1])
            else:
                _, lane, r, last, event, e = action
                event["emit"](writer, lane, r, last)


# Linker records

def link_event(build, rng, regions, names, bank, configs, junk):
    tag = random_tag(rng, bank)

    def emit(writer, lane, r, last):
        region = regions[r]
        trunc = rng.randrange(1 << 10)
        words = region_words(region, build, rng, junk)
        cands = m.link_region(region, configs[bank], build)
        n_cand = build.n_trk + N_HAD + N_EM + N_MU
        slots = [pack_cand(cands[s]) if s in cands else 0 for s in range(n_cand)]
        writer.stim.append("R %d %s %x %d %x %x" % (lane, names[r], r, int(last), pack_tag(tag), trunc))
        writer.stim.append(" ".join("%x" % w for w in words))
        writer.exp.append("X %d %x %d %x %x %x" % (lane, r, int(last), pack_tag(tag), trunc, 0))
        writer.exp.append(" ".join("%x" % w for w in slots))
        writer.listing.append("record %d lane %d region %d case %s bank %d" % (writer.records, lane, r, names[r], bank))
        for kind in ("trk", "had", "em", "mu"):
            for i, (o, home) in enumerate(zip(region.entries(kind), region.home_flags(kind))):
                writer.listing.append("  %s%d pt %d eta %d phi %d z0 %d%s" % (
                    kind, i, o.pt, o.eta, o.phi, o.z0, "" if home else " halo"))
        for s in sorted(cands):
            writer.listing.append("  expect slot %d %r" % (s, cands[s]))
        writer.records += 1

    return {"emit": emit}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--regions", type=int, default=6)
    parser.add_argument("--tracks", type=int, default=24)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=2100, help="random regions")
    parser.add_argument("--out", required=True, help="output prefix")
    args = parser.parse_args()

    build = m.Build(args.regions, args.tracks)
    rng = random.Random(args.seed * 1000003 + args.regions * 101 + args.tracks)
    writer = Writer(build, rng)
    maker = RegionMaker(rng, build)
    default = m.default_words(build.n_regions)

    # directed cases on default banks, padded with random regions
    cases = directed_cases(build)
    configs = [m.Config(default), m.Config(default)]
    writer.phase([default, default])
    events = []
    while cases:
        regions = []
        names = []
        for _ in range(build.n_regions):
            if cases:
                name, region = cases.pop(0)
            else:
                name, region = "fill", maker.region(configs[0])
            regions.append(region)
            names.append(name)
        events.append(link_event(build, rng, regions, names, rng.randrange(2), configs, junk=True))
    timeline(writer, events, "b2b")

    # saturation cap: bank 0 at the 14-bit maximum, bank 1 at 127 squared
    sat, edge, cases = saturation_cases(build)
    configs = [m.Config(sat), m.Config(edge)]
    writer.phase([sat, edge])
    events = []
    for name, region, bank in cases:
        regions = [region] + [make_region() for _ in range(build.n_regions - 1)]
        names = [name] + ["empty_region"] * (build.n_regions - 1)
        events.append(link_event(build, rng, regions, names, bank, configs, junk=False))
    timeline(writer, events, "slot")

    # random regions, one configuration pair per phase
    done = 0
    phase = 0
    while done < args.count:
        banks = [random_link_words(rng, build), random_link_words(rng, build)]
        configs = [m.Config(w) for w in banks]
        writer.phase(banks)
        mode = ("b2b", "slot", "gaps")[phase % 3]
        events = []
        for _ in range(rng.randint(8, 20)):
            bank = rng.randrange(2)
            regions = [maker.region(configs[bank], full=rng.random() < 0.1) for _ in range(build.n_regions)]
            events.append(link_event(build, rng, regions, ["random"] * build.n_regions, bank, configs,
                                     junk=rng.random() < 0.5))
            done += build.n_regions
        timeline(writer, events, mode)
        phase += 1

    writer.end()
    writer.write(args.out)
    print("gen_linker: %d records, %d regions per event, %d tracks" % (writer.records, build.n_regions, build.n_trk))


if __name__ == "__main__":
    main()
