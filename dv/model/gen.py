#!/usr/bin/env python3
"""Write the stimulus and expected files of one Dahlia-PF test scenario."""

import argparse
import copy
import os
import random
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dpf_model as m  # noqa: E402


class Scenario:
    """Traffic, APB and reset schedule of one test, on the slot grid of the first lock."""

    def __init__(self, build, seed, comment):
        self.build = build
        self.stim = m.Stimulus(build)
        self.stim.comments.append(comment)
        self.rng = random.Random(seed)
        self.lock = None
        self.apb_cycles = set()
        self.shadow = m.default_words(build.n_regions)
        self.last_activity = 0
        self.configs = {}
        self.flips = []

    # schedule

    def start(self, release=8, timing=20):
        self.stim.reset(0, 1, 1)
        self.stim.reset(release, 0, 0)
        self.stim.timing(timing)
        self.lock = timing

    def slot_start(self, k):
        return self.lock + m.SLOT_CYCLES * (k + 1)

    def slot_bx(self, k):
        return ((k + 1) * m.SLOT_BX) % self.build.orbit_bx

    def boundary_after(self, cycle):
        period = self.build.orbit_cycles
        n = max(1, -(-(cycle - self.lock) // period))
        return self.lock + n * period

    def slot_of(self, cycle):
        return (cycle - self.lock) // m.SLOT_CYCLES - 1

    def reset(self, cycle, core, apb, length=5):
        """A reset pulse, which aborts a pending commit, and with rst_core returns both banks to their defaults."""
        self.stim.reset(cycle, core, apb)
        self.stim.reset(cycle + length, 0, 0)
        self.last_activity = max(self.last_activity, cycle + length)
        if core:
            self.flips = [(access, boundary) for access, boundary in self.flips if access >= cycle + length]
        elif apb:
            self.flips = [(access, boundary) for access, boundary in self.flips
                          if access >= cycle + length or boundary <= cycle]

    def commit_plan(self, write_cycle):
        """(drain end, copy end, decision cycle) of a COMMIT written in write_cycle. The events of the bank that
        the last flip left are in flight up to the last output word of the slot before the flip."""
        access = write_cycle + 1
        drain = access + 1
        for _, boundary in self.flips:
            if boundary <= access:
                drain = max(drain, self.build.last_cycle(boundary - m.SLOT_CYCLES) + 1)
        copy_end = drain + m.COPY_WORDS
        return drain, copy_end, self.boundary_after(copy_end + 1) - 1

    def commit_done(self, write_cycle):
        """First cycle after a commit written in write_cycle: the orbit boundary of its decision."""
        return self.commit_plan(write_cycle)[2] + 1

    def finish(self, tail=0):
        self.stim.end = self.last_activity + m.DEADLINE + self.build.out_offset + m.SLOT_CYCLES + tail

    # APB

    def apb_free(self, cycle):
        return not any(abs(c - cycle) < m.APB_SPACING for c in self.apb_cycles)

    def _free(self, cycle, exact):
        while not self.apb_free(cycle):
            if exact:
                raise ValueError("APB cycle %d is taken" % cycle)
            cycle += 1
        self.apb_cycles.add(cycle)
        self.last_activity = max(self.last_activity, cycle)
        return cycle

    def write(self, cycle, addr, data, strb=0xF, exact=False):
        return self.stim.write(self._free(cycle, exact), addr, data, strb)

    def read(self, cycle, addr, exact=False):
        return self.stim.read(self._free(cycle, exact), addr)

    def shadow_write(self, cycle, index, data, strb=0xF, exact=False):
        op = self.write(cycle, m.SHADOW_BASE + 4 * index, data, strb, exact)
        mask = 0
        for byte in range(4):
            if strb >> byte & 1:
                mask |= 0xFF << (8 * byte)
        self.shadow[index] = ((self.shadow[index] & ~mask) | (data & mask)) & m.word_mask(index)
        return op

    def commit(self, cycle, words, good=True, at=None):
        """Shadow writes, EXPECTED_CRC and COMMIT. Returns the cycle of the COMMIT write, which is exactly at
        when given."""
        if at is not None:
            writes = len(words) + 1 if words or not good else 0
            cycle = at - m.APB_SPACING * writes
            for i in range(writes + 1):
                self._free(cycle + m.APB_SPACING * i, True)
                self.apb_cycles.discard(cycle + m.APB_SPACING * i)
        for index, value in words:
            cycle = self.shadow_write(cycle, index, value).cycle + m.APB_SPACING
        crc = m.words_crc(self.shadow)
        if not good:
            crc ^= 1 << self.rng.randrange(32)
        if words or not good:
            cycle = self.write(cycle, m.REG_EXPECTED_CRC, crc).cycle + m.APB_SPACING
        cycle = self.write(cycle, m.REG_CTRL, 1).cycle
        if good:
            self.flips.append((cycle + 1, self.commit_done(cycle)))
        return cycle

    def read_counters(self, cycle):
        for addr in sorted(m.EVENT_COUNTERS) + [m.REG_CNT_TIMING, m.REG_CNT_APPLIED, m.REG_CNT_REJECTED]:
            cycle = self.read(cycle, addr).cycle + m.APB_SPACING
        return cycle

    def read_ids(self, cycle):
        for addr in (m.REG_ID, m.REG_BUILD0, m.REG_BUILD1, m.REG_STATUS):
            cycle = self.read(cycle, addr).cycle + m.APB_SPACING
        return cycle

    # links

    def put(self, cycle, link, eoe, word):
        self.stim.word(cycle, link, eoe, word)
        self.last_activity = max(self.last_activity, cycle)

    def send(self, k, link, objects, event_id, offset=0, count=None, bx=None, eoe=True, gap_after=None):
        """Header at S + offset and its objects in the following cycles, eoe on the last word."""
        start = self.slot_start(k) + offset
        count = len(objects) if count is None else count
        bx = self.slot_bx(k) if bx is None else bx
        header = m.header_word(link, count, bx, event_id)
        self.put(start, link, int(eoe and not objects), header)
        cycle = start + 1
        for i, word in enumerate(objects):
            if gap_after is not None and i == gap_after:
                cycle += 1
            self.put(cycle, link, int(eoe and i == len(objects) - 1), word)
            cycle += 1
        return cycle

    def send_event(self, k, content, event_id, offsets=None):
        for link in range(m.N_LINKS):
            if content[link] is not None:
                offset = 0 if offsets is None else offsets[link]
                self.send(k, link, content[link], event_id, offset)

    # objects

    def obj(self, pt, eta, phi, z0=0, qual=None):
        if qual is None:
            qual = self.rng.randrange(16)
        return m.encode(max(0, min(pt, 0xFFFF)), max(-512, min(eta, 511)), phi % 1024,
                        max(-512, min(z0, 511)), qual)

    def random_obj(self, eta_range=(-300, 300), pt_range=(0, 400), z0_range=(-500, 500), phi=None):
        r = self.rng
        return self.obj(r.randint(*pt_range), r.randint(*eta_range), r.randrange(1024) if phi is None else phi,
                        r.randint(*z0_range))

    def random_event(self, sizes, **kw):
        content = []
        for link in range(m.N_LINKS):
            content.append([self.random_obj(**kw) for _ in range(sizes[link])])
        return content

    def physics_event(self, n_pv, n_pu, n_had, n_em, n_mu, edge_bias=0.5):
        """Vertex tracks, pile-up tracks and clusters, some near region edges and the phi wrap."""
        r = self.rng
        zv = r.randint(-250, 250)
        tracks = []
        for _ in range(n_pv):
            tracks.append(self.obj(r.randint(8, 600), r.randint(-240, 240), r.randrange(1024),
                                   zv + r.randint(-8, 8), r.randint(1, 15)))
        for _ in range(n_pu):
            tracks.append(self.obj(r.randint(2, 80), r.randint(-240, 240), r.randrange(1024),
                                   r.randint(-480, 480), r.randint(0, 15)))
        r.shuffle(tracks)
        edges = [1024 * i // self.build.n_regions for i in range(self.build.n_regions)]

        def cluster_phi():
            if r.random() < edge_bias:
                return (r.choice(edges) + r.randint(-12, 12)) % 1024
            return r.randrange(1024)

        def near_track():
            trk = m.decode(r.choice(tracks), 0, 0) if tracks else None
            if trk is None or r.random() < 0.4:
                return r.randint(-240, 240), cluster_phi()
            return trk.eta + r.randint(-25, 25), trk.phi + r.randint(-25, 25)

        had, em, mu = [], [], []
        for _ in range(n_had):
            eta, phi = near_track()
            had.append(self.obj(r.randint(4, 500), eta, phi))
        for _ in range(n_em):
            eta, phi = near_track()
            em.append(self.obj(r.randint(4, 300), eta, phi))
        for _ in range(n_mu):
            eta, phi = near_track()
            mu.append(self.obj(r.randint(10, 400), eta, phi))
        return [tracks[0::2][:64], tracks[1::2][:64], had[:64], em[:64], mu[:64]]

    def expect_config(self, k, words):
        """The event of slot k must be evaluated under exactly this configuration."""
        self.configs[self.slot_start(k)] = tuple(m.Config(words).words)

    def run(self, out_dir, name):
        model = m.Model(self.stim)
        model.run()
        for event in model.events:
            if event.start in self.configs:
                seen = [tuple(m.Config(words).words) for _, words in event.options]
                if seen != [self.configs[event.start]]:
                    raise AssertionError("slot at %d runs under another configuration than planned" % event.start)
        os.makedirs(out_dir, exist_ok=True)
        with open(os.path.join(out_dir, name + ".stim"), "w") as handle:
            handle.write("\n".join(self.stim.lines()) + "\n")
        exp = model.expected_lines()
        with open(os.path.join(out_dir, name + ".exp"), "w") as handle:
            handle.write("\n".join(["# " + c for c in self.stim.comments] + exp) + "\n")
        return model


# Scenarios

def full_occupancy(sc):
    sc.start()
    sc.read_ids(12)
    for k in range(56):
        content = sc.random_event([64] * 5, z0_range=(-40, 40))
        sc.send_event(k, content, 0x1234 + k)
    sc.read_counters(sc.slot_start(40) + 30)
    sc.finish()


def pileup(sc):
    sc.start()
    r = sc.rng
    for k in range(64):
        content = sc.physics_event(r.randint(8, 30), r.randint(15, 60), r.randint(10, 40), r.randint(5, 30),
                                   r.randint(0, 4))
        sc.send_event(k, content, 0x0100 + k)

    # more than 32 candidates left in one region after the pile-up cut
    n = sc.build.n_regions
    for k, region in ((64, 0), (65, n - 1)):
        phi = 1024 * region // n + 1024 // n // 2
        # Vertex tracks sit in the low half of one z0 bin, so they stay inside dz_cut of the window centre.
        zv = 16 * r.randint(20, 40) - 512
        tracks = [sc.obj(r.randint(50, 300), r.randint(60, 70), phi + r.randint(-20, 20), zv + r.randint(0, 8),
                         r.randint(1, 15)) for _ in range(20)]
        tracks += [sc.obj(r.randint(60, 200), r.randint(60, 70), phi + r.randint(-20, 20), zv + 300, 5)
                   for _ in range(4)]

        # clusters just outside cone_had and cone_em of every track
        had = [sc.obj(r.randint(50, 300), r.randint(111, 115), phi + r.randint(-20, 20)) for _ in range(16)]
        em = [sc.obj(r.randint(50, 300), r.randint(35, 40), phi + r.randint(-20, 20)) for _ in range(12)]
        sc.send_event(k, [tracks[0::2], tracks[1::2], had, em, []], 0x0100 + k)

    sc.read_counters(sc.slot_start(50) + 30)
    sc.finish()


def empty(sc):
    sc.start()
    r = sc.rng
    for k in range(30):
        pattern = k % 5
        if pattern == 0:
            content = [[] for _ in range(5)]
        elif pattern == 1:
            content = [None] * 5
        elif pattern == 2:
            content = [[] if link < 2 else None for link in range(5)]
        elif pattern == 3:
            content = [[] for _ in range(5)]
            content[r.randrange(5)] = [sc.random_obj() for _ in range(r.randint(1, 5))]
        else:
            content = [[] if link % 2 else None for link in range(5)]
        sc.send_event(k, content, 0x2000 + k, offsets=[r.randint(0, 15) for _ in range(5)])
    sc.read_counters(sc.slot_start(25) + 30)
    sc.finish(tail=300)


def halo_wrap(sc):
    sc.start()
    r = sc.rng
    n = sc.build.n_regions
    edges = [1024 * i // n for i in range(n)]
    for k in range(40):
        content = [[] for _ in range(5)]
        for _ in range(r.randint(10, 30)):
            edge = r.choice(edges)
            eta = r.choice([r.randint(-200, 200), r.randint(-275, -240), r.randint(240, 275)])
            phi = (edge + r.randint(-24, 24)) % 1024
            pt = r.randint(5, 300)
            z0 = r.randint(-30, 30)
            link = r.randrange(2)
            content[link].append(sc.obj(pt, eta, phi, z0, r.randint(1, 15)))
            # a cluster of the same particle just across the boundary
            partner = r.choice([2, 3, 3, 4])
            d_phi = r.randint(-14, 14)
            content[partner].append(sc.obj(pt + r.randint(-40, 60), eta + r.randint(-6, 6), phi + d_phi))
        content = [c[:64] for c in content]
        sc.send_event(k, content, 0x0FF0 + k)

    # clusters and a track at the most negative eta, next to a track at the lower core edge
    for k in range(40, 44):
        phi = 1024 * (k % n) // n + 30
        trk = [sc.obj(120, -512, phi, 0, 5), sc.obj(80, -256, phi + 2, 0, 5)]
        had = [sc.obj(200, -512, phi + 1), sc.obj(150, -250, phi)]
        em = [sc.obj(90, -512, phi - 1)]
        sc.send_event(k, [trk, [], had, em, []], 0x0FF0 + k)
    sc.finish()


def ties(sc):
    sc.start()
    r = sc.rng
    n = sc.build.n_regions
    for k in range(24):
        center_phi = 1024 * (k % n) // n + 40
        eta = r.randint(-100, 100)
        trk0, trk1, had, em, mu = [], [], [], [], []
        d = r.randint(2, 9)
        pt = r.randint(20, 200)
        variant = k % 6
        if variant == 0:
            # EM cluster between two equal tracks
            trk0 += [sc.obj(pt, eta + d, center_phi, 0, 5)]
            trk1 += [sc.obj(pt, eta - d, center_phi, 0, 5)]
            em += [sc.obj(pt + r.randint(-5, 5), eta, center_phi)]
        elif variant == 1:
            # muon between two tracks, and a second muon at the same distance
            trk0 += [sc.obj(pt + 3, eta, center_phi + d, 0, 5)]
            trk1 += [sc.obj(pt, eta, center_phi - d, 0, 5)]
            mu += [sc.obj(pt, eta, center_phi), sc.obj(pt, eta, center_phi)]
        elif variant == 2:
            # two EM clusters at equal distance from one track
            trk0 += [sc.obj(pt, eta, center_phi, 0, 5)]
            em += [sc.obj(pt, eta + d, center_phi), sc.obj(pt, eta - d, center_phi)]
        elif variant == 3:
            # more equal-pT tracks than a region keeps
            for i in range(40):
                (trk0 if i % 2 else trk1).append(sc.obj(pt, eta + i, center_phi + (i % 7), 0, 5))
        elif variant == 4:
            # hadronic cluster at exactly its threshold and a track halfway between two clusters
            thr = ((1 << (pt + 100).bit_length() - 1) >> 1) + 16 + 4 * min(abs(eta) >> 7, 3)
            trk0 += [sc.obj(pt, eta, center_phi, 0, 5)]
            had += [sc.obj(pt + thr, eta + d, center_phi), sc.obj(pt + thr + 1, eta - d, center_phi)]
            trk1 += [sc.obj(pt, eta, center_phi + 200, 0, 5)]
            had += [sc.obj(pt + 100, eta, center_phi + 200 + d)]
        else:
            # equal-pT candidates in different regions and slots
            for region in range(n):
                phi = 1024 * region // n + 30
                trk0.append(sc.obj(pt, eta, phi, 0, 5))
                had.append(sc.obj(pt, eta + 60, phi + 60))
                em.append(sc.obj(pt, eta - 60, phi))
                mu.append(sc.obj(pt, eta + 120, phi))
        sc.send_event(k, [trk0, trk1, had, em, mu], 0x3000 + k)
    sc.finish()


def em_pileup(sc):
    sc.start()
    r = sc.rng
    n = sc.build.n_regions
    vertex_z0 = 96
    etas = (-200, -60, 0, 90, 140, 230)
    for k in range(36):
        region = k % n
        eta = etas[k // 3 % len(etas)]
        phi = 1024 * region // n + 1024 // n // 2
        variant = k % 3
        tracks = []

        # hard vertex tracks around the cluster, outside cone_em and inside cone_pu
        for d_eta, d_phi in ((30, 0), (0, 30), (-30, 0), (0, -30), (22, 22)):
            tracks.append(sc.obj(r.randint(120, 300), eta + d_eta, phi + d_phi, vertex_z0 + r.randint(0, 4), 5))
        for _ in range(3):
            tracks.append(sc.obj(r.randint(100, 300), r.randint(-200, 200), r.randrange(1024),
                                 vertex_z0 + r.randint(0, 4), 5))

        # scattered pile-up
        for _ in range(6):
            tracks.append(sc.obj(r.randint(10, 40), r.randint(-200, 200), r.randrange(1024),
                                 r.choice([r.randint(-480, 0), r.randint(200, 480)]), 5))

        # 2 GeV track in the EM cone, far from the vertex unless it is the vertex-compatible variant
        soft_z0 = vertex_z0 if variant == 2 else -300
        tracks.append(sc.obj(8, eta + 4, phi + 5, soft_z0, 5))
        if variant == 1:
            tracks.append(sc.obj(380, eta + 1, phi + 2, vertex_z0, 5))

        r.shuffle(tracks)
        em = [sc.obj(400, eta, phi)]
        sc.send_event(k, [tracks[0::2], tracks[1::2], [], em, []], 0x6000 + k)
    sc.read_counters(sc.slot_start(30) + 30)
    sc.finish()


def link_errors(sc):
    sc.start()
    r = sc.rng
    errors = ["valid_low", "valid_low_rest", "early_eoe", "missing_eoe", "count_high", "count_high_extra",
              "stray", "wrong_bx", "wrong_id", "missing", "window_last", "window_late", "window_full",
              "second_header", "header_early"]
    k = 0
    source_id = 0x7F00
    schedule = []
    for round_ in range(3):
        for error in errors:
            schedule.append((error, (round_ + errors.index(error)) % 5))
    slots = 4 + 2 * len(schedule) + 2
    plan = {}
    for i, (error, link) in enumerate(schedule):
        plan[4 + 2 * i] = (error, link)
    busy = [0] * 5
    for k in range(slots):
        content = [[sc.random_obj() for _ in range(r.randint(3, 12))] for _ in range(5)]
        event_id = source_id + k
        S = sc.slot_start(k)
        if k not in plan:
            offsets = [max(r.choice([0, 15, r.randint(0, 15)]), busy[link] - S) for link in range(5)]
            sc.send_event(k, content, event_id, offsets=offsets)
            continue
        error, bad = plan[k]
        for link in range(5):
            if link != bad:
                sc.send(k, link, content[link], event_id, r.choice([0, 15]))
        objs = [sc.random_obj() for _ in range(10)]
        if error == "valid_low":
            sc.send(k, bad, objs[:5], event_id, count=10, eoe=False)
        elif error == "valid_low_rest":
            sc.send(k, bad, objs, event_id, gap_after=5)
        elif error == "early_eoe":
            sc.send(k, bad, objs[:6], event_id, count=10)
        elif error == "missing_eoe":
            sc.send(k, bad, objs, event_id, eoe=False)
        elif error == "count_high":
            sc.send(k, bad, [sc.random_obj() for _ in range(64)], event_id, count=80, eoe=False)
        elif error == "count_high_extra":
            end = sc.send(k, bad, [sc.random_obj() for _ in range(64)], event_id, count=100, eoe=False)
            sc.put(end, bad, 1, sc.random_obj())
        elif error == "stray":
            sc.put(S + 1, bad, 0, sc.random_obj())
            sc.send(k, bad, objs, event_id, offset=3)
        elif error == "wrong_bx":
            sc.send(k, bad, objs, event_id, bx=sc.slot_bx(k) + 6)
        elif error == "wrong_id":
            sc.send(k, bad, objs, event_id + 5)
        elif error == "missing":
            pass
        elif error == "window_last":
            sc.send(k, bad, objs, event_id, offset=15)
        elif error == "window_late":
            sc.send(k, bad, objs, event_id, offset=16)
        elif error == "window_full":
            busy[bad] = sc.send(k, bad, [sc.random_obj() for _ in range(64)], event_id, offset=15)
        elif error == "second_header":
            sc.send(k, bad, [], event_id)
            sc.send(k, bad, objs, event_id, offset=2)
        elif error == "header_early":
            # header in the last cycle of the previous slot, outside any window
            sc.send(k - 1, bad, objs[:3], event_id, offset=65)
    sc.read_counters(sc.slot_start(slots - 3) + 30)

    # frames that run up to the deadline on link 2
    bad = 2
    for k in range(slots, slots + 5):
        event_id = source_id + k
        for link in range(5):
            if link != bad:
                sc.send(k, link, [sc.random_obj() for _ in range(r.randint(3, 12))], event_id)
        step = k - slots
        if step == 0:
            # 64 objects end exactly at the deadline, the word after it is a stray of the next slot
            end = sc.send(k, bad, [sc.random_obj() for _ in range(64)], event_id, offset=15, eoe=False)
            sc.put(end, bad, 1, sc.random_obj())
        elif step == 2:
            # a late header opens a rejected frame that the deadline cuts short
            sc.send(k, bad, [sc.random_obj() for _ in range(5)], event_id)
            sc.send(k, bad, [sc.random_obj() for _ in range(40)], event_id, offset=40, count=64, eoe=False)
        elif step in (1, 3):
            sc.send(k, bad, [sc.random_obj() for _ in range(6)], event_id, offset=15)
        else:
            sc.send(k, bad, [sc.random_obj() for _ in range(6)], event_id)

    # link error interrupt
    cycle = sc.slot_start(slots + 6)
    cycle = sc.write(cycle, m.REG_IRQ_MASK, 0x4).cycle + m.APB_SPACING
    cycle = sc.read(cycle, m.REG_IRQ_MASK).cycle + m.APB_SPACING
    cycle = sc.read(cycle, m.REG_IRQ_STATUS).cycle + m.APB_SPACING
    cycle = sc.write(cycle, m.REG_IRQ_STATUS, 0x4, strb=0x1).cycle + m.APB_SPACING
    cycle = sc.read(cycle, m.REG_IRQ_STATUS).cycle + m.APB_SPACING
    cycle = sc.read(cycle, 0x080).cycle + m.APB_SPACING
    sc.read_counters(cycle + 20)
    sc.finish()


def id_learning(sc):
    sc.start()
    r = sc.rng
    source = 0xFFFC

    def event(k, links, event_id, bad=None, early=()):
        for link in links:
            objs = [sc.random_obj() for _ in range(r.randint(1, 8))]
            if link == bad:
                sc.send(k, link, objs, event_id, bx=sc.slot_bx(k) ^ 1)
            elif link in early:
                sc.send(k, link, objs, event_id)
            else:
                sc.send(k, link, objs, event_id, r.randint(0, 15))

    def late_header(k, offset, event_id):
        sc.put(sc.slot_start(k) + offset, 0, 1, m.header_word(0, 0, sc.slot_bx(k), event_id))

    k = 0
    # links come up one by one, the first header carries a wrong BX
    event(k, [0], source + k, bad=0)
    for up in range(2, 6):
        k += 1
        event(k, range(up), (source + k) & 0xFFFF, early=(0,) if k == 3 else ())

    # Slot 3 takes the vote that learns the ID. A header with another ID on link 0 in the vote cycle itself is
    # outside the window, so it is rejected and must not replace the ID that link 0 votes with.
    late_header(3, m.LINK_WINDOW, (source + 3 + 0x40) & 0xFFFF)

    for _ in range(6):
        k += 1
        event(k, range(5), (source + k) & 0xFFFF, early=(0,) if k == 5 else ())

    # second header in the window once learned
    late_header(5, 12, (source + 5 + 0x40) & 0xFFFF)
    # one link with a wrong ID
    k += 1
    for link in range(5):
        sc.send(k, link, [sc.random_obj()], (source + k + (7 if link == 2 else 0)) & 0xFFFF)
    # two links agree on a wrong ID, three are right
    k += 1
    for link in range(5):
        sc.send(k, link, [sc.random_obj()], (source + k + (9 if link < 2 else 0)) & 0xFFFF)
    # three slots of a jumped ID, then the old sequence again: no relearn
    for i in range(3):
        k += 1
        event(k, range(5), (source + k + 0x100) & 0xFFFF)
    for _ in range(3):
        k += 1
        event(k, range(5), (source + k) & 0xFFFF)
    # the source counter jumps for good: relearn after four slots
    source = (source + 0x5A5A) & 0xFFFF
    for _ in range(8):
        k += 1
        event(k, range(5), (source + k) & 0xFFFF)
    # a majority of only three links with the other two silent
    for _ in range(3):
        k += 1
        event(k, range(3), (source + k) & 0xFFFF)
    k += 1
    event(k, range(5), (source + k) & 0xFFFF)
    sc.read(sc.slot_start(k) + 40, m.REG_STATUS)
    sc.finish()


def timing_errors(sc):
    sc.start()
    r = sc.rng
    for k in range(40):
        content = sc.random_event([r.randint(0, 10) for _ in range(5)])
        sc.send_event(k, content, 0x4000 + k)
    injections = []
    S = sc.slot_start(3)
    injections.append((S + 11, 0, 0))          # missing bx marker
    S = sc.slot_start(6)
    injections.append((S + 5, 1, 0))           # extra bx marker
    injections.append((S + 65, 1, 0))          # extra marker in the last cycle of the span
    S = sc.slot_start(9)
    injections.append((S, 1, 1))               # orbit marker at a slot that is not an orbit boundary
    boundary = sc.boundary_after(sc.slot_start(14))
    injections.append((boundary, 1, 0))        # missing orbit marker
    S = sc.slot_start(20)
    injections.append((S, 0, 1))               # orbit without bx marker
    S = sc.slot_start(24)
    for offset in range(3, 30, 2):
        injections.append((S + offset, 1, 1))  # a burst
    for cycle, bx, orbit_level in injections:
        sc.stim.marker_override(cycle, bx, orbit_level)
    cycle = sc.read_counters(sc.slot_start(32) + 20)
    cycle = sc.read(cycle, m.REG_IRQ_STATUS).cycle + m.APB_SPACING
    cycle = sc.write(cycle, m.REG_IRQ_STATUS, 0x8, strb=0x1).cycle + m.APB_SPACING
    sc.read(cycle, m.REG_IRQ_STATUS)
    sc.finish()


def random_config_change(sc):
    """A few shadow words with random but legal contents."""
    r = sc.rng
    n = sc.build.n_regions
    changes = []
    for _ in range(r.randint(1, 6)):
        kind = r.randrange(9)
        if kind == 0:
            changes.append((0, r.randint(0, 40) | (r.randint(0, 40) << 8)))
        elif kind == 1:
            changes.append((r.choice([1, 2, 3]), r.choice([r.randint(0, 3000), r.randint(0, 16383)])))
        elif kind == 2:
            changes.append((4, r.randint(0, 40) | (r.randint(0, 2000) << 16)))
            changes.append((5, r.randint(0, 15) | (r.randint(0, 15) << 4)))
        elif kind == 3:
            changes.append((6, r.randint(0, 1023)))
            changes.append((7, r.randint(0, 16383) | (r.randint(0, 400) << 16)))
        elif kind == 4:
            changes.append((8, r.randint(-12000, 12000) & 0xFFFF))
            changes.append((9, r.randint(0, 30)))
        elif kind == 5:
            region = r.randrange(n)
            lo = r.randint(-300, 100)
            changes.append((16 + 4 * region, (lo & 0x3FF) | ((r.randint(lo, 300) & 0x3FF) << 16)))
            changes.append((17 + 4 * region, r.randrange(1024) | (r.randrange(1024) << 16)))
        elif kind == 6:
            region = r.randrange(n)
            changes.append((18 + 4 * region, (r.randint(-4000, 9000) & 0xFFFF) | (r.randint(0, 8000) << 16)))
        elif kind == 7:
            index = r.choice([64, 96]) + r.randrange(32)
            changes.append((index, r.randrange(1 << 32)))
        else:
            index = 128 + r.randrange(128)
            changes.append((index, r.randint(0, 256) | (r.randint(0, 256) << 16)))
    return changes


def steady_traffic(sc, first, last, sizes=(0, 10), base_id=0x5000):
    r = sc.rng
    for k in range(first, last):
        content = sc.random_event([r.randint(*sizes) for _ in range(5)])
        sc.send_event(k, content, base_id + k)


def commits(sc):
    sc.start()
    r = sc.rng
    cycle = sc.slot_start(2)
    count = 0
    while count < 200:
        cycle += r.randint(0, 200)
        changes = random_config_change(sc)
        good = r.random() < 0.8
        commit_cycle = sc.commit(cycle, changes, good)
        count += 1
        cycle = sc.commit_done(commit_cycle)
        index = r.choice([i for i, _ in changes])
        cycle = sc.read(cycle, m.SHADOW_BASE + 4 * index).cycle + m.APB_SPACING
        cycle = sc.read(cycle, m.LIVE_BASE + 4 * index).cycle + m.APB_SPACING
        cycle = sc.read(cycle, m.REG_STATUS).cycle + m.APB_SPACING
        if count % 20 == 0:
            cycle = sc.read(cycle, m.REG_LAST_CRC).cycle + m.APB_SPACING
            cycle = sc.read_counters(cycle)
    steady_traffic(sc, 0, sc.slot_of(cycle) + 4, sizes=(0, 8))
    sc.finish()


def commit_races(sc):
    sc.start()
    r = sc.rng

    def flip_at(boundary, changes):
        """A good commit placed so that it can only apply at this boundary."""
        return sc.commit(boundary - 700 - 6 * len(changes) - 8, changes)

    # a flip, then commits at several distances from it, good and bad
    boundary = sc.boundary_after(sc.slot_start(2) + 900)
    for distance, good in ((2, True), (3, True), (8, True), (16, False), (37, False), (100, True), (251, True),
                           (400, False)):
        flip_at(boundary, random_config_change(sc))
        # close to the flip there is no time to change the shadow, so the COMMIT goes alone
        changes = [(1, r.randint(100, 900))] if distance > 12 else []
        c = sc.commit(0, changes, good, at=boundary + distance - 1)
        # pending: COMMIT, shadow and EXPECTED_CRC writes are refused, the shadow reads the locked value
        sc.write(c + 20, m.REG_CTRL, 1)
        sc.write(c + 24, m.SHADOW_BASE + 4, 123)
        sc.read(c + 28, m.SHADOW_BASE + 4)
        sc.write(c + 32, m.REG_EXPECTED_CRC, 0)
        sc.write(c + 36, m.REG_CTRL, 3)
        sc.write(c + 40, m.LIVE_BASE + 8, 5)
        sc.read(c + 44, m.REG_EXPECTED_CRC)
        done = sc.commit_done(c)
        sc.read(done, m.REG_STATUS)
        sc.read(done + 4, m.REG_LAST_CRC)
        sc.read(done + 8, m.LIVE_BASE + 4)
        boundary = sc.boundary_after(done + 900)

    # COMMIT in the cycle of an orbit boundary and in the cycle before
    for lead in (1, 2):
        c = sc.commit(0, [(2, r.randint(100, 900))], at=boundary - lead - 1)
        done = sc.commit_done(c)
        sc.read(done, m.REG_STATUS)
        boundary = sc.boundary_after(done + 900)

    # a bad CRC with the pipeline full
    c = sc.commit(boundary + 100, [(3, 999)], good=False)
    done = sc.commit_done(c)
    sc.read(done, m.REG_STATUS)
    sc.read(done + 4, m.REG_LAST_CRC)
    sc.read_counters(done + 8)

    # writes that are always refused
    cycle = done + 100
    for addr in (m.REG_ID, m.REG_STATUS, m.REG_LAST_CRC, m.REG_CNT_EVENTS, m.LIVE_BASE, m.LIVE_BASE + 0x3FC,
                 0x01C, 0x3FC, 0x030, m.REG_CNT_BOUNDARY):
        cycle = sc.write(cycle, addr, 0xFFFFFFFF).cycle + m.APB_SPACING
    for addr in (0x01C, 0x080, 0x100, m.REG_CTRL, m.REG_IRQ_MASK):
        cycle = sc.read(cycle, addr).cycle + m.APB_SPACING
    cycle = sc.shadow_write(cycle, 18, 0x12345678, strb=0x5).cycle + m.APB_SPACING
    cycle = sc.read(cycle, m.SHADOW_BASE + 4 * 18).cycle + m.APB_SPACING
    cycle = sc.write(cycle, m.REG_IRQ_MASK, 0xFFFFFFFF, strb=0x1).cycle + m.APB_SPACING
    cycle = sc.read(cycle, m.REG_IRQ_MASK).cycle + m.APB_SPACING
    cycle = sc.write(cycle, m.REG_CTRL, 2).cycle + m.APB_SPACING
    cycle = sc.read_counters(cycle + 100)

    # interrupt status clears, with and without strobe 0, and each commit bit alone on the pin
    cycle = sc.read(cycle, m.REG_IRQ_MASK).cycle + m.APB_SPACING
    cycle = sc.read(cycle, m.REG_IRQ_STATUS).cycle + m.APB_SPACING
    cycle = sc.write(cycle, m.REG_IRQ_STATUS, 0xF, strb=0xE).cycle + m.APB_SPACING
    cycle = sc.read(cycle, m.REG_IRQ_STATUS).cycle + m.APB_SPACING
    for mask in (0xC, 0x1, 0x2):
        cycle = sc.write(cycle, m.REG_IRQ_MASK, mask).cycle + 20
    cycle = sc.write(cycle, m.REG_IRQ_STATUS, 0x2, strb=0x1).cycle + m.APB_SPACING
    cycle = sc.read(cycle, m.REG_IRQ_STATUS).cycle + 20
    cycle = sc.write(cycle, m.REG_IRQ_MASK, 0x1).cycle + 20
    cycle = sc.write(cycle, m.REG_IRQ_STATUS, 0x3, strb=0x1).cycle + m.APB_SPACING
    cycle = sc.read(cycle, m.REG_IRQ_STATUS).cycle + m.APB_SPACING
    cycle = sc.read(cycle, 0x080).cycle + m.APB_SPACING

    # a stray word and an extra bx marker set the link and timing bits while they are masked
    cycle = sc.write(cycle, m.REG_IRQ_MASK, 0x3).cycle + m.APB_SPACING
    k = sc.slot_of(cycle) + 2
    sc.put(sc.slot_start(k) + 65, 4, 0, sc.random_obj())
    sc.stim.marker_override(sc.slot_start(k + 1) + 5, 1, 0)
    cycle = sc.read(sc.build.last_cycle(sc.slot_start(k + 1)) + 20, m.REG_IRQ_STATUS).cycle + 20
    for mask in (0x4, 0x8):
        cycle = sc.write(cycle, m.REG_IRQ_MASK, mask).cycle + 20
    cycle = sc.write(cycle, m.REG_IRQ_STATUS, 0x8, strb=0x1).cycle + m.APB_SPACING
    cycle = sc.read(cycle, m.REG_IRQ_STATUS).cycle + 20
    cycle = sc.write(cycle, m.REG_IRQ_MASK, 0xC).cycle + 20
    cycle = sc.write(cycle, m.REG_IRQ_STATUS, 0x4, strb=0x1).cycle + m.APB_SPACING
    cycle = sc.read(cycle, m.REG_IRQ_STATUS).cycle + 20

    # A clear in the cycle that sets a bit loses to the set. A clear one cycle later wins, so irq is high for
    # that one cycle.
    cycle = sc.write(cycle, m.REG_IRQ_MASK, 0x7).cycle + m.APB_SPACING
    k = sc.slot_of(cycle) + 2
    for late in (0, 1):
        sc.put(sc.slot_start(k) + 65, 4, 0, sc.random_obj())
        last = sc.build.last_cycle(sc.slot_start(k))
        sc.write(last - 1 + late, m.REG_IRQ_STATUS, m.IRQ_LINK, strb=0x1, exact=True)
        sc.read(last + 3, m.REG_IRQ_STATUS, exact=True)
        cycle = sc.write(last + 20, m.REG_IRQ_STATUS, m.IRQ_LINK, strb=0x1).cycle + m.APB_SPACING
        k += 3
    for good in (True, False):
        bit = m.IRQ_APPLIED if good else m.IRQ_REJECTED
        for late in (0, 1):
            boundary = sc.boundary_after(cycle + 900)
            sc.commit(boundary - 720, [(1, r.randint(100, 900))], good)
            sc.write(boundary - 2 + late, m.REG_IRQ_STATUS, bit, strb=0x1, exact=True)
            sc.read(boundary + 2, m.REG_IRQ_STATUS, exact=True)
            cycle = sc.write(boundary + 20, m.REG_IRQ_STATUS, bit, strb=0x1).cycle + m.APB_SPACING

    # region 0 reaching down to eta -512
    n = sc.build.n_regions
    c = sc.commit(cycle + 100, [(16, (-512 & 0x3FF) | (255 << 16)), (17, (1024 // n - 1) << 16)])
    cycle = sc.commit_done(c)
    sc.read(cycle, m.LIVE_BASE + 4 * 16)

    steady_traffic(sc, 0, sc.slot_of(cycle) + 4, sizes=(20, 64))
    for k in range(sc.slot_of(cycle) + 4, sc.slot_of(cycle) + 8):
        phi = r.randint(20, 1024 // n - 20)
        trk = [sc.obj(r.randint(20, 300), -512 + r.randint(0, 6), phi + r.randint(-4, 4), 0, 5) for _ in range(3)]
        trk += [sc.random_obj() for _ in range(10)]
        had = [sc.obj(r.randint(100, 600), -512, phi), sc.obj(r.randint(20, 300), -512, phi + 60)]
        em = [sc.obj(r.randint(20, 300), -512, phi - 3)]
        sc.send_event(k, [trk[0::2], trk[1::2], had, em, []], 0x5000 + k)
    sc.finish()


def resets(sc):
    sc.start()
    r = sc.rng
    oo = sc.build.out_offset
    reset_cycles = []

    def pulse(cycle, core, apb, length=5, first_read=False):
        release = cycle + length
        sc.reset(cycle, core, apb, length)
        reset_cycles.append((cycle, release))
        if apb:
            sc.shadow = m.default_words(sc.build.n_regions)
            sc.write(release + 28, m.REG_IRQ_MASK, 0x1)
        # first cycle after the reset carries an APB access
        if first_read:
            sc.read(release - 1, m.REG_ID, exact=True)
            sc.shadow_write(release + 2, 9, r.randint(0, 30), exact=True)
        else:
            sc.shadow_write(release - 1, 9, r.randint(0, 30), exact=True)
            sc.read(release + 2, m.REG_BUILD1, exact=True)
        sc.read(release + 20, m.REG_STATUS)
        sc.read(release + 24, m.REG_IRQ_STATUS)
        return release

    sc.write(sc.slot_start(1), m.REG_IRQ_MASK, 0x1)

    # core reset alone and APB reset alone, mid-traffic
    cycle = sc.slot_start(8) + 23
    pulse(cycle, 1, 0)
    cycle = sc.slot_start(26) + 41
    release = pulse(cycle, 0, 1, first_read=True)

    # both resets during each phase of a commit
    boundary = sc.boundary_after(release + 800)
    for core, apb in ((1, 0), (0, 1)):
        for phase in ("drain", "copy", "orbit"):
            sc.commit(boundary - 700 - 40, random_config_change(sc))
            if phase == "orbit":
                c = sc.commit(boundary + m.DEADLINE + oo + 20, [(1, r.randint(1, 999))])
                at = c + 420
            else:
                c = sc.commit(boundary + 5, [(1, r.randint(1, 999))])
                drain_end = boundary - m.SLOT_CYCLES + m.DEADLINE + oo
                at = c + 40 if phase == "drain" else drain_end + 128
            release = pulse(at, core, apb, first_read=(phase == "copy"))
            sc.read(release + 30, m.REG_LAST_CRC)
            boundary = sc.boundary_after(release + 1700)
    # a commit after all that still applies
    c = sc.commit(boundary - 700 - 40, [(3, 777)])
    done = sc.commit_done(c)
    sc.read(done, m.REG_STATUS)
    sc.read(done + 4, m.LIVE_BASE + 12)
    sc.read(done + 8, m.REG_IRQ_STATUS)
    last = sc.slot_of(done) + 12

    # a core reset in the cycle after an event's last output word
    pulse(sc.build.last_cycle(sc.slot_start(last - 9)) + 1, 1, 0)

    # source IDs far from 0 keep counting through the resets
    for k in range(last):
        content = sc.random_event([r.randint(0, 12) for _ in range(5)])
        sc.send_event(k, content, (0xC000 + k) & 0xFFFF)
    # a link word in the first cycle after every reset, unless the traffic has one there already
    for _, release in reset_cycles:
        if not sc.stim.words.get(release):
            sc.put(release, 4, 1, m.header_word(4, 0, 0, 0))
    cycle = sc.read_counters(sc.slot_start(last - 2) + 30)
    sc.read(cycle, m.REG_IRQ_STATUS)
    sc.finish()


def short_resets(sc):
    sc.start()
    r = sc.rng
    build = sc.build
    period = build.orbit_cycles
    cuts = []
    releases = []
    planned = {}
    sc.write(sc.slot_start(0), m.REG_IRQ_MASK, m.IRQ_LINK)

    def relock(release):
        start = sc.stim.timing_start
        return start + -(-(release - start) // period) * period

    def frame_word(after, slots, word):
        """Cycle of a word of the frame of the slot that starts that many slots after the next relock."""
        first = build.last_cycle(sc.slot_start(sc.slot_of(relock(after)) + slots)) - (m.FRAME_WORDS - 1)
        return first + word

    def stray_before(cycle):
        # A stray word in the last slot whose frame ends well before cycle sets IRQ_STATUS bit 2, so irq goes
        # into the reset high
        k = sc.slot_of(cycle - m.DEADLINE - build.out_offset - 10)
        sc.put(sc.slot_start(k) + 65, 4, 0, sc.random_obj())

    def core_pulse(cycle, word=None, read_in_reset=False):
        stray_before(cycle)
        sc.reset(cycle, 1, 0, 1)
        cuts.append((cycle, word))
        releases.append(cycle + 1)
        if read_in_reset:
            sc.read(cycle - 1, m.REG_STATUS, exact=True)
            sc.read(cycle + 2, m.REG_STATUS, exact=True)
        else:
            sc.read(cycle, m.REG_STATUS, exact=True)
            sc.read(cycle + 3, m.REG_CNT_EVENTS, exact=True)
        sc.read(cycle + 20, m.REG_IRQ_STATUS)
        return cycle + 1

    def apb_pulse(cycle):
        sc.reset(cycle, 0, 1, 1)
        sc.shadow = m.default_words(build.n_regions)
        sc.read(cycle + 20, m.REG_IRQ_MASK)
        sc.write(cycle + 40, m.REG_IRQ_MASK, m.IRQ_LINK | m.IRQ_APPLIED)
        return cycle + 1

    # core resets at S + 23 inside a frame, on a frame's first and last words, and in a header window
    release = core_pulse(sc.slot_start(8) + 23, read_in_reset=True)
    release = core_pulse(frame_word(release, 4, 0), 0)
    release = core_pulse(frame_word(release, 4, m.FRAME_WORDS - 1), m.FRAME_WORDS - 1, read_in_reset=True)
    release = core_pulse(frame_word(release, 4, 37), 37)
    release = core_pulse(sc.slot_start(sc.slot_of(relock(release)) + 9) + 5)

    # APB resets with a read, a held write and a write decoded twice around them
    cycle = sc.slot_start(sc.slot_of(release) + 12) + 30
    sc.shadow_write(cycle - 6, 9, r.randint(0, 30), exact=True)
    apb_pulse(cycle)
    sc.read(cycle, m.SHADOW_BASE + 4 * 9, exact=True)
    cycle += 300
    sc.write(cycle - 1, m.REG_EXPECTED_CRC, r.getrandbits(32), exact=True)
    apb_pulse(cycle)
    sc.read(cycle + 3, m.REG_EXPECTED_CRC, exact=True)
    cycle += 300
    value = r.randint(0, 30)
    sc.shadow_write(cycle - 2, 9, value, exact=True)
    apb_pulse(cycle)
    sc.shadow[9] = value
    sc.read(cycle + 3, m.SHADOW_BASE + 4 * 9, exact=True)

    # a core reset in a commit's copy and an APB reset in a commit's orbit wait
    at = sc.commit(cycle + 300, [(1, r.randint(100, 900))])
    drain, copy_end, decision = sc.commit_plan(at)
    planned[decision] = None
    release = core_pulse((drain + copy_end) // 2)
    sc.read(release + 8, m.REG_LAST_CRC)
    sc.read(release + 12, m.LIVE_BASE + 4)
    at = sc.commit(sc.slot_start(sc.slot_of(relock(release)) + 3), [(2, r.randint(100, 900))])
    _, copy_end, decision = sc.commit_plan(at)
    planned[decision] = None
    apb_pulse(copy_end + 40)
    sc.read(copy_end + 50, m.REG_STATUS)
    sc.read(copy_end + 54, m.REG_LAST_CRC)

    # a commit after all that still applies
    at = sc.commit(decision + 100, [(3, 777)])
    done = sc.commit_done(at)
    planned[done - 1] = True
    sc.read(done, m.REG_STATUS)
    sc.read(done + 4, m.LIVE_BASE + 12)
    sc.read(done + 8, m.REG_IRQ_STATUS)
    last = sc.slot_of(done) + 8

    steady_traffic(sc, 0, last, sizes=(4, 24), base_id=0x7000)
    # a link word in the first cycle after every core reset, unless the traffic has one there already
    for release in releases:
        if not sc.stim.words.get(release):
            sc.put(release, 4, 1, m.header_word(4, 0, 0, 0))
    cycle = sc.read_counters(sc.slot_start(last - 2) + 30)
    sc.read(cycle, m.REG_IRQ_STATUS)
    sc.finish()

    def check(model):
        for cycle, word in cuts:
            words = [cycle - build.last_cycle(event.start) + m.FRAME_WORDS - 1 for event in model.events]
            require(any(0 <= seen < m.FRAME_WORDS and word in (None, seen) for seen in words),
                    "the core reset in %d is not on word %s of a frame" % (cycle, word))
        decided = dict(model.decisions)
        for cycle, good in planned.items():
            require(decided.get(cycle) == good, "the commit planned for %d was %s" % (cycle, decided.get(cycle)))
    return check


def commit_unlocked(sc):
    # bx markers alone until the orbit marker that locks
    quiet = 4100
    sc.start(timing=quiet)
    for cycle in range(quiet - m.BX_CYCLES * ((quiet - 20) // m.BX_CYCLES), quiet, m.BX_CYCLES):
        sc.stim.marker_override(cycle, 1, 0)
    r = sc.rng
    build = sc.build
    changes = random_config_change(sc) + [(1, r.randint(100, 900))]
    index = changes[-1][0]
    sc.write(10, m.REG_IRQ_MASK, m.IRQ_APPLIED, exact=True)

    old = list(sc.shadow)
    at = sc.commit(30, changes)
    drain, copy_end, decision = sc.commit_plan(at)
    boundary = decision + 1
    require(boundary == quiet + build.orbit_cycles, "the commit in %d waits for %d" % (at, boundary))

    # pending and unlocked: refused accesses, phases, LAST_CRC and the live bank
    sc.read(at + 3, m.REG_STATUS, exact=True)
    sc.read(drain + 100, m.REG_STATUS)
    sc.read(copy_end - 2, m.REG_LAST_CRC, exact=True)
    sc.read(copy_end + 1, m.REG_LAST_CRC, exact=True)
    sc.read(copy_end + 20, m.REG_STATUS)
    sc.write(copy_end + 40, m.REG_CTRL, 1)
    sc.write(copy_end + 44, m.SHADOW_BASE + 4 * index, 5)
    sc.read(copy_end + 48, m.SHADOW_BASE + 4 * index)
    sc.read(copy_end + 52, m.LIVE_BASE + 4 * index)
    sc.read(quiet - 30, m.REG_STATUS)
    sc.read(quiet + 30, m.REG_STATUS)

    # traffic after the lock and around the boundary, where the epoch steps
    first = sc.slot_of(boundary)
    steady_traffic(sc, 0, 6, base_id=0x2100)
    steady_traffic(sc, first - 5, first + 5, base_id=0x2100)
    sc.expect_config(first - 1, old)
    sc.expect_config(first, sc.shadow)

    sc.read(boundary - 2, m.LIVE_BASE + 4 * index, exact=True)
    sc.read(boundary + 1, m.LIVE_BASE + 4 * index, exact=True)
    sc.read(boundary + 4, m.REG_STATUS, exact=True)
    sc.read(boundary + 8, m.REG_IRQ_STATUS)
    sc.read(boundary + 12, m.REG_CNT_APPLIED)
    sc.write(boundary + 40, m.REG_IRQ_STATUS, m.IRQ_APPLIED, strb=0x1)
    cycle = sc.read_counters(sc.slot_start(first + 3) + 20)
    sc.read(cycle, m.REG_IRQ_STATUS)
    sc.finish()

    def check(model):
        require(model.decisions == [(decision, True)], "decisions %s, planned one in %d" % (model.decisions, decision))
    return check


def saturation(sc):
    sc.start()
    r = sc.rng
    n = sc.build.n_regions
    hi = 1024 // n - 1
    for k in range(8):
        content = []
        for link in range(5):
            objs = [sc.obj(r.randint(1, 3000), r.randint(-200, 200), r.randint(20, hi - 20), r.randint(-40, 40),
                           r.randint(0, 15)) for _ in range(64)]
            content.append(objs)
        if k % 2:
            # a few objects outside the sector as well
            for i in range(0, 64, 9):
                content[2][i] = sc.obj(r.randint(1, 3000), r.choice([-400, 400]), 50)
        sc.send_event(k, content, 0x8000 + k)
    sc.read_counters(sc.slot_start(7) + 30)
    sc.finish()


# Register timing

def probe(sc, centre, registers, parity=0, reach=4, first=0):
    """Reads with their access phase in every third cycle from centre - reach to centre + reach, on the cycles of one
    phase, taking the registers in turn. Cycles too close to another transfer are skipped."""
    reads = []
    for access in range(centre - reach, centre + reach + 1):
        if (access - centre - parity) % m.APB_SPACING or not sc.apb_free(access - 1):
            continue
        reads.append(sc.read(access - 1, registers[(first + len(reads)) % len(registers)], exact=True))
    return reads


def register_edges(sc):
    sc.start()
    r = sc.rng
    build = sc.build
    live = m.LIVE_BASE + 4 * 1
    counters = [m.REG_CNT_EVENTS, m.REG_CNT_DROPS, m.REG_CNT_LINK_BASE, m.REG_CNT_OUTSIDE]
    sc.write(10, m.REG_IRQ_MASK, 0x3, exact=True)
    learns = []
    plans = []
    clears = []

    def after_lock(parity):
        probe(sc, sc.lock, [m.REG_STATUS], parity, reach=6)
        learns.append(sc.slot_start(1) + m.LEARN_SHOWN)
        probe(sc, learns[-1], [m.REG_STATUS], parity, reach=4)
        for k in range(3):
            probe(sc, build.last_cycle(sc.slot_start(k)), counters, (k + parity) % m.APB_SPACING, reach=3, first=k)

    def traffic(slots, base):
        # link 4 is silent in every third event, which counts on CNT_LINK 4
        for k in range(slots):
            content = sc.random_event([r.randint(0, 6) for _ in range(m.N_LINKS)])
            if k % 3 == 2:
                content[4] = None
            sc.send_event(k, content, base + k)

    # lock, learn and event counters
    after_lock(1)

    # marker errors, CLEAR_COUNTERS in, before and after an increment, and in the cycle of a marker error
    error = sc.slot_start(3) + 30
    sc.stim.marker_override(error, 1, 0)
    probe(sc, error, [m.REG_CNT_TIMING], 0, reach=3)
    for k, offset in ((4, 0), (5, -1), (6, 1)):
        last = build.last_cycle(sc.slot_start(k))
        sc.write(last + offset - 1, m.REG_CTRL, 0x2, exact=True)
        clears.append((sc.read(last + offset + 2, m.REG_CNT_EVENTS, exact=True), int(offset <= 0)))
    error = sc.slot_start(8) + 40
    sc.stim.marker_override(error, 0, 1)
    sc.write(error - 1, m.REG_CTRL, 0x2, exact=True)
    clears.append((sc.read(error + 2, m.REG_CNT_TIMING, exact=True), 1))

    def place(copy_end, good):
        drain = build.last_cycle(sc.flips[-1][1] - m.SLOT_CYCLES) + 1 if sc.flips else 0
        write_cycle = copy_end - m.COPY_WORDS - 2
        require(write_cycle + 2 >= drain, "the COMMIT for the copy ending in %d meets a drain" % copy_end)
        at = sc.commit(0, [(1, r.randint(100, 900)), (9, r.randint(0, 30))], good, at=write_cycle)
        plan = sc.commit_plan(at)
        require(plan[1] == copy_end, "the copy of the COMMIT in %d does not end in %d" % (at, copy_end))
        plans.append((at, good) + plan)
        return plan

    # copies ending at S - 2, S - 1 and S of an orbit boundary
    now = sc.slot_start(10)
    registers = [m.REG_STATUS, m.REG_LAST_CRC, m.REG_STATUS, live, m.REG_STATUS, m.REG_CNT_APPLIED, m.REG_STATUS,
                 m.REG_IRQ_STATUS, m.REG_STATUS, m.REG_CNT_REJECTED]
    for index, (delta, good) in enumerate(((-2, True), (-1, False), (0, True), (-1, True))):
        boundary = sc.boundary_after(now + m.COPY_WORDS + 20)
        _, copy_end, decision = place(boundary + delta, good)
        parity = index % m.APB_SPACING
        if decision - copy_end < 8:
            probe(sc, copy_end, registers, parity, reach=6, first=index)
        else:
            probe(sc, copy_end, registers, parity, reach=4, first=index)
            probe(sc, decision + 1, registers, parity, reach=4, first=index + 1)
        now = max(decision, build.last_cycle(decision + 1 - m.SLOT_CYCLES)) + 8

    # a commit that waits out the drain of the bank the last flip left, with CLEAR_COUNTERS in its decision cycle
    at = sc.commit(0, [], True, at=plans[-1][4] + 15)
    drain, copy_end, decision = sc.commit_plan(at)
    require(drain > at + 100, "the drain of the COMMIT in %d is short" % at)
    plans.append((at, True, drain, copy_end, decision))
    probe(sc, drain, [m.REG_STATUS], 0, reach=3)
    probe(sc, copy_end, [m.REG_STATUS, m.REG_LAST_CRC], 1, reach=3)
    sc.write(decision - 1, m.REG_CTRL, 0x2, exact=True)
    clears.append((sc.read(decision + 2, m.REG_CNT_APPLIED, exact=True), 1))
    probe(sc, decision + 6, [live, m.REG_STATUS], 0, reach=2)

    # core reset with reads on offsets of 0 modulo 3, then the relock
    start = decision + 200
    traffic(sc.slot_of(start), 0x1000)
    sc.reset(start, 1, 0, 6)
    for offset, addr in ((-3, m.REG_STATUS), (0, m.REG_STATUS), (3, m.REG_LAST_CRC), (6, m.REG_CNT_EVENTS),
                         (9, m.REG_STATUS), (12, live), (15, m.REG_CNT_EVENTS), (18, m.REG_STATUS)):
        sc.read(start + offset - 1, addr, exact=True)
    period = build.orbit_cycles
    sc.lock = sc.stim.timing_start + -(-(start + 6 - sc.stim.timing_start) // period) * period
    after_lock(0)

    # a commit whose decision cycle is the first cycle of a core reset, with reads on offsets of 1 modulo 3
    at = sc.commit(sc.slot_start(9), [(1, 321)])
    cut = sc.commit_plan(at)[2]
    sc.reset(cut, 1, 0, 4)
    traffic(sc.slot_of(cut) + 1, 0x2000)
    for offset, addr in ((-5, m.REG_LAST_CRC), (-2, m.REG_STATUS), (1, m.REG_STATUS), (4, m.REG_STATUS),
                         (7, m.REG_STATUS), (10, m.REG_LAST_CRC), (13, m.REG_CNT_APPLIED), (16, live)):
        sc.read(cut + offset - 1, addr, exact=True)
    sc.finish()

    def check(model):
        for op, value in clears:
            require(op.data == value, "read of %03x in %d after CLEAR_COUNTERS gives %s, planned %d" %
                    (op.addr, op.access, op.data, value))
        decided = {cycle: good for cycle, good in model.decisions}
        for at, good, _, _, decision in plans:
            require(decided.get(decision) == good, "the COMMIT in %d was not decided in %d" % (at, decision))
        waits = {decision - copy_end for _, _, _, copy_end, decision in plans}
        require({0, 1, build.orbit_cycles - 1} <= waits, "orbit waits seen: %s" % sorted(waits))
        require(cut not in decided, "the commit cut by a core reset was decided")
        require(model.learns == learns, "STATUS shows the ID learned from %s, planned %s" % (model.learns, learns))
    return check


# Wait state

def counter_changes(sc, counters):
    """Cycles from which each counter shows a new value, from a model run of the stimulus as it stands."""
    trial = copy.deepcopy(sc.stim)
    trial.end = sc.last_activity + m.DEADLINE + sc.build.out_offset + m.SLOT_CYCLES
    model = m.Model(trial)
    model.run()
    candidates = {sc.build.last_cycle(event.start) + 1 for event in model.events}
    candidates |= {cycle + 1 for cycle in model.marker_errors}
    candidates |= {cycle + 1 for cycle, _ in model.decisions}
    changes = {}
    for addr in counters:
        changes[addr] = [cycle for cycle in sorted(candidates)
                         if model._counter(addr, cycle) != model._counter(addr, cycle - 1)]
    return changes


def apb_timing(sc):
    sc.start()
    r = sc.rng
    build = sc.build
    gap = m.APB_SPACING
    live = m.LIVE_BASE + 4 * 1
    sc.write(10, m.REG_IRQ_MASK, 0xF, exact=True)
    runs = []
    triplets = []
    resets = []

    def run_of(setups):
        ops = []
        for setup, write, addr, data in setups:
            if write:
                ops.append(sc.write(setup, addr, data, exact=True))
            else:
                ops.append(sc.read(setup, addr, exact=True))
        runs.append(ops)
        return ops

    def triplet(addr, change, case):
        """Reads of addr in the access cycles A - gap, A and A + gap, where the value changes from A (decode) or
        from A + 1 (completion)."""
        access = change if case == "decode" else change - 1
        ops = [sc.read(access - 1 + gap * i, addr, exact=True) for i in (-1, 0, 1)]
        triplets.append((addr, case, change, ops))

    # back-to-back at the minimum spacing: read, write and read of the same register, then constants
    setup = 40
    written = []
    for addr, value in ((m.SHADOW_BASE + 4 * 9, 17), (m.REG_EXPECTED_CRC, 0x1234ABCD), (m.REG_IRQ_MASK, 0x5)):
        ops = run_of([(setup, False, addr, None), (setup + gap, True, addr, value),
                      (setup + 2 * gap, False, addr, None)])
        written.append((ops, value))
        setup += 3 * gap
    sc.shadow[9] = 17
    run_of([(setup + gap * i, write, addr, 0) for i, (write, addr) in enumerate(
        ((False, m.REG_ID), (False, m.REG_BUILD0), (False, m.REG_BUILD1), (False, m.REG_CTRL), (True, m.REG_ID),
         (False, m.REG_ID), (True, m.REG_STATUS), (False, m.REG_STATUS), (False, m.REG_IRQ_STATUS),
         (False, m.REG_IRQ_MASK), (False, live)))])

    # commits whose copy end and decision fall on reads of LAST_CRC, STATUS, LIVE, IRQ_STATUS and the commit
    # counters
    plan = [(True, (m.REG_LAST_CRC, "decode"), (m.REG_STATUS, "decode")),
            (True, (m.REG_LAST_CRC, "completion"), (m.REG_STATUS, "completion")),
            (True, (m.REG_STATUS, "decode"), (live, "decode")),
            (True, (m.REG_STATUS, "completion"), (live, "completion")),
            (True, None, (m.REG_IRQ_STATUS, "decode")),
            (True, None, (m.REG_IRQ_STATUS, "completion")),
            (True, None, (m.REG_CNT_APPLIED, "decode")),
            (True, None, (m.REG_CNT_APPLIED, "completion")),
            (False, None, (m.REG_CNT_REJECTED, "decode")),
            (False, None, (m.REG_CNT_REJECTED, "completion"))]
    decisions = []
    now = sc.slot_start(2)
    for index, (good, at_copy, at_decision) in enumerate(plan):
        boundary = sc.boundary_after(now + m.COPY_WORDS + 500)
        copy_end = boundary - 200
        write_cycle = copy_end - m.COPY_WORDS - 2
        at = sc.commit(0, [(1, 100 + 50 * index)], good, at=write_cycle)
        _, planned_copy, decision = sc.commit_plan(at)
        require(planned_copy == copy_end, "the copy of the COMMIT in %d does not end in %d" % (at, copy_end))
        decisions.append((decision, good))
        if at_copy is not None:
            triplet(at_copy[0], copy_end + 1, at_copy[1])
        triplet(at_decision[0], decision + 1, at_decision[1])
        sc.write(decision + 40, m.REG_IRQ_STATUS, m.IRQ_APPLIED | m.IRQ_REJECTED, strb=0x1)
        now = decision + 60

    # traffic whose events change every counter, and marker errors for CNT_TIMING
    first = sc.slot_of(now) + 2
    last = first + 44
    for k in range(first, last):
        if k % 4 == 0:
            # every object in region 0 fills its top-K
            hi = 1024 // build.n_regions - 1
            content = [[sc.obj(r.randint(1, 3000), r.randint(-200, 200), r.randint(20, hi - 20), r.randint(-40, 40))
                        for _ in range(64)] for _ in range(m.N_LINKS)]
        elif k % 4 == 2:
            content = sc.random_event([64] * m.N_LINKS, z0_range=(-40, 40))
        else:
            content = sc.random_event([r.randint(2, 20) for _ in range(m.N_LINKS)], eta_range=(-500, 500))
        if k % 3 == 1:
            content[(k // 3) % m.N_LINKS] = None
        sc.send_event(k, content, 0x3000 + k)
        if k % 5 == 2 and k % 2:
            sc.put(sc.slot_start(k) + 50, k % m.N_LINKS, 1, sc.random_obj())
    for k in (first + 10, first + 30):
        sc.stim.marker_override(sc.slot_start(k) + 30, 1, 0)
    counters = sorted(m.EVENT_COUNTERS) + [m.REG_CNT_TIMING, m.REG_CNT_APPLIED, m.REG_CNT_REJECTED]
    changes = counter_changes(sc, counters)
    window = range(sc.slot_start(first), sc.slot_start(last))
    # counters with the fewest changes take their places first
    in_window = {addr: [change for change in changes[addr] if change in window] for addr in changes}
    for addr in sorted(sorted(m.EVENT_COUNTERS) + [m.REG_CNT_TIMING], key=lambda addr: len(in_window[addr])):
        for case in ("decode", "completion"):
            access_of = (lambda change: change) if case == "decode" else (lambda change: change - 1)
            spots = [change for change in in_window[addr] if
                     all(sc.apb_free(access_of(change) - 1 + gap * i) for i in (-1, 0, 1))]
            require(spots, "no free change of counter %03x for a read in its %s cycle" % (addr, case))
            triplet(addr, spots[0], case)

    # resets in the decode cycle, in the completion cycle and just before a decode
    start = sc.slot_start(last) + 300
    length = 3
    cases = [(0, 1, "decode", True, m.REG_IRQ_MASK, 0x9), (0, 1, "decode", False, m.REG_IRQ_MASK, None),
             (0, 1, "completion", True, m.SHADOW_BASE + 4 * 9, 21),
             (0, 1, "completion", False, m.REG_EXPECTED_CRC, None), (0, 1, "completion", True, m.REG_CTRL, 1),
             (0, 1, "after", False, m.REG_EXPECTED_CRC, None), (0, 1, "after", True, m.SHADOW_BASE + 4 * 9, 22),
             (1, 0, "decode", False, live, None), (1, 0, "decode", True, m.REG_CTRL, 1),
             (1, 0, "completion", False, live, None), (1, 0, "completion", True, m.REG_CTRL, 1),
             (1, 0, "after", False, live, None), (1, 0, "after", False, m.REG_CNT_EVENTS, None)]
    for core, apb, case, write, addr, data in cases:
        access = start
        if case == "decode":
            pulse = access
        elif case == "completion":
            pulse = access + 1
        else:
            pulse = access - length
        sc.write(start - 30, m.REG_EXPECTED_CRC, r.getrandbits(32))
        op = sc.write(access - 1, addr, data, exact=True) if write else sc.read(access - 1, addr, exact=True)
        sc.reset(pulse, core, apb, length)
        if apb:
            sc.shadow = m.default_words(build.n_regions)
        resets.append((core, case, op, access, pulse + length))
        start += 2000 if core else 400
    sc.finish()

    def check(model):
        m.stimulus.check_apb_timing(require, runs, gap, written, triplets, decisions, dict(model.decisions), resets)
    return check


def require(condition, text):
    if not condition:
        raise AssertionError(text)


def require_all_checked(sc):
    unchecked = ["%03x in %d" % (op.addr, op.access) for op in sc.stim.apb if not op.write and op.data is None]
    require(not unchecked, "reads left unchecked: " + ", ".join(unchecked[:8]))


# Boundary particles

class Edge:
    """Boundary between region a (u < 0) and region b (u >= 0); v runs along it."""

    def __init__(self, name, a, b, axis, at):
        self.name = name
        self.a = a
        self.b = b
        self.axis = axis
        self.at = at

    def pos(self, u, v):
        if self.axis == "phi":
            return v, (self.at + u) % 1024
        return self.at + u, v % 1024


def phi_edges(build):
    """Region boundaries of the default layout, the phi wrap last."""
    n = build.n_regions
    edges = [Edge("phi%d" % j, j - 1, j, "phi", 1024 * j // n) for j in range(1, n)]
    edges.append(Edge("wrap", n - 1, 0, "phi", 0))
    return edges


def region_centre(build, r):
    n = build.n_regions
    return (1024 * r // n + 1024 * (r + 1) // n - 1) // 2


def eta_split(build):
    """Region 0 takes eta below 0 and region 1 eta from 0 over the phi range of both default regions."""
    hi = 1024 * 2 // build.n_regions - 1
    words = [(16, (-256 & 0x3FF) | ((-1 & 0x3FF) << 16)), (17, hi << 16),
             (20, 255 << 16), (21, hi << 16)]
    return words, Edge("eta", 0, 1, "eta", 0), hi


def link_lists(spec):
    """Link object lists from (link, pt, eta, phi, z0) tuples, numbered per link in the order given."""
    links = [[] for _ in range(m.N_LINKS)]
    for link, pt, eta, phi, z0 in spec:
        word = m.encode(pt, eta, phi % 1024, z0, 5)
        links[link].append(m.decode(word, link, len(links[link])))
    return links


def send_spec(sc, k, spec, event_id):
    words = [[] for _ in range(m.N_LINKS)]
    for link, pt, eta, phi, z0 in spec:
        words[link].append(sc.obj(pt, eta, phi, z0, 5))
    sc.send_event(k, words, event_id)


def model_of(spec, cfg, build):
    return m.evaluate(link_lists(spec), cfg, build)


def identity(spec, position):
    """(link, index) of the entry at position in spec."""
    link = spec[position][0]
    return link, sum(1 for entry in spec[:position] if entry[0] == link)


# pT of track and partner, partner link and the candidate types the particle gives inside one region
PARTICLES = {
    "absorbed": (100, 110, 2, [m.CT_CHARGED]),
    "neutral": (600, 1000, 2, [m.CT_CHARGED, m.CT_NEUTRAL]),
    "electron": (60, 64, 3, [m.CT_ELECTRON]),
    "photon": (300, 700, 3, [m.CT_CHARGED, m.CT_PHOTON]),
    "muon": (80, 60, 4, [m.CT_MUON]),
}

# Separations (across, along) inside cone_had, cone_em and cone_mu, the largest at the cone itself
SEPARATIONS = {
    2: [(1, 0), (9, 5), (24, -20), (39, 6), (40, 0)],
    3: [(1, 0), (7, 4), (12, -10), (16, 0)],
    4: [(1, 0), (9, -6), (15, 13), (20, 0)],
}


def particle_view(output, d_eta=0, d_phi=0):
    return sorted((c.ctype, c.pt, c.z0, c.eta - d_eta, (c.phi - d_phi) % 1024) for _, c in output)


def scan_particles(edges, v_values, z0_values):
    """Placements of every particle kind across the edges in turn, both ways round."""
    placements = []
    for kind, (trk_pt, partner_pt, link, _) in sorted(PARTICLES.items()):
        for across, along in SEPARATIONS[link]:
            for inner in sorted({0, across // 2, across - 1}):
                for track_first in (True, False):
                    edge = edges[len(placements) % len(edges)]
                    v = v_values[len(placements) % len(v_values)]
                    z0 = z0_values[len(placements) % len(z0_values)]
                    first = (-1 - inner, v)
                    second = (-1 - inner + across, v + along)
                    trk_at, partner_at = (first, second) if track_first else (second, first)
                    eta_t, phi_t = edge.pos(*trk_at)
                    eta_p, phi_p = edge.pos(*partner_at)
                    spec = [(0, trk_pt, eta_t, phi_t, z0), (link, partner_pt, eta_p, phi_p, 0)]
                    placements.append((edge, kind, spec))
    return placements


def check_scan(kind, spec, edge, cfg, build, reference_phi):
    """Asserts that the particle across the edge gives the candidates and summed pT it gives inside one
    region."""
    homes = [m.home_region(m.decode(m.encode(pt, eta, phi % 1024, z0), link, 0), cfg, build.n_regions)
             for link, pt, eta, phi, z0 in spec]
    if sorted(homes) != sorted([edge.a, edge.b]):
        raise AssertionError("%s on %s does not straddle regions %d and %d: %s" % (kind, edge.name, edge.a,
                                                                                   edge.b, spec))
    mid_phi = spec[0][3] + m.sext(spec[1][3] - spec[0][3], 10) // 2
    shift = reference_phi - mid_phi
    inside = [(link, pt, eta, phi + shift, z0) for link, pt, eta, phi, z0 in spec]
    inside_homes = {m.home_region(m.decode(m.encode(pt, eta, phi % 1024, z0), link, 0), cfg, build.n_regions)
                    for link, pt, eta, phi, z0 in inside}
    if len(inside_homes) != 1 or None in inside_homes:
        raise AssertionError("reference of %s is not inside one region: %s" % (kind, inside))

    across, counts = model_of(spec, cfg, build)
    reference, _ = model_of(inside, cfg, build)
    if sorted(c.ctype for _, c in reference) != sorted(PARTICLES[kind][3]):
        raise AssertionError("%s inside one region gives %s" % (kind, [c for _, c in reference]))
    if particle_view(across) != particle_view(reference, 0, shift):
        raise AssertionError("%s across %s: %s, inside: %s" % (kind, edge.name, [c for _, c in across],
                                                               [c for _, c in reference]))
    if sum(c.pt for _, c in across) != sum(c.pt for _, c in reference):
        raise AssertionError("%s across %s: summed pT differs" % (kind, edge.name))
    return counts


def send_scan_pair(sc, k, first, second, cfg):
    """Two particles far apart in one event; each must give what it gives alone."""
    spec = first + second
    combined, _ = model_of(spec, cfg, sc.build)
    alone = model_of(first, cfg, sc.build)[0] + model_of(second, cfg, sc.build)[0]
    view = sorted((r, c.ctype, c.pt, c.eta, c.phi, c.z0, c.nobj) for r, c in combined)
    if view != sorted((r, c.ctype, c.pt, c.eta, c.phi, c.z0, c.nobj) for r, c in alone):
        raise AssertionError("particles of slot %d are not isolated from each other" % k)
    send_spec(sc, k, spec, 0x1100 + k)
    sc.expect_config(k, sc.shadow)


def boundary_scan(sc):
    sc.start()
    build = sc.build
    n = build.n_regions
    cfg = m.Config(sc.shadow)
    z0s = [0, 100, -200]

    # every particle across the boundaries of the default layout in turn, paired with one across the phi wrap
    # at the other end in eta
    edges = phi_edges(build)
    inner = scan_particles(edges[:-1], [-200, -120, -160], z0s)
    wrap = scan_particles(edges[-1:], [120, 200, 160], z0s)
    boundaries = 0
    k = 0
    for (edge, kind, spec), (wrap_edge, wrap_kind, wrap_spec) in zip(inner, wrap):
        boundaries += check_scan(kind, spec, edge, cfg, build, region_centre(build, (edge.b + 1) % n))["boundary"]
        boundaries += check_scan(wrap_kind, wrap_spec, wrap_edge, cfg, build, region_centre(build, 1))["boundary"]
        send_scan_pair(sc, k, spec, wrap_spec, cfg)
        k += 1
    if boundaries == 0:
        raise AssertionError("no object was linked across a boundary")
    sc.read_counters(sc.slot_start(k) + 20)

    # an eta boundary from a commit, each particle across it paired with one across a phi boundary that the
    # commit leaves alone
    words, eta_edge, hi = eta_split(build)
    commit_cycle = sc.commit(sc.slot_start(k + 2), words)
    k = sc.slot_of(sc.commit_done(commit_cycle)) + 2
    cfg = m.Config(sc.shadow)
    across_eta = scan_particles([eta_edge], [hi // 2 - 20, hi // 2, hi // 2 + 25], z0s)
    across_phi = scan_particles(edges[2:-1], [-200, 200, 170], z0s)
    for (_, kind, spec), (edge, phi_kind, phi_spec) in zip(across_eta, across_phi):
        check_scan(kind, spec, eta_edge, cfg, build, region_centre(build, 3))
        check_scan(phi_kind, phi_spec, edge, cfg, build, region_centre(build, (edge.b + 1) % n))
        send_scan_pair(sc, k, spec, phi_spec, cfg)
        k += 1
    sc.read_counters(sc.slot_start(k) + 20)
    sc.finish()


def boundary_cases(sc):
    sc.start()
    build = sc.build
    n = build.n_regions
    cfg = m.Config(sc.shadow)
    edges = phi_edges(build)
    cases = []

    def case(name, spec, fates):
        cases.append((name, spec, fates))

    for i, edge in enumerate(edges):
        a, b = edge.a, edge.b
        v = [-150, 40, 190][i % 3]
        deep_a = [(0, 300, -240 + 480 * t // build.n_trk, region_centre(build, a) + 3 * (t % 2), 0)
                  for t in range(build.n_trk)]

        # a track on the boundary links its home cluster in region a and its home cluster in region b
        for pt in (110, 400):
            d = 5 + 7 * (i % 4)
            spec = [(0, 100, *edge.pos(-1, v), 0), (2, pt, *edge.pos(-1 - d, v), 0),
                    (2, pt, *edge.pos(-1 + d, v), 0)]
            fates = [(0, ("out", a))]
            if pt == 110:
                fates += [(1, ("out", a)), (2, ("boundary", b))]
            case("split_link", spec, fates)

        # four home muons fill region b, so the muon of region a has no place there
        spec = [(4, 20, -200 + 40 * j, region_centre(build, b), 0) for j in range(4)]
        spec += [(4, 30, *edge.pos(-3, v), 0), (1, 40, *edge.pos(2, v + 1), 0)]
        case("muon_evicted", spec, [(4, ("boundary", a)), (5, ("out", b))])

        # a track truncated in region a is a halo track of region b and carries b's EM cluster
        spec = deep_a[:build.n_trk] + [(1, 20, *edge.pos(-2, v), 0), (3, 22, *edge.pos(3, v), 0)]
        case("truncated_home", spec, [(build.n_trk, ("regz", a)), (build.n_trk + 1, ("boundary", b))])

        # a track outside the sector, in the halo of both regions, with a home cluster in either
        for eta_track, eta_cluster in ((262, 250), (-266, -254)):
            spec = [(0, 50, eta_track, edge.pos(-1, 0)[1], 0), (3, 51, eta_cluster, edge.pos(-2, 0)[1], 0)]
            case("outside_em", spec, [(0, ("outside", None)), (1, ("boundary", a))])
            spec = [(0, 100, eta_track, edge.pos(0, 0)[1], 0), (2, 105, eta_cluster, edge.pos(4, 0)[1], 0)]
            case("outside_had", spec, [(0, ("outside", None)), (1, ("boundary", b))])

        # the track of a boundary pair is removed by the z0 cut in its home region
        vertex = [(1, 60, -100 + 50 * j, region_centre(build, (b + 1) % n), 0) for j in range(3)]
        for link, pt in ((2, 110), (3, 60), (4, 60)):
            spec = vertex + [(0, 100, *edge.pos(-2, v), 300), (link, pt, *edge.pos(6, v - 3), 0)]
            case("z0_cut", spec, [(3, ("pileup", a)), (4, ("boundary", b))])
            spec = vertex + [(0, 100, *edge.pos(6, v), -300), (link, pt, *edge.pos(-2, v - 3), 0)]
            case("z0_cut", spec, [(3, ("pileup", b)), (4, ("boundary", a))])

        # A track of region a beyond the halo of b is inside cone_pu of b's neutral hadron. Region b does not
        # hold it, so the neutral's weight differs from the same particle inside one region.
        spec = [(0, 100, *edge.pos(-2, v), 0), (2, 400, *edge.pos(2, v), 0), (1, 500, *edge.pos(-52, v), 0)]
        case("pileup_cone", spec, [(0, ("out", a)), (1, ("out", b)), (2, ("out", a))])

        # the owner of a boundary pair loses the region sort: region a is full of linked particles
        spec = []
        for t in range(build.n_trk - 1):
            eta = -240 + 480 * t // (build.n_trk - 1)
            phi = region_centre(build, a)
            spec.append((0, 300, eta, phi, 0))
            if t < m.N_EM:
                spec.append((3, 1500, eta + 1, phi + 1, 0))
            else:
                spec.append((2, 1500, eta + 2, phi + 3, 0))
        spec += [(4, 500, -240 + 30 * j, region_centre(build, a) + 30, 0) for j in range(4)]
        owner = len(spec)
        spec += [(1, 20, *edge.pos(-2, v), 0), (2, 25, *edge.pos(5, v + 2), 0)]
        case("region_sort", spec, [(owner, ("region", a)), (owner + 1, ("boundary", b))])

        # the owner loses the sector sort: the other regions are full of hard tracks, and region b leaves a
        # place for the halo track
        spec = []
        share = 100 // (n - 1)
        for other in range(n):
            count = {a: 12, b: min(share, build.n_trk - 2)}.get(other, min(share, build.n_trk))
            for t in range(count):
                spec.append((t % 2, 200 + t, -240 + 480 * t // count, region_centre(build, other), 0))
        owner = len(spec)
        spec += [(1, 20, *edge.pos(-2, v), 0), (2, 25, *edge.pos(5, v + 2), 0)]
        case("sector_sort", spec, [(owner, ("sector", a)), (owner + 1, ("boundary", b))])

    for k, (name, spec, expected) in enumerate(cases):
        _, counts = model_of(spec, cfg, build)
        fates = [(position, counts["fates"][identity(spec, position)]) for position, _ in expected]
        if fates != expected:
            raise AssertionError("case %s, slot %d: fates %s, expected %s" % (name, k, fates, expected))
        send_spec(sc, k, spec, 0x1200 + k)
        sc.expect_config(k, sc.shadow)
    sc.read_counters(sc.slot_start(len(cases)) + 20)
    sc.finish()


def halo_capacity(sc):
    sc.start()
    build = sc.build
    n = build.n_regions
    cfg = m.Config(sc.shadow)
    limits = {0: build.n_trk, 2: m.N_HAD, 3: m.N_EM, 4: m.N_MU}
    k = 0
    for i, edge in enumerate(phi_edges(build)):
        a, b = edge.a, edge.b

        # a full halo of each type next to a softer home object of region b, which keeps its place
        for link, limit in sorted(limits.items()):
            spec = [(link, 200 + j, -200 + 400 * j // (limit + 2), edge.at - 1 - j % 20, 0)
                    for j in range(limit + 2)]
            own = len(spec)
            if link == 0:
                spec.append((0, 10, 0, edge.at + 25, 0))
            elif link == 4:
                spec.append((4, 10, 0, edge.at + 25, 0))
            else:
                spec.append((link, 12, 0, edge.at + 25, 0))
                spec.append((1, 11, 1, edge.at + 26, 0))
            output, counts = model_of(spec, cfg, build)
            fate = counts["fates"][identity(spec, own)]
            if fate[0] == "regz" or counts["regz"][a] != 2 or counts["regz"][b] != 0:
                raise AssertionError("full halo of link %d on %s: home object %s, regz %s" % (
                    link, edge.name, fate, counts["regz"]))
            if fate != ("out", b):
                raise AssertionError("home object next to a full halo is not output: %s" % (fate,))
            send_spec(sc, k, spec, 0x1300 + k)
            sc.expect_config(k, sc.shadow)
            k += 1

        # more home objects than places in region b, with halo objects of region a around them
        spec = []
        extra = 1 + i % 3
        for link, limit in sorted(limits.items()):
            for j in range(limit + extra):
                spec.append((link if link else j % 2, 30 + 7 * j, -220 + 440 * j // (limit + extra),
                             edge.at + 2 + 11 * j % 30, 0))
            for j in range(3):
                spec.append((link if link else 1, 500 + j, -100 + 90 * j, edge.at - 2 - j, 0))
        output, counts = model_of(spec, cfg, build)
        expected = [0] * n
        expected[b] = 4 * extra
        if counts["regz"] != expected:
            raise AssertionError("regionizer truncations %s, expected %s on %s" % (counts["regz"], expected,
                                                                                  edge.name))
        send_spec(sc, k, spec, 0x1300 + k)
        sc.expect_config(k, sc.shadow)
        k += 1
    sc.read_counters(sc.slot_start(k) + 20)
    sc.finish()


def boundary_random(sc):
    sc.start()
    r = sc.rng
    build = sc.build
    edges = phi_edges(build)
    split_words, _, hi = eta_split(build)
    cones = {2: 40, 3: 16, 4: 20}

    def near_boundary(eta_edge_on):
        roll = r.random()
        if roll < 0.15:
            return r.randint(-300, 300), r.randrange(1024)
        if roll < 0.3:
            return r.choice([-256, 255]) + r.randint(-40, 40), r.randrange(1024)
        if eta_edge_on and roll < 0.5:
            return r.randint(-40, 39), r.randint(0, hi)
        edge = r.choice(edges)
        return r.randint(-250, 250), (edge.at + r.randint(-40, 39)) % 1024

    def event(eta_edge_on):
        zv = r.randint(-300, 300)
        spec = []
        for _ in range(r.choice([8, 20, 40, 90])):
            eta, phi = near_boundary(eta_edge_on)
            pile = r.random() < 0.3
            z0 = r.randint(-480, 480) if pile else zv + r.randint(-6, 6)
            spec.append((r.randrange(2), r.randint(2, 80) if pile else r.randint(8, 400), eta, phi, z0))
            if r.random() < 0.6:
                link = r.choice([2, 2, 3, 3, 4])
                reach = cones[link]
                spec.append((link, r.randint(4, 500), eta + r.randint(-reach, reach) * 3 // 4,
                             phi + r.randint(-reach, reach) * 3 // 4, 0))
        for _ in range(r.randint(0, 12)):
            eta, phi = near_boundary(eta_edge_on)
            spec.append((r.choice([2, 3, 4]), r.randint(4, 400), eta, phi, 0))
        per_link = [0] * m.N_LINKS
        kept = []
        for entry in spec:
            if per_link[entry[0]] < m.MAX_LINK_OBJ:
                per_link[entry[0]] += 1
                kept.append((entry[0], entry[1], max(-512, min(entry[2], 511)), entry[3] % 1024, entry[4]))
        return kept

    slots = 40
    for k in range(slots):
        send_spec(sc, k, event(False), 0x1400 + k)
    sc.read_counters(sc.slot_start(slots - 4) + 20)

    # the eta-split layout with traffic running through the commit
    commit_cycle = sc.commit(sc.slot_start(slots - 2), split_words)
    done = sc.slot_of(sc.commit_done(commit_cycle))
    for k in range(slots, done + 30):
        send_spec(sc, k, event(k > done), 0x1400 + k)
    sc.read_counters(sc.slot_start(done + 26) + 20)

    # then other halo widths, none, narrow in eta or wide in phi
    halo_eta, halo_phi = [(0, 0), (8, 90), (120, 12)][build.n_regions % 3]
    commit_cycle = sc.commit(sc.slot_start(done + 28), [(0, halo_eta | (halo_phi << 8))])
    last = sc.slot_of(sc.commit_done(commit_cycle)) + 12
    for k in range(done + 30, last):
        send_spec(sc, k, event(True), 0x1400 + k)
    sc.read_counters(sc.slot_start(last - 4) + 20)
    sc.finish()


SCENARIOS = {
    "full_occupancy": (full_occupancy, 11, "56 back-to-back events with 64 objects on all five links"),
    "pileup": (pileup, 12, "vertex and pile-up tracks, neutrals near region edges and across the phi wrap"),
    "empty": (empty, 13, "count-0 headers, slots without headers, mixed silent and empty links"),
    "halo_wrap": (halo_wrap, 14, "tracks and clusters straddling region boundaries, the eta edges and the phi wrap"),
    "ties": (ties, 15, "equal dR2 for EM clusters, muons and hadronic clusters, equal pT in truncation and sorting"),
    "em_pileup": (em_pileup, 23, "100 GeV photons and electrons with a 2 GeV track in the EM cone, from pile-up "
                                 "or from the vertex"),
    "link_errors": (link_errors, 16, "short, long, stray, wrong BX and ID, missing frames, window edges, "
                                     "each mid-run with the next event intact"),
    "id_learning": (id_learning, 17, "bad first header, links coming up one by one, ID wrap, glitches and relearn"),
    "timing_errors": (timing_errors, 18, "missing, extra and misplaced bx and orbit markers after lock"),
    "commits": (commits, 19, "200 random commits of bounds, cones, thresholds and tables, some with a bad CRC"),
    "commit_races": (commit_races, 20, "commits close to flips and orbit boundaries, refused accesses while "
                                       "pending, a bad CRC with the pipeline full"),
    "resets": (resets, 21, "core and APB resets alone and in each commit phase, accesses right after release"),
    "short_resets": (short_resets, 30, "core and APB resets of one cycle inside a frame, on its first and last "
                                       "words, in a header window and in a commit, accesses right after"),
    "commit_unlocked": (commit_unlocked, 31, "a COMMIT accepted before the first orbit marker, applied at the first "
                                             "orbit boundary after the lock"),
    "saturation": (saturation, 22, "every object of full events in region 0, lost count and saturated region field"),
    "boundary_scan": (boundary_scan, 24, "isolated particles across phi, wrap and eta boundaries both ways round, "
                                         "each equal to the same particle inside one region"),
    "boundary_cases": (boundary_cases, 25, "split links, evicted muons, truncated and outside halo tracks, z0 cut and "
                                           "sort evictions of boundary pairs"),
    "halo_capacity": (halo_capacity, 26, "full halos next to softer home objects, more home objects than places"),
    "boundary_random": (boundary_random, 27, "random events with most objects within a halo of a boundary, then an "
                                             "eta boundary and other halo widths from commits"),
    "apb_timing": (apb_timing, 29, "transfers at the minimum spacing, reads of every register class changing in "
                                   "their decode or completion cycle, resets in either cycle and just before one"),
    "register_edges": (register_edges, 28, "copies ending at S - 2, S - 1 and S of an orbit boundary, a drain, "
                                           "reads around locks, learns, increments, clears, flips and core resets"),
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", required=True, choices=sorted(SCENARIOS) + ["all"])
    parser.add_argument("--regions", type=int, default=6)
    parser.add_argument("--tracks", type=int, default=24)
    parser.add_argument("--orbit", type=int, default=72)
    parser.add_argument("--out", default="build/model")
    args = parser.parse_args()
    build = m.Build(args.regions, args.tracks, args.orbit)
    names = sorted(SCENARIOS) if args.test == "all" else [args.test]
    for name in names:
        func, seed, comment = SCENARIOS[name]
        begin = time.time()
        sc = Scenario(build, seed * 1000 + args.regions * 40 + args.tracks, "%s: %s" % (name, comment))
        check = func(sc)
        model = sc.run(args.out, name)
        if check is not None:
            check(model)
        require_all_checked(sc)
        frames = sum(1 for e in model.events if e.fate == "F")
        print("%-15s %5d frames %7d cycles %6.1f s" % (name, frames, sc.stim.end, time.time() - begin))


if __name__ == "__main__":
    main()
