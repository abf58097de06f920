#!/usr/bin/env python3
"""Hand-computed checks of the reference model."""

import os
import sys
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import dpf_model as m  # noqa: E402

BUILD = m.Build(6, 24, 72)
DEFAULT = m.Config(m.default_words(6))


def region_with(tracks=(), had=(), em=(), mu=()):
    region = m.Region()
    region.tracks = [m.Obj(pt, eta, phi, z0, 5, 0, i) for i, (pt, eta, phi, z0) in enumerate(tracks)]
    region.home = [True] * len(region.tracks)
    region.had = [m.Obj(pt, eta, phi, 0, 0, 2, i) for i, (pt, eta, phi) in enumerate(had)]
    region.em = [m.Obj(pt, eta, phi, 0, 0, 3, i) for i, (pt, eta, phi) in enumerate(em)]
    region.mu = [m.Obj(pt, eta, phi, 0, 0, 4, i) for i, (pt, eta, phi) in enumerate(mu)]
    return region


class FrameParse(unittest.TestCase):
    def test_one_slot(self):
        # lock at 5, first slot at 71 (BX 6)
        stim = m.Stimulus(BUILD)
        stim.reset(0, 1, 1)
        stim.reset(2, 0, 0)
        stim.timing(5)
        obj = m.encode(10, 0, 5)
        # link 0: count 3, eoe on the second object, so short
        stim.word(71, 0, 0, m.header_word(0, 3, 6, 7))
        stim.word(72, 0, 0, obj)
        stim.word(73, 0, 1, obj)
        # link 1: count 0 without eoe, so long
        stim.word(80, 1, 0, m.header_word(1, 0, 6, 7))
        # link 2: a stray, then a good frame of one object
        stim.word(72, 2, 0, obj)
        stim.word(74, 2, 0, m.header_word(2, 1, 6, 7))
        stim.word(75, 2, 1, obj)
        # link 3: wrong BX, its two objects are dropped
        stim.word(71, 3, 0, m.header_word(3, 2, 12, 7))
        stim.word(72, 3, 0, obj)
        stim.word(73, 3, 1, obj)
        # link 4: silent
        stim.end = 200
        model = m.Model(stim)
        model.run()
        event = model.events[0]
        self.assertEqual(event.start, 71)
        self.assertEqual(event.bx, 6)
        self.assertEqual(event.flags(), [(True, False, False), (False, True, False), (False, False, True),
                                         (False, False, True), (False, False, True)])
        self.assertEqual(event.drops, 3)
        self.assertEqual(event.input_count(), 6)
        self.assertEqual(event.last_input, 80)
        self.assertEqual([len(objs) for objs in event.objects], [2, 0, 1, 0, 0])


class Ties(unittest.TestCase):
    def test_em_between_two_tracks(self):
        # both tracks at dR2 9, the lower index wins; excess 2 is below the threshold 16, so an electron
        region = region_with(tracks=[(50, 3, 100, 0), (50, -3, 100, 0)], em=[(52, 0, 100)])
        cands = m.link_region(region, DEFAULT, BUILD)
        self.assertEqual(cands[0].ctype, m.CT_ELECTRON)
        self.assertEqual((cands[0].pt, cands[0].eta, cands[0].nobj), (50, 3, 2))
        self.assertEqual(cands[1].ctype, m.CT_CHARGED)
        self.assertNotIn(24 + 16, cands)

    def test_sector_order(self):
        a = m.Cand(m.CT_CHARGED, 40, 0, 0, 0, 1, 3)
        b = m.Cand(m.CT_PHOTON, 40, 0, 0, 0, 1, 41)
        c = m.Cand(m.CT_CHARGED, 40, 0, 0, 0, 1, 1)
        out, _, _ = m.sort_event([{41: b}, {3: a, 1: c}, {}, {}, {}, {}], BUILD)
        self.assertEqual([(r, cand.slot) for r, cand in out], [(0, 41), (1, 1), (1, 3)])


