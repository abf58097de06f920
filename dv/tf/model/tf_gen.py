#!/usr/bin/env python3
"""Write the stimulus and expected files of one track finder test scenario."""

import argparse
import os
import sys
import zlib

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tf_model as m  # noqa: E402
from block_stim import (ScenarioError, counter_changes, event_id, next_marker, probe, require,  # noqa: E402,F401
                        require_all_checked)
from block_stim import apb_timing as block_apb_timing  # noqa: E402
from block_stim import commit_unlocked as block_commit_unlocked  # noqa: E402
from block_stim import short_resets as block_short_resets  # noqa: E402
from tf_stim import Scenario, kept_stubs  # noqa: E402


# Helpers

def pad(sc, layers, size=64):
    """Noise stubs up to size per layer, then cut at size."""
    out = []
    for layer, words in enumerate(layers):
        words = list(words[:size])
        while len(words) < size:
            words.append(m.stub_word(*sc.physics.noise_stub(layer)))
        out.append(words)
    return out


def evaluate(sc, cfg, layers):
    return m.evaluate(cfg, sc.build.n_qpt, sc.build.n_phi, kept_stubs(layers, sc.build.n_stubs))


def default_cfg(sc):
    return m.decode(tuple(m.default_words(sc.build.n_qpt)))


def software_cfg(sc, **kw):
    return m.decode(tuple(m.software_words(sc.build.n_qpt, sc.build.n_phi, **kw)))


def output(model):
    return [event for event in model.events if not event.lost]


def apply_software(sc, cycle, **kw):
    """Commits the software configuration and returns the first slot that runs under it."""
    at = sc.commit(cycle, sc.software_changes(**kw))
    boundary = sc.apply_boundary(at)
    require(boundary is not None, "commit boundary open")
    first = sc.slot_after(boundary)
    sc.expect_epoch(first, 1)
    return first, at


def stub_at(sc, cfg, layer, radius, column_edge, target, z=0, bend=0):
    """Stub word on layer at radius whose line meets q = target (1/16 phi counts, offset 131072) exactly at a
    column edge, or the nearest phi count below."""
    half = sc.build.n_qpt // 2
    g = m.sat16((cfg.kr * (radius - cfg.r_t)) >> 10)
    u = m.sat16((g * cfg.x_step) >> 12)
    phi = (target - 131072 - (column_edge - half) * u) // 16
    if not -8192 <= phi <= 8191:
        return None
    return m.stub_word(radius, phi, z, bend)


