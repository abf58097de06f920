#!/usr/bin/env python3
"""Fit accuracy, efficiency and duplicate rate of the fixed-point track finder on generated events."""

import argparse
import random
import sys
import time

import tf_float
import tf_model as m
from tf_stim import Physics, kept_stubs

FIELDS = ("pt", "eta", "phi", "z0")


def within(field, fixed, reference):
    if field == "pt":
        return abs(fixed - reference) <= max(1, 0.01 * reference)
    if field == "phi":
        return min((fixed - reference) % 1024, (reference - fixed) % 1024) <= 1
    return abs(fixed - reference) <= 1


def deviation(field, fixed, reference):
    if field == "pt":
        return abs(fixed - reference) / max(reference, 1)
    if field == "phi":
        return min((fixed - reference) % 1024, (reference - fixed) % 1024)
    return abs(fixed - reference)


def accuracy(build, cfg, seed, events, hard, pileup, noise):
    """Every kept track of generated events against the floating-point fit of the same stubs."""
    physics = Physics(random.Random(seed))
    total = 0
    good = dict.fromkeys(FIELDS + ("all",), 0)
    worst = {f: (0.0, None) for f in FIELDS}
    for _ in range(events):
        tracks = [physics.track(pt_min=3.0) for _ in range(hard)] + physics.pileup(pileup)
        stubs = kept_stubs(physics.event(tracks, noise=noise), build.n_stubs)
        result = m.evaluate(cfg, build.n_qpt, build.n_phi, stubs)
        for lane in range(m.N_LANES):
            for cand, fit in zip(result.hough.lanes[lane].candidates, result.fits[lane]):
                if fit.outcome != "kept":
                    continue
                reference = tf_float.fields(cfg, *tf_float.fit_float(cfg, build.n_qpt, build.n_phi, cand,
                                                                     fit.selected, stubs))
                fixed = m.track_fields(fit.word)[:4]
                total += 1
                ok = True
                for field, a, b in zip(FIELDS, fixed, reference):
                    if within(field, a, b):
                        good[field] += 1
                    else:
                        ok = False
                    d = deviation(field, a, b)
                    if d > worst[field][0]:
                        worst[field] = (d, (a, b))
                good["all"] += int(ok)
    return total, good, worst


def efficiency(build, cfg, seed, events):
    """Single tracks with pT above 3 GeV, |z0| below 150 mm and a stub on every layer."""
    physics = Physics(random.Random(seed))
    found = twice = 0
    counted = 0
    outcomes = {"kept": 0, "rejected": 0, "duplicate": 0}
    while counted < events:
        track = physics.track(pt_min=3.0, z0_max=149.0)
        layers = physics.event([track])
        if any(len(words) != 1 for words in layers):
            continue
        counted += 1
        result = m.evaluate(cfg, build.n_qpt, build.n_phi, kept_stubs(layers, build.n_stubs))
        kept = sum(len(t) for t in result.tracks)
        for lane in result.fits:
            for fit in lane:
                outcomes[fit.outcome] += 1
        found += int(kept >= 1)
        twice += int(kept >= 2)
    return counted, found, twice, outcomes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--events", type=int, default=600, help="mixed events for the fit accuracy")
    parser.add_argument("--singles", type=int, default=10000, help="single-track events for the efficiency")
    parser.add_argument("--n-qpt", type=int, default=16)
    parser.add_argument("--n-phi", type=int, default=32)
    args = parser.parse_args()

    started = time.time()
    build = m.Build(n_qpt=args.n_qpt, n_phi=args.n_phi)
    cfg = m.decode(m.software_words(build.n_qpt, build.n_phi))
    total, good, worst = accuracy(build, cfg, args.seed, args.events, hard=4, pileup=20, noise=4)
    counted, found, twice, outcomes = efficiency(build, cfg, args.seed + 1000, args.singles)
    reset_cfg = m.decode(m.default_words(build.n_qpt))
    reset_counted, reset_found, reset_twice, _ = efficiency(build, reset_cfg, args.seed + 1000, args.singles // 4)

    rows = []
    for field in FIELDS:
        fraction = good[field] / total if total else 0.0
        value, pair = worst[field]
        shown = "%.4f" % value if field == "pt" else "%d" % value
        rows.append(("fit %s within tolerance" % field, "%.4f" % fraction, ">= 0.99", fraction >= 0.99,
                     "worst %s %s" % (shown, pair)))
    fraction_all = good["all"] / total if total else 0.0
    rows.append(("fit all four fields", "%.4f" % fraction_all, ">= 0.99", fraction_all >= 0.99,
                 "%d tracks, %d events, seed %d" % (total, args.events, args.seed)))
    eff = found / counted
    dup = twice / counted
    rows.append(("efficiency", "%.4f" % eff, ">= 0.95", eff >= 0.95,
                 "%d single tracks, seed %d" % (counted, args.seed + 1000)))
    rows.append(("output twice", "%.4f" % dup, "<= 0.05", dup <= 0.05,
                 "fits: %d kept, %d rejected, %d duplicates" % (outcomes["kept"], outcomes["rejected"],
                                                               outcomes["duplicate"])))

    rows.append(("efficiency, reset windows", "%.4f" % (reset_found / reset_counted), "-", True,
                 "output twice %.4f, %d single tracks" % (reset_twice / reset_counted, reset_counted)))

    print("Track finder accuracy, N_QPT %d, N_PHI %d, software configuration" % (build.n_qpt, build.n_phi))
    print("%-28s %8s %8s %5s  %s" % ("measure", "value", "target", "met", "notes"))
    for name, value, target, met, note in rows:
        shown = "-" if target == "-" else "yes" if met else "NO"
        print("%-28s %8s %8s %5s  %s" % (name, value, target, shown, note))
    print("%.1f s" % (time.time() - started))
    return 0 if all(row[3] for row in rows) else 1


if __name__ == "__main__":
    sys.exit(main())