class Weighting(unittest.TestCase):
    def test_alpha_floor(self):
        neutral = m.Cand(m.CT_PHOTON, 100, 0, 0, 0, 1, 40)
        self.assertEqual(m.alpha(neutral, [], DEFAULT), -8192)
        self.assertEqual(m.weight(-8192, DEFAULT.regions[0], DEFAULT.weight), 0)

    def test_single_term(self):
        # pT 4 at dR2 16: norm gives (512, -7), (512, 9), (512, -5); RECIP[0] = 1016; shift -3
        self.assertEqual(m.pt2_term(4, 16, 16), 65024)
        # leading one 15, k2 = 126, LOG2[126] = 4061, l2 = -35, alpha = floor(-99365 / 16384)
        self.assertEqual(m.log_alpha(65024), -7)
        charged = [m.Cand(m.CT_CHARGED, 4, 4, 0, 0, 1, 0)]
        self.assertEqual(m.alpha(m.Cand(m.CT_PHOTON, 9, 0, 0, 0, 1, 40), charged, DEFAULT), -7)

    def test_tables(self):
        self.assertEqual(m.RECIP[:3], [1016, 1001, 986])
        self.assertEqual(m.LOG2[:3], [23, 69, 114])
        self.assertEqual(m.WEIGHT_DEFAULT[:3], [2, 5, 8])
        self.assertEqual(m.WEIGHT_DEFAULT[-1], 256)


class Crc(unittest.TestCase):
    def test_zero_bank(self):
        self.assertEqual(m.words_crc([0] * 256), 0xEFB5AF2E)

    def test_unused_bits(self):
        # word 1 keeps 14 bits, so 0xFFFFFFFF reads back as 0x3FFF
        words = [0] * 256
        words[1] = 0xFFFFFFFF
        other = [0] * 256
        other[1] = 0x3FFF
        self.assertEqual(m.words_crc(words), m.words_crc(other))


class Linking(unittest.TestCase):
    def test_muon_takes_track(self):
        region = region_with(tracks=[(40, 12, 203, 5)], mu=[(30, 10, 200)])
        cands = m.link_region(region, DEFAULT, BUILD)
        self.assertEqual((cands[0].ctype, cands[0].pt, cands[0].z0, cands[0].nobj), (m.CT_MUON, 40, 5, 2))
        self.assertEqual(len(cands), 1)

    def test_hadronic_absorb_and_excess(self):
        # thresholds: pT 120 has leading one 6, 32 + 16 = 48; pT 200 has leading one 7, 64 + 16 = 80
        region = region_with(tracks=[(100, 0, 50, 0), (100, 0, 300, 0)], had=[(120, 5, 50), (200, 5, 300)])
        cands = m.link_region(region, DEFAULT, BUILD)
        self.assertEqual(cands[0].nobj, 2)
        self.assertNotIn(24, cands)
        self.assertEqual(cands[1].nobj, 1)
        self.assertEqual((cands[25].ctype, cands[25].pt, cands[25].nobj), (m.CT_NEUTRAL, 100, 1))

    def test_vertex(self):
        tracks = [m.Obj(50, 0, 0, 100, 1, 0, 0)]
        # bin 38; windows 36, 37 and 38 tie and the lowest wins: 16 * 36 + 24 - 512
        self.assertEqual(m.vertex(tracks, DEFAULT), 88)
        self.assertEqual(m.vertex([m.Obj(7, 0, 0, 100, 1, 0, 0)], DEFAULT), 0)


def event_objects(*objects):
    """Link object lists from (link, pt, eta, phi, z0) tuples, numbered per link in the order given."""
    links = [[] for _ in range(m.N_LINKS)]
    for link, pt, eta, phi, z0 in objects:
        links[link].append(m.Obj(pt, eta, phi, z0, 5, link, len(links[link])))
    return links


def words_of(link_objects, cfg=DEFAULT):
    output, counts = m.evaluate(link_objects, cfg, BUILD)
    return [(r, c.ctype, c.pt, c.eta, c.phi, c.z0, c.nobj) for r, c in output], counts


# Default regions of six: region 0 has phi 0 to 169 and region 1 phi 170 to 340, eta -256 to 255, halo 40.

