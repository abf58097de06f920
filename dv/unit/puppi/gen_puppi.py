#!/usr/bin/env python3
"""Write the stimulus and expected candidates of the pile-up weighting unit testbench."""

import argparse
import copy
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "linker"))

import gen_linker as g  # noqa: E402
from gen_linker import m  # noqa: E402

N_HAD = m.N_HAD
N_EM = m.N_EM
N_MU = m.N_MU


def slot_bases(build):
    return build.n_trk, build.n_trk + N_HAD, build.n_trk + N_HAD + N_EM


def cand(ctype, pt, eta, phi, z0, nobj, slot, halo=False):
    return m.Cand(ctype, pt & 0xFFFF, g.clamp(eta, -512, 511), phi & 0x3FF, g.clamp(z0, -512, 511), nobj, slot, halo)


# Configuration

def set_region_pu(words, region, median, inv_rms):
    words[18 + 4 * region] = (median & 0xFFFF) | ((inv_rms & 0xFFFF) << 16)


def random_weights(rng):
    style = rng.randrange(4)
    if style == 0:
        return list(m.WEIGHT_DEFAULT)
    if style == 1:
        return [rng.randrange(257) for _ in range(256)]
    if style == 2:
        return sorted(rng.randrange(512) for _ in range(256))
    return [rng.randrange(512) for _ in range(256)]


def random_puppi_words(rng, build):
    words = m.default_words(build.n_regions)
    if rng.random() < 0.2:
        return words
    words[6] = rng.choice([20, rng.randrange(8), rng.randrange(64), rng.randrange(1024)])
    cone_pu = rng.choice([4096, rng.randrange(512), rng.randrange(8000), rng.randrange(1 << 14)])
    dr2_min = rng.choice([16, 0, 1, rng.randrange(64), rng.randrange(1 << 14)])
    words[7] = cone_pu | (dr2_min << 16)
    words[8] = rng.choice([-8192, rng.randint(-32768, 32767), rng.randint(-4096, 8192)]) & 0xFFFF
    words[9] = rng.choice([4, 0, rng.randrange(32), rng.randrange(1 << 16)])
    for r in range(build.n_regions):
        median = rng.choice([4096, rng.randint(-32768, 32767), rng.randint(-6000, 12000)])
        inv_rms = rng.choice([2048, rng.randrange(1 << 16), rng.randrange(8192)])
        set_region_pu(words, r, median, inv_rms)
    g.set_table(words, 128, random_weights(rng))
    return words


# Candidate records

def cands_from_region(region, cfg, build, rng, vertex_z0, dz_cut):
    """Linker output of a random region, with track z0 spread around the vertex."""
    cands = m.link_region(region, cfg, build)
    spread = rng.choice([dz_cut + 2, 2 * dz_cut + 4, 40, 1024])
    for c in cands.values():
        if m.is_charged(c, build.n_trk):
            if spread >= 1024:
                c.z0 = rng.randint(-512, 511)
            else:
                c.z0 = g.clamp(vertex_z0 + rng.randint(-spread, spread), -512, 511)
    return cands


def puppi_event(build, rng, payloads, names, bank, configs, vertex, junk):
    """payloads: per region a slot-keyed candidate dict. vertex: (z0, empty)."""
    tag = g.random_tag(rng, bank)
    vertex_z0 = 0 if vertex[1] else vertex[0]
    n_cand = build.n_trk + N_HAD + N_EM + N_MU

    def emit(writer, lane, r, last):
        cands_in = payloads[r]
        cands_out = copy.deepcopy(cands_in)
        pileup = m.puppi_region(cands_out, vertex_z0, configs[bank], r, build)
        trunc = rng.randrange(1 << 10)
        slots_in = []
        for s in range(n_cand):
            if s in cands_in:
                slots_in.append(g.pack_cand(cands_in[s]))
            else:
                slots_in.append(rng.randrange(1 << 53) if junk else 0)
        slots_out = [g.pack_cand(cands_out[s]) if s in cands_out else 0 for s in range(n_cand)]
        writer.stim.append("R %d %s %x %d %x %x" % (lane, names[r], r, int(last), g.pack_tag(tag), trunc))
        writer.stim.append(" ".join("%x" % w for w in slots_in))
        writer.exp.append("X %d %x %d %x %x %x" % (lane, r, int(last), g.pack_tag(tag), trunc, pileup))
        writer.exp.append(" ".join("%x" % w for w in slots_out))
        writer.listing.append("record %d lane %d region %d case %s bank %d vertex %d%s pileup %d" % (
            writer.records, lane, r, names[r], bank, vertex[0], " empty" if vertex[1] else "", pileup))
        for s in sorted(cands_in):
            writer.listing.append("  slot %d in %r out %r" % (s, cands_in[s], cands_out[s]))
        writer.records += 1

    def vertex_line(writer):
        writer.stim.append("V %x %d %x" % (vertex[0] & 0x3FF, int(vertex[1]), tag["event_id"]))

    return {"emit": emit, "vertex": vertex_line}