def line_event(sc, cfg, column_edge, target, z0=0, slope=0, skip=()):
    """Six stubs, one per layer, on the track line through q = target at a column edge."""
    layers = [[] for _ in range(m.N_LAYERS)]
    for layer in range(m.N_LAYERS):
        if layer in skip:
            continue
        radius = 2 * m.RADII_MM[layer]
        word = stub_at(sc, cfg, layer, radius, column_edge, target, z0 + (slope * m.RADII_MM[layer]) // 1000)
        if word is not None:
            layers[layer].append(word)
    return layers


def merge(*events):
    layers = [[] for _ in range(m.N_LAYERS)]
    for event in events:
        for layer in range(m.N_LAYERS):
            layers[layer] += event[layer]
    return [words[:m.MAX_LINK_OBJ] for words in layers]


def fitted(event):
    for lane in range(m.N_LANES):
        for index, result in enumerate(event.result.fits[lane]):
            yield lane, event.result.hough.lanes[lane].candidates[index], result


# Scenarios

def full_occupancy(sc):
    sc.start()
    sc.read_ids(12)
    n = 24
    for k in range(n):
        tracks = [sc.physics.track(pt_min=3.0) for _ in range(30)]
        layers = pad(sc, sc.physics.event(tracks, noise=0))
        sc.send_event(k, layers, event_id(0x1200, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        events = output(model)
        require(len(events) >= n, "fewer events than sent")
        kept = min(64, sc.build.n_stubs)
        for event in events[:n]:
            require(all(len(s) == kept for s in event.stubs), "an event has fewer than 64 stubs on a link")
            require(event.dropped == m.N_LAYERS * (64 - kept), "dropped stubs differ from the N_STUBS cut")
            require(not event.any_flag(), "a full event raised a link flag")
    return check


def full_tracks(sc):
    """Every fitted candidate kept, so both lanes send 64 tracks in every event."""
    sc.start()
    words = {m.W_CONTROL: 4, m.W_CHI2_CUT: (1 << 24) - 1, m.W_Z0_MAX: 0xFFFF}
    at = sc.commit(sc.slot_start(0), list(words.items()))
    boundary = sc.apply_boundary(at)
    require(boundary is not None, "commit boundary open")
    first = sc.slot_after(boundary)
    sc.expect_epoch(first, 1)
    n = first + 22
    for k in range(n):
        tracks = [sc.physics.track(pt_min=3.0, pt_max=20.0, charge=1 - 2 * (i % 2)) for i in range(64)]
        layers = pad(sc, sc.physics.event(tracks, noise=0))
        sc.send_event(k, layers, event_id(0x2200, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        full = [e for e in output(model) if e.epoch == 1 and e.start >= sc.slot_start(first)]
        require(len(full) >= 20, "fewer than 20 events under the open configuration")
        for event in full[:20]:
            require(event.result.counts["tracks"] == [64, 64], "an event has fewer than 64 tracks on a lane: %s"
                    % event.result.counts)
    return check


def empty(sc):
    sc.start()
    r = sc.rng
    n = 30
    for k in range(n):
        pattern = k % 5
        if pattern == 0:
            layers = [[] for _ in range(m.N_LAYERS)]
        elif pattern == 1:
            layers = [None] * m.N_LAYERS
        elif pattern == 2:
            layers = [[] if link < 4 else None for link in range(m.N_LAYERS)]
        elif pattern == 3:
            layers = [[] for _ in range(m.N_LAYERS)]
            layers[r.randrange(m.N_LAYERS)] = [m.stub_word(*sc.physics.noise_stub(0)) for _ in range(r.randint(1, 4))]
        else:
            layers = [[] if link % 2 else None for link in range(m.N_LAYERS)]
        sc.send_event(k, layers, event_id(0x3000, k), offsets=[r.randint(0, 15) for _ in range(m.N_LAYERS)])
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish(tail=200)

    def check(model):
        require(sum(sum(e.result.counts["tracks"]) for e in output(model)) == 0, "an empty event has tracks")
    return check


def single_tracks(sc):
    sc.start()
    first, _ = apply_software(sc, sc.slot_start(0) + 20)
    n = first + 30
    for k in range(n):
        sc.send_event(k, sc.physics.event([sc.physics.track(pt_min=3.0)]), event_id(0x4000, k),
                      offsets=[k % 16] * m.N_LAYERS)
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        events = [e for e in output(model) if e.epoch == 1]
        found = sum(1 for e in events if sum(e.result.counts["tracks"]) >= 1)
        require(len(events) >= 25 and found >= 0.8 * len(events), "single-track efficiency %d of %d" %
                 (found, len(events)))
    return check


def pileup(sc):
    sc.start()
    first, _ = apply_software(sc, sc.slot_start(0) + 20)
    r = sc.rng
    n = first + 30
    for k in range(n):
        tracks = [sc.physics.track(pt_min=3.0) for _ in range(r.randint(1, 6))] + sc.physics.pileup(r.randint(20, 60))
        sc.send_event(k, sc.physics.event(tracks, noise=r.randint(0, 8)), event_id(0x5000, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        events = output(model)
        require(sum(sum(e.result.counts["tracks"]) for e in events) >= 10, "pile-up events gave few tracks")
        if sc.build.n_stubs < 64:
            require(any(e.dropped for e in events), "no stub dropped at the N_STUBS cut")
    return check


def dense_jets(sc):
    """A jet that takes its lane past 64 candidates and a high-pT track of the same charge next to x = 0."""
    sc.start()
    cfg = default_cfg(sc)
    half = sc.build.n_qpt // 2
    plan = {}
    n = 16
    for k in range(n):
        charge = 1 if k % 2 else -1
        lane = 1 if charge > 0 else 0
        column = half if charge > 0 else half - 1
        for _ in range(40):
            jet = sc.physics.jet(58, pt_min=3.0, pt_max=12.0, charge=charge, width=0.2)
            high = sc.physics.track(pt=sc.rng.uniform(80.0, 200.0), charge=charge, eta_max=0.5)
            # The high-pT track is sent first, so it is kept in builds with few stubs per layer
            layers = [a + b for a, b in zip(sc.physics.event([high]), sc.physics.event(jet))]
            result = evaluate(sc, cfg, layers)
            lane_fits = result.fits[lane]
            cands = result.hough.lanes[lane].candidates
            near = [i for i, f in enumerate(lane_fits) if cands[i].column == column and f.outcome == "kept"]
            if result.counts["candidates"][lane] > 64 and near:
                plan[k] = (lane, column)
                break
        sc.send_event(k, layers, event_id(0x6000, k))
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        events = output(model)
        covered = set()
        for k, (lane, column) in plan.items():
            event = next(e for e in events if e.start == sc.slot_start(k))
            require(event.result.counts["truncated"][lane] > 0, "jet event without truncation")
            kept = [c for _, c, f in fitted(event) if c.column == column and f.outcome == "kept"]
            require(kept, "no kept track next to x = 0")
            covered.add(lane)
        require(covered == {0, 1}, "dense jets of only one charge")
    return check


def edges(sc):
    """Track lines through row and column edges, x = 0 and the outer column edges, and lines off the array."""
    sc.start()
    cfg = default_cfg(sc)
    r = sc.rng
    n_qpt, n_phi = sc.build.n_qpt, sc.build.n_phi
    rs = 16384 // n_phi
    half = n_qpt // 2
    k = 0
    for column_edge in (half, 0, n_qpt, half - 1, half + 1, r.randrange(n_qpt + 1)):
        for row_edge in (0, n_phi, n_phi // 2, 1, n_phi - 1):
            lines = []
            for nudge in (0, -1, 16):
                lines.append(line_event(sc, cfg, column_edge, row_edge * 16 * rs + nudge, z0=r.randint(-100, 100),
                                        slope=r.randint(-800, 800)))
            sc.send_event(k, merge(*lines), event_id(0x7000, k))
            k += 1

    # stubs whose lines stay outside the array, and stubs at the phi and z limits
    for extreme in range(4):
        layers = [[] for _ in range(m.N_LAYERS)]
        for layer in range(m.N_LAYERS):
            radius = 2 * m.RADII_MM[layer]
            for phi in (-8192, 8191, -8191, 8190):
                layers[layer].append(m.stub_word(radius, phi, (-2048, 2047)[extreme % 2], (-8, 7)[extreme // 2]))
            layers[layer].append(m.stub_word(4095, r.randint(-8192, 8191), 0, 0))
            layers[layer].append(m.stub_word(0, r.randint(-8192, 8191), 0, 0))
        sc.send_event(k, layers, event_id(0x7000, k))
        k += 1
    sc.read_counters(sc.slot_start(k) + 40)
    sc.finish()

    def check(model):
        events = output(model)
        require(sum(sum(e.result.counts["candidates"]) for e in events) > 0, "edge events found no candidate")
        both = 0
        for event in events:
            columns = {c.column for _, c, _ in fitted(event)}
            if half - 1 in columns and half in columns:
                both += 1
        require(both > 0, "no line through x = 0 filled both middle columns")
    return check


def cell_three(sc):
    """Three and four stubs of one layer in one cell next to a clean track."""
    sc.start()
    r = sc.rng
    n = 16
    for k in range(n):
        track = sc.physics.track(pt_min=5.0)
        layers = sc.physics.event([track])
        layer = k % m.N_LAYERS
        if layers[layer]:
            rad, phi, z, bend = m.stub_fields(layers[layer][0])
            extra = [m.stub_word(rad, phi + d, z + r.randint(-3, 3), bend) for d in (1, -1, 2)[:2 + k % 2]]
            layers[layer] = [layers[layer][0]] + extra if k % 3 else extra + [layers[layer][0]]
        sc.send_event(k, layers, event_id(0x7800, k))
    sc.finish()

    def check(model):
        require(sum(e.result.counts["overflow"] for e in output(model)) > 0, "no cell overflow")
    return check


def residual_ties(sc):
    """Two stubs of one layer at equal |rr| on either side of a cell centre line."""
    sc.start()
    cfg = default_cfg(sc)
    r = sc.rng
    n_phi = sc.build.n_phi
    rs = 16384 // n_phi
    k = 0
    for _ in range(16):
        row = r.randrange(2, n_phi - 2)
        phi_c = m.cell_centre(n_phi, row)
        d = r.randint(1, rs // 4)
        layers = [[] for _ in range(m.N_LAYERS)]
        z0 = r.randint(-50, 50)
        # A horizontal line: at r = r_T the stubs fill the same row in every column
        for layer in range(m.N_LAYERS):
            if layer == k % m.N_LAYERS:
                first, second = phi_c + d, phi_c - d
                if r.random() < 0.5:
                    first, second = second, first
                layers[layer] = [m.stub_word(cfg.r_t, first, z0, 0), m.stub_word(cfg.r_t, second, z0, 0)]
            else:
                layers[layer] = [m.stub_word(cfg.r_t, phi_c + r.randint(-2, 2), z0, 0)]
        sc.send_event(k, layers, event_id(0x7900, k))
        k += 1
    sc.finish()

    def check(model):
        ties = 0
        for event in output(model):
            for _, _, fit in fitted(event):
                ties += sum(1 for rr in fit.rr if len(rr) == 2 and abs(rr[0]) == abs(rr[1]) and rr[0] != rr[1])
        require(ties > 0, "no residual tie reached the fit")
    return check


def cell_edge_fit(sc):
    """Fits that land exactly on an edge of their own cell, searched over track lines near the edges."""
    sc.start()
    cfg = default_cfg(sc)
    r = sc.rng
    n_qpt, n_phi = sc.build.n_qpt, sc.build.n_phi
    rs = 16384 // n_phi
    found = []
    for _ in range(6000):
        column_edge = r.randrange(1, n_qpt)
        target = r.randrange(4, n_phi - 4) * 16 * rs + r.randint(-24, 24)
        layers = line_event(sc, cfg, column_edge, target, z0=r.randint(-20, 20), slope=r.randint(-500, 500))
        result = evaluate(sc, cfg, layers)
        for lane in range(m.N_LANES):
            for index, fit in enumerate(result.fits[lane]):
                cand = result.hough.lanes[lane].candidates[index]
                x_lo = (cand.column - n_qpt // 2) * cfg.x_step
                phi_lo = (cand.row * rs - 8192) << 4
                if fit.chi2 <= cfg.chi2_cut and abs(fit.z0) <= cfg.z0_max and (
                        fit.x_fit in (x_lo, x_lo + cfg.x_step) or fit.phi_fit in (phi_lo, phi_lo + 16 * rs)):
                    found.append(layers)
                    break
            else:
                continue
            break
        if len(found) >= 12:
            break
    require(len(found) >= 4, "no fit on a cell edge found")
    for k, layers in enumerate(found):
        sc.send_event(k, layers, event_id(0x7A00, k))
    sc.finish()

    def check(model):
        hits = 0
        for event in output(model):
            for _, cand, fit in fitted(event):
                x_lo = (cand.column - n_qpt // 2) * cfg.x_step
                phi_lo = (cand.row * rs - 8192) << 4
                if fit.outcome != "rejected" and (fit.x_fit in (x_lo, x_lo + cfg.x_step) or
                                                  fit.phi_fit in (phi_lo, phi_lo + 16 * rs)):
                    hits += 1
        require(hits >= 4, "fewer than four fits on a cell edge")
    return check


def cuts_exact(sc):
    """The same events under chi2_cut and z0_max equal to fitted values, then one below them."""
    sc.start()
    cfg = default_cfg(sc)
    r = sc.rng
    probes = []
    for _ in range(6):
        tracks = [sc.physics.track(pt_min=4.0, z0=r.choice([-1, 1]) * r.uniform(120.0, 190.0)) for _ in range(3)]
        probes.append(sc.physics.event(tracks, noise=1))
    values = []
    for layers in probes:
        result = evaluate(sc, cfg, layers)
        for lane in range(m.N_LANES):
            values += [(f.chi2, abs(f.z0)) for f in result.fits[lane]]
    require(values, "the probe events have no fitted candidate")
    values.sort()
    chi2_at = values[len(values) // 2][0]
    z0_at = max(z for _, z in values)
    require(chi2_at > 0 and z0_at > 0, "degenerate probe values")

    k = 0
    epochs = []
    cycle = sc.slot_start(0)
    for cut_chi2, cut_z0 in ((chi2_at, z0_at), (chi2_at - 1, z0_at - 1)):
        at = sc.commit(cycle, [(m.W_CHI2_CUT, cut_chi2), (m.W_Z0_MAX, cut_z0)])
        boundary = sc.apply_boundary(at)
        require(boundary is not None, "commit boundary open")
        first = sc.slot_after(boundary)
        epochs.append((first, cut_chi2, cut_z0))
        while k < first + len(probes):
            sc.send_event(k, probes[k % len(probes)], event_id(0x7B00, k))
            k += 1
        cycle = sc.commit_done(at)
    sc.finish()

    def check(model):
        at_cut = {1: [0, 0], 2: [0, 0]}
        for event in output(model):
            if event.epoch not in at_cut:
                continue
            for _, _, fit in fitted(event):
                if fit.chi2 == chi2_at:
                    at_cut[event.epoch][0] += 1
                    require((fit.outcome == "rejected") == (event.epoch == 2 or abs(fit.z0) > z0_at),
                            "chi2 at the cut decided wrongly in the model")
                if abs(fit.z0) == z0_at:
                    at_cut[event.epoch][1] += 1
        require(all(a > 0 and b > 0 for a, b in at_cut.values()), "cut values not reached: %s" % at_cut)
    return check


def link_errors(sc):
    """One error a slot, rotating over the six links, with clean slots between."""
    sc.start()
    r = sc.rng
    kinds = ["valid_low", "early_eoe", "missing_eoe", "count_high", "stray", "wrong_bx", "wrong_id", "missing",
             "late_header", "second_header", "stray_in_gap"]
    k = 0
    # learn the ID first
    for _ in range(3):
        sc.send_event(k, sc.physics.event([sc.physics.track()], noise=3), event_id(0x7F00, k))
        k += 1
    for index in range(2 * len(kinds)):
        kind = kinds[index % len(kinds)]
        link = index % m.N_LAYERS
        layers = sc.physics.event([sc.physics.track() for _ in range(3)], noise=4)
        words = layers[link][:12] or [m.stub_word(*sc.physics.noise_stub(link)) for _ in range(5)]
        ident = event_id(0x7F00, k)
        for other in range(m.N_LAYERS):
            if other != link:
                sc.send(k, other, layers[other], ident)
        start = sc.slot_start(k)
        if kind == "valid_low":
            sc.send(k, link, words, ident, gap_after=len(words) // 2)
        elif kind == "early_eoe":
            sc.send(k, link, words, ident, count=len(words) + 3)
        elif kind == "missing_eoe":
            sc.send(k, link, words, ident, eoe=False)
        elif kind == "count_high":
            sc.send(k, link, words, ident, count=70)
        elif kind == "stray":
            sc.put(start + 2, link, 0, words[0])
            sc.send(k, link, words, ident, offset=5)
        elif kind == "wrong_bx":
            sc.send(k, link, words, ident, bx=(sc.slot_bx(k) + 1) % sc.build.orbit_bx)
        elif kind == "wrong_id":
            sc.send(k, link, words, ident ^ 0x40)
        elif kind == "missing":
            pass
        elif kind == "late_header":
            sc.send(k, link, words, ident, offset=16 + r.randint(0, 10))
        elif kind == "second_header":
            end = sc.send(k, link, words[:3], ident, offset=0)
            sc.put(end, link, 1, sc.header(link, 0, sc.slot_bx(k), ident))
        else:
            end = sc.send(k, link, words[:4], ident)
            sc.put(end + 3, link, 0, words[-1])
        k += 1
        # a clean slot lets the link settle
        sc.send_event(k, sc.physics.event([sc.physics.track()], noise=2), event_id(0x7F00, k))
        k += 1
    sc.write(sc.slot_start(2), m.REG_IRQ_MASK, 0x4)
    sc.read_counters(sc.slot_start(k) + 40)
    sc.finish()

    def check(model):
        flagged = [link for e in output(model) for link, flags in enumerate(e.flags()) if any(flags)]
        require(set(flagged) == set(range(m.N_LAYERS)), "not every link raised a flag")
        kinds_seen = set()
        for e in output(model):
            for flags in e.flags():
                kinds_seen |= {i for i in range(3) if flags[i]}
        require(kinds_seen == {0, 1, 2}, "short, long and misaligned not all raised")
    return check


def id_learning(sc):
    """No majority, three links agreeing, four of six agreeing, learning, a jump and its relearn."""
    sc.start()
    r = sc.rng
    k = 0

    def slot(ids):
        nonlocal k
        layers = sc.physics.event([sc.physics.track()], noise=2)
        for link in range(m.N_LAYERS):
            if ids[link] is not None:
                sc.send(k, link, layers[link], ids[link] & 0xFFFF)
        k += 1

    base = 0x8000
    for i in range(3):
        slot([base + i + 7 * link for link in range(m.N_LAYERS)])
    for i in range(3):
        slot([base + 10 + i if link < 3 else base + 200 + 3 * link + i for link in range(m.N_LAYERS)])
    for i in range(4):
        ids = [base + 20 + i if link in (0, 2, 3, 5) else r.randrange(0x10000) for link in range(m.N_LAYERS)]
        if i == 3:
            ids[r.choice((1, 4))] = None
        slot(ids)
    for i in range(4):
        slot([base + 24 + i] * m.N_LAYERS)
    # a jump of the source, relearned after four slots
    for i in range(6):
        slot([base + 500 + i if link != i % m.N_LAYERS else base + 28 + i for link in range(m.N_LAYERS)])
    # a single slot off and back, which must not relearn
    slot([base + 900] * m.N_LAYERS)
    for i in range(4):
        slot([base + 507 + i] * m.N_LAYERS)
    # three off by one run then broken
    for i in range(3):
        slot([base + 1000 + i] * m.N_LAYERS)
    slot([base + 514] * m.N_LAYERS)
    for i in range(3):
        slot([base + 515 + i] * 4 + [None, None])
    sc.read(sc.slot_start(k) + 30, m.REG_STATUS)
    sc.read_counters(sc.slot_start(k) + 40)
    sc.finish()

    def check(model):
        events = output(model)
        learned = [e.learned for e in events]
        require(False in learned and True in learned, "the ID was never learned")
        ids = [e.event_id for e in events if e.learned]
        require(any((b - a) & 0xFFFF != 1 for a, b in zip(ids, ids[1:])), "no relearn happened")
    return check


def marker_errors(sc):
    """Missing, extra and misplaced markers in and between events."""
    sc.start()
    r = sc.rng
    n = 30
    for k in range(n):
        sc.send_event(k, sc.physics.event([sc.physics.track()], noise=2), event_id(0x9000, k))
    sc.write(sc.slot_start(0) - 30, m.REG_IRQ_MASK, 0x8)
    lock = sc.lock
    period = sc.build.orbit_cycles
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
    boundary = lock + 2 * period
    sc.marker(boundary, 1, 0)
    sc.write(sc.slot_start(20), m.REG_IRQ_STATUS, 0xF)
    sc.read(sc.slot_start(20) + 3, m.REG_IRQ_STATUS)
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        require(sum(1 for e in output(model) if e.timing_err) >= 5, "fewer than five events with a timing error")
    return check


def commits(sc, count=25):
    """Back-to-back commits, each changing the sector phi and the cuts, under steady traffic. The 200 commits are
    run as eight tests of 25 with their own seeds, so each run stays short."""
    sc.start()
    r = sc.rng
    cycle = sc.slot_start(0)
    applied = 0
    good = []
    while applied < count:
        words = [(m.W_SECTOR_PHI, r.randrange(1024)), (m.W_CHI2_CUT, r.randint(32, 400))]
        if r.random() < 0.3:
            words.append((m.W_CONTROL, r.choice((4, 5, 0x104, 0x105))))
        at = sc.commit(cycle, words, good=r.random() > 0.1)
        good.append(at)
        applied += 1
        cycle = sc.commit_done(at) + r.randint(0, 60)
    last = sc.slot_of(cycle) + 1
    for k in range(last):
        sc.send_event(k, sc.physics.event([sc.physics.track(pt_min=3.0) for _ in range(2)], noise=1),
                      event_id(0xA000, k))
    sc.read_counters(sc.slot_start(last) + 40)
    sc.finish()

    def check(model):
        require(len(model.decisions) == count, "%d of %d commits decided" % (len(model.decisions), count))
        applied = sum(1 for _, good in model.decisions if good)
        epochs = {e.epoch for e in output(model)}
        require(len(epochs) == applied + 1, "%d epochs seen for %d applied commits" % (len(epochs), applied))
    return check


def commit_bad_crc(sc):
    """A commit with a wrong CRC written while four events are in flight, then a good one."""
    sc.start()
    n = 40
    for k in range(n):
        tracks = [sc.physics.track(pt_min=3.0) for _ in range(3)]
        sc.send_event(k, sc.physics.event(tracks, noise=2), event_id(0xB000, k))
    sc.write(sc.slot_start(0), m.REG_IRQ_MASK, 0x3)
    chosen = None
    for k in range(4, 12):
        for offset in (0, 1):
            at = sc.slot_start(k) + offset
            if sc.apply_boundary(at) is not None:
                chosen = at
                break
        if chosen is not None:
            break
    require(chosen is not None, "no COMMIT cycle with a fixed boundary")
    sc.write(chosen - 20, m.SHADOW_BASE + 4 * m.W_SECTOR_PHI, 77)
    sc.write(chosen - 10, m.REG_EXPECTED_CRC, 0x12345678)
    op = sc.write(chosen, m.REG_CTRL, 1, exact=True)
    done = sc.commit_done(op.cycle)
    sc.read(done, m.REG_STATUS)
    sc.read(done + 4, m.REG_LAST_CRC)
    sc.read(done + 8, m.REG_IRQ_STATUS)
    sc.write(done + 12, m.REG_IRQ_STATUS, 0x2)
    sc.read(done + 16, m.REG_CNT_COMMITS_REJECTED)
    at = sc.commit(done + 20, [(m.W_SECTOR_PHI, 78)])
    sc.read(sc.commit_done(at), m.REG_STATUS)
    sc.finish()

    def check(model):
        require(any(not good for _, good in model.decisions), "no rejected commit")
        in_flight = [e for e in model.events if e.start <= chosen <= e.header_cycle]
        require(len(in_flight) == 4, "%d events in flight at the COMMIT" % len(in_flight))
    return check


def commit_races(sc):
    """COMMIT while pending, shadow writes while pending, COMMIT at and before an orbit boundary, W1C and mask."""
    sc.start()
    r = sc.rng
    n = 70
    for k in range(n):
        sc.send_event(k, sc.physics.event([sc.physics.track(pt_min=3.0)], noise=1), event_id(0xC000, k))
    sc.write(sc.slot_start(0), m.REG_IRQ_MASK, 0x3)

    at = sc.commit(sc.slot_start(1), [(m.W_SECTOR_PHI, 100)])
    sc.write(at + 2, m.REG_CTRL, 1)
    sc.write(at + 6, m.SHADOW_BASE + 4 * m.W_SECTOR_PHI, 200)
    sc.write(at + 10, m.REG_EXPECTED_CRC, 0)
    sc.read(at + 14, m.SHADOW_BASE + 4 * m.W_SECTOR_PHI)
    # STATUS after the slot that learns the ID, whose bit 1 is open until the next slot start
    sc.read(sc.slot_start(2) + 4, m.REG_STATUS)
    done = sc.commit_done(at)

    # COMMIT in the boundary cycle and in the cycle before
    for offset in (0, -1):
        cycle = sc.boundary_after(done + 40) + offset
        require(sc.apply_boundary(cycle) is not None, "COMMIT at the boundary has an open outcome")
        sc.write(cycle - 30, m.SHADOW_BASE + 4 * m.W_SECTOR_PHI, 300 + offset)
        sc.write(cycle - 20, m.REG_EXPECTED_CRC, m.words_crc(sc.shadow[:m.W_SECTOR_PHI] + [300 + offset & 0x3FF] +
                                                            sc.shadow[m.W_SECTOR_PHI + 1:]))
        sc.shadow[m.W_SECTOR_PHI] = (300 + offset) & 0x3FF
        sc.write(cycle, m.REG_CTRL, 1, exact=True)
        done = sc.commit_done(cycle)
        sc.read(done, m.REG_IRQ_STATUS)
        # W1C in the cycle the bit is set, then after
        sc.write(done + 4, m.REG_IRQ_STATUS, 0x1)
        sc.read(done + 8, m.REG_IRQ_STATUS)
        sc.write(done + 12, m.REG_IRQ_MASK, r.choice((0x0, 0x1, 0xF)))
        sc.write(done + 16, m.REG_IRQ_MASK, 0x3, strb=0xE)
        sc.write(done + 20, m.REG_IRQ_MASK, 0x3)
        done += 30

    # a W1C in the exact cycle that sets the applied bit
    at = sc.commit(done, [(m.W_SECTOR_PHI, 400)])
    boundary = sc.apply_boundary(at)
    sc.write(boundary - 1, m.REG_IRQ_STATUS, 0x1, exact=True)
    sc.read(boundary + 2, m.REG_IRQ_STATUS)
    sc.write(boundary + 4, m.REG_IRQ_STATUS, 0x1)
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        require(sum(1 for _, good in model.decisions if good) >= 3, "fewer than three applied commits")
        errs = [op for op in sc.stim.apb if op.write and op.err]
        require(len(errs) >= 3, "the writes while pending did not all fail")
    return check


def resets(sc):
    """rst_core, rst_apb and both, alone and in traffic, with an APB access and a link word right after."""
    sc.start()
    n = 60
    for k in range(n):
        sc.send_event(k, sc.physics.event([sc.physics.track(pt_min=3.0) for _ in range(2)], noise=2),
                      event_id(0xD000, k))
    sc.write(sc.slot_start(0), m.REG_IRQ_MASK, 0xF)
    sc.write(sc.slot_start(0) + 4, m.SHADOW_BASE + 4 * m.W_SECTOR_PHI, 55)
    plan = [(6, 1, 0, 3), (12, 0, 1, 1), (18, 1, 1, 8), (26, 1, 0, 1), (34, 0, 1, 4), (44, 1, 0, 12)]
    for k, core, apb, length in plan:
        cycle = sc.slot_start(k) + 7 * k % 60
        sc.reset(cycle, core, apb, length)
        after = cycle + length
        # The setup phase may sit in the last reset cycle, so only the access is kept clear of the reset
        sc.apb_cycles.difference_update(range(after - m.APB_SPACING + 1, after))
        sc.read(after, m.REG_STATUS, exact=True) if k % 2 else sc.write(after, m.REG_IRQ_MASK, 0xF, exact=True)
        link = k % m.N_LAYERS
        if link not in sc.stim.words.get(after, {}):
            sc.put(after, link, 1, sc.header(link, 0, 0, 0))
        sc.read(after + 4, m.SHADOW_BASE + 4 * m.W_SECTOR_PHI)
    # a commit aborted by each reset
    at = sc.commit(sc.slot_start(48), [(m.W_SECTOR_PHI, 66)])
    sc.reset(at + 100, 0, 1, 2)
    at = sc.commit(at + 120, [(m.W_SECTOR_PHI, 67)])
    sc.reset(at + 300, 1, 0, 2)
    sc.read_counters(sc.slot_start(n) + 40)
    sc.finish()

    def check(model):
        require(any(e.lost for e in model.events), "no event lost to a core reset")
    return check


LIVE_SECTOR_PHI = m.LIVE_BASE + 4 * m.W_SECTOR_PHI


def traffic(sc, slots, base):
    for k in range(slots):
        sc.send_event(k, sc.physics.event([sc.physics.track(pt_min=3.0)], noise=1), event_id(base, k))


def commit_phases(sc):
    """Commits whose last copy cycle is S - 2, S - 1 or S of an orbit boundary S, so they apply at S after one cycle
    of orbit wait, at S with none, or a whole orbit later. Then commits that wait out a drain, and APB resets in the
    last copy cycle, the first orbit wait cycle and the decision cycle. STATUS, LIVE, LAST_CRC, IRQ_STATUS and the
    commit counters are read in the cycles around every phase change."""
    sc.start()
    r = sc.rng
    sc.write(sc.slot_start(0), m.REG_IRQ_MASK, 0x3)
    plans = []
    now = sc.slot_start(1)

    def place(copy_end, good, decision=None, aborted=False):
        access = copy_end - m.COPY_WORDS - 1
        words = [(m.W_SECTOR_PHI, r.randrange(1024)), (m.W_CHI2_CUT, r.randint(32, 400))]
        at = sc.commit(access, words, good=good, exact=True)
        plan = sc.commit_plan(at)
        require(plan[1] == copy_end, "the copy of the COMMIT in cycle %d does not end in cycle %d" % (at, copy_end))
        if decision is not None:
            require(plan[2] == decision, "the COMMIT in cycle %d is not decided in cycle %d" % (at, decision))
        if not aborted:
            plans.append((at, good) + plan)
        return plan

    # copy ends at S - 2, S - 1 and S
    index = 0
    for delta in (-2, -1, 0):
        for parity, first in ((0, 0), (1, 0), (2, 0), (0, 1), (1, 1), (2, 1)):
            good = index % 3 != 2
            boundary = sc.boundary_after(now + m.COPY_WORDS + 20)
            wait = sc.build.orbit_cycles if delta == 0 else 0
            _, copy_end, decision = place(boundary + delta, good, boundary + wait - 1)
            counter = m.REG_CNT_APPLIED if good else m.REG_CNT_COMMITS_REJECTED
            others = [m.REG_LAST_CRC, LIVE_SECTOR_PHI, counter, m.REG_IRQ_STATUS]
            others = others[index % 4:] + others[:index % 4]
            registers = [m.REG_STATUS, others[0], m.REG_STATUS, others[1], m.REG_STATUS, others[2], m.REG_STATUS,
                         others[3]]
            if decision - copy_end < 8:
                probe(sc, copy_end, registers, parity, reach=6, first=first)
            else:
                probe(sc, copy_end, registers, parity, reach=4, first=first)
                probe(sc, decision + 1, registers, parity, reach=4, first=first + 1)
            now = decision + 8
            index += 1

    # drains that wait for the events of the bank the last flip left
    for parity in range(m.APB_SPACING):
        boundary = sc.boundary_after(now + m.COPY_WORDS + 20)
        place(boundary - 1, True)
        at = sc.commit(boundary + 14 + parity, [(m.W_SECTOR_PHI, r.randrange(1024))], exact=True)
        drain, copy_end, decision = sc.commit_plan(at)
        require(drain > at + 100, "the drain after the flip at %d is short" % boundary)
        plans.append((at, True, drain, copy_end, decision))
        probe(sc, drain, [m.REG_STATUS], parity, reach=4)
        probe(sc, copy_end, [m.REG_STATUS, m.REG_LAST_CRC], parity, reach=3)
        now = decision + 8

    # APB resets that abort a commit at its end: last copy cycle, first orbit wait cycle, decision cycle
    aborted = []
    for name, delta, good in (("copy", -60, True), ("wait", -60, False), ("decision", -60, True),
                              ("decision", -1, True)):
        boundary = sc.boundary_after(now + m.COPY_WORDS + 80)
        _, copy_end, decision = place(boundary + delta, good, aborted=True)
        cycle = {"copy": copy_end, "wait": copy_end + 1, "decision": decision}[name]
        aborted.append(decision)
        sc.reset(cycle, 0, 1, 1)
        probe(sc, cycle, [m.REG_LAST_CRC, m.REG_STATUS], 0, reach=4)
        probe(sc, cycle + 5, [m.REG_STATUS, LIVE_SECTOR_PHI, m.REG_CNT_APPLIED, m.REG_CNT_COMMITS_REJECTED,
                              m.REG_IRQ_STATUS], 1, reach=4)
        sc.write(cycle + 12, m.REG_IRQ_MASK, 0x3)
        now = boundary + 20

    traffic(sc, sc.slot_of(now) + 2, 0xE000)
    sc.finish()

    def check(model):
        decided = {cycle: good for cycle, good in model.decisions}
        for at, good, drain, copy_end, decision in plans:
            require(decided.get(decision) == good, "the COMMIT in cycle %d was not decided in cycle %d" %
                    (at, decision))
        waits = {decision - copy_end for _, _, _, copy_end, decision in plans}
        require({0, 1, sc.build.orbit_cycles - 1} <= waits, "orbit waits seen: %s" % sorted(waits))
        require(not any(decision in decided for decision in aborted), "an aborted commit was decided")
    return check


def register_edges(sc):
    """Reads of STATUS, LIVE, LAST_CRC and the counters in the cycles around two locks and two learns, event
    counter and CNT_TIMING increments, CLEAR_COUNTERS in, before and after the cycle of an increment, a flip and
    two core resets, one of them in a commit's decision cycle."""
    sc.start()
    counters = [m.REG_CNT_EVENTS, m.REG_CNT_CANDIDATES, m.REG_CNT_TRACKS, m.REG_CNT_LINK_BASE, m.REG_CNT_DROPPED]
    sc.write(10, m.REG_IRQ_MASK, 0xF, exact=True)
    sent = [0]
    learns = []

    def events(count, base):
        # link 0 is silent in every third event, which counts on CNT_LINK 0
        for k in range(sent[0], count):
            layers = sc.physics.event([sc.physics.track(pt_min=3.0)], noise=1)
            if k % 3 == 2:
                layers[0] = None
            sc.send_event(k, layers, event_id(base, k))
        sent[0] = max(sent[0], count)

    def after_lock(parity, count, base):
        probe(sc, sc.lock, [m.REG_STATUS], parity, reach=6)
        learns.append(sc.slot_start(1) + m.LEARN_SHOWN)
        probe(sc, learns[-1], [m.REG_STATUS], parity, reach=4)
        probe(sc, sc.slot_start(2), [m.REG_STATUS], parity, reach=3)
        for k in range(count):
            probe(sc, sc.slot_start(k) + m.HEADER_CYCLE, counters, (k + parity) % m.APB_SPACING, reach=3, first=k)
        events(count + 4, base)

    # first lock and learn, event counters
    probe(sc, 15, [m.REG_STATUS], 0, reach=2)
    after_lock(1, 6, 0x1000)

    # marker errors and CNT_TIMING around them
    for k in (6, 7, 8):
        error = sc.slot_start(k) + 30 + k
        sc.marker(error, 1, 0)
        probe(sc, error, [m.REG_CNT_TIMING], k % m.APB_SPACING, reach=3)

    # CLEAR_COUNTERS in, one before and one after the cycle of an event counter increment and a marker error
    clears = []
    for k, offset in ((8, 0), (9, -1), (10, 1)):
        header = sc.slot_start(k) + m.HEADER_CYCLE
        sc.write(header + offset, m.REG_CTRL, 0x2, exact=True)
        clears.append((sc.read(header + offset + 3, m.REG_CNT_EVENTS, exact=True), int(offset <= 0)))
    error = sc.slot_start(11) + 40
    sc.marker(error, 0, 1)
    sc.write(error, m.REG_CTRL, 0x2, exact=True)
    clears.append((sc.read(error + 3, m.REG_CNT_TIMING, exact=True), 1))
    events(14, 0x1000)

    # a flip, with CLEAR_COUNTERS in its decision cycle
    at = sc.commit(sc.slot_start(12), [(m.W_SECTOR_PHI, 123)])
    _, _, decision = sc.commit_plan(at)
    probe(sc, decision - 3, [m.REG_STATUS, LIVE_SECTOR_PHI], 0, reach=1)
    sc.write(decision, m.REG_CTRL, 0x2, exact=True)
    probe(sc, decision + 3, [m.REG_STATUS, LIVE_SECTOR_PHI], 0, reach=0)
    clears.append((sc.read(decision + 6, m.REG_CNT_APPLIED, exact=True), 1))
    probe(sc, decision + 9, [LIVE_SECTOR_PHI, m.REG_STATUS], 0, reach=1)
    events(sc.slot_of(decision) + 4, 0x1000)

    # core reset with reads on offsets of 0 modulo 3, then the relock
    start = decision + 300
    sc.reset(start, 1, 0, 6)
    for offset, addr in ((-3, m.REG_STATUS), (0, m.REG_STATUS), (3, m.REG_LAST_CRC), (6, m.REG_CNT_EVENTS),
                         (9, m.REG_STATUS), (12, LIVE_SECTOR_PHI), (15, m.REG_CNT_EVENTS), (18, m.REG_LAST_CRC)):
        sc.read(start + offset, addr, exact=True)
    sc.relock(next_marker(sc, start + 6))
    sent[0] = 0
    after_lock(0, 6, 0x2000)

    # a commit whose decision cycle is the first cycle of a core reset, with reads on offsets of 1 modulo 3
    at = sc.commit(sc.slot_start(8), [(m.W_SECTOR_PHI, 321)])
    _, _, decision = sc.commit_plan(at)
    events(sc.slot_of(decision) + 2, 0x2000)
    sc.reset(decision, 1, 0, 4)
    for offset, addr in ((-5, m.REG_LAST_CRC), (-2, m.REG_STATUS), (1, m.REG_STATUS), (4, m.REG_STATUS),
                         (7, m.REG_STATUS), (10, m.REG_LAST_CRC), (13, m.REG_CNT_APPLIED), (16, LIVE_SECTOR_PHI)):
        sc.read(decision + offset, addr, exact=True)
    sc.relock(next_marker(sc, decision + 4))
    probe(sc, sc.lock, [m.REG_STATUS], 1, reach=4)
    sc.finish()

    def check(model):
        for op, value in clears:
            require(op.data == value, "read of %03x in cycle %d after CLEAR_COUNTERS gives %s, planned %d" %
                    (op.addr, op.cycle, op.data, value))
        require(len(model.decisions) == 1, "%d commits decided, planned 1" % len(model.decisions))
        require(model.learns == learns, "STATUS shows the ID learned from %s, planned %s" % (model.learns, learns))
        learned = [e for e in output(model) if e.learned]
        require(len(learned) > 10, "the ID was learned in few events")
        require(sum(1 for e in model.events if e.lost) > 0, "no event lost to a core reset")
    return check


def apb_traffic(sc, k):
    if k % 4 == 0:
        layers = pad(sc, sc.physics.event([sc.physics.track(pt_min=3.0) for _ in range(30)]))
    elif k % 4 == 2:
        jet = sc.physics.jet(58, pt_min=3.0, pt_max=12.0, charge=1 if k % 8 == 2 else -1, width=0.2)
        layers = sc.physics.event(jet)
    else:
        layers = sc.physics.event([sc.physics.track(pt_min=2.0) for _ in range(3)], noise=2)
    if k % 3 == 1:
        layers[(k // 3) % m.N_LAYERS] = None
    sc.send_event(k, layers, event_id(0x3000, k))
    if k % 5 == 2 and k % 2:
        sc.put(sc.slot_start(k) + 50, k % m.N_LAYERS, 1, m.stub_word(*sc.physics.noise_stub(k % m.N_LAYERS)))


def apb_timing(sc):
    """Transfers at the minimum spacing, reads of every register class whose value changes in their decode or their
    completion cycle, and rst_apb and rst_core in the decode cycle, in the completion cycle and just before a
    decode."""
    return block_apb_timing(sc, apb_traffic, m.W_SECTOR_PHI)


def busy_event(sc, cfg, minimum=3):
    """Stub words of an event that keeps at least minimum tracks on both lanes under cfg, and its result."""
    for _ in range(300):
        tracks = [sc.physics.track(pt_min=3.0, charge=1 - 2 * (i % 2)) for i in range(14)]
        layers = sc.physics.event(tracks, noise=1)
        result = evaluate(sc, cfg, layers)
        if min(result.counts["tracks"]) >= minimum:
            return layers, result
    raise ScenarioError("no event with %d tracks on both lanes" % minimum)


def short_resets(sc):
    """One-cycle core and APB resets, with the lane 0 frame of a busy event as the frame that the resets cut."""
    cfg = default_cfg(sc)
    sent = [0]
    counts = {}

    def traffic(first, last, busy):
        # the silent link of slot 1 raises IRQ_STATUS bit 2 ahead of the reset
        for k in range(first, last):
            if k == busy:
                layers, result = busy_event(sc, cfg)
                counts[sc.slot_start(k)] = result.counts["tracks"]
            else:
                layers = sc.physics.event([sc.physics.track(pt_min=3.0) for _ in range(3)], noise=2)
            if k == 1:
                layers[sent[0] % m.N_LAYERS] = None
            sc.send_event(k, layers, event_id(0xE100, sent[0]))
            sent[0] += 1

    return block_short_resets(sc, traffic, lambda start, event: counts[start][0], m.W_SECTOR_PHI, (201, 91, 202),
                              lambda cycle: sc.slot_start(0) + 10, 200)


def commit_unlocked(sc):
    def send(k):
        sc.send_event(k, sc.physics.event([sc.physics.track(pt_min=3.0) for _ in range(3)], noise=2),
                      event_id(0xE200, k))

    return block_commit_unlocked(sc, lambda: [(m.W_SECTOR_PHI, 321), (m.W_CHI2_CUT, 300)], m.W_SECTOR_PHI, send)


def stub_overrun(sc):
    """Frames of 65 stubs on one link at a time, whose last stub is past the 64 that a link takes, with headers
    counting 65 and 64 and a clean slot after each, then late frames of 64 stubs that run past the deadline."""
    sc.start()
    k = 0
    overruns = []
    for index in range(2 * m.N_LAYERS):
        link = index % m.N_LAYERS
        ident = event_id(0x7C00, k)
        layers = pad(sc, sc.physics.event([sc.physics.track(pt_min=3.0) for _ in range(3)], noise=2))
        for other in range(m.N_LAYERS):
            if other != link:
                sc.send(k, other, layers[other], ident)
        words = layers[link] + [m.stub_word(*sc.physics.noise_stub(link))]
        sc.send(k, link, words, ident, count=(65, 64)[index // m.N_LAYERS])
        overruns.append((k, link))
        k += 1
        sc.send_event(k, sc.physics.event([sc.physics.track()], noise=2), event_id(0x7C00, k))
        k += 1

    # late headers whose rejected frames of 64 stubs run past the deadline, the link silent in the next slot
    late = []
    for link in (0, 3):
        ident = event_id(0x7C00, k)
        layers = pad(sc, sc.physics.event([sc.physics.track(pt_min=3.0)], noise=2))
        for other in range(m.N_LAYERS):
            if other != link:
                sc.send(k, other, layers[other], ident)
        sc.send(k, link, layers[link], ident, offset=20)
        late.append((k, link))
        layers = sc.physics.event([sc.physics.track()], noise=2)
        layers[link] = None
        sc.send_event(k + 1, layers, event_id(0x7C00, k + 1))
        sc.send_event(k + 2, sc.physics.event([sc.physics.track()], noise=2), event_id(0x7C00, k + 2))
        k += 3
    sc.read_counters(sc.slot_start(k) + 40)
    sc.finish()

    def check(model):
        events = {e.start: e for e in output(model)}
        for k, link in overruns:
            event = events.get(sc.slot_start(k))
            require(event is not None, "overrun event %d not output" % k)
            require(len(event.stubs[link]) == m.MAX_LINK_OBJ, "link %d kept %d stubs" % (link, len(event.stubs[link])))
            require(event.dropped == 1 and event.long[link], "stub 65 of link %d not dropped as planned" % link)
        for k, link in late:
            event, after = events.get(sc.slot_start(k)), events.get(sc.slot_start(k + 1))
            require(event is not None and after is not None, "late frame events %d and %d not output" % (k, k + 1))
            cut = m.DEADLINE - 20
            require(event.dropped == cut and not event.stubs[link],
                    "late frame of link %d dropped %d stubs, planned %d" % (link, event.dropped, cut))
            require(after.dropped == m.MAX_LINK_OBJ - cut and after.misaligned[link],
                    "stubs of link %d past the deadline not dropped as strays" % link)
    return check


def config_limits(sc):
    """min_layers below 4 and above 6, then a kr large enough that the bending term of the inner and outer layers
    saturates, written one byte at a time, each under traffic."""
    sc.start()
    plans = [[(m.W_CONTROL, 0x103)], [(m.W_CONTROL, 0x107)], [(m.W_CONTROL, 0x105)]]
    k = 0
    cycle = sc.slot_start(0)
    for index, words in enumerate(plans):
        if index == 2:
            for strobe in (0x1, 0x2):
                cycle = sc.shadow_write(cycle, m.W_KR, 0xFFFF, strb=strobe).cycle + 3
            require(sc.shadow[m.W_KR] == 0xFFFF, "kr not written by its bytes")
        at = sc.commit(cycle, words)
        boundary = sc.apply_boundary(at)
        require(boundary is not None, "commit boundary open")
        first = sc.slot_after(boundary)
        while k < first + 6:
            tracks = [sc.physics.track(pt_min=3.0) for _ in range(4)]
            sc.send_event(k, sc.physics.event(tracks, noise=4), event_id(0x7D00, k))
            k += 1
        cycle = sc.commit_done(at)
    sc.finish()

    def check(model):
        def layer_counts(event):
            return [sum(1 for h, _, _ in cell if h) for column in event.result.hough.cells for cell in column]

        epochs = {n: [e for e in output(model) if e.epoch == n] for n in (1, 2, 3)}
        require(all(epochs.values()), "an epoch has no event")
        require(any(3 in layer_counts(e) for e in epochs[1]), "no cell of three layers under min_layers 3")
        require(sum(sum(e.result.counts["candidates"]) for e in epochs[1]) > 0, "no candidate under min_layers 3")
        require(sum(sum(e.result.counts["candidates"]) for e in epochs[2]) > 0, "no candidate under min_layers 7")
        r_t = m.decode(tuple(m.default_words(sc.build.n_qpt))).r_t
        saturated = [stub for e in epochs[3] for layer in e.stubs for stub in layer
                     if m.sat16((0xFFFF * (stub.r - r_t)) >> 10) != (0xFFFF * (stub.r - r_t)) >> 10]
        require(saturated, "no bending term saturated")
    return check


SCENARIOS = {f.__name__: f for f in (full_occupancy, full_tracks, empty, single_tracks, pileup, dense_jets, edges,
                                     cell_three, residual_ties, cell_edge_fit, cuts_exact, link_errors, id_learning,
                                     marker_errors, commit_bad_crc, commit_races, resets, commit_phases,
                                     register_edges, apb_timing, short_resets, commit_unlocked)}
for part in "abcdefgh":
    SCENARIOS["commits_" + part] = commits
SCENARIOS["stub_overrun"] = stub_overrun
SCENARIOS["config_limits"] = config_limits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--n-qpt", type=int, default=16)
    parser.add_argument("--n-phi", type=int, default=32)
    parser.add_argument("--n-stubs", type=int, default=64)
    parser.add_argument("--orbit", type=int, default=72)
    parser.add_argument("--seed", type=int)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    build = m.Build(n_qpt=args.n_qpt, n_phi=args.n_phi, n_stubs=args.n_stubs, orbit_bx=args.orbit)
    name = "%s_q%d_p%d_s%d" % (args.test, args.n_qpt, args.n_phi, args.n_stubs)
    seed = zlib.crc32(name.encode()) if args.seed is None else args.seed
    sc = Scenario(build, seed, "%s, seed %d" % (name, seed))
    check = SCENARIOS[args.test](sc)
    model = sc.run(args.out, args.test)
    check(model)
    require_all_checked(sc)
    events = output(model)
    tracks = sum(sum(e.result.counts["tracks"]) for e in events)
    print("%s: %d events, %d tracks, %d cycles" % (name, len(events), tracks, sc.stim.end + 1))


if __name__ == "__main__":
    main()