class Regions(unittest.TestCase):
    def test_default_halo(self):
        self.assertEqual(m.default_words(6)[0], 40 | (40 << 8))
        self.assertEqual((DEFAULT.halo_eta, DEFAULT.halo_phi), (40, 40))

    def test_every_type_enters_halo(self):
        # a cluster and a muon at phi 165 are home in region 0 and halo in region 1 (165 >= 130)
        objects = m.canonical(event_objects((2, 30, 0, 165, 0), (3, 30, 0, 165, 0), (4, 30, 0, 165, 0)))
        regions, outside, regz = m.regionize(objects, DEFAULT, BUILD)
        self.assertEqual((outside, regz), (0, [0] * 6))
        for kind in ("had", "em", "mu"):
            self.assertEqual(regions[0].home_flags(kind), [True])
            self.assertEqual(regions[1].home_flags(kind), [False])
            self.assertEqual(regions[5].entries(kind), [])

    def test_phi_wrap(self):
        # phi 1020 is home in region 5 and halo in region 0 across the wrap: (1020 - 0 + 40) mod 1024 = 36 <= 249
        objects = m.canonical(event_objects((3, 30, 0, 1020, 0)))
        regions, _, _ = m.regionize(objects, DEFAULT, BUILD)
        self.assertEqual(regions[5].home_flags("em"), [True])
        self.assertEqual(regions[0].home_flags("em"), [False])

    def test_outside_object_enters_halo(self):
        # eta 270 is above every core (255) but inside the extended regions (295); phi 100 is only near region 0
        objects = m.canonical(event_objects((3, 30, 270, 100, 0)))
        regions, outside, regz = m.regionize(objects, DEFAULT, BUILD)
        self.assertEqual((outside, regz), (1, [0] * 6))
        self.assertEqual(regions[0].home_flags("em"), [False])
        self.assertEqual(sum(len(r.em) for r in regions), 1)

    def test_home_ranks_ahead_of_halo(self):
        # 13 EM clusters of pT 100 home in region 0 at phi 150 to 162, one home EM cluster of pT 10 in region 1
        spec = [(3, 100, 0, 150 + i, 0) for i in range(13)] + [(3, 10, 0, 250, 0)]
        regions, _, regz = m.regionize(m.canonical(event_objects(*spec)), DEFAULT, BUILD)
        # region 0 keeps 12 and truncates the last in canonical order, index 12
        self.assertEqual(regz, [1, 0, 0, 0, 0, 0])
        self.assertEqual([o.index for o in regions[0].em], list(range(12)))
        # region 1 keeps its home cluster first, then 11 halo clusters, and counts nothing
        self.assertEqual([(o.pt, o.index) for o in regions[1].em[:2]], [(10, 13), (100, 0)])
        self.assertEqual(regions[1].home_flags("em"), [True] + [False] * 11)