def check_fits(payload, vertex_z0, cfg, r, build):
    try:
        m.puppi_region(copy.deepcopy(payload), vertex_z0, cfg, r, build)
    except m.ModelAmbiguity:
        return False
    return True


def random_vertex(rng):
    if rng.random() < 0.1:
        return (0, True)
    return (rng.choice([rng.randint(-512, 511), rng.randint(-40, 40), rng.choice([-512, 511])]), False)


# Directed cases, all in region 0 with the vertex given

def directed_cases(build):
    """Returns (name, bank words, payload, vertex) tuples."""
    trk_base, em_base, mu_base = slot_bases(build)
    had_slot = trk_base
    photon_slot = em_base
    cases = []
    default = m.default_words(build.n_regions)

    # alpha floor
    cases.append(("floor_no_neighbour", default, {had_slot: cand(m.CT_NEUTRAL, 1000, 0, 100, 0, 1, had_slot)},
                  (0, False)))
    low = list(default)
    set_region_pu(low, 0, -12000, 2048)
    cases.append(("floor_weighted", low, {
        had_slot: cand(m.CT_NEUTRAL, 1000, 0, 100, 0, 1, had_slot),
        0: cand(m.CT_CHARGED, 500, 2, 100, 40, 1, 0),
        1: cand(m.CT_CHARGED, 300, 0, 400, 0, 1, 1),
        2: cand(m.CT_CHARGED, 0, 1, 101, 0, 1, 2),
    }, (0, False)))

    # neutral at the median and one count above (weight index 0)
    neighbour = cand(m.CT_CHARGED, 400, 6, 208, 3, 1, 0)
    neutral = cand(m.CT_NEUTRAL, 1000, 0, 200, 0, 1, had_slot)
    alpha = m.alpha(neutral, [neighbour], m.Config(default))
    for name, median in (("neutral_at_median", alpha), ("neutral_above_median", alpha - 1)):
        words = list(default)
        set_region_pu(words, 0, median, 2048)
        cases.append((name, words, {0: copy.copy(neighbour), had_slot: copy.copy(neutral)}, (0, False)))

    # weight table ends
    words = list(default)
    weights = list(m.WEIGHT_DEFAULT)
    weights[0], weights[1], weights[254], weights[255] = 300, 50, 90, 177
    g.set_table(words, 128, weights)
    set_region_pu(words, 0, alpha - 1, 2048)
    cases.append(("weight_index_0", words, {0: copy.copy(neighbour), had_slot: copy.copy(neutral)}, (0, False)))
    words = list(words)
    set_region_pu(words, 0, -32768, 65535)
    cases.append(("weight_index_255", words, {
        0: copy.copy(neighbour), had_slot: copy.copy(neutral),
        photon_slot: cand(m.CT_PHOTON, 2000, 300, 900, 0, 1, photon_slot)}, (0, False)))

    # dz cut on both sides, every charged type
    payload = {
        0: cand(m.CT_CHARGED, 900, 0, 10, 50, 1, 0),
        1: cand(m.CT_CHARGED, 800, 0, 20, 51, 1, 1),
        2: cand(m.CT_ELECTRON, 700, 0, 30, 10, 2, 2),
        3: cand(m.CT_ELECTRON, 600, 0, 40, 9, 2, 3),
        4: cand(m.CT_MUON, 500, 0, 50, 51, 2, 4),
        5: cand(m.CT_CHARGED, 400, 0, 60, 9, 2, 5),
        mu_base: cand(m.CT_MUON, 300, 0, 70, 0, 1, mu_base),
        had_slot: cand(m.CT_NEUTRAL, 5000, 0, 30, 0, 1, had_slot),
    }
    cases.append(("charged_dz_cut", default, payload, (30, False)))
    payload = {
        0: cand(m.CT_CHARGED, 900, 0, 10, 511, 1, 0),
        1: cand(m.CT_ELECTRON, 800, 0, 20, -512, 2, 1),
        mu_base + 3: cand(m.CT_MUON, 300, 0, 70, 0, 1, mu_base + 3),
    }
    cases.append(("charged_dz_extremes", default, payload, (-500, False)))
    cases.append(("vertex_empty", default, {
        0: cand(m.CT_CHARGED, 900, 0, 10, 20, 1, 0),
        1: cand(m.CT_CHARGED, 800, 0, 20, -21, 1, 1),
        had_slot: cand(m.CT_NEUTRAL, 5000, 0, 15, 0, 1, had_slot)}, (0, True)))

    # halo candidates, removed and compatible
    cases.append(("halo_removed", default, {
        0: cand(m.CT_CHARGED, 900, 0, 10, 300, 0, 0, halo=True),
        1: cand(m.CT_CHARGED, 800, 3, 12, 2, 0, 1, halo=True),
        2: cand(m.CT_CHARGED, 100, 0, 500, 300, 1, 2),
        had_slot: cand(m.CT_NEUTRAL, 5000, 0, 15, 0, 1, had_slot)}, (0, False)))

    # halo candidates carrying a home object: weighted and removed like the others, never counted
    cases.append(("halo_carrying_home_removed", default, {
        0: cand(m.CT_CHARGED, 900, 0, 10, 300, 1, 0, halo=True),
        1: cand(m.CT_ELECTRON, 800, 3, 12, -300, 1, 1, halo=True),
        2: cand(m.CT_MUON, 700, 5, 14, 200, 1, 2, halo=True),
        3: cand(m.CT_CHARGED, 600, 0, 16, 300, 2, 3),
        4: cand(m.CT_ELECTRON, 500, 0, 18, 299, 1, 4),
        5: cand(m.CT_CHARGED, 400, 2, 20, 1, 1, 5, halo=True),
        had_slot: cand(m.CT_NEUTRAL, 5000, 0, 15, 0, 1, had_slot)}, (0, False)))
    cases.append(("halo_charged_in_alpha", low, {
        0: cand(m.CT_CHARGED, 3000, 2, 100, 0, 1, 0, halo=True),
        1: cand(m.CT_ELECTRON, 2000, 0, 104, 3, 0, 1, halo=True),
        had_slot: cand(m.CT_NEUTRAL, 1000, 0, 100, 0, 1, had_slot),
        had_slot + 1: cand(m.CT_NEUTRAL, 1000, 0, 600, 0, 0, had_slot + 1, halo=True)}, (0, False)))
    words = list(default)
    set_region_pu(words, 0, alpha - 1, 2048)
    cases.append(("halo_neutrals_weighted", words, {
        0: copy.copy(neighbour),
        had_slot: cand(m.CT_NEUTRAL, 1000, 0, 200, 0, 0, had_slot, halo=True),
        had_slot + 1: cand(m.CT_NEUTRAL, 3, 0, 200, 0, 0, had_slot + 1, halo=True),
        photon_slot: cand(m.CT_PHOTON, 1000, 0, 200, 0, 0, photon_slot, halo=True),
        photon_slot + 1: cand(m.CT_PHOTON, 1000, 0, 600, 0, 0, photon_slot + 1, halo=True),
        mu_base: cand(m.CT_MUON, 300, 0, 200, 0, 0, mu_base, halo=True),
        mu_base + 1: cand(m.CT_MUON, 300, 0, 200, 0, 1, mu_base + 1)}, (0, False)))

    # min_wpt with a flat weight of one
    flat = list(default)
    g.set_table(flat, 128, [256] * 256)
    for r in range(build.n_regions):
        set_region_pu(flat, r, -32768, 2048)
    payload = {had_slot + i: cand(m.CT_NEUTRAL, pt, 0, 100 * i, 0, 1, had_slot + i)
               for i, pt in enumerate((3, 4, 5, 0, 1))}
    cases.append(("min_wpt_edge", flat, payload, (0, False)))
    zero = list(flat)
    zero[9] = 0
    cases.append(("min_wpt_zero", zero, dict(payload), (0, False)))
    big = list(flat)
    big[9] = 0xFFFF
    payload = {em_base + i: cand(m.CT_PHOTON, pt, 0, 100 * i, 0, 1, em_base + i)
               for i, pt in enumerate((65535, 65534, 1))}
    cases.append(("min_wpt_max", big, payload, (0, False)))

    # distance edges: cone_pu boundary, dR2 below dr2_min and at zero
    words = list(default)
    words[7] = 400 | (0 << 16)
    cases.append(("cone_pu_edge", words, {
        0: cand(m.CT_CHARGED, 900, 20, 100, 0, 1, 0),
        1: cand(m.CT_CHARGED, 800, 20, 301, 0, 1, 1),
        had_slot: cand(m.CT_NEUTRAL, 5000, 0, 100, 0, 1, had_slot),
        had_slot + 1: cand(m.CT_NEUTRAL, 5000, 0, 300, 0, 1, had_slot + 1),
        had_slot + 2: cand(m.CT_NEUTRAL, 5000, 0, 200, 0, 1, had_slot + 2)}, (0, False)))
    cases.append(("dr2_zero", words, {
        0: cand(m.CT_CHARGED, 65535, 0, 100, 0, 1, 0),
        had_slot: cand(m.CT_NEUTRAL, 5000, 0, 100, 0, 1, had_slot)}, (0, False)))
    words = list(default)
    words[7] = 16383 | (16383 << 16)
    cases.append(("dr2_min_max", words, {
        i: cand(m.CT_CHARGED, 65535 - i, i, 100 + i, 0, 1, i) for i in range(build.n_trk)} | {
        had_slot: cand(m.CT_NEUTRAL, 5000, 0, 100, 0, 1, had_slot)}, (0, False)))

    # a full record: every slot valid
    payload = {}
    for t in range(build.n_trk):
        payload[t] = cand(m.CT_CHARGED, 100 + 37 * t, t, 100 + 2 * t, t - 10, 1 + t % 2, t, halo=t % 5 == 4)
        if payload[t].halo:
            payload[t].nobj = t % 2
    for h in range(N_HAD):
        payload[had_slot + h] = cand(m.CT_NEUTRAL, 2000 + h, 3 * h, 100 + 3 * h, 0, int(h % 4 != 3), had_slot + h,
                                     halo=h % 4 == 3)
    for e in range(N_EM):
        payload[em_base + e] = cand(m.CT_PHOTON, 1500 + e, -3 * e, 120 + e, 0, int(e % 3 != 2), em_base + e,
                                    halo=e % 3 == 2)
    for u in range(N_MU):
        payload[mu_base + u] = cand(m.CT_MUON, 700 + u, u, 90, 0, int(u != 1), mu_base + u, halo=u == 1)
    cases.append(("full_record", default, payload, (0, False)))
    cases.append(("empty_record", default, {}, (0, False)))
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--regions", type=int, default=6)
    parser.add_argument("--tracks", type=int, default=24)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=2100, help="random regions")
    parser.add_argument("--out", required=True, help="output prefix")
    args = parser.parse_args()

    build = m.Build(args.regions, args.tracks)
    rng = random.Random(args.seed * 1000033 + args.regions * 103 + args.tracks)
    writer = g.Writer(build, rng)
    maker = g.RegionMaker(rng, build)
    default = m.default_words(build.n_regions)
    link_cfg = m.Config(default)

    def fill(cfg, vertex_z0, r):
        while True:
            payload = cands_from_region(maker.region(link_cfg), link_cfg, build, rng, vertex_z0, cfg.dz_cut)
            if check_fits(payload, vertex_z0, cfg, r, build):
                return payload

    def run_phase(banks, events, mode):
        writer.phase(banks)
        g.timeline(writer, events, mode, vertex=lambda e: events[e]["vertex"](writer))

    # directed cases, one phase each with the case in region 0 and bank 1
    for name, words, payload, vertex in directed_cases(build):
        configs = [m.Config(default), m.Config(words)]
        vertex_z0 = 0 if vertex[1] else vertex[0]
        payloads = [payload] + [fill(configs[1], vertex_z0, r) for r in range(1, build.n_regions)]
        names = [name] + ["fill"] * (build.n_regions - 1)
        events = [puppi_event(build, rng, payloads, names, 1, configs, vertex, junk=True)]
        other = random_vertex(rng)
        other_z0 = 0 if other[1] else other[0]
        payloads = [fill(configs[0], other_z0, r) for r in range(build.n_regions)]
        events.append(puppi_event(build, rng, payloads, ["fill"] * build.n_regions, 0, configs, other, junk=False))
        run_phase([default, words], events, "slot")

    # random records, one configuration pair per phase
    done = 0
    phase = 0
    while done < args.count:
        banks = [random_puppi_words(rng, build), random_puppi_words(rng, build)]
        configs = [m.Config(w) for w in banks]
        mode = ("b2b", "slot", "gaps")[phase % 3]
        events = []
        for _ in range(rng.randint(8, 20)):
            bank = rng.randrange(2)
            vertex = random_vertex(rng)
            vertex_z0 = 0 if vertex[1] else vertex[0]
            payloads = [fill(configs[bank], vertex_z0, r) for r in range(build.n_regions)]
            events.append(puppi_event(build, rng, payloads, ["random"] * build.n_regions, bank, configs, vertex,
                                      junk=rng.random() < 0.5))
            done += build.n_regions
        run_phase(banks, events, mode)
        phase += 1

    writer.end()
    writer.write(args.out)
    print("gen_puppi: %d records, %d regions per event, %d tracks" % (writer.records, build.n_regions, build.n_trk))


if __name__ == "__main__":
    main()
