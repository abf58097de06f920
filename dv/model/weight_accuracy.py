#!/usr/bin/env python3
"""Compare the fixed-point pile-up weight with the floating-point reference on generated pile-up events."""

import argparse
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dpf_float  # noqa: E402
import dpf_model as m  # noqa: E402
import gen  # noqa: E402

TOLERANCE = 1.0 / 64
TARGET = 0.99
MIN_NEUTRALS = 1000


def measure(events, seed, n_regions, n_trk, median=None, inv_rms=None):
    build = m.Build(n_regions, n_trk, 72)
    words = m.default_words(n_regions)
    if median is not None:
        for r in range(n_regions):
            words[18 + 4 * r] = (median & 0xFFFF) | (inv_rms << 16)
    cfg = m.Config(words)
    sc = gen.Scenario(build, seed, "weight accuracy")
    rng = sc.rng
    results = []
    for _ in range(events):
        content = sc.physics_event(rng.randint(10, 40), rng.randint(30, 90), rng.randint(20, 50),
                                   rng.randint(10, 40), rng.randint(0, 3))
        link_objects = [[m.decode(w, link, i) for i, w in enumerate(content[link])] for link in range(m.N_LINKS)]
        regions, _, _ = m.regionize(m.canonical(link_objects), cfg, build)
        vz = m.vertex(link_objects[0] + link_objects[1], cfg)
        for r, region in enumerate(regions):
            cands = m.link_region(region, cfg, build)
            neutrals = {c.slot: (c.eta, c.phi) for c in cands.values() if c.ctype in (m.CT_PHOTON, m.CT_NEUTRAL)}
            trace = []
            m.puppi_region(cands, vz, cfg, r, build, trace)
            charged = [c for c in cands.values() if m.is_charged(c, n_trk) and not c.removed]
            pts = [c.pt for c in charged]
            etas = [c.eta for c in charged]
            phis = [c.phi for c in charged]
            bounds = cfg.regions[r]
            for _, slot, _, _, w_fixed, _ in trace:
                eta, phi = neutrals[slot]
                a = dpf_float.alpha(eta, phi, pts, etas, phis, cfg.cone_pu, cfg.dr2_min, cfg.alpha_floor / 1024.0)
                w_float = dpf_float.weight(a, bounds.median / 1024.0, bounds.inv_rms / 4096.0)
                in_cone = bool(pts) and a != cfg.alpha_floor / 1024.0
                results.append((abs(w_fixed / 256.0 - w_float), in_cone))
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--events", type=int, default=150)
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--regions", type=int, default=6)
    parser.add_argument("--tracks", type=int, default=24)
    args = parser.parse_args()

    results = measure(args.events, args.seed, args.regions, args.tracks)
    # a second configuration that puts most neutrals on the steep part of the curve
    results += measure(args.events, args.seed + 1, args.regions, args.tracks, median=6 * 1024, inv_rms=3 * 4096)
    total = len(results)
    good = sum(1 for error, _ in results if error <= TOLERANCE)
    active = [error for error, in_cone in results if in_cone]
    good_active = sum(1 for error in active if error <= TOLERANCE)
    worst = max((error for error, _ in results), default=0.0)
    print("neutrals %d, within 1/64: %d (%.4f)" % (total, good, good / total if total else 0.0))
    print("with charged in the cone %d, within 1/64: %d (%.4f), worst error %.5f" % (
        len(active), good_active, good_active / len(active) if active else 0.0, worst))
    if total < MIN_NEUTRALS or len(active) < MIN_NEUTRALS:
        print("FAIL: fewer than %d neutrals measured" % MIN_NEUTRALS)
        return 1
    if good / total < TARGET or good_active / len(active) < TARGET:
        print("FAIL: below the %.0f%% target" % (100 * TARGET))
        return 1
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
