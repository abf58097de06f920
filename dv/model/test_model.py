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


if __name__ == "__main__":
    unittest.main()
