#!/usr/bin/env python3
"""Write the files of the calorimeter trigger's chain tests into Dahlia-PF."""

import argparse
import math
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
for folder in (("..", "model"), ("..", "..", "tf", "model"), ("..", "..", "model"), ("..", "..", "common")):
    sys.path.insert(0, os.path.join(HERE, *folder))

import calo_algo as algo  # noqa: E402
import calo_gen  # noqa: E402
import calo_model as cm  # noqa: E402
import dpf_model as dpf  # noqa: E402
import tf_model as tm  # noqa: E402
from block_stim import require  # noqa: E402
from calo_stim import Grid  # noqa: E402
from calo_stim import Scenario as CaloScenario  # noqa: E402
from tf_gen import pad  # noqa: E402
from tf_stim import Scenario as TrackScenario  # noqa: E402

# Dahlia-PF's markers run 18 BX behind both blocks, so a header at S + 199 arrives at S' + 1 of the same BX
DELAY = 18 * dpf.BX_CYCLES
TRACK_LINKS = (0, 1)
CLUSTER_LINKS = {2: cm.OUT_HAD, 3: cm.OUT_EM}
MUON_LINK = 4
EVENT_ID_BASE = 0x4400

TF_BUILD = tm.Build(16, 32, 64, 72)
CALO_BUILD = cm.Build(32, 8, 12, cm.OUT_DELAY_DEFAULT, 72)
DPF_BUILD = dpf.Build(6, 24, 72)


def slot_end(start):
    """Last cycle of a run whose last Dahlia-PF frame is that of the block slot starting at start."""
    return DPF_BUILD.last_cycle(start + DELAY) + 4


def put_frame(stim, header_cycle, link, header, words, end):
    stim.word(header_cycle, link, int(not words), header)
    for j, word in enumerate(words):
        if header_cycle + 1 + j <= end:
            stim.word(header_cycle + 1 + j, link, int(j == len(words) - 1), word)


