#!/usr/bin/env python3
"""Write the stimulus and expected files of one calorimeter trigger test scenario."""

import argparse
import os
import sys
import zlib

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "common"))

import calo_algo as algo  # noqa: E402
import calo_model as cm  # noqa: E402
import calo_physics  # noqa: E402
from block_stim import apb_timing as block_apb_timing  # noqa: E402
from block_stim import commit_unlocked as block_commit_unlocked  # noqa: E402
from block_stim import short_resets as block_short_resets  # noqa: E402
from block_stim import event_id, next_marker, require, require_all_checked  # noqa: E402
from calo_stim import MAX_ET, Scenario  # noqa: E402

LIVE_SECTOR = cm.LIVE_BASE + 4 * cm.W_SECTOR
SHADOW_SECTOR = cm.SHADOW_BASE + 4 * cm.W_SECTOR


# Helpers

def output(model):
    return model.output_events()


def under(model, epoch):
    return [event for event in model.output_events() if event.epoch == epoch]


def sent(sc, model, n):
    """Output events of the first n slots."""
    return [event for event in model.output_events() if event.start < sc.slot_start(n)]


def wave(k):
    """Header offsets for back-to-back full frames, which may start at most one cycle earlier than the last."""
    return abs(k % 30 - 15)


def apply_words(sc, cycle, words, epoch=None):
    """Commits (index, value) pairs and returns the first slot under them and the COMMIT cycle."""
    at = sc.commit(cycle, words)
    first = sc.slot_after(sc.apply_boundary(at))
    if epoch is not None:
        sc.expect_epoch(first, epoch)
    return first, at


def staged(sc, stages, count, make):
    """Events under each configuration of stages in turn, count of them once it is live. stages[0] is the
    configuration in force, and the others are field settings committed one after the other. make(k, cfg) sends
    the event of slot k under cfg and returns its plan. Returns {slot start: (plan, cfg)} and the slots used."""
    plans = {}
    k = 0
    cycle = sc.slot_start(0)
    cfg = sc.config()
    for epoch, fields in enumerate(stages):
        first, new = 0, cfg
        if epoch:
            first, at = apply_words(sc, max(cycle, sc.slot_start(k)), field_words(sc, **fields), epoch=epoch)
            cycle = sc.commit_done(at)
            new = sc.config()
        while k < first + count:
            live = new if k >= first else cfg
            plans[sc.slot_start(k)] = (make(k, live), live)
            k += 1
        cfg = new
    return plans, k


def apply_software(sc, cycle, overrides=None):
    return apply_words(sc, cycle, sc.software_changes(overrides), epoch=1)


def field_words(sc, **fields):
    """(index, value) pairs that set configuration fields by name on top of the shadow."""
    cfg = sc.config()
    for name, value in fields.items():
        setattr(cfg, name, value)
    words = cfg.to_words()
    return [(i, v) for i, v in enumerate(words) if v != sc.shadow[i]]


def pad_links(sc, links):
    """Fills the fields that the grid ignores: towers at or above the last column and words past 2 N_ETA."""
    b = sc.build
    r = sc.rng
    out = []
    for link, words in enumerate(links):
        words = list(words)
        for index in range(len(words)):
            half = index % 2
            for s in range(algo.TOWERS_PER_WORD):
                if 3 * (2 * link + half) + s >= b.columns:
                    words[index] |= r.getrandbits(20) << (20 * s)
        while len(words) < cm.MAX_LINK_OBJ:
            words.append(r.getrandbits(60))
        out.append(words)
    return out


def core_position(sc, margin=0):
    r = sc.rng
    b = sc.build
    return r.randrange(margin, b.n_eta - margin), r.randrange(algo.HALO, algo.HALO + b.n_core)


def chebyshev(a, b):
    return max(abs(a[0] - b[0]), abs(a[1] - b[1]))