class Boundary(unittest.TestCase):
    def test_absorbed_across_phi(self):
        # track (100, eta 10, phi 165) home in region 0, hadronic cluster (110, eta 12, phi 175) home in region 1.
        # dR2 = 4 + 100 = 104; threshold of 110 is 32 + 16 = 48; excess 10 is absorbed in both regions.
        # The vertex of the one track is bin 32, window 30, z0 = 480 + 24 - 512 = -8, so the track is compatible.
        words, counts = words_of(event_objects((0, 100, 10, 165, 0), (2, 110, 12, 175, 0)))
        # region 0 outputs the charged hadron, the halo cluster is not counted there
        self.assertEqual(words, [(0, m.CT_CHARGED, 100, 10, 165, 0, 1)])
        # region 1 holds a halo charged hadron carrying its home cluster
        self.assertEqual((counts["boundary"], counts["boundary_regions"]), (1, [0, 1, 0, 0, 0, 0]))
        self.assertEqual(counts["pileup"] + counts["regz_trunc"] + counts["outside"], 0)

    def test_absorbed_inside(self):
        words, counts = words_of(event_objects((0, 100, 10, 85, 0), (2, 110, 12, 95, 0)))
        self.assertEqual(words, [(0, m.CT_CHARGED, 100, 10, 85, 0, 2)])
        self.assertEqual(counts["boundary"], 0)

    def test_neutral_excess_across_phi(self):
        # cluster pT 300: threshold 128 + 16 = 144, excess 200 gives a neutral hadron in region 1.
        # alpha from the halo track: norm(100) = (800, -3), norm(640000) = (625, 10), norm(104) = (832, -3),
        # RECIP[40] = 627, term = 391875 << 4 = 6270000, L = 22, k2 = 63, LOG2[63] = 2381,
        # l2 = 26957, alpha = 4671, diff 575, x = 287, idx 17, w = 55, pT = 11000 >> 8 = 42.
        words, counts = words_of(event_objects((0, 100, 10, 165, 0), (2, 300, 12, 175, 0)))
        self.assertEqual(words, [(0, m.CT_CHARGED, 100, 10, 165, 0, 1), (1, m.CT_NEUTRAL, 42, 12, 175, 0, 1)])
        # region 0 drops its halo neutral, which carries no home object
        self.assertEqual(counts["boundary"], 0)

    def test_electron_across_phi(self):
        # EM cluster (60, 0, 165) home in region 0, track (55, 0, 172) home in region 1, dR2 49.
        # threshold of 60 is 8 + 8 = 16, excess 5: an electron at the track, output by region 1.
        words, counts = words_of(event_objects((0, 55, 0, 172, 0), (3, 60, 0, 165, 0)))
        self.assertEqual(words, [(1, m.CT_ELECTRON, 55, 0, 172, 0, 1)])
        self.assertEqual(counts["boundary_regions"], [1, 0, 0, 0, 0, 0])

    def test_muon_across_wrap(self):
        # muon (30, 0, 1020) home in region 5, track (40, 0, 3) home in region 0, dPhi 7, dR2 49
        words, counts = words_of(event_objects((0, 40, 0, 3, 0), (4, 30, 0, 1020, 0)))
        self.assertEqual(words, [(0, m.CT_MUON, 40, 0, 3, 0, 1)])
        self.assertEqual(counts["boundary_regions"], [0, 0, 0, 0, 0, 1])

    def test_tie_prefers_home(self):
        # track A (50, 0, 160) home in region 0, track B (60, 0, 172) home in region 1, EM cluster (52, 0, 166)
        # home in region 0 at dR2 36 from both. Each region sorts its home track first, so region 0 links the
        # cluster to A (excess 2, electron of 2 objects) and region 1 to B (excess -8, electron of 1 object,
        # the cluster being a halo object there). The cluster's energy appears twice, the balance stays exact.
        words, counts = words_of(event_objects((0, 50, 0, 160, 0), (1, 60, 0, 172, 0), (3, 52, 0, 166, 0)))
        self.assertEqual(words, [(1, m.CT_ELECTRON, 60, 0, 172, 0, 1), (0, m.CT_ELECTRON, 50, 0, 160, 0, 2)])
        self.assertEqual(counts["boundary"], 0)

    def test_muon_evicted_next_door(self):
        # four home muons fill region 1 at phi 250 to 280, so the muon (30, 0, 165) of region 0 has no place
        # there. Region 1 outputs the track (40, 0, 172) as a charged hadron and region 0 links the muon to the
        # halo track, a halo candidate carrying one home object.
        spec = [(4, 50, 0, 250 + 10 * i, 0) for i in range(4)] + [(4, 30, 0, 165, 0), (0, 40, 0, 172, 0)]
        words, counts = words_of(event_objects(*spec))
        self.assertEqual(words, [(1, m.CT_MUON, 50, 0, 250 + 10 * i, 0, 1) for i in range(4)] +
                         [(1, m.CT_CHARGED, 40, 0, 172, 0, 1)])
        self.assertEqual(counts["boundary_regions"], [1, 0, 0, 0, 0, 0])

    def test_truncated_home_track_held_next_door(self):
        # 24 tracks of pT 200 fill region 0 at phi 50 to 73, so track (20, 0, 165) is truncated there, and region 1
        # keeps it as a halo track. It forms an electron with the EM cluster (22, 0, 172) of region 1
        # (threshold 4 + 8 = 12, excess 2), a halo candidate carrying the cluster.
        spec = [(0, 200, 0, 50 + i, 0) for i in range(24)] + [(1, 20, 0, 165, 0), (3, 22, 0, 172, 0)]
        words, counts = words_of(event_objects(*spec))
        self.assertEqual(len(words), 24)
        self.assertEqual((counts["regz"], counts["boundary_regions"]), ([1, 0, 0, 0, 0, 0], [0, 1, 0, 0, 0, 0]))

    def test_outside_track_links_home_cluster(self):
        # track (50, 270, 100) is outside the sector and a halo track of region 0, EM cluster (51, 255, 100) is
        # home there. dR2 225 <= 256 and threshold of 51 at eta bin 1 is 8 + 8 + 2 = 18, so an electron at the
        # track: a halo candidate carrying the cluster.
        words, counts = words_of(event_objects((0, 50, 270, 100, 0), (3, 51, 255, 100, 0)))
        self.assertEqual(words, [])
        self.assertEqual((counts["outside"], counts["boundary"]), (1, 1))

    def test_removed_by_z0_cut(self):
        # vertex from three tracks at z0 0 in region 3 (vertex z0 -8); track (100, 10, 165) at z0 300 is removed in
        # region 0 as pile-up, and its halo copy in region 1 with the absorbed cluster is counted as a boundary
        spec = [(0, 50, 0, 600 + 20 * i, 0) for i in range(3)] + [(1, 100, 10, 165, 300), (2, 110, 12, 175, 0)]
        words, counts = words_of(event_objects(*spec))
        self.assertEqual([w[4] for w in words], [600, 620, 640])
        self.assertEqual((counts["vertex"], counts["pileup"], counts["boundary"]), (-8, 1, 1))

    def test_lost_count_and_counter(self):
        counts = {"drops": 1, "outside": 2, "regz_trunc": 3, "pileup": 4, "region_trunc": 5, "sector_trunc": 6,
                  "boundary": 7, "regz": [0] * 6, "region": [0] * 6, "sector": [0] * 6}
        tag = {"event_id": 0, "bx": 0, "epoch": 0, "flags": [(False, False, False)] * 5, "timing_err": False,
               "learned": False}
        words = m.frame([], tag, counts, BUILD)
        self.assertEqual((words[64] >> 52) & 0x3FF, 28)
        self.assertEqual(m.EVENT_COUNTERS[0x07C], "boundary")


