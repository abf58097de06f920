#!/usr/bin/env python3
"""Sums accuracy and electron and jet efficiency of the fixed-point calorimeter trigger on generated events."""

import argparse
import random
import sys
import time

import calo_algo as a
import calo_float
import calo_physics
from calo_physics import Physics

ETA_JET_MAX = 1.2 * calo_physics.COUNTS_PER_RAD


def phi_distance(x, y):
    d = (x - y) % 1024
    return min(d, 1024 - d)


def axis_tower(n_eta, particle):
    return int(particle.eta // a.TOWER_COUNTS) + n_eta // 2, int(particle.phi // a.TOWER_COUNTS) % a.RING_TOWERS


def near(obj, particle, n_eta):
    """The object's seed is the tower holding the axis or one of its eight neighbours."""
    row, tower = axis_tower(n_eta, particle)
    d_tower = (obj.tower - tower) % a.RING_TOWERS
    return abs(obj.row - row) <= 1 and min(d_tower, a.RING_TOWERS - d_tower) <= 1


def close(obj, particle):
    """The object's position is within one tower width of the axis in eta and in phi."""
    return abs(obj.eta - particle.eta) <= a.TOWER_COUNTS and phi_distance(obj.phi, particle.phi) <= a.TOWER_COUNTS


def home_and_neighbours(event, cfg, n_eta, n_core, particle):
    """EM clusters and kept jets seeded within one tower of the particle's axis tower. When that tower is at the
    edge of the core, the sector next to it finds what is seeded in the halo."""
    _, tower = axis_tower(n_eta, particle)
    column = (tower - cfg.sector_tower) % a.RING_TOWERS + a.HALO
    steps = [0]
    if column == a.HALO:
        steps.append(-1)
    if column == a.HALO + n_core - 1:
        steps.append(1)
    clusters, jets = [], []
    for step in steps:
        sector_tower = (cfg.sector_tower + step * n_core) % a.RING_TOWERS
        sector_cfg = cfg.copy(sector_tower=sector_tower)
        result = a.evaluate_event(*event.grid(sector_tower, n_core), sector_cfg, n_eta, n_core, 12)
        clusters += [c for c in result.em_clusters if near(c, particle, n_eta)]
        jets += [j for j in result.jets if near(j, particle, n_eta)]
    return clusters, jets


def within(fixed, reference):
    return abs(fixed - reference) <= max(0.01 * abs(reference), 2.0)


def sums_accuracy(n_eta, n_core, cfg, seed, events):
    """Pile-up events with a few jets, electrons and pions anywhere in the ring."""
    physics = Physics(random.Random(seed), n_eta)
    good = dict.fromkeys(calo_float.SUMS + ("all",), 0)
    worst = {name: (0.0, None) for name in calo_float.SUMS}
    for _ in range(events):
        r = physics.rng
        particles = [physics.jet(physics.log_et(20, 300), physics.any_eta(), r.uniform(0, 1024))
                     for _ in range(r.randint(0, 5))]
        particles += [physics.electron(physics.log_et(5, 100), physics.any_eta(), r.uniform(0, 1024))
                      for _ in range(r.randint(0, 2))]
        particles += [physics.pion(physics.log_et(2, 50), physics.any_eta(), r.uniform(0, 1024))
                      for _ in range(r.randint(0, 4))]
        event = physics.event(particles)
        result = a.evaluate_event(*event.grid(cfg.sector_tower, n_core), cfg, n_eta, n_core, 12)
        fixed = calo_float.fixed_sums(result)
        reference = calo_float.evaluate_sums(result, cfg)
        ok = True
        for name in calo_float.SUMS:
            if within(fixed[name], reference[name]):
                good[name] += 1
            else:
                ok = False
            error = abs(fixed[name] - reference[name])
            if error > worst[name][0]:
                worst[name] = (error, (fixed[name], round(float(reference[name]), 2)))
        good["all"] += int(ok)
    return good, worst


def electron_efficiency(n_eta, n_core, cfg, seed, events):
    physics = Physics(random.Random(seed), n_eta)
    outcomes = {"found": 0, "no cluster": 0, "not isolated": 0}
    by_et = {}
    strict = 0
    for _ in range(events):
        electron = physics.electron(physics.log_et(10, 100), physics.any_eta(),
                                    physics.core_phi(cfg.sector_tower, n_core))
        matched, _ = home_and_neighbours(physics.event([electron]), cfg, n_eta, n_core, electron)
        if len(matched) == 1 and matched[0].quality & 3 == 3:
            outcome = "found"
            strict += int(close(matched[0], electron))
        elif matched:
            outcome = "not isolated"
        else:
            outcome = "no cluster"
        outcomes[outcome] += 1
        band = 10 if electron.et < 20 else 20 if electron.et < 40 else 40
        found, total = by_et.get(band, (0, 0))
        by_et[band] = (found + int(outcome == "found"), total + 1)
    return outcomes, by_et, strict


def jet_efficiency(n_eta, n_core, cfg, seed, events):
    physics = Physics(random.Random(seed), n_eta)
    found = strict = 0
    by_et = {}
    response = []
    for _ in range(events):
        jet = physics.jet(physics.log_et(40, 200), physics.any_eta(min(ETA_JET_MAX, physics.eta_limit())),
                          physics.core_phi(cfg.sector_tower, n_core))
        _, matched = home_and_neighbours(physics.event([jet]), cfg, n_eta, n_core, jet)
        found += int(bool(matched))
        strict += int(any(close(j, jet) for j in matched))
        if matched:
            response.append(matched[0].pt / 4.0 / jet.et)
        band = 40 if jet.et < 60 else 60 if jet.et < 100 else 100
        hits, total = by_et.get(band, (0, 0))
        by_et[band] = (hits + int(bool(matched)), total + 1)
    return found, by_et, response, strict


def bands(by_et, unit="GeV"):
    return ", ".join("%d+ %s %.3f of %d" % (band, unit, hits / total, total)
                     for band, (hits, total) in sorted(by_et.items()))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--events", type=int, default=600, help="pile-up events for the sums")
    parser.add_argument("--electrons", type=int, default=2000)
    parser.add_argument("--jets", type=int, default=1500)
    parser.add_argument("--n-eta", type=int, default=32)
    parser.add_argument("--n-core", type=int, default=8)
    args = parser.parse_args()

    started = time.time()
    cfg = a.CaloConfig.from_words(a.software_words(args.n_eta, args.n_core))
    good, worst = sums_accuracy(args.n_eta, args.n_core, cfg, args.seed, args.events)
    outcomes, electron_bands, electron_strict = electron_efficiency(args.n_eta, args.n_core, cfg, args.seed + 1000,
                                                                    args.electrons)
    jets_found, jet_bands, response, jets_strict = jet_efficiency(args.n_eta, args.n_core, cfg, args.seed + 2000,
                                                                  args.jets)

    rows = []
    for name in calo_float.SUMS:
        fraction = good[name] / args.events
        error, pair = worst[name]
        rows.append(("%s within tolerance" % name, "%.4f" % fraction, ">= 0.99", fraction >= 0.99,
                     "worst %.2f counts %s" % (error, pair)))
    fraction = good["all"] / args.events
    rows.append(("all sums of an event", "%.4f" % fraction, ">= 0.99", fraction >= 0.99,
                 "%d events, seed %d" % (args.events, args.seed)))
    eff = outcomes["found"] / args.electrons
    rows.append(("electron efficiency", "%.4f" % eff, ">= 0.99", eff >= 0.99,
                 "missed: %s" % ", ".join("%s %d" % (k, v) for k, v in outcomes.items() if k != "found")))
    rows.append(("electrons by Et", "-", "-", True, bands(electron_bands)))
    rows.append(("electron within 16 counts", "%.4f" % (electron_strict / args.electrons), "-", True,
                 "found, with its position within 16 counts of the axis in eta and phi"))
    eff = jets_found / args.jets
    rows.append(("jet efficiency", "%.4f" % eff, ">= 0.95", eff >= 0.95, bands(jet_bands)))
    rows.append(("jet within 16 counts", "%.4f" % (jets_strict / args.jets), "-", True,
                 "found, with its position within 16 counts of the axis in eta and phi"))
    response.sort()
    if response:
        rows.append(("jet pT / true Et", "%.3f" % response[len(response) // 2], "-", True,
                     "median, 16%% to 84%% %.3f to %.3f" % (response[len(response) * 16 // 100],
                                                          response[len(response) * 84 // 100])))

    print("Calorimeter trigger accuracy, N_ETA %d, N_CORE %d, software configuration, pile-up %d" % (
        args.n_eta, args.n_core, calo_physics.PILEUP_DEFAULT))
    print("%-26s %8s %8s %5s  %s" % ("measure", "value", "target", "met", "notes"))
    for name, value, target, met, note in rows:
        shown = "-" if target == "-" else "yes" if met else "NO"
        print("%-26s %8s %8s %5s  %s" % (name, value, target, shown, note))
    print("%.1f s" % (time.time() - started))
    return 0 if all(row[3] for row in rows) else 1


if __name__ == "__main__":
    sys.exit(main())