def spread(grid, row, column, ecal, hcal, share=4):
    """A shower: the seed tower and a ring of smaller towers around it."""
    grid.add(row, column, ecal, hcal)
    for d_row in (-1, 0, 1):
        for d_col in (-1, 0, 1):
            if d_row or d_col:
                grid.add(row + d_row, column + d_col, ecal // share, hcal // share)


def lattice(sc, step):
    b = sc.build
    return [(row, column) for row in range(0, b.n_eta, step) for column in range(algo.HALO, algo.HALO + b.n_core,
                                                                                     step)]


def clusters_at(event, kind):
    clusters = event.result.em_clusters if kind == "em" else event.result.had_clusters
    return {(c.row, c.column): c for c in clusters}


def jets_at(event):
    return {(j.row, j.column): j for j in event.result.found}


# Physics traffic

def physics_particles(sc, count, kinds=("electron", "photon", "pion", "neutral", "jet"), sector_tower=0):
    p = sc.physics
    b = sc.build
    particles = []
    for _ in range(count):
        kind = sc.rng.choice(kinds)
        eta = p.any_eta(p.eta_limit() - 8)
        phi = p.core_phi(sector_tower, b.n_core, margin=4)
        if kind == "jet":
            particles.append(p.jet(p.log_et(15.0, 250.0), eta, phi))
        else:
            particles.append(getattr(p, kind)(p.log_et(3.0, 120.0), eta, phi))
    return particles


def physics_event(sc, count, pileup=None, sector_tower=0):
    particles = physics_particles(sc, count, sector_tower=sector_tower)
    return sc.physics_grid(particles, pileup=pileup, sector_tower=sector_tower)


# Scenarios

def full_grids(sc):
    """Back-to-back events whose four links send every word, with every tower of the grid nonzero."""
    sc.start()
    sc.read_ids(12)
    r = sc.rng
    n = 24
    for k in range(n):
        grid = sc.grid()
        for row in range(sc.build.n_eta):
            for column in range(sc.build.columns):
                grid.set(row, column, r.randint(1, MAX_ET), r.randint(1, MAX_ET))
                if r.random() < 0.01:
                    grid.set(row, column, ecal=algo.ET_SATURATED)
        sc.send_links(k, pad_links(sc, grid.words()), event_id(0x1100, k))
    sc.write(sc.slot_start(2), cm.REG_IRQ_MASK, 0xF)
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        events = output(model)[:n]
        require(len(events) == n, "fewer events than sent")
        for event in events:
            require(all(len(words) == cm.MAX_LINK_OBJ for words in event.objects), "a link delivered fewer words")
            require(not event.any_flag() and event.dropped == 0, "a full grid raised a flag or dropped a word")
            grid = event.grid
            require(all(v for plane in grid for row in plane for v in row), "a grid tower is zero")
    return check


def empty(sc):
    """Empty frames, silent links, grids of zeros and single zero words."""
    sc.start()
    r = sc.rng
    n = 30
    zero = [[0] * 2 * sc.build.n_eta for _ in range(cm.N_LINKS)]
    for k in range(n):
        pattern = k % 5
        if pattern == 0:
            links = [[] for _ in range(cm.N_LINKS)]
        elif pattern == 1:
            links = [None] * cm.N_LINKS
        elif pattern == 2:
            links = [list(words) for words in zero]
        elif pattern == 3:
            links = [[0] * r.randint(1, 4) for _ in range(cm.N_LINKS)]
            links[r.randrange(cm.N_LINKS)] = None
        else:
            links = [[] if link % 2 else list(zero[link]) for link in range(cm.N_LINKS)]
        offsets = [0 if words and len(words) > 4 else r.randint(0, 15) for words in links]
        sc.send_links(k, links, event_id(0x1200, k), offsets)
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish(tail=200)

    def check(model):
        for event in output(model):
            counts = event.result.counts
            require(not any(counts[name] for name in algo.COUNT_NAMES), "an empty event has objects: %s" % counts)
            require(event.result.ht_word == 0 and event.result.et_word == 0, "an empty event has sums")
    return check


def single_electrons(sc):
    """One electron or photon an event, no pile-up, under the software configuration."""
    sc.physics.pileup = 0
    sc.start()
    first, _ = apply_software(sc, sc.slot_start(0) + 20)
    p = sc.physics
    b = sc.build
    n = first + 30
    planned = {}
    for k in range(n):
        eta = p.any_eta(p.eta_limit() - 12)
        phi = p.core_phi(0, b.n_core, margin=10)
        kind = p.electron if k % 3 else p.photon
        grid = sc.physics_grid([kind(p.log_et(4.0, 150.0), eta, phi)], sector_tower=0)
        planned[sc.slot_start(k)] = (int(eta // algo.TOWER_COUNTS + b.n_eta // 2),
                                     int(phi // algo.TOWER_COUNTS) + algo.HALO)
        sc.send_grid(k, grid, event_id(0x1300, k), offsets=[wave(k + 5 * link) for link in range(cm.N_LINKS)])
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        events = [e for e in sent(sc, model, n) if e.epoch == 1]
        found = 0
        for event in events:
            row, column = planned[event.start]
            if any(chebyshev((c.row, c.column), (row, column)) <= 1 for c in event.result.em_clusters):
                found += 1
        require(len(events) >= 25 and found >= 0.8 * len(events), "single electron efficiency %d of %d" %
                (found, len(events)))
    return check


def single_jets(sc):
    """One jet an event, no pile-up, under the software configuration."""
    sc.physics.pileup = 0
    sc.start()
    first, _ = apply_software(sc, sc.slot_start(0) + 20)
    p = sc.physics
    b = sc.build
    n = first + 30
    planned = {}
    for k in range(n):
        eta = p.any_eta(p.eta_limit() - 16)
        phi = p.core_phi(0, b.n_core, margin=8)
        grid = sc.physics_grid([p.jet(p.log_et(30.0, 300.0), eta, phi)], sector_tower=0)
        planned[sc.slot_start(k)] = (int(eta // algo.TOWER_COUNTS + b.n_eta // 2),
                                     int(phi // algo.TOWER_COUNTS) + algo.HALO)
        sc.send_grid(k, grid, event_id(0x1400, k), offsets=[wave(k + 3 * link) for link in range(cm.N_LINKS)])
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        events = [e for e in sent(sc, model, n) if e.epoch == 1]
        found = sum(1 for e in events if any(chebyshev((j.row, j.column), planned[e.start]) <= 2
                                             for j in e.result.jets))
        require(len(events) >= 25 and found >= 0.7 * len(events), "single jet efficiency %d of %d" %
                (found, len(events)))
    return check


def pileup(sc):
    """Pile-up of 200 interactions with a few hard particles, under the software configuration."""
    sc.start()
    first, _ = apply_software(sc, sc.slot_start(0) + 20)
    r = sc.rng
    n = first + 30
    for k in range(n):
        grid = physics_event(sc, r.randint(0, 4))
        sc.send_grid(k, grid, event_id(0x1500, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        events = [e for e in sent(sc, model, n) if e.epoch == 1]
        totals = {name: sum(e.result.counts[name] for e in events) for name in algo.COUNT_NAMES}
        require(len(events) >= 25, "few events under the software configuration")
        for name in ("em_sent", "had_sent", "jets_found", "jets_below"):
            require(totals[name] > 0, "pile-up events gave no %s" % name)
        require(all(e.result.et[0] > 0 for e in events), "a pile-up event has no ET")
    return check


def dense_cluster_grid(sc):
    """Electrons with a hadronic core on every third tower of the core, all passing H/E."""
    r = sc.rng
    grid = sc.grid()
    for row, column in lattice(sc, 3):
        hcal = r.randint(8, 30)
        ecal = r.randint(400, MAX_ET)
        grid.add(row, column, ecal, hcal)
        for d_row in (-1, 0, 1):
            for d_col in (-1, 0, 1):
                if d_row or d_col:
                    grid.add(row + d_row, column + d_col, r.randint(0, 90), r.randint(0, 1))
    return grid


def dense_clusters(sc):
    """Back-to-back events with the most EM and hadronic clusters the grid holds."""
    sc.start()
    n = 30
    for k in range(n):
        sc.send_grid(k, dense_cluster_grid(sc), event_id(0x1600, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()
    bound = cm.max_clusters(sc.build.n_eta, sc.build.n_core)

    def check(model):
        events = output(model)[:n]
        require(len(events) == n, "fewer events than sent")
        for event in events:
            counts = event.result.counts
            require(counts["em_sent"] == bound and counts["had_sent"] == bound,
                    "a dense event has %d EM and %d hadronic clusters, the bound is %d" %
                    (counts["em_sent"], counts["had_sent"], bound))
    return check


def dense_jet_grid(sc, kept=False):
    """Jets on every fifth tower of the core, with random seeds, so that most of them fall below jet_thr.

    On this lattice every strip of a jet holds a neighbour's seed, so single-tower jets never clear their pile-up.
    With kept, each jet also spreads energy over rows -2, -1, 3 and 4 of the two columns that no jet of the other
    column reaches (3 and 4, or 15 and 16). That energy counts in the jet's own window and its eta neighbours', and
    otherwise only in the strip below a jet, which is then its largest. Raw is then the seed plus 16 towers against
    a pile-up of two seeds, and every jet is kept."""
    r = sc.rng
    grid = sc.grid()
    places = lattice(sc, 5)
    first = algo.HALO
    for row, column in places:
        if kept:
            value = r.randint(250, 350)
            side = (3, 4) if column == first else (column + 3, column + 4)
            for d_row in (-2, -1, 3, 4):
                for spread_column in side:
                    part = r.randint(value // 8, value // 5)
                    grid.add(row + d_row, spread_column, part // 2, part - part // 2)
        else:
            value = r.randint(40, 900)
        ecal = r.randint(0, value)
        grid.add(row, column, ecal, value - ecal)
    return grid


def dense_jets(sc):
    """Events with the most jet seeds the grid holds, every second one with all of them above jet_thr so that the
    sorter truncates."""
    sc.start()
    n = 30
    for k in range(n):
        sc.send_grid(k, dense_jet_grid(sc, kept=k % 2 == 0), event_id(0x1700, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()
    b = sc.build
    bound = cm.max_jets(b.n_eta, b.n_core)

    def check(model):
        events = sent(sc, model, n)
        require(len(events) == n, "fewer events than sent")
        require(all(e.result.counts["jets_found"] == bound for e in events), "a dense event misses jet seeds")
        for event in events[::2]:
            counts = event.result.counts
            require(counts["jets_below"] == 0 and counts["jets_sent"] == min(bound, b.n_jets) and
                    counts["jets_truncated"] == max(0, bound - b.n_jets), "dense event kept %d, sent %d and "
                    "truncated %d" % (bound - counts["jets_below"], counts["jets_sent"], counts["jets_truncated"]))
        require(sum(e.result.counts["jets_below"] for e in events[1::2]), "the random dense events kept every jet")
    return check


def ties(sc):
    """Equal towers next to each other, equal neighbours on both sides of a seed and jets of equal pT."""
    sc.start()
    r = sc.rng
    b = sc.build
    n = 24
    core = list(range(algo.HALO, algo.HALO + b.n_core))
    for k in range(n):
        grid = sc.grid()
        kind = k % 4
        value = r.randint(20, 300)
        if kind == 0:
            # equal towers side by side in a row and in a column, where only the earlier one seeds
            grid.add(4, core[1], value, 0)
            grid.add(4, core[2], value, 0)
            grid.add(b.n_eta - 6, core[-2], 0, value)
            grid.add(b.n_eta - 5, core[-2], 0, value)
        elif kind == 1:
            # equal neighbours above and below and left and right of a seed
            row, column = b.n_eta // 2, core[len(core) // 2]
            grid.add(row, column, value, value // 16)
            for d_row, d_col in ((-1, 0), (1, 0), (0, -1), (0, 1)):
                grid.add(row + d_row, column + d_col, value // 3, 0)
            grid.add(row + 10, column, 0, value)
            grid.add(row + 9, column, 0, value // 2)
            grid.add(row + 11, column, 0, value // 2)
        elif kind == 2:
            # identical jets far apart, so their pT and their place in the sorter tie
            for row in range(2, b.n_eta - 2, 10):
                spread(grid, row, core[0] if row % 20 == 2 else core[-1], value, value // 2, share=5)
        else:
            # equal towers on a diagonal, with the earlier one in raster order first
            grid.add(6, core[1], value, value)
            grid.add(7, core[2], value, value)
            grid.add(7, core[0], value, value)
            grid.add(b.n_eta - 3, core[-1], value, 0)
            grid.add(b.n_eta - 2, core[-2], value, 0)
        sc.send_grid(k, grid, event_id(0x1800, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        equal_pt = 0
        flat = 0
        for event in output(model):
            jets = event.result.jets
            for before, after in zip(jets, jets[1:]):
                if before.pt == after.pt:
                    equal_pt += 1
                    require((before.row, before.column) < (after.row, after.column), "jets of equal pT out of order")
            towers = event.result.towers
            for cluster in event.result.em_clusters:
                row, column = cluster.row, cluster.column
                if towers.plane_e.at(row - 1, column) == towers.plane_e.at(row + 1, column) > 0:
                    flat += 1
        require(equal_pt >= 4, "few jets of equal pT")
        require(flat >= 4, "few clusters with equal neighbours in eta")
    return check


def core_edges(sc):
    """Showers on the first and last core columns and on the halo next to them, where a halo tower can block a
    core seed but never seeds itself."""
    sc.start()
    r = sc.rng
    b = sc.build
    first_core, last_core = algo.HALO, algo.HALO + b.n_core - 1
    n = 24
    for k in range(n):
        grid = sc.grid()
        for row in range(1, b.n_eta - 1, 4):
            value = r.randint(20, 400)
            case = (k + row) % 4
            if case == 0:
                spread(grid, row, first_core, value, value // 10)
                grid.add(row, first_core - 1, value // 2, 0)
            elif case == 1:
                spread(grid, row, last_core, value, value // 10)
                grid.add(row, last_core + 1, value // 2, 0)
            elif case == 2:
                grid.add(row, first_core, value, 0)
                grid.add(row, first_core - 1, value + 5, r.randint(0, 10))
            else:
                grid.add(row, last_core, 0, value)
                grid.add(row, last_core + 1, 0, value + 5)
        sc.send_grid(k, grid, event_id(0x1900, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        edge_columns = set()
        blocked = 0
        for event in output(model):
            towers = event.result.towers
            seeds = set(clusters_at(event, "em")) | set(clusters_at(event, "had"))
            edge_columns |= {column for _, column in seeds if column in (first_core, last_core)}
            for row in range(b.n_eta):
                if towers.e[row][first_core] >= 4 and towers.e[row][first_core - 1] > towers.e[row][first_core] \
                        and (row, first_core) not in clusters_at(event, "em"):
                    blocked += 1
        require(edge_columns == {first_core, last_core}, "no cluster on a core edge column")
        require(blocked > 0, "no core tower blocked by a halo tower")
    return check


def halo_jet(sc):
    """Jets on the core edges whose windows and strips reach into the halo, with jets of the next sectors in the
    halo."""
    sc.start()
    r = sc.rng
    b = sc.build
    first_core, last_core = algo.HALO, algo.HALO + b.n_core - 1
    n = 24
    for k in range(n):
        grid = sc.grid()
        for row in range(4, b.n_eta - 4, 10):
            column = first_core if (k + row) % 2 else last_core
            outward = -1 if column == first_core else 1
            value = r.randint(200, 800)
            spread(grid, row, column, value // 3, value - value // 3, share=6)
            # energy of the window in the halo and a neighbouring jet in the far strip
            for step in range(2, 5):
                grid.add(row + r.randint(-2, 2), column + outward * step, r.randint(5, 40), r.randint(5, 40))
            spread(grid, row + r.randint(-3, 3), column + outward * 6, r.randint(30, value // 2), 20, share=6)
            grid.add(row + 6, column + outward * 3, r.randint(5, 30), 0)
            grid.add(row - 6, column + outward * 2, r.randint(5, 30), 0)
        sc.send_grid(k, grid, event_id(0x1A00, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        reached = 0
        for event in output(model):
            plane = event.result.towers.plane_t
            for jet in event.result.found:
                if jet.column not in (first_core, last_core):
                    continue
                up, down, right, left = algo.jet_strips(plane, jet.row, jet.column)
                outer = left if jet.column == first_core else right
                halo = plane.box(jet.row - 4, jet.row + 4, 0, first_core - 1)[0] + \
                    plane.box(jet.row - 4, jet.row + 4, last_core + 1, b.columns - 1)[0]
                if halo and outer and jet.pu and jet.sub:
                    reached += 1
        require(reached >= n, "%d edge jets with halo energy in their window and strips" % reached)
    return check


def phi_wrap(sc):
    """Sectors whose halo or core crosses tower 0 of the ring, with objects on the wrap and on the core edges."""
    sc.start()
    p = sc.physics
    p.pileup = 20
    b = sc.build
    sectors = (3, 64 - b.n_core // 2, 62)

    def make(k, cfg):
        sector = cfg.sector_tower
        particles = [p.jet(sc.rng.uniform(60, 200), p.any_eta(p.eta_limit() - 40), 1016)]
        for phi in (1020, 4, 16 * sector + 6, 16 * (sector + b.n_core - 1) + 10):
            particles.append(p.electron(sc.rng.uniform(10, 60), p.any_eta(p.eta_limit() - 20), phi % 1024))
        sc.send_grid(k, sc.physics_grid(particles, sector_tower=sector), event_id(0x1B00, k))
        return None

    _, k = staged(sc, [{}] + [{"sector_tower": sector} for sector in sectors], 8, make)
    sc.read_counters(sc.slot_start(k) + 40)
    sc.finish()

    def check(model):
        for epoch, sector in enumerate(sectors, start=1):
            events = under(model, epoch)
            require(len(events) >= 6, "few events with sector_tower %d" % sector)
            towers = set()
            wrapped = 0
            for event in events:
                towers |= {c.tower for c in event.result.em_clusters + event.result.had_clusters}
                ring = {algo.ring_tower(sector, column) for column in range(b.columns)}
                wrapped += int({63, 0} <= ring)
            core = {algo.ring_tower(sector, column) for column in range(algo.HALO, algo.HALO + b.n_core)}
            require(wrapped == len(events), "the grid of sector_tower %d does not cross the wrap" % sector)
            require({sector, (sector + b.n_core - 1) % 64} <= towers, "sector_tower %d has no clusters on its "
                    "core edges" % sector)
            if {63, 0} <= core:
                require({63, 0} <= towers, "sector_tower %d has no clusters on both sides of the wrap" % sector)
    return check


def eta_edges(sc):
    """Clusters and jets on the first and last rows and on the rows where the jet edge bit changes."""
    sc.start()
    r = sc.rng
    b = sc.build
    core = list(range(algo.HALO, algo.HALO + b.n_core))
    rows = [0, 1, b.n_eta - 2, b.n_eta - 1, 6, 7, b.n_eta - 8, b.n_eta - 7]
    n = 24
    for k in range(n):
        grid = sc.grid()
        row = rows[k % len(rows)]
        other = rows[(k + 3) % len(rows)]
        value = r.randint(30, 600)
        spread(grid, row, core[k % len(core)], value, value // 6)
        if abs(other - row) >= 5:
            spread(grid, other, core[(k + 3) % len(core)], r.randint(30, 600), r.randint(0, 90))
        sc.send_grid(k, grid, event_id(0x1C00, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        rows_seen = set()
        for event in output(model):
            for jet in event.result.found:
                edge = jet.row < 7 or jet.row > b.n_eta - 8
                require(bool(jet.quality & 1) == edge, "jet edge bit wrong in the model")
                rows_seen.add(jet.row)
            rows_seen |= {c.row for c in event.result.em_clusters}
        require({0, b.n_eta - 1, 6, 7, b.n_eta - 8, b.n_eta - 7} <= rows_seen, "edge rows not all reached: %s"
                % sorted(rows_seen))
    return check


def event_boundary(sc):
    """Large deposits on the last rows of one event and the first rows of the next, back to back."""
    sc.start()
    r = sc.rng
    b = sc.build
    core = list(range(algo.HALO, algo.HALO + b.n_core))
    n = 30
    for k in range(n):
        grid = sc.grid()
        column = core[(k * 3) % len(core)]
        for row, top in ((b.n_eta - 1, 1000), (b.n_eta - 2, 600), (b.n_eta - 4, 900), (0, 1000), (1, 600),
                         (3, 900)):
            ecal = r.randint(top // 2, top)
            spread(grid, row, column, ecal, r.randint(0, ecal // 8))
        sc.send_grid(k, grid, event_id(0x1D00, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        events = output(model)[:n]
        require(len(events) == n, "fewer events than sent")
        last_rows = sum(1 for e in events if any(j.row >= b.n_eta - 4 for j in e.result.found))
        first_rows = sum(1 for e in events if any(j.row <= 3 for j in e.result.found))
        clusters = sum(1 for e in events if {0, b.n_eta - 1} & {c.row for c in e.result.em_clusters})
        require(last_rows == n and first_rows == n and clusters >= n // 2,
                "boundary rows reached in %d, %d and %d of %d events" % (last_rows, first_rows, clusters, n))
    return check


SHAPE_CASES = ("hoe_exact", "hoe_over", "iso_exact", "iso_over")


def shape_grid(sc, cfg, places, planned, start):
    """Single-tower EM seeds whose H/E or isolation is exactly at its limit or one count past it."""
    r = sc.rng
    grid = sc.grid()
    for index, (row, column) in enumerate(places):
        case = SHAPE_CASES[(index + start) % len(SHAPE_CASES)]
        q = r.randint(1, 12)
        e3 = 64 * q
        grid.add(row, column, e3, 0)
        if case.startswith("hoe"):
            h3 = cfg.hoe_max * q + (1 if case == "hoe_over" else 0)
            ring = 0
        else:
            h3 = r.randint(0, min(cfg.hoe_max, cfg.iso_max) * q)
            ring = cfg.iso_max * q - h3 + (1 if case == "iso_over" else 0)
        cells = [(row + d_row, column + d_col) for d_row in (-1, 0, 1) for d_col in (-1, 0, 1)]
        outer = [(row + d_row, column + d_col) for d_row in range(-2, 3) for d_col in range(-2, 3)
                 if max(abs(d_row), abs(d_col)) == 2]
        for cells_of, amount in ((cells, h3), (outer, ring)):
            cells_of = [cell for cell in cells_of if grid.inside(*cell)]
            while amount:
                part = min(amount, MAX_ET, r.randint(1, max(1, amount)))
                cell = r.choice(cells_of)
                room = MAX_ET - grid.hcal[cell[0]][cell[1]]
                part = min(part, room)
                if part <= 0:
                    continue
                grid.add(cell[0], cell[1], 0, part)
                amount -= part
        planned.append((row, column, case, e3))
    return grid


def shape_limits(sc):
    """H/E and isolation exactly at their limits and one count past them, under three configurations."""
    sc.start()
    b = sc.build
    core = list(range(algo.HALO, algo.HALO + b.n_core))
    places = [(row, core[(row // 6) % 2 * (len(core) - 1)]) for row in range(2, b.n_eta - 2, 6)]

    def make(k, cfg):
        planned = []
        sc.send_grid(k, shape_grid(sc, cfg, places, planned, k), event_id(0x1E00, k))
        return planned

    stages = [{}, {"hoe_max": 41, "iso_max": 77}, {"hoe_max": 0, "iso_max": 255}]
    plans, k = staged(sc, stages, 10, make)
    sc.read_counters(sc.slot_start(k) + 40)
    sc.finish()

    def check(model):
        seen = dict.fromkeys(SHAPE_CASES, 0)
        epochs = set()
        for event in output(model):
            if event.start not in plans:
                continue
            planned, cfg = plans[event.start]
            em = clusters_at(event, "em")
            towers = event.result.towers
            for row, column, case, e3 in planned:
                h3 = towers.plane_h.square(row, column, 1)[0]
                t5 = towers.plane_t.square(row, column, 2)[0]
                require(towers.plane_e.square(row, column, 1)[0] == e3, "E3 of a shape seed differs from its plan")
                if case == "hoe_exact":
                    require(64 * h3 == cfg.hoe_max * e3 and (row, column) in em, "H/E at its limit not sent")
                elif case == "hoe_over":
                    require(64 * h3 > cfg.hoe_max * e3 and (row, column) not in em, "H/E past its limit sent")
                elif case == "iso_exact":
                    require(64 * (t5 - e3) == cfg.iso_max * e3 and em[(row, column)].quality & 2,
                            "isolation at its limit not isolated")
                else:
                    require((row, column) in em and not em[(row, column)].quality & 2,
                            "isolation past its limit isolated")
                seen[case] += 1
            epochs.add(event.epoch)
        require(all(count >= 6 for count in seen.values()) and epochs == {0, 1, 2}, "shape cases reached: %s in "
                "epochs %s" % (seen, sorted(epochs)))
    return check


THRESHOLD_ROWS = (2, 12, 22)
THRESHOLD_CASES = ("em_seed_thr", "had_seed_thr", "tower_thr", "jet_seed_thr", "jet_thr", "ht_min", "et_edge")


def threshold_grid(sc, k, cfg):
    """One object a row band, each exactly at one threshold, or one count short of it in every other group of
    seven events."""
    b = sc.build
    core = list(range(algo.HALO, algo.HALO + b.n_core))
    rows = [row for row in THRESHOLD_ROWS if row < b.n_eta - 2]
    grid = sc.grid()
    items = []
    for index, row in enumerate(rows):
        column = core[(k + index) % len(core)]
        case = THRESHOLD_CASES[(k * len(rows) + index) % len(THRESHOLD_CASES)]
        short = (k // len(THRESHOLD_CASES)) % 2
        if case == "em_seed_thr":
            grid.add(row, column, cfg.em_seed_thr - short, 0)
        elif case == "had_seed_thr":
            grid.add(row, column, 0, cfg.had_seed_thr - short)
        elif case == "tower_thr":
            grid.set(row, column, cfg.ecal_thr - short, cfg.hcal_thr - short)
        elif case == "jet_seed_thr":
            value = cfg.jet_seed_thr - short
            grid.add(row, column, value // 2, value - value // 2)
        else:
            # one-tower jets with no pile-up, so sub is the tower's Et
            bin_ = algo.eta_bin(b.n_eta, row)
            if case == "et_edge":
                sub = sorted(cfg.et_edge)[(k + index) % algo.ET_EDGES] - short
            else:
                target = cfg.jet_thr if case == "jet_thr" else cfg.ht_min
                sub = next(s for s in range(1, 2 * MAX_ET)
                           if (s * cfg.calib[bin_][sum(1 for e in cfg.et_edge if e <= s)] + 64) >> 7 >= target)
                if short:
                    sub -= 1
            grid.add(row, column, sub // 2, sub - sub // 2)
        items.append((row, column, case, short))
    return grid, items


def thresholds_exact(sc):
    """Seed, jet, HT and tower thresholds and a calibration bin edge exactly met, next to one count short, under
    the default configuration and one with other thresholds, edges out of order and a calibration per bin."""
    sc.start()
    # factors below 0.5 step pT by at most one count, so every jet_thr and ht_min can be met exactly
    calib = [[80 + bin_ + 5 * k for k in range(algo.ET_BINS)] for bin_ in range(algo.ETA_BINS)]
    changed = {"ecal_thr": 5, "hcal_thr": 7, "em_seed_thr": 9, "had_seed_thr": 12, "jet_seed_thr": 25,
               "jet_thr": 75, "ht_min": 131, "ht_eta_max": algo.eta_bin(sc.build.n_eta, THRESHOLD_ROWS[1]),
               "calib": calib, "et_edge": [33, 27, 77, 50, 120, 161, 240]}

    def make(k, cfg):
        grid, items = threshold_grid(sc, k, cfg)
        sc.send_grid(k, grid, event_id(0x1F00, k))
        return items

    plans, k = staged(sc, [{}, changed], 2 * len(THRESHOLD_CASES) + 4, make)
    sc.read_counters(sc.slot_start(k) + 40)
    sc.finish()

    def check(model):
        met = set()
        for event in output(model):
            if event.start not in plans:
                continue
            items, cfg = plans[event.start]
            towers = event.result.towers
            em, had, jets = clusters_at(event, "em"), clusters_at(event, "had"), jets_at(event)
            kept = {(j.row, j.column) for j in event.result.jets}
            ht = {(j.row, j.column) for j in algo.ht_jets(event.result.jets, cfg)}
            for row, column, case, short in items:
                place = (row, column)
                if case == "em_seed_thr":
                    require((place in em) != short, "EM seed threshold")
                elif case == "had_seed_thr":
                    require((place in had) != short, "hadronic seed threshold")
                elif case == "tower_thr":
                    require((towers.e[row][column] > 0) != short and (towers.h[row][column] > 0) != short,
                            "tower thresholds")
                elif case == "jet_seed_thr":
                    require((place in jets) != short, "jet seed threshold")
                elif case == "jet_thr":
                    require((place in kept) != short and (jets[place].pt == cfg.jet_thr or short),
                            "jet threshold")
                elif case == "ht_min":
                    jet = jets[place]
                    if jet.eta_bin > cfg.ht_eta_max:
                        continue
                    require((place in ht) != short and (jet.pt == cfg.ht_min or short), "HT threshold")
                else:
                    jet = jets[place]
                    require(jet.et_bin == sorted(cfg.et_edge).index(jet.sub + short) + 1 - short,
                            "calibration bin edge")
                met.add((case, short, event.epoch))
        missing = [(case, short, epoch) for case in THRESHOLD_CASES for short in (0, 1) for epoch in (0, 1)
                   if (case, short, epoch) not in met]
        require(not missing, "thresholds not met exactly: %s" % missing)
    return check


def below_pileup(sc):
    """Jets whose raw Et is below, equal to or one count above their pile-up estimate."""
    sc.start()
    r = sc.rng
    b = sc.build
    core = list(range(algo.HALO, algo.HALO + b.n_core))
    n = 24
    planned = {}
    for k in range(n):
        grid = sc.grid()
        items = []
        for row in range(algo.STRIP_OUTER, b.n_eta - algo.STRIP_OUTER, 16):
            column = core[(k + row) % len(core)]
            raw = r.randint(40, 400)
            pu = raw + (r.randint(1, 200), 0, -1)[k % 3]
            grid.add(row, column, raw // 2, raw - raw // 2)
            # three strips of small towers, the fourth the largest
            strips = [(range(row + 5, row + 8), range(column - 4, column + 5)),
                      (range(row - 7, row - 4), range(column - 4, column + 5)),
                      (range(row - 4, row + 5), range(column + 5, column + 8)),
                      (range(row - 4, row + 5), range(column - 7, column - 4))]
            amounts = [pu // 3, pu // 3, pu - 2 * (pu // 3)]
            amounts.append(max(amounts) + r.randint(0, 50))
            r.shuffle(strips)
            for (rows_of, columns_of), amount in zip(strips, amounts):
                cells = [(a, c) for a in rows_of for c in columns_of]
                for index in range(amount):
                    cell = cells[index % len(cells)]
                    grid.add(cell[0], cell[1], 0, 1)
            items.append((row, column, raw, pu))
        planned[sc.slot_start(k)] = items
        sc.send_grid(k, grid, event_id(0x2000, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        cases = {"below": 0, "equal": 0, "above": 0}
        for event in output(model):
            jets = jets_at(event)
            kept = {(j.row, j.column) for j in event.result.jets}
            for row, column, raw, pu in planned.get(event.start, []):
                jet = jets.get((row, column))
                require(jet is not None and jet.raw == raw and jet.pu == pu, "planned jet at (%d, %d) differs" %
                        (row, column))
                if raw < pu:
                    cases["below"] += 1
                elif raw == pu:
                    cases["equal"] += 1
                else:
                    cases["above"] += 1
                require(jet.sub == max(0, raw - pu) and (row, column) not in kept, "jet below pile-up kept")
        require(all(count >= 4 for count in cases.values()), "pile-up cases: %s" % cases)
    return check


def close_showers(sc):
    """Pairs of EM and hadronic showers two and three towers apart."""
    sc.start()
    r = sc.rng
    b = sc.build
    core = list(range(algo.HALO, algo.HALO + b.n_core))
    n = 24
    planned = {}
    for k in range(n):
        grid = sc.grid()
        items = []
        for index, row in enumerate(range(2, b.n_eta - 7, 7)):
            gap = 2 + (k + index) % 2
            kind = ("em", "had")[(k // 2 + index) % 2]
            d_row, d_col = ((0, gap), (gap, 0), (gap, gap))[(k + index) % 3]
            if core[0] + d_col > core[-1]:
                d_col = core[-1] - core[0]
                gap = max(abs(d_row), d_col)
            one = (row, core[0])
            two = (row + d_row, core[0] + d_col)
            big, small = r.randint(60, 500), r.randint(20, 59)
            for (a, c), value in ((one, big), (two, small)) if (k % 4) < 2 else ((one, small), (two, big)):
                if kind == "em":
                    grid.add(a, c, value, 0)
                else:
                    grid.add(a, c, 0, value)
            items.append((kind, one, two, max(abs(d_row), abs(d_col))))
        planned[sc.slot_start(k)] = items
        sc.send_grid(k, grid, event_id(0x2100, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        distances = set()
        for event in output(model):
            for kind, one, two, distance in planned.get(event.start, []):
                seeds = clusters_at(event, kind)
                both = one in seeds and two in seeds
                require(both == (distance >= 3), "%s showers %d apart give %s seeds" % (kind, distance, both))
                distances.add((kind, distance))
        require({("em", 2), ("em", 3), ("had", 2), ("had", 3)} <= distances, "pairs seen: %s" % distances)
    return check


SPACING_STEPS = ((1, 0), (0, 1), (1, 1), (1, -1))
SPACING_GAPS = (algo.JET_RADIUS, algo.JET_RADIUS + 1)


def spacing_cases(b):
    """Every placement of jet_spacing that fits this build: pairs in the core, pairs across the core edge and rows
    of three."""
    cases = []
    for step in SPACING_STEPS:
        for gap in SPACING_GAPS:
            if abs(step[1]) * gap < b.n_core:
                cases += [("core", step, gap, larger) for larger in ("first", "second", "equal")]
    for side in (-1, 1):
        for d_row in (-1, 0, 1):
            for gap in SPACING_GAPS:
                cases += [("edge", (d_row, side), gap, larger) for larger in ("core", "halo", "equal")]
    for step in SPACING_STEPS[:3]:
        cases += [("three", step, SPACING_GAPS[1], middle) for middle in ("smaller", "equal")]
    return cases


def spacing_group(sc, case):
    """Members (row, column, Et) of one placement at a random spot, and the members that must stay seeds."""
    r = sc.rng
    b = sc.build
    first, last = algo.HALO, algo.HALO + b.n_core - 1
    kind, step, gap, larger = case
    big = r.randint(450, 900)
    small = r.randint(big * 2 // 3, big - 1)
    if kind == "core":
        d_row, d_col = step[0] * gap, step[1] * gap
        row = r.randrange(0, b.n_eta - d_row)
        column = r.randint(max(first, first - d_col), min(last, last - d_col))
        values = {"first": (big, small), "second": (small, big), "equal": (big, big)}[larger]
        members = [(row, column, values[0]), (row + d_row, column + d_col, values[1])]
        # on a tie the earlier member in raster order wins, and it is always the first here
        winner = 1 if larger == "second" else 0
        keep = [0, 1] if gap > algo.JET_RADIUS else [winner]
    elif kind == "edge":
        d_row, side = step
        column = r.randint(first, first + gap - 1) if side < 0 else r.randint(last - gap + 1, last)
        row = r.randrange(max(0, -d_row * gap), min(b.n_eta, b.n_eta - d_row * gap))
        values = {"core": (big, small), "halo": (small, big), "equal": (big, big)}[larger]
        members = [(row, column, values[0]), (row + d_row * gap, column + side * gap, values[1])]
        halo_first = d_row < 0 or (d_row == 0 and side < 0)
        halo_wins = larger == "halo" or (larger == "equal" and halo_first)
        keep = [0] if gap > algo.JET_RADIUS or not halo_wins else []
    else:
        d_row, d_col = step[0] * gap, step[1] * gap
        row = r.randrange(0, b.n_eta - 2 * d_row)
        column = r.randint(max(first, d_col), min(last, b.columns - 1 - d_col))
        middle = r.randint(big * 2 // 3, big - 1) if larger == "smaller" else big
        members = [(row + k * d_row, column + (k - 1) * d_col, middle if k == 1 else big) for k in range(3)]
        keep = [0, 1, 2]
    seeds = {members[k][:2] for k in keep if first <= members[k][1] <= last}
    return members, seeds


def jet_spacing(sc):
    """Jet-like deposits four and five towers apart in eta, in phi and on both diagonals, across the core edges and
    in rows of three, with unequal and exactly equal Et."""
    sc.start()
    r = sc.rng
    b = sc.build
    n = 48
    cases = spacing_cases(b)
    r.shuffle(cases)
    waiting = list(cases)
    # members of two groups at least 9 apart keep each group's towers out of the other's windows and strips
    clear = algo.STRIP_OUTER + 2
    planned = {}
    for k in range(n):
        grid = sc.grid()
        placed = []
        taken = []
        seeds = 0
        for _ in range(len(waiting)):
            case = waiting.pop(0)
            fitted = None
            for _ in range(60):
                members, expected = spacing_group(sc, case)
                if seeds + len(expected) <= b.n_jets and all(chebyshev(m[:2], t) >= clear for m in members
                                                             for t in taken):
                    fitted = members, expected
                    break
            if fitted is None:
                waiting.append(case)
                continue
            members, expected = fitted
            for row, column, value in members:
                ecal = r.randint(0, value)
                spread(grid, row, column, ecal, value - ecal, share=5)
            taken += [m[:2] for m in members]
            seeds += len(expected)
            placed.append((case, members, expected))
        if not waiting:
            waiting = list(cases)
        planned[sc.slot_start(k)] = placed
        sc.send_grid(k, grid, event_id(0x2400, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        matched = events = kept = wanted = 0
        reached = set()
        wrong = []
        for event in output(model):
            if not planned.get(event.start):
                continue
            found = {(j.row, j.column) for j in event.result.found}
            sent_at = {(j.row, j.column) for j in event.result.sent_jets}
            good = True
            for case, members, expected in planned[event.start]:
                near = {place for place in found if any(chebyshev(place, m[:2]) <= 2 for m in members)}
                if near != expected:
                    good = False
                    wrong.append("%s %s: seeds %s, planned %s" % (case, members, sorted(near), sorted(expected)))
                    continue
                reached.add(case)
                kept += len(expected & sent_at)
                wanted += len(expected)
            events += 1
            matched += int(good)
        missing = [case for case in spacing_cases(b) if case not in reached]
        require(not wrong, "%d of %d events as planned, %d placements differ: %s" % (matched, events, len(wrong),
                                                                                     "; ".join(wrong[:3])))
        require(events == n and matched == n, "%d of %d events as planned" % (matched, events))
        require(not missing, "%d placements never reached: %s" % (len(missing), missing[:3]))
        require(kept >= 0.9 * wanted, "only %d of %d planned seeds sent as jets" % (kept, wanted))
    return check


def hoe_fail(sc):
    """Hadrons whose EM seed fails H/E and gives a hadronic cluster of its whole Et, some next to an electron
    whose 3 x 3 lies in the hadron's 5 x 5."""
    sc.start()
    r = sc.rng
    b = sc.build
    core = list(range(algo.HALO, algo.HALO + b.n_core))
    n = 24
    planned = {}
    for k in range(n):
        grid = sc.grid()
        items = []
        for row in range(2, b.n_eta - 3, 6):
            column = core[(k + row) % max(1, len(core) - 3)]
            ecal = r.randint(60, 300)
            hcal = r.randint(ecal // 4 + 1, MAX_ET)
            grid.add(row, column, ecal, hcal)
            grid.add(row + 1, column, ecal // 5, hcal // 5)
            neighbour = k % 2 == 1 and column + 3 <= core[-1]
            if neighbour:
                spread(grid, row, column + 3, r.randint(100, 500), 0, share=10)
            items.append((row, column, neighbour))
        planned[sc.slot_start(k)] = items
        sc.send_grid(k, grid, event_id(0x2200, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        failed = beside = 0
        for event in output(model):
            had, em = clusters_at(event, "had"), clusters_at(event, "em")
            towers = event.result.towers
            for row, column, neighbour in planned.get(event.start, []):
                require(towers.plane_e.is_seed(row, column, algo.CLUSTER_RADIUS, 4) and (row, column) not in em
                        and (row, column) in had, "a hadron did not fail H/E into a hadronic cluster")
                t3 = sum(towers.t[a][c] for a in range(row - 1, row + 2) for c in range(column - 1, column + 2)
                         if 0 <= a < b.n_eta)
                require(had[(row, column)].pt == 2 * t3, "the hadronic cluster of a failed seed lost Et")
                failed += 1
                beside += int(neighbour and (row, column + 3) in em)
        require(failed >= n and beside >= n // 2, "%d failed seeds, %d next to an electron" % (failed, beside))
        require(sum(e.result.counts["em_failed"] for e in output(model)) >= failed, "em_failed not counted")
    return check


def saturated_masked(sc):
    """Saturated towers in cluster windows, jet windows and jet strips only, and masked towers, some saturated."""
    sc.start()
    r = sc.rng
    p = sc.physics
    p.pileup = 30
    b = sc.build
    core = list(range(algo.HALO, algo.HALO + b.n_core))
    positions = set()
    while len(positions) < 12:
        positions.add((r.randrange(b.n_eta), r.randrange(b.columns)))
    masked = sorted(positions)
    first, _ = apply_words(sc, sc.slot_start(0), field_words(sc, mask=calo_physics.mask_words(masked)), epoch=1)
    n = first + 16
    for k in range(n):
        grid = physics_event(sc, 2, sector_tower=0)
        column = core[k % len(core)]
        row = r.choice([row for row in range(4, b.n_eta - 7)
                        if not {(row, column), (row + 3, column), (row + 6, column), (row, 0)} & set(masked)])
        case = k % 4
        if case == 0:
            spread(grid, row, column, 300, 10)
            grid.set(row, column, ecal=algo.ET_SATURATED)
        elif case == 1:
            spread(grid, row, column, 100, 400, share=8)
            grid.set(row + 3, column, hcal=algo.ET_SATURATED)
        elif case == 2:
            spread(grid, row, column, 200, 200, share=8)
            grid.set(row + 6, column, hcal=algo.ET_SATURATED)
        else:
            grid.set(row, 0, ecal=algo.ET_SATURATED)
        for cell in masked[k % 3::3]:
            grid.set(cell[0], cell[1], ecal=algo.ET_SATURATED if k % 2 else r.randint(1, 500), hcal=r.randint(0, 20))
        sc.send_grid(k, grid, event_id(0x2300, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        events = [e for e in sent(sc, model, n) if e.epoch == 1]
        require(len(events) >= 16, "few events under the mask")
        require(all(e.result.counts["masked"] == len(masked) for e in events), "masked count differs from the mask")
        require(all(e.result.counts["saturated"] > 0 for e in events), "an event without a saturated tower")
        em_sat = [c for e in events for c in e.result.em_clusters if c.pt == 0xFFFF and c.quality & 4]
        jet_sat = [j for e in events for j in e.result.found if j.saturated and j.pt == 0xFFFF]
        strip_only = [j for e in events for j in e.result.found if not j.saturated and j.pt < 0xFFFF and
                      any(e.result.towers.sat_t[a][c] for a in range(max(0, j.row - 7), min(b.n_eta, j.row + 8))
                          for c in range(max(0, j.column - 7), min(b.columns, j.column + 8)))]
        et_flag = [e for e in events if e.result.et[3]]
        require(em_sat and jet_sat and strip_only and et_flag, "saturation cases: %d EM, %d jets, %d strip only, "
                "%d ET" % (len(em_sat), len(jet_sat), len(strip_only), len(et_flag)))
    return check


def traffic_grid(sc, k, pileup=40):
    """A light physics event for scenarios about links, commits and registers."""
    return physics_event(sc, 1 + k % 3, pileup=pileup)


def link_errors(sc):
    """One error a slot in the middle of a full frame, rotating over the four links, with clean slots between."""
    sc.start()
    kinds = ["gap", "early_eoe", "missing_eoe", "count_high", "count_low", "stray", "wrong_bx", "wrong_id",
             "missing", "late_header", "second_header"]
    k = 0
    for _ in range(3):
        sc.send_grid(k, traffic_grid(sc, k), event_id(0x3100, k))
        k += 1
    planned = {}
    for index in range(2 * len(kinds)):
        kind = kinds[index % len(kinds)]
        link = index % cm.N_LINKS
        links = traffic_grid(sc, k).words()
        words = links[link]
        ident = event_id(0x3100, k)
        for other in range(cm.N_LINKS):
            if other != link:
                sc.send(k, other, links[other], ident)
        start = sc.slot_start(k)
        middle = len(words) // 2
        if kind == "gap":
            sc.send(k, link, words, ident, gap_after=middle)
        elif kind == "early_eoe":
            sc.send(k, link, words[:middle], ident, count=len(words))
        elif kind == "missing_eoe":
            sc.send(k, link, words, ident, eoe=False)
        elif kind == "count_high":
            sc.send(k, link, words, ident, count=70)
        elif kind == "count_low":
            sc.send(k, link, words, ident, count=middle, eoe=False)
        elif kind == "stray":
            sc.put(start, link, 0, words[-1])
            sc.send(k, link, words, ident, offset=1)
        elif kind == "wrong_bx":
            sc.send(k, link, words, ident, bx=(sc.slot_bx(k) + 6) % sc.build.orbit_bx)
        elif kind == "wrong_id":
            sc.send(k, link, words, ident ^ 0x80)
        elif kind == "missing":
            pass
        elif kind == "late_header":
            sc.send(k, link, words[:8], ident, offset=16 + sc.rng.randint(0, 30))
        else:
            end = sc.send(k, link, words[:middle], ident, offset=0)
            sc.put(end, link, 1, sc.header(link, 0, sc.slot_bx(k), ident))
        planned[sc.slot_start(k)] = (kind, link)
        k += 1
        sc.send_grid(k, traffic_grid(sc, k), event_id(0x3100, k))
        k += 1
    sc.write(sc.slot_start(2), cm.REG_IRQ_MASK, cm.IRQ_LINK)
    sc.read_counters(sc.slot_start(k) + 40)
    sc.finish()

    def check(model):
        flagged = set()
        kinds_seen = set()
        for event in sent(sc, model, k):
            if event.start not in planned:
                require(not event.any_flag() or event.start < sc.slot_start(2), "a clean slot raised a flag")
                continue
            kind, link = planned[event.start]
            flags = event.flags()
            require(any(flags[link]) and not any(any(f) for l, f in enumerate(flags) if l != link),
                    "%s on link %d raised the flags %s" % (kind, link, flags))
            flagged.add(link)
            kinds_seen |= {i for i in range(3) if flags[link][i]}
        require(flagged == set(range(cm.N_LINKS)), "not every link raised a flag")
        require(kinds_seen == {0, 1, 2}, "short, long and misaligned not all raised")
        require(sum(e.dropped for e in output(model)) > 0, "no word dropped")
    return check


def silent_link(sc):
    """Each link silent for three events in turn, then two links at once, while the ID stays learned."""
    sc.start()
    k = 0
    planned = {}
    for _ in range(3):
        sc.send_grid(k, traffic_grid(sc, k), event_id(0x3200, k))
        k += 1
    for silent in [(link,) for link in range(cm.N_LINKS) for _ in range(3)] + [(0, 3), (1, 2)] + [()] * 3:
        grid = traffic_grid(sc, k, pileup=100)
        sc.send_grid(k, grid, event_id(0x3200, k), silent=silent)
        planned[sc.slot_start(k)] = silent
        k += 1
    sc.read(sc.slot_start(k) + 30, cm.REG_STATUS)
    sc.read_counters(sc.slot_start(k) + 40)
    sc.finish()

    def check(model):
        for event in output(model):
            if event.start not in planned:
                continue
            silent = planned[event.start]
            flags = event.flags()
            for link in range(cm.N_LINKS):
                require(flags[link] == ((False, False, True) if link in silent else (False, False, False)),
                        "link %d flags %s with links %s silent" % (link, flags[link], silent))
            require(event.learned, "the ID was not learned")
            for link in silent:
                columns = [c for c in range(6 * link, 6 * link + 6) if c < sc.build.columns]
                require(not any(plane[row][c] for plane in event.grid for row in range(sc.build.n_eta)
                                for c in columns), "towers of a silent link are not zero")
        require(len([s for s in planned.values() if len(s) == 1]) == 3 * cm.N_LINKS, "not every link was silent")
    return check


def id_learning(sc):
    """No majority, two links agreeing, three of four agreeing, learning, a jump and its relearn, and runs that
    must not relearn."""
    sc.start()
    r = sc.rng
    k = 0

    def slot(ids):
        nonlocal k
        links = traffic_grid(sc, k).words()
        for link in range(cm.N_LINKS):
            if ids[link] is not None:
                sc.send(k, link, links[link], ids[link] & 0xFFFF)
        k += 1

    base = 0x8000
    for i in range(3):
        slot([base + i + 7 * link for link in range(cm.N_LINKS)])
    for i in range(3):
        slot([base + 10 + i if link < 2 else base + 200 + 3 * link + i for link in range(cm.N_LINKS)])
    for i in range(4):
        ids = [base + 20 + i if link != 2 else r.randrange(0x10000) for link in range(cm.N_LINKS)]
        if i == 3:
            ids[2] = None
        slot(ids)
    for i in range(4):
        slot([base + 24 + i] * cm.N_LINKS)
    # a jump of the source, relearned after four slots
    for i in range(6):
        slot([base + 500 + i if link != i % cm.N_LINKS else base + 28 + i for link in range(cm.N_LINKS)])
    # a single slot off and back, which must not relearn
    slot([base + 900] * cm.N_LINKS)
    for i in range(4):
        slot([base + 507 + i] * cm.N_LINKS)
    # three off by one run then broken
    for i in range(3):
        slot([base + 1000 + i] * cm.N_LINKS)
    slot([base + 514] * cm.N_LINKS)
    for i in range(3):
        slot([base + 515 + i] * 3 + [None])
    sc.read(sc.slot_start(k) + 30, cm.REG_STATUS)
    sc.read_counters(sc.slot_start(k) + 40)
    sc.finish()

    def check(model):
        events = output(model)
        learned = [e.learned for e in events]
        require(False in learned and True in learned, "the ID was never learned")
        require(learned.index(True) == 8, "the ID was learned at slot %d, planned 8" % learned.index(True))
        ids = [e.event_id for e in events if e.learned]
        require(any((b - a) & 0xFFFF != 1 for a, b in zip(ids, ids[1:])), "no relearn happened")
        require(sum(1 for e in events[:6] if e.majority is None) == 6, "a slot without a majority found one")
    return check


def marker_errors(sc):
    """Missing, extra and misplaced markers in and between events and at an orbit boundary."""
    sc.start()
    r = sc.rng
    n = 30
    for k in range(n):
        sc.send_grid(k, traffic_grid(sc, k), event_id(0x3400, k))
    sc.write(sc.slot_start(0) - 30, cm.REG_IRQ_MASK, cm.IRQ_TIMING)
    for k in (3, 7, 12, 18, 24):
        start = sc.slot_start(k)
        choice = k % 4
        if choice == 0:
            sc.marker(start + 11, 0, 0)
        elif choice == 1:
            sc.marker(start + 5, 1, 0)
        elif choice == 2:
            sc.marker(start + r.randint(1, 60), 1, 1)
        else:
            sc.marker(start, 0, 0)
    sc.marker(sc.lock + 2 * sc.build.orbit_cycles, 1, 0)
    sc.write(sc.slot_start(20), cm.REG_IRQ_STATUS, 0xF)
    sc.read(sc.slot_start(20) + 3, cm.REG_IRQ_STATUS)
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        require(sum(1 for e in output(model) if e.timing_err) >= 5, "fewer than five events with a timing error")
        require(len(model.marker_errors) >= 6, "fewer than six marker errors")
    return check


def random_fields(sc, r):
    """Several configuration fields changed at once: sector, mask rows, thresholds and calibration entries."""
    b = sc.build
    cfg = sc.config()
    fields = {"sector_tower": r.randrange(64), "ecal_thr": r.randint(0, 4), "hcal_thr": r.randint(0, 4),
              "em_seed_thr": r.randint(2, 12), "had_seed_thr": r.randint(3, 16), "jet_seed_thr": r.randint(5, 30),
              "jet_thr": r.randint(10, 120)}
    mask = list(cfg.mask)
    for _ in range(r.randint(1, 3)):
        mask[r.randrange(b.n_eta)] = sum(1 << r.randrange(b.columns) for _ in range(r.randint(0, 3)))
    fields["mask"] = mask
    calib = [list(row) for row in cfg.calib]
    for _ in range(r.randint(2, 4)):
        calib[r.randrange(b.n_eta // 2)][r.randrange(algo.ET_BINS)] = r.randint(100, 700)
    fields["calib"] = calib
    if r.random() < 0.3:
        fields["hoe_max"] = r.randint(8, 80)
        fields["iso_max"] = r.randint(16, 160)
    if r.random() < 0.3:
        fields["et_edge"] = sorted(r.randint(10, 300) for _ in range(algo.ET_EDGES))
    if r.random() < 0.3:
        fields["ht_min"] = r.randint(40, 300)
        fields["ht_eta_max"] = r.randint(0, 15)
    return fields


def commits(sc, count=25):
    """Back-to-back commits of several fields each under steady traffic, two or three of them with a bad CRC. The
    200 commits are run as eight tests of 25 with their own seeds, so each run stays short."""
    sc.start()
    r = sc.rng
    cycle = sc.slot_start(0)
    bad = set(r.sample(range(count), r.randint(2, 3)))
    for index in range(count):
        at = sc.commit(cycle, field_words(sc, **random_fields(sc, r)), good=index not in bad)
        cycle = sc.commit_done(at) + r.randint(0, 60)
    last = sc.slot_of(cycle) + 1
    for k in range(last):
        sc.send_grid(k, traffic_grid(sc, k, pileup=20), event_id(0x3500, k))
    sc.read_counters(sc.slot_start(last) + 40)
    sc.finish()

    def check(model):
        require(len(model.decisions) == count, "%d of %d commits decided" % (len(model.decisions), count))
        applied = sum(1 for _, good in model.decisions if good)
        require(applied == count - len(bad), "%d commits applied, planned %d" % (applied, count - len(bad)))
        epochs = {e.epoch for e in output(model)}
        require(len(epochs) == applied + 1, "%d epochs seen for %d applied commits" % (len(epochs), applied))
        sectors = {model.config(e.words).sector_tower for e in output(model)}
        require(len(sectors) > count // 2, "few sector_tower values reached the events")
    return check


def commit_bad_crc(sc):
    """A commit with a wrong CRC written while events are in flight, then a good one."""
    sc.start()
    n = 40
    for k in range(n):
        sc.send_grid(k, traffic_grid(sc, k), event_id(0x3600, k))
    sc.write(sc.slot_start(0), cm.REG_IRQ_MASK, cm.IRQ_APPLIED | cm.IRQ_REJECTED)
    chosen = sc.slot_start(5) + 1
    sc.write(chosen - 20, SHADOW_SECTOR, 17)
    sc.write(chosen - 10, cm.REG_EXPECTED_CRC, 0x12345678)
    op = sc.write(chosen, cm.REG_CTRL, 1, exact=True)
    done = sc.commit_done(op.cycle)
    sc.read(done, cm.REG_STATUS)
    sc.read(done + 4, cm.REG_LAST_CRC)
    sc.read(done + 8, cm.REG_IRQ_STATUS)
    sc.write(done + 12, cm.REG_IRQ_STATUS, cm.IRQ_REJECTED)
    sc.read(done + 16, cm.REG_CNT_COMMITS_REJECTED)
    sc.read(done + 20, LIVE_SECTOR)
    at = sc.commit(done + 24, [(cm.W_SECTOR, 18)])
    sc.read(sc.commit_done(at), cm.REG_STATUS)
    sc.read(sc.commit_done(at) + 4, LIVE_SECTOR)
    sc.finish()

    def check(model):
        require([good for _, good in model.decisions] == [False, True], "decisions %s" % model.decisions)
        in_flight = [e for e in model.events if e.start <= chosen <= e.header_cycle]
        require(len(in_flight) == sc.build.out_delay // cm.SLOT_CYCLES + 1, "%d events in flight at the COMMIT" %
                len(in_flight))
    return check


def commit_races(sc):
    """COMMIT in the first cycles after a flip and in the decision cycle of the last, COMMIT and shadow writes while
    pending, and COMMIT and CLEAR_COUNTERS in a core reset."""
    sc.start()
    n = 20
    sc.write(sc.slot_start(0), cm.REG_IRQ_MASK, cm.IRQ_APPLIED | cm.IRQ_REJECTED)
    errors = []

    at = sc.commit(sc.slot_start(1), [(cm.W_SECTOR, 10)])
    errors.append(sc.write(at + 3, cm.REG_CTRL, 1))
    errors.append(sc.write(at + 6, SHADOW_SECTOR, 20))
    errors.append(sc.write(at + 9, cm.REG_EXPECTED_CRC, 0))
    errors.append(sc.write(at + 12, cm.SHADOW_BASE + 4 * cm.W_MASK, 0x3, strb=0x1))
    locked = sc.read(at + 15, SHADOW_SECTOR)
    plans = []
    boundary = sc.apply_boundary(at)
    # the shadow is locked up to the flip, so these COMMITs take the same words and the EXPECTED_CRC still set
    for offset in (0, 1, 2):
        access = sc.write(boundary + offset, cm.REG_CTRL, 1, exact=True).cycle
        sc.flips.append((access, sc.apply_boundary(access)))
        drain, copy_end, decision = sc.commit_plan(access)
        require(drain == boundary - cm.SLOT_CYCLES + sc.header_delay + 1, "the COMMIT after the flip does not "
                "wait for the old bank's events")
        plans.append((access, decision))
        boundary = decision + 1
    # a COMMIT decoded in the decision cycle of the one before is still refused
    last = plans[-1][1]
    errors.append(sc.write(last, cm.REG_CTRL, 1, exact=True))
    sc.read(last + 3, cm.REG_STATUS, exact=True)

    # a core reset with a COMMIT, a CLEAR_COUNTERS and both in it
    start = last + 200
    sc.reset(start, 1, 0, 12)
    errors.append(sc.write(start + 1, cm.REG_CTRL, 1, exact=True))
    errors.append(sc.write(start + 4, cm.REG_CTRL, 2, exact=True))
    errors.append(sc.write(start + 7, cm.REG_CTRL, 3, exact=True))
    sc.read(start + 10, cm.REG_STATUS, exact=True)
    for k in range(sc.slot_of(start) + 1):
        sc.send_grid(k, traffic_grid(sc, k), event_id(0x3700, k))
    sc.relock(next_marker(sc, start + 12))
    for k in range(n):
        sc.send_grid(k, traffic_grid(sc, k), event_id(0x3800, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        require(all(op.err == 1 for op in errors), "a refused transfer completed without pslverr: %s" %
                [(op.cycle, op.err) for op in errors])
        require(locked.data == 10, "a shadow read while pending gives %s" % locked.data)
        decided = dict(model.decisions)
        for access, decision in plans:
            require(decided.get(decision) is True, "the COMMIT in cycle %d was not applied in cycle %d" %
                    (access, decision))
    return check


def resets(sc):
    """rst_core, rst_apb and both, alone and in traffic, each followed by an APB access and a link word in the first
    cycle after it, and a commit aborted by each."""
    sc.start()
    # an orbit is 12 slots at ORBIT_BX 72, and a core reset costs the slots up to the next orbit marker
    plan = [(3, 1, 0, 3), (17, 0, 1, 1), (22, 1, 1, 8), (30, 0, 1, 4), (36, 1, 0, 1), (52, 0, 1, 12),
            (56, 1, 1, 2)]
    n = 60
    sc.write(sc.slot_start(0), cm.REG_IRQ_MASK, 0xF)
    sc.write(sc.slot_start(0) + 4, SHADOW_SECTOR, 55)
    pulses = [(sc.slot_start(k) + 7 * k % 60, core, apb, length, k) for k, core, apb, length in plan]
    firsts = []
    for k in range(n):
        start = sc.slot_start(k)
        if any(cycle - cm.SLOT_CYCLES <= start <= cycle + length for cycle, _, _, length, _ in pulses):
            continue
        sc.send_grid(k, traffic_grid(sc, k), event_id(0x3800, k))
    for cycle, core, apb, length, k in pulses:
        sc.reset(cycle, core, apb, length)
        after = cycle + length
        # the setup phase may sit in the last reset cycle, so only the access is kept clear of the reset
        sc.apb_cycles.difference_update(range(after - cm.APB_SPACING + 1, after))
        if k % 2:
            firsts.append(sc.read(after, cm.REG_STATUS, exact=True))
        else:
            firsts.append(sc.write(after, cm.REG_IRQ_MASK, 0xF, exact=True))
        link = k % cm.N_LINKS
        sc.put(after, link, 1, sc.header(link, 0, sc.slot_bx(sc.slot_of(after)), event_id(0x3800, k)))
        sc.read(after + 4, SHADOW_SECTOR)
    at = sc.commit(sc.slot_start(n) + 10, [(cm.W_SECTOR, 21)])
    sc.reset(at + 100, 0, 1, 2)
    at = sc.commit(at + 120, [(cm.W_SECTOR, 22)])
    sc.reset(at + 300, 1, 0, 2)
    sc.read_counters(at + 400)
    sc.finish()

    def check(model):
        require(any(e.lost for e in model.events), "no event lost to a core reset")
        require(not model.decisions, "an aborted commit was decided")
        require(all(op.decodes == [op.cycle] and not op.err for op in firsts), "an access in the first cycle after "
                "a reset was not decoded there")
        require(len(output(model)) >= n // 3, "few events output")
        for cycle, core, apb, length, _ in pulses:
            after = cycle + length
            if core:
                require(all(e.lost for e in model.events if e.start <= after <= e.start + cm.SLOT_CYCLES - 1),
                        "a link word after a core reset was taken")
            else:
                event = next((e for e in model.events if e.start <= after <= e.start + cm.SLOT_CYCLES - 1), None)
                require(event is not None and not event.lost, "no event takes the link word after an APB reset")
    return check


def short_resets(sc):
    """One-cycle core and APB resets, with the EM frame of a dense cluster event as the frame that the resets cut."""
    bound = cm.max_clusters(sc.build.n_eta, sc.build.n_core)
    sent = [0]

    def traffic(first, last, busy):
        # the silent link of slot 1 raises IRQ_STATUS bit 2 ahead of the reset
        for k in range(first, last):
            grid = dense_cluster_grid(sc) if k == busy else traffic_grid(sc, k)
            silent = (sent[0] % cm.N_LINKS,) if k == 1 else ()
            sc.send_grid(k, grid, event_id(0x3A00, sent[0]), silent=silent)
            sent[0] += 1

    def frame_words(start, event):
        return bound if event is None else len(event.result.em_words)

    return block_short_resets(sc, traffic, frame_words, cm.W_SECTOR, (23, 31, 24), lambda cycle: cycle - 60, 60)


def commit_unlocked(sc):
    return block_commit_unlocked(sc, lambda: field_words(sc, sector_tower=25, jet_thr=40), cm.W_SECTOR,
                                 lambda k: sc.send_grid(k, traffic_grid(sc, k), event_id(0x3B00, k)))


def apb_traffic(sc, k):
    case = k % 4
    if case == 0:
        grid = dense_jet_grid(sc, kept=k % 8 == 0)
    elif case == 1:
        grid = physics_event(sc, 2, pileup=30)
        hadron = core_position(sc, margin=3)
        grid.add(hadron[0], hadron[1], 50, 400)
        grid.set(hadron[0] + 1, hadron[1], ecal=algo.ET_SATURATED)
    elif case == 2:
        grid = physics_event(sc, 3, pileup=100)
    else:
        grid = dense_cluster_grid(sc)
    silent = ((k // 3) % cm.N_LINKS,) if k % 3 == 1 else ()
    sc.send_grid(k, grid, event_id(0x3900, k), silent=silent)
    if k % 5 == 2 and k % 2:
        link = (k + 1) % cm.N_LINKS
        if link not in silent:
            sc.put(sc.slot_start(k) + 65, link, 1, sc.rng.getrandbits(60))


def apb_timing(sc):
    """Transfers at the minimum spacing, reads of every register class whose value changes in their decode or their
    completion cycle, and rst_apb and rst_core in the decode cycle, in the completion cycle and just before a
    decode."""
    b = sc.build
    fixed = () if cm.max_jets(b.n_eta, b.n_core) > b.n_jets else (cm.REG_CNT_JETS_TRUNCATED,)
    return block_apb_timing(sc, apb_traffic, cm.W_MASK + 1, fixed=fixed)


def register_edges(sc):
    """Every register and configuration word, unused and unaligned addresses, byte strobes, writes to read-only
    registers and counters read before and after CLEAR_COUNTERS."""
    sc.start()
    b = sc.build
    n = 14
    for k in range(n):
        apb_traffic(sc, k)
    sc.write(12, cm.REG_IRQ_MASK, 0xF, exact=True)
    cycle = sc.read_ids(15)
    for addr in (cm.REG_CTRL, cm.REG_EXPECTED_CRC, cm.REG_LAST_CRC, cm.REG_IRQ_STATUS, cm.REG_IRQ_MASK):
        cycle = sc.read(cycle, addr).cycle + cm.APB_SPACING

    # every shadow and live word
    for index in range(cm.CFG_WORDS):
        cycle = sc.read(cycle, cm.SHADOW_BASE + 4 * index).cycle + cm.APB_SPACING
    for index in range(cm.CFG_WORDS):
        cycle = sc.read(cycle, cm.LIVE_BASE + 4 * index).cycle + cm.APB_SPACING

    # unused and unaligned addresses, read and written
    unused = [0x01C] + list(range(0x028, 0x040, 4)) + list(range(0x088, 0x200, 4)) + \
        list(range(0x600, cm.ADDR_SPACE, 4)) + [0x001, 0x042, 0x203, 0x405, 0x7FF]
    refused = []
    for addr in unused:
        refused.append(sc.read(cycle, addr))
        refused.append(sc.write(refused[-1].cycle + cm.APB_SPACING, addr, 0xFFFFFFFF))
        cycle = refused[-1].cycle + cm.APB_SPACING

    # writes to read-only registers, the live window and counters
    for addr in (cm.REG_ID, cm.REG_BUILD0, cm.REG_BUILD1, cm.REG_STATUS, cm.REG_LAST_CRC, cm.REG_CNT_EVENTS,
                 cm.REG_CNT_TIMING, cm.REG_CNT_LINK_BASE + 12, cm.LIVE_BASE, cm.LIVE_BASE + 4 * (cm.CFG_WORDS - 1)):
        refused.append(sc.write(cycle, addr, 0x5A5A5A5A))
        cycle = refused[-1].cycle + cm.APB_SPACING
    for addr in (cm.REG_ID, cm.REG_STATUS, cm.LIVE_BASE):
        cycle = sc.read(cycle, addr).cycle + cm.APB_SPACING

    # byte strobes on the shadow, EXPECTED_CRC, IRQ_MASK, IRQ_STATUS and CTRL
    strobes = (0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x0, 0xF)
    for index, strobe in enumerate(strobes):
        word = (cm.W_TOWER_THR, cm.W_SEED_THR, cm.W_HT, cm.W_EDGE + 2, cm.W_MASK + 5, cm.W_CALIB + 9, cm.W_SECTOR,
                cm.W_JET_THR)[index]
        cycle = sc.shadow_write(cycle, word, 0xA5C3F00F ^ (index * 0x01010101), strb=strobe).cycle + 3
        cycle = sc.read(cycle, cm.SHADOW_BASE + 4 * word).cycle + 3
        cycle = sc.write(cycle, cm.REG_EXPECTED_CRC, 0x11223344 * (index + 1), strb=strobe).cycle + 3
        cycle = sc.read(cycle, cm.REG_EXPECTED_CRC).cycle + 3
    for strobe in (0xE, 0x1):
        cycle = sc.write(cycle, cm.REG_IRQ_MASK, 0x5, strb=strobe).cycle + 3
        cycle = sc.read(cycle, cm.REG_IRQ_MASK).cycle + 3
        cycle = sc.write(cycle, cm.REG_IRQ_STATUS, 0xF, strb=strobe).cycle + 3
        cycle = sc.read(cycle, cm.REG_IRQ_STATUS).cycle + 3
    cycle = sc.write(cycle, cm.REG_CTRL, 0x3, strb=0xE).cycle + 3
    cycle = sc.read(cycle, cm.REG_STATUS).cycle + 3

    # every shadow word written with ones reads back its fields only, then an APB reset restores the defaults
    for index in range(cm.CFG_WORDS):
        cycle = sc.shadow_write(cycle, index, 0xFFFFFFFF).cycle + cm.APB_SPACING
    for index in range(cm.CFG_WORDS):
        cycle = sc.read(cycle, cm.SHADOW_BASE + 4 * index).cycle + cm.APB_SPACING
    sc.reset(cycle, 0, 1, 3)
    cycle += 3
    for index in (0, 7, 64, 127):
        cycle = sc.read(cycle, cm.SHADOW_BASE + 4 * index).cycle + cm.APB_SPACING

    # counters before and after CLEAR_COUNTERS, once the last event is out
    cycle = max(cycle, sc.slot_start(n) + sc.header_delay)
    cycle = sc.read_counters(cycle)
    clear = sc.write(cycle, cm.REG_CTRL, 0x2)
    cleared = []
    cycle = clear.cycle + cm.APB_SPACING
    for addr in sc.counters():
        cleared.append(sc.read(cycle, addr))
        cycle = cleared[-1].cycle + cm.APB_SPACING
    sc.finish()

    def check(model):
        require(all(op.err == 1 and (op.write or op.data == 0) for op in refused), "an unused address or read-only "
                "register was accepted")
        before = {op.addr: op.data for op in sc.stim.apb if not op.write and op.addr in sc.counters() and
                  op.cycle < clear.cycle}
        counted = [addr for addr, value in before.items() if value]
        require(len(counted) >= len(model.EVENT_COUNTERS) - 3, "only %s had counted before the clear" %
                ["%03x" % addr for addr in counted])
        # slots without traffic still count events and link flags after the clear
        for op in cleared:
            since = sum(1 for e in output(model) if clear.cycle <= e.header_cycle < op.cycle)
            require(op.data <= since and (op.data < before[op.addr] or not before[op.addr]),
                    "counter %03x reads %d after the clear, %d events later" % (op.addr, op.data, since))
        shadow_reads = [op for op in sc.stim.apb if not op.write and cm.SHADOW_BASE <= op.addr < cm.LIVE_BASE]
        require(any(op.data == cm.word_mask((op.addr - cm.SHADOW_BASE) // 4) and op.data for op in shadow_reads),
                "no shadow word read back its field mask")
    return check


SCENARIOS = {}


def scenario(function):
    SCENARIOS[function.__name__] = function
    return function


for _function in (full_grids, empty, single_electrons, single_jets, pileup, dense_clusters, dense_jets,
                  ties, core_edges, halo_jet, phi_wrap, eta_edges, event_boundary, shape_limits, thresholds_exact,
                  below_pileup, close_showers, jet_spacing, hoe_fail, saturated_masked, link_errors, silent_link,
                  id_learning, marker_errors, commit_bad_crc, commit_races, resets, apb_timing, register_edges,
                  short_resets, commit_unlocked):
    scenario(_function)
for _part in "abcdefgh":
    SCENARIOS["commits_" + _part] = commits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--n-eta", type=int, default=32)
    parser.add_argument("--n-core", type=int, default=8)
    parser.add_argument("--n-jets", type=int, default=12)
    parser.add_argument("--out-delay", type=int, default=cm.OUT_DELAY_DEFAULT)
    parser.add_argument("--orbit", type=int, default=72)
    parser.add_argument("--seed", type=int)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    build = cm.Build(n_eta=args.n_eta, n_core=args.n_core, n_jets=args.n_jets, out_delay=args.out_delay,
                     orbit_bx=args.orbit)
    name = "%s_e%d_c%d_j%d_d%d" % (args.test, args.n_eta, args.n_core, args.n_jets, args.out_delay)
    seed = zlib.crc32(name.encode()) if args.seed is None else args.seed
    sc = Scenario(build, seed, "%s, seed %d" % (name, seed))
    check = SCENARIOS[args.test](sc)
    model = sc.run(args.out, args.test)
    check(model)
    require_all_checked(sc)
    events = output(model)
    top = model.reached()
    print("%s: %d events, %d cycles, most per event: em %d, had %d, jets %d, truncated %d" % (
        name, len(events), sc.stim.end + 1, top["em_sent"], top["had_sent"], top["jets_found"],
        top["jets_truncated"]))


if __name__ == "__main__":
    main()