class Interrupts(unittest.TestCase):
    def setUp(self):
        # lock at 5, every link silent, so every event has link flags and the first leaves in cycle 395
        self.stim = m.Stimulus(BUILD)
        self.stim.reset(0, 1, 1)
        self.stim.reset(2, 0, 0)
        self.stim.timing(5)
        self.stim.end = 700
        self.last = BUILD.last_cycle(71)

    def run_model(self):
        model = m.Model(self.stim)
        model.run()
        return model

    def commit(self, cycle, good):
        # orbit boundaries at 797, 1589 and 2381
        crc = m.words_crc(m.default_words(6))
        self.stim.write(cycle - 3, m.REG_EXPECTED_CRC, crc if good else crc ^ 1)
        self.stim.write(cycle, m.REG_CTRL, 1)

    def test_link_bit_set_and_cleared(self):
        stim, last = self.stim, self.last
        stim.write(20, m.REG_IRQ_MASK, 0x4)
        in_set_cycle = stim.read(last - 1, m.REG_IRQ_STATUS)
        after = stim.read(last + 2, m.REG_IRQ_STATUS)
        stim.write(last + 20, m.REG_IRQ_STATUS, 0x4, strb=0x2)
        kept = stim.read(last + 23, m.REG_IRQ_STATUS)
        stim.write(last + 26, m.REG_IRQ_STATUS, 0x4, strb=0x1)
        cleared = stim.read(last + 29, m.REG_IRQ_STATUS)
        model = self.run_model()
        self.assertEqual([op.data for op in (in_set_cycle, after, kept, cleared)], [0, 0x4, 0x4, 0])
        self.assertEqual(model.irq_pin()[:3], [(1, last, 0), (last + 1, last + 27, 1), (last + 28, last + 66, 0)])

    def test_masked_bit_keeps_pin_low(self):
        self.stim.write(20, m.REG_IRQ_MASK, 0xB)
        self.assertEqual(self.run_model().irq_pin(), [(1, 700, 0)])

    def test_clear_in_the_set_cycle(self):
        stim, last = self.stim, self.last
        stim.write(20, m.REG_IRQ_MASK, 0x4)
        stim.write(last - 1, m.REG_IRQ_STATUS, 0x4, strb=0x1)
        kept = stim.read(last + 2, m.REG_IRQ_STATUS)
        stim.write(last + 10, m.REG_IRQ_STATUS, 0x4, strb=0x1)
        stim.write(last + 66, m.REG_IRQ_STATUS, 0x4, strb=0x1)
        cleared = stim.read(last + 69, m.REG_IRQ_STATUS)
        model = self.run_model()
        self.assertEqual((kept.data, cleared.data), (0x4, 0))
        self.assertEqual(model.irq_pin()[:5], [(1, last, 0), (last + 1, last + 11, 1), (last + 12, last + 66, 0),
                                               (last + 67, last + 67, 1), (last + 68, last + 132, 0)])

    def test_core_reset_clears(self):
        stim, last = self.stim, self.last
        stim.reset(last + 30, 1, 0)
        stim.reset(last + 35, 0, 0)
        set_read = stim.read(last + 20, m.REG_IRQ_STATUS)
        in_reset = stim.read(last + 30, m.REG_IRQ_STATUS)
        after = stim.read(last + 50, m.REG_IRQ_STATUS)
        self.run_model()
        self.assertEqual((set_read.data, in_reset.data, after.data), (0x4, 0, 0))

    def test_core_reset_after_a_set(self):
        # the bit set by the event's last word is seen for one cycle, in the first reset cycle
        stim, last = self.stim, self.last
        stim.write(20, m.REG_IRQ_MASK, 0x4)
        stim.reset(last + 1, 1, 0)
        stim.reset(last + 3, 0, 0)
        self.assertEqual(self.run_model().irq_pin(), [(1, last, 0), (last + 1, last + 1, 1), (last + 2, 700, 0)])

    def test_core_reset_in_the_set_cycle(self):
        stim, last = self.stim, self.last
        stim.write(20, m.REG_IRQ_MASK, 0x4)
        stim.reset(last, 1, 0)
        stim.reset(last + 3, 0, 0)
        self.assertEqual(self.run_model().irq_pin(), [(1, 700, 0)])

    def test_apb_reset_keeps_status(self):
        stim, last = self.stim, self.last
        stim.write(20, m.REG_IRQ_MASK, 0x4)
        stim.reset(last + 30, 0, 1)
        stim.reset(last + 35, 0, 0)
        after = stim.read(last + 50, m.REG_IRQ_STATUS)
        mask = stim.read(last + 53, m.REG_IRQ_MASK)
        model = self.run_model()
        self.assertEqual((after.data, mask.data), (0x4, 0))
        self.assertEqual(model.irq_pin()[-1], (last + 31, 700, 0))

    def test_commit_bits_at_the_boundary(self):
        stim = self.stim
        stim.end = 2500
        stim.write(20, m.REG_IRQ_MASK, 0x3)
        self.commit(800, True)
        stim.write(1587, m.REG_IRQ_STATUS, 0x1, strb=0x1)
        applied = stim.read(1590, m.REG_IRQ_STATUS)
        stim.write(1600, m.REG_IRQ_STATUS, 0x1, strb=0x1)
        self.commit(1700, False)
        stim.write(2380, m.REG_IRQ_STATUS, 0x2, strb=0x1)
        rejected = stim.read(2383, m.REG_IRQ_STATUS)
        model = self.run_model()
        self.assertEqual((applied.data & 0x3, rejected.data & 0x3), (0x1, 0))
        self.assertEqual(model.irq_pin(), [(1, 1588, 0), (1589, 1601, 1), (1602, 2380, 0), (2381, 2381, 1),
                                           (2382, 2500, 0)])

    def test_commit_phases(self):
        # COMMIT access 1201, drain ends 1202, copy 1203 to 1458, decision 1588 before the boundary at 1589.
        # Reads are keyed by their setup cycle, one before the access.
        stim = self.stim
        stim.end = 1700
        self.commit(1200, True)
        reads = {setup: stim.read(setup, addr) for setup, addr in (
            (1203, m.REG_STATUS), (1454, m.REG_STATUS), (1457, m.REG_LAST_CRC),
            (1460, m.REG_LAST_CRC), (1463, m.REG_STATUS), (1584, m.REG_IRQ_STATUS), (1587, m.REG_STATUS),
            (1590, m.REG_STATUS), (1593, m.REG_IRQ_STATUS), (1596, m.REG_CNT_APPLIED), (1599, m.LIVE_BASE))}
        model = self.run_model()
        crc = m.words_crc(m.default_words(6))
        self.assertEqual(model.decisions, [(1588, True)])
        self.assertEqual([reads[c].data for c in (1203, 1454, 1463, 1587, 1590)], [0x15, 0x15, 0x1D, 0x1D, 0x121])
        self.assertEqual([reads[c].data for c in (1457, 1460)], [0, crc])
        self.assertEqual([reads[c].data & 0x3 for c in (1584, 1593)], [0, 1])
        self.assertEqual(reads[1596].data, 1)
        self.assertEqual(reads[1599].data, m.default_words(6)[0])

    def test_apb_reset_at_the_end_of_the_copy(self):
        # an abort in the last copy cycle leaves LAST_CRC alone, one in the first orbit wait cycle does not
        crc = m.words_crc(m.default_words(6))
        for reset, expected in ((1458, 0), (1459, crc)):
            self.setUp()
            stim = self.stim
            stim.end = 1700
            self.commit(1200, True)
            stim.reset(reset, 0, 1)
            stim.reset(reset + 1, 0, 0)
            last_crc = stim.read(1500, m.REG_LAST_CRC)
            status = stim.read(1600, m.REG_STATUS)
            model = self.run_model()
            self.assertEqual(model.decisions, [])
            self.assertEqual((last_crc.data, status.data), (expected, 0x01))