class Chain:
    """Both blocks on one slot grid, and Dahlia-PF's stimulus built from their predicted frames."""

    def __init__(self, seed, name):
        require(DELAY <= CALO_BUILD.out_delay <= DELAY + dpf.LINK_WINDOW - 1,
                "the calorimeter trigger's headers at S + %d miss Dahlia-PF's header window" % CALO_BUILD.out_delay)
        self.tf = TrackScenario(TF_BUILD, seed, "%s test, track finder side" % name)
        self.calo = CaloScenario(CALO_BUILD, seed + 1, "%s test, calorimeter trigger side" % name)
        self.rng = self.calo.rng
        self.tf.start()
        self.calo.start()
        self.dpf = dpf.Stimulus(DPF_BUILD)
        self.dpf.comments.append("%s test, Dahlia-PF side" % name)
        for cycle, core, apb in self.tf.stim.resets:
            self.dpf.reset(cycle, core, apb)
        self.dpf.timing(self.tf.stim.timing_start + DELAY)
        self.objects = {}

    def software_commits(self, track_finder):
        """The calorimeter trigger's software default, and with track_finder the track finder's loose cuts.
        Returns the first slot that runs under them."""
        calo_at = self.calo.commit(40, self.calo.software_changes())
        first = self.calo.slot_after(self.calo.apply_boundary(calo_at))
        if track_finder:
            words = {tm.W_CONTROL: 4, tm.W_CHI2_CUT: (1 << 24) - 1, tm.W_Z0_MAX: 0xFFFF}
            tf_at = self.tf.commit(self.tf.slot_start(2), list(words.items()))
            first = max(first, self.tf.slot_after(self.tf.apply_boundary(tf_at)))
            self.tf.expect_epoch(first, 1)
        self.calo.expect_epoch(first, 1)
        return first

    def dahlia_commit(self, words, cycle=20):
        """Shadow writes, EXPECTED_CRC and COMMIT on Dahlia-PF's APB. Returns the first slot that runs under them."""
        shadow = dpf.default_words(DPF_BUILD.n_regions)
        for index, value in words:
            self.dpf.write(cycle, dpf.SHADOW_BASE + 4 * index, value)
            shadow[index] = value & dpf.word_mask(index)
            cycle += dpf.APB_SPACING
        self.dpf.write(cycle, dpf.REG_EXPECTED_CRC, dpf.words_crc(shadow))
        commit = self.dpf.write(cycle + dpf.APB_SPACING, dpf.REG_CTRL, 1)

        # no event is in flight before the first flip, so the copy starts right after the COMMIT
        copy_end = commit.access + 1 + dpf.COPY_WORDS
        lock = self.dpf.timing_start
        period = DPF_BUILD.orbit_cycles
        boundary = lock + period * max(1, -(-(copy_end + 1 - lock) // period))
        self.dahlia_words = tuple(shadow)
        self.dahlia_decision = boundary - 1
        return self.tf.slot_after(boundary - DELAY)

    def finish(self, last_slot):
        """Counter reads near the end, and one END for the three stimuli."""
        end = slot_end(self.tf.slot_start(last_slot))
        self.tf.read_counters(end - 150)
        self.calo.read_counters(end - 150)
        cycle = end - 60
        for addr in [dpf.REG_CNT_EVENTS, dpf.REG_CNT_DROPS] + [dpf.REG_CNT_LINK_BASE + 4 * l for l in range(5)]:
            self.dpf.read(cycle, addr)
            cycle += 4
        for stim in (self.tf.stim, self.calo.stim, self.dpf):
            stim.end = end
        return end

    def run_blocks(self, out, same_tags):
        self.tf_model = self.tf.run(out, "tf")
        self.calo_model = self.calo.run(out, "calo")
        self.tf_events = {e.start: e for e in self.tf_model.output_events()}
        self.calo_events = {e.start: e for e in self.calo_model.output_events()}
        require(sorted(self.tf_events) == sorted(self.calo_events), "the two blocks give events of different slots")
        if not same_tags:
            return
        for start, event in self.tf_events.items():
            other = self.calo_events[start]
            require((event.bx, event.event_id) == (other.bx, other.event_id),
                    "slot at %d: the track finder tags BX %d ID %04x, the calorimeter trigger BX %d ID %04x" % (
                        start, event.bx, event.event_id, other.bx, other.event_id))

    def add(self, start, count):
        self.objects[start + DELAY] = self.objects.get(start + DELAY, 0) + count

    def block_frames(self, tracks_from_blocks):
        """The blocks' predicted frames on Dahlia-PF's links 0 to 3, each at the cycle the block sends it."""
        end = self.dpf.end
        models = [(self.calo_model, self.calo_events, CLUSTER_LINKS)]
        if tracks_from_blocks:
            models.append((self.tf_model, self.tf_events, {link: link for link in TRACK_LINKS}))
        for model, events, links in models:
            for start, event in events.items():
                frames = model.frames(event)
                for link, kind in links.items():
                    header, words = frames[kind]
                    cut = min(end, event.cut - 1)
                    if event.header_cycle <= cut:
                        put_frame(self.dpf, event.header_cycle, link, header, words, cut)
                        self.add(start, len(words))

    def played_frame(self, start, link, words):
        """A frame of the bus-functional model at S' + 1, tagged like the blocks' frames of the slot."""
        event = self.calo_events[start]
        header = dpf.header_word(link, len(words), event.bx, event.event_id)
        if start + DELAY + 1 <= self.dpf.end:
            put_frame(self.dpf, start + DELAY + 1, link, header, words, self.dpf.end)
            self.add(start, len(words))

    def run_dahlia(self, out):
        dmodel = dpf.Model(self.dpf)
        dmodel.run()
        framed = {e.start: e for e in dmodel.events if e.fate == "F"}
        for start in self.tf_events:
            slot = start + DELAY
            if DPF_BUILD.last_cycle(slot) <= self.dpf.end - 2:
                require(slot in framed, "Dahlia-PF's model has no frame for the slot at %d" % slot)
        for slot, event in framed.items():
            for words, _ in event.results.values():
                require((words[64] >> 36) & 0x7FFF == 0, "Dahlia-PF's model flags a link in the slot at %d" % slot)
            require(event.input_count() == self.objects.get(slot, 0),
                    "Dahlia-PF's model counts %d input objects in the slot at %d, %d were sent" % (
                        event.input_count(), slot, self.objects.get(slot, 0)))
        with open(os.path.join(out, "dpf.stim"), "w") as handle:
            handle.write("\n".join(self.dpf.lines()) + "\n")
        with open(os.path.join(out, "dpf.exp"), "w") as handle:
            handle.write("\n".join(["# " + c for c in self.dpf.comments] + dmodel.expected_lines()) + "\n")
        return dmodel, framed


# Chain test

def tf_physics(sc, k):
    r = sc.rng
    tracks = [sc.physics.track(pt_min=3.0) for _ in range(r.randint(1, 8))] + sc.physics.pileup(r.randint(0, 40))
    sc.send_event(k, sc.physics.event(tracks, noise=r.randint(0, 4)), EVENT_ID_BASE + k)


def tf_dense(sc, k):
    tracks = [sc.physics.track(pt_min=3.0, pt_max=20.0, charge=1 - 2 * (i % 2)) for i in range(64)]
    sc.send_event(k, pad(sc, sc.physics.event(tracks)), EVENT_ID_BASE + k)


def muons(chain, start, count):
    """Muons near the track finder's tracks or anywhere in the sector."""
    r = chain.rng
    event = chain.tf_events[start]
    tracks = [dpf.decode(word, 0, 0) for words in event.result.tracks for word in words]
    out = []
    for _ in range(count):
        if tracks and r.random() < 0.5:
            track = r.choice(tracks)
            eta, phi = track.eta + r.randint(-15, 15), track.phi + r.randint(-15, 15)
        else:
            eta, phi = r.randint(-240, 240), r.randrange(1024)
        out.append(dpf.encode(r.randint(10, 400), max(-256, min(255, eta)), phi % 1024, 0, r.randrange(16)))
    return out


def chain_test(out, seed):
    chain = Chain(seed, "chain")
    first = chain.software_commits(True)
    dense_first = first + 8
    last = dense_first + 6
    for k in range(last):
        if k < dense_first:
            tf_physics(chain.tf, k)
            grid = calo_gen.physics_event(chain.calo, chain.rng.randint(0, 4))
        else:
            tf_dense(chain.tf, k)
            grid = calo_gen.dense_cluster_grid(chain.calo)
        chain.calo.send_grid(k, grid, EVENT_ID_BASE + k)
    chain.finish(last - 1)
    chain.run_blocks(out, True)

    dense_slots = {chain.tf.slot_start(k) for k in range(dense_first, last)}
    for start, event in chain.calo_events.items():
        if start in dense_slots:
            counts = event.result.counts
            require(counts["em_sent"] == counts["had_sent"] == cm.max_clusters(CALO_BUILD.n_eta, CALO_BUILD.n_core),
                    "dense event at %d gives %d EM and %d hadronic clusters" % (start, counts["em_sent"],
                                                                                counts["had_sent"]))
            require(chain.tf_events[start].result.counts["tracks"] == [64, 64],
                    "dense event at %d gives %s tracks" % (start, chain.tf_events[start].result.counts["tracks"]))

    chain.block_frames(True)
    sent = {chain.tf.slot_start(k) for k in range(last)}
    for start in chain.tf_events:
        count = 8 if start in dense_slots else chain.rng.randint(0, 3) if start in sent else 0
        chain.played_frame(start, MUON_LINK, muons(chain, start, count))
    _, framed = chain.run_dahlia(out)
    kinds = {kind: sum(sum(len(e.objects[link]) for link in links) for e in framed.values())
             for kind, links in (("tracks", TRACK_LINKS), ("clusters", tuple(CLUSTER_LINKS)), ("muons", (4,)))}
    require(all(kinds.values()), "a kind of object never reaches Dahlia-PF: %s" % kinds)
    print("chain: %d slots, %d Dahlia-PF frames, %d tracks, %d clusters, %d muons, %d cycles" % (
        len(chain.tf_events), len(framed), kinds["tracks"], kinds["clusters"], kinds["muons"], chain.dpf.end + 1))


# Particle test
#
# Every particle is alone in its event, in the sector core away from the grid's eta edges, with no pile-up. The
# calorimeter trigger runs its software default. These thresholds make the kinds unambiguous, and a particle outside
# them is drawn again:
#
# * hoe_max (32/64 in the software default) sends an electron's or a photon's EM cluster, whose HCAL leak is well
#   below it, and fails a pion's EM seed. A pion counts only when its shower starts in the ECAL (at least 8% of its
#   Et there) and the HCAL holds at least 1.5 x hoe_max / 64 of the ECAL energy in the 3 x 3 towers around it.
# * Without a sent EM cluster the pion's towers enter the hadronic residual with E + H, so its hadronic cluster
#   holds the whole shower, and Dahlia-PF's cone_had (1600) takes it into the track's charged hadron while the
#   excess over the track stays at or below the res_had threshold. A pion counts only when its deposit exceeds the
#   track's pT by at most half that threshold.
# * An electron's cluster lies inside cone_em (256) of its track, and its excess over the track stays at or below
#   the res_em threshold, so Dahlia-PF makes one electron with the track's pT. An electron counts only when its
#   deposit exceeds the track's pT by at most half that threshold.
# * A photon's cluster becomes a photon of its own pT at the linker, and nothing is linked to it.
#
# Dahlia-PF runs with a flat pile-up weighting, because the test is about linking and Dahlia-PF's own tests cover
# the weighting of an isolated neutral. At the reset default an isolated photon has no charged candidate in cone_pu,
# so its alpha is the alpha floor, below the median, and it gets weight 0. Here every median is -32.0, below the
# alpha floor (-8.0) and below the lowest alpha of a nonzero sum (about -11.09), every weight entry is 256 (1.0) and
# min_wpt is 0, so each neutral keeps its linker pT. The commit applies at an orbit boundary before the first
# particle.

PARTICLE_ET = (20.0, 50.0)
EARLY_FRACTION = 0.08
TRACK_QUALITY = 5

# Dahlia-PF's flat pile-up weighting
MIN_WPT_WORD = 9
MEDIAN_WORD = 18
WEIGHT_WORD = 128
FULL_WEIGHT = 256
LOWEST_MEDIAN = -32768


def truth_3x3(event, eta, phi):
    """ECAL and HCAL Et in GeV of the 3 x 3 ring towers around a position."""
    row = math.floor(eta / algo.TOWER_COUNTS + event.n_eta / 2)
    tower = math.floor((phi % 1024) / algo.TOWER_COUNTS)
    ecal = hcal = 0.0
    for r in range(max(0, row - 1), min(event.n_eta, row + 2)):
        for t in range(tower - 1, tower + 2):
            ecal += event.ecal[r, t % algo.RING_TOWERS]
            hcal += event.hcal[r, t % algo.RING_TOWERS]
    return ecal, hcal


def track_pt(et):
    return min(0xFFFF, round(4 * et))


def draw_particle(sc, kind, hoe_max, res):
    """A particle of this kind inside the limits above, its grid and its track word (None for a photon)."""
    p = sc.physics
    sector = sc.config().sector_tower
    eta_limit = algo.TOWER_COUNTS * (sc.build.n_eta / 2 - 2.5)
    for attempt in range(1, 201):
        et = p.log_et(*PARTICLE_ET)
        eta, phi = p.any_eta(eta_limit), p.core_phi(sector, sc.build.n_core, margin=1.5 * algo.TOWER_COUNTS)
        particle = {"pion": p.pion, "electron": p.electron, "photon": p.photon}[kind](et, eta, phi)
        event = p.event([particle], pileup=0)
        ecal, hcal = truth_3x3(event, eta, phi)
        pt = track_pt(et)
        deposit = round(4 * (ecal + hcal))
        if kind == "pion":
            table = res["had"]
            ok = ecal >= EARLY_FRACTION * et and 64 * hcal >= 1.5 * hoe_max * ecal
        else:
            table = res["em"]
            ok = 64 * hcal <= 0.5 * hoe_max * ecal
        if kind != "photon":
            ok = ok and deposit - pt <= dpf.threshold(table, deposit, round(eta)) // 2
        if ok:
            grid = Grid.of(sc.build, *event.grid(sector, sc.build.n_core))
            track = None if kind == "photon" else dpf.encode(pt, round(eta), round(phi) % 1024, 0, TRACK_QUALITY)
            return particle, grid, track, attempt
    raise AssertionError("no %s inside the limits in 200 draws" % kind)


def flat_weighting():
    """Words of Dahlia-PF's flat pile-up weighting and its decoded configuration."""
    default = dpf.default_words(DPF_BUILD.n_regions)
    words = [(MIN_WPT_WORD, 0)]
    for r in range(DPF_BUILD.n_regions):
        index = MEDIAN_WORD + 4 * r
        words.append((index, (default[index] & 0xFFFF0000) | (LOWEST_MEDIAN & 0xFFFF)))
    words += [(WEIGHT_WORD + j, FULL_WEIGHT | (FULL_WEIGHT << 16)) for j in range(128)]
    cfg = dpf.Config([dict(words).get(i, w) for i, w in enumerate(default)])

    # the lowest alpha of a nonzero sum comes from a sum of 1
    lowest = min(cfg.alpha_floor, dpf.log_alpha(1))
    require(cfg.min_wpt == 0 and set(cfg.weight) == {FULL_WEIGHT} and
            all(dpf.weight(lowest, cfg.regions[r], cfg.weight) == FULL_WEIGHT for r in range(DPF_BUILD.n_regions)),
            "the flat weighting gives a neutral with alpha %d less than full weight" % lowest)
    return words, cfg


def linker_view(event):
    """Candidates of Dahlia-PF's linker for one model event, home candidates only, before the pile-up weighting."""
    cfg = dpf.Config(event.options[0][1])
    regions, _, _ = dpf.regionize(dpf.canonical(event.objects), cfg, DPF_BUILD)
    cands = []
    for region in regions:
        cands += [c for c in dpf.link_region(region, cfg, DPF_BUILD).values() if not c.halo]
    return cands, cfg


def extra_above(cands, own, cfg):
    """Neutrals other than the particle's own candidate whose pT is above the linker's threshold for them."""
    out = []
    for cand in cands:
        if cand is own or cand.ctype not in (dpf.CT_PHOTON, dpf.CT_NEUTRAL):
            continue
        table = cfg.res_em if cand.ctype == dpf.CT_PHOTON else cfg.res_had
        if cand.pt > dpf.threshold(table, cand.pt, cand.eta):
            out.append(cand)
    return out


def particle_test(out, seed):
    chain = Chain(seed, "particles")
    flat_words, flat = flat_weighting()
    first = max(chain.software_commits(False), chain.dahlia_commit(flat_words))
    kinds = ["pion", "electron", "photon"] * 12
    chain.rng.shuffle(kinds)
    software = algo.CaloConfig.from_words(algo.software_words(CALO_BUILD.n_eta, CALO_BUILD.n_core))
    res = {"had": flat.res_had, "em": flat.res_em}

    # noise-only grids until both configurations apply
    drawn = {}
    attempts = 0
    last = first + len(kinds)
    for k in range(last):
        if k < first:
            chain.calo.send_grid(k, chain.calo.physics_grid(pileup=0), EVENT_ID_BASE + k)
            continue
        kind = kinds[k - first]
        particle, grid, track, tries = draw_particle(chain.calo, kind, software.hoe_max, res)
        attempts += tries
        chain.calo.send_grid(k, grid, EVENT_ID_BASE + k)
        drawn[chain.calo.slot_start(k)] = (kind, particle, track)
    chain.finish(last - 1)
    chain.run_blocks(out, False)

    chain.block_frames(False)
    for start in chain.tf_events:
        track = drawn.get(start, (None, None, None))[2]
        chain.played_frame(start, 0, [] if track is None else [track])
        chain.played_frame(start, 1, [])
        chain.played_frame(start, MUON_LINK, [])
    dmodel, framed = chain.run_dahlia(out)
    require(dmodel.decisions == [(chain.dahlia_decision, True)],
            "Dahlia-PF's model decides its commit in %s, planned %d" % (dmodel.decisions, chain.dahlia_decision))

    ctype = {"pion": dpf.CT_CHARGED, "electron": dpf.CT_ELECTRON, "photon": dpf.CT_PHOTON}
    lines = ["# particles test, one particle per event: slot start, kind, candidate type and pT",
             "R HAD " + " ".join("%d" % v for v in flat.res_had),
             "R EM " + " ".join("%d" % v for v in flat.res_em)]
    for start, (kind, particle, track) in sorted(drawn.items()):
        slot = start + DELAY
        event = framed[slot]
        require(event.options == [(1, chain.dahlia_words)],
                "%s at S' %d runs before the flat weighting applies" % (kind, slot))
        clusters = event.objects[3 if kind != "pion" else 2]
        cands, cfg = linker_view(event)

        # linker: one candidate of the particle's type with the expected pT, nothing else above threshold
        linked_pt = dpf.decode(track, 0, 0).pt if track is not None else (
            clusters[0].pt if len(clusters) == 1 else None)
        own = [c for c in cands if c.ctype == ctype[kind]]
        require(len(own) == 1 and own[0].pt == linked_pt and
                not [c for c in cands if c is not own[0] and c.ctype not in (dpf.CT_PHOTON, dpf.CT_NEUTRAL)] and
                not extra_above(cands, own[0], cfg),
                "%s %r at S' %d: the linker gives %s" % (kind, particle, slot, cands))

        # output: charged candidates unchanged, a photon at full weight
        pt = linked_pt if kind != "photon" else min((linked_pt * FULL_WEIGHT) >> 8, 0xFFFF)
        words, _ = event.results[event.options[0][0]]
        seen = [w for w in words[:64] if (w >> 46) & 7 == ctype[kind]]
        require(len(seen) == 1 and seen[0] & 0xFFFF == pt,
                "%s %r at S' %d: Dahlia-PF's model outputs %s, expected pT %d" % (
                    kind, particle, slot, ["%016x" % w for w in seen], pt))
        lines.append("X %d %s %d %d" % (slot, kind, ctype[kind], pt))
    with open(os.path.join(out, "particles.exp"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("particles: %d particles (%d draws), flat weighting from S' %d, %d cycles" % (
        len(drawn), attempts, chain.dahlia_decision + 1, chain.dpf.end + 1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", choices=("chain", "particles"), required=True)
    parser.add_argument("--seed", type=int, default=4711)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    (chain_test if args.test == "chain" else particle_test)(args.out, args.seed)


if __name__ == "__main__":
    main()