class Identity(unittest.TestCase):
    def setUp(self):
        self.links = event_objects((0, 100, 10, 165, 0), (2, 110, 12, 175, 0))
        self.objects = m.canonical(self.links)
        self.regions, outside, regz = m.regionize(self.objects, DEFAULT, BUILD)
        self.cands = [m.link_region(region, DEFAULT, BUILD) for region in self.regions]
        for r, cands in enumerate(self.cands):
            m.puppi_region(cands, -8, DEFAULT, r, BUILD)
        self.output, region_trunc, sector_trunc = m.sort_event(self.cands, BUILD)
        self.counts = {"outside": outside, "regz": regz, "region": region_trunc, "sector": sector_trunc,
                       "pileup": 0, "boundary_regions": m.boundary_counts(self.cands)}

    def check(self):
        m.check_identity(self.objects, DEFAULT, BUILD, self.regions, self.cands, self.output, self.counts)

    def test_consistent(self):
        self.check()

    def test_home_cluster_credited_twice(self):
        # region 0 claiming the absorbed cluster as its own object
        cand = self.cands[0][0]
        cand.members = (cand.members[0], (2, 0, True))
        cand.nobj = 2
        with self.assertRaises(m.BalanceError):
            self.check()

    def test_count_off_by_one(self):
        self.counts["boundary_regions"] = [0] * 6
        with self.assertRaises(m.BalanceError):
            self.check()

    def test_object_dropped_from_candidates(self):
        del self.cands[1][0]
        with self.assertRaises(m.BalanceError):
            self.check()


if __name__ == "__main__":
    unittest.main()
