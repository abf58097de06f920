"""Self-tests of the calorimeter trigger model."""

import math
import os
import random
import re
import sys
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import calo_algo as a  # noqa: E402
import calo_float  # noqa: E402
import calo_physics  # noqa: E402
from calo_physics import Physics  # noqa: E402

REPO = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))


def crc32_bitwise(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


class Grid:
    """Raw towers of one sector, all zero until put."""

    def __init__(self, n_eta=16, n_core=4):
        self.n_eta = n_eta
        self.n_core = n_core
        width = a.columns(n_core)
        self.ecal = [[0] * width for _ in range(n_eta)]
        self.hcal = [[0] * width for _ in range(n_eta)]

    def put(self, row, column, e=0, h=0):
        self.ecal[row][column] = e
        self.hcal[row][column] = h
        return self

    def run(self, cfg=None, n_jets=12, **fields):
        cfg = cfg or a.CaloConfig(**fields)
        return a.evaluate_event(self.ecal, self.hcal, cfg, self.n_eta, self.n_core, n_jets)


def positions(objects):
    return [(obj.row, obj.column) for obj in objects]


def fields(word):
    return {"pt": word & 0xFFFF, "eta": (word >> 16) & 0x3FF, "phi": (word >> 26) & 0x3FF,
            "z0": (word >> 36) & 0x3FF, "quality": (word >> 46) & 0xF, "top": word >> 50}


# Configuration

class ConfigWords(unittest.TestCase):
    def test_defaults(self):
        words = a.default_words()
        self.assertEqual(len(words), 128)
        self.assertEqual(words[0], 0x0001_0001)
        self.assertEqual(words[1], 0x0006_0004)
        self.assertEqual(words[2], 10)
        self.assertEqual(words[3], 0x0020_0010)
        self.assertEqual(words[4], 60)
        self.assertEqual(words[5], 0x000F_0078)
        self.assertEqual(words[6], 0)
        self.assertEqual(words[7], 0)
        self.assertEqual(words[8:15], [20, 40, 60, 80, 120, 160, 240])
        self.assertEqual(words[15:64], [0] * 49)
        self.assertEqual(words[64:128], [0x0100_0100] * 64)

    def test_word_masks(self):
        expected = {0: 0x03FF_03FF, 1: 0x07FF_03FF, 2: 0x7FF, 3: 0x00FF_00FF, 4: 0xFFFF, 5: 0x1F_FFFF, 6: 0x3F,
                    7: 0, 15: 0}
        expected.update({8 + k: 0x3_FFFF for k in range(7)})
        expected.update({16 + e: 0x3F_FFFF for e in range(32)})
        expected.update({i: 0 for i in range(48, 64)})
        expected.update({i: 0x03FF_03FF for i in range(64, 128)})
        cfg = a.CaloConfig.from_words([0xFFFF_FFFF] * 128)
        self.assertEqual(cfg.to_words(), [expected[i] for i in range(128)])

    def test_fields_from_words(self):
        words = [0] * 128
        words[0] = 0x0155_02AA
        words[1] = 0x0456_0123
        words[5] = 0x0013_4567
        words[6] = 0xFFFF_FFC5
        words[11] = 0x0002_0001
        words[16 + 31] = 0x0020_0001
        words[64 + 4 * 3 + 2] = 0x0155_03FF
        cfg = a.CaloConfig.from_words(words)
        self.assertEqual((cfg.ecal_thr, cfg.hcal_thr), (0x2AA, 0x155))
        self.assertEqual((cfg.em_seed_thr, cfg.had_seed_thr), (0x123, 0x456))
        self.assertEqual((cfg.ht_min, cfg.ht_eta_max), (0x4567, 0x13))
        self.assertEqual(cfg.sector_tower, 5)
        self.assertEqual(cfg.et_edge[3], 0x20001)
        self.assertEqual(cfg.mask[31], 0x200001)
        self.assertEqual((cfg.calib[3][4], cfg.calib[3][5]), (0x3FF, 0x155))
        self.assertEqual(cfg.calib[3][3], 0)

    def test_round_trip(self):
        r = random.Random(5)
        for _ in range(20):
            words = [r.getrandbits(32) for _ in range(128)]
            masked = a.CaloConfig.from_words(words).to_words()
            self.assertEqual(a.CaloConfig.from_words(masked).to_words(), masked)
            self.assertEqual(masked, [w & a.word_mask(i) for i, w in enumerate(words)])

    def test_crc(self):
        r = random.Random(6)
        for words in (a.default_words(), a.software_words(32, 8), [r.getrandbits(32) for _ in range(128)]):
            data = b"".join((w & a.word_mask(i)).to_bytes(4, "little") for i, w in enumerate(words))
            self.assertEqual(len(data), 512)
            self.assertEqual(a.words_crc(words), crc32_bitwise(data))
        words = a.default_words()
        noisy = list(words)
        noisy[7] = 0xDEADBEEF
        noisy[0] |= 0xFC00_FC00
        self.assertEqual(a.words_crc(noisy), a.words_crc(words))

    def test_software_words(self):
        words = a.software_words(32, 8, overrides={"jet_thr": 77, 6: 0x1FF})
        cfg = a.CaloConfig.from_words(words)
        self.assertEqual(cfg.jet_thr, 77)
        self.assertEqual(cfg.sector_tower, 0x3F)
        for b in range(16):
            for k in range(8):
                self.assertTrue(256 <= cfg.calib[b][k] < 1024)
        short = a.CaloConfig.from_words(a.software_words(16, 4))
        self.assertEqual(short.calib[8], [256] * 8)

    def test_trig_tables_match_rtl(self):
        path = os.path.join(REPO, "rtl", "dpf_calo_tables_pkg.sv")
        with open(path, encoding="ascii") as handle:
            text = handle.read()
        for name, table in (("COS", a.COS), ("SIN", a.SIN)):
            body = text[text.index("] %s = " % name):]
            body = body[:body.index("};")]
            entries = {int(t): (-1 if sign else 1) * int(v)
                       for t, sign, v in re.findall(r"(\d+): (-?)12'sd(\d+)", body)}
            self.assertEqual([entries[t] for t in range(64)], list(table))
        self.assertEqual((a.COS[0], a.SIN[0], a.COS[16], a.SIN[63]), (2046, 100, -100, -100))


# Links

class Links(unittest.TestCase):
    def test_word_layout(self):
        grid = Grid().put(2, 9, e=0x155, h=0x2AA).put(3, 17, e=1023, h=1)
        links = a.tower_words(grid.ecal, grid.hcal, 16, 4)
        self.assertEqual([len(words) for words in links], [32] * 4)
        self.assertEqual(links[1][5], 0xAA955)
        self.assertEqual(links[2][7], (1023 << 40) | (1 << 50))
        others = [w for l, words in enumerate(links) for i, w in enumerate(words) if (l, i) not in ((1, 5), (2, 7))]
        self.assertEqual(others, [0] * 126)

    def test_last_link_word_of_a_wide_grid(self):
        grid = Grid(16, 8).put(0, 21, e=7, h=9)
        links = a.tower_words(grid.ecal, grid.hcal, 16, 8)
        self.assertEqual(links[3][1], 7 | (9 << 10))

    def test_inverse(self):
        r = random.Random(2)
        for n_eta, n_core in ((16, 4), (32, 8), (18, 8)):
            grid = Grid(n_eta, n_core)
            for row in range(n_eta):
                for column in range(a.columns(n_core)):
                    grid.put(row, column, r.randrange(1024), r.randrange(1024))
            links = a.tower_words(grid.ecal, grid.hcal, n_eta, n_core)
            self.assertEqual(a.words_to_grid(links, None, n_eta, n_core), (grid.ecal, grid.hcal))

    def test_missing_and_ignored_words(self):
        grid = Grid().put(2, 9, e=5, h=6).put(0, 0, e=1, h=2)
        links = a.tower_words(grid.ecal, grid.hcal, 16, 4)
        ecal, _ = a.words_to_grid(links, [None, 5, None, None], 16, 4)
        self.assertEqual((ecal[2][9], ecal[0][0]), (0, 1))
        ecal, _ = a.words_to_grid(links, [[0] * 32, [1] * 32, [], None], 16, 4)
        self.assertEqual((ecal[2][9], ecal[0][0]), (5, 0))

        long_links = [list(words) + [0x3FF] * 8 for words in links]
        long_links[3][0] = 0xFFF_FFFF_FFFF_FFFF
        self.assertEqual(a.words_to_grid(long_links, None, 16, 4), (grid.ecal, grid.hcal))


# Towers

class Towers(unittest.TestCase):
    def test_thresholds_exactly_met(self):
        grid = Grid().put(3, 8, e=5, h=7).put(3, 9, e=4, h=6)
        towers = grid.run(ecal_thr=5, hcal_thr=7).towers
        self.assertEqual((towers.e[3][8], towers.h[3][8], towers.t[3][8]), (5, 7, 12))
        self.assertEqual((towers.e[3][9], towers.h[3][9]), (0, 0))
        towers = grid.run(ecal_thr=0, hcal_thr=0).towers
        self.assertEqual((towers.e[3][9], towers.h[3][9]), (4, 6))

    def test_mask_and_saturation(self):
        grid = Grid().put(3, 8, e=1023, h=1023).put(5, 0, e=1023, h=1023).put(6, 8, h=1023).put(4, 17, e=3)
        mask = [0] * 32
        mask[3] = 1 << 8
        mask[4] = (1 << 18) | (1 << 21)
        mask[20] = 1
        result = grid.run(mask=mask)
        towers = result.towers
        self.assertEqual((towers.e[3][8], towers.h[3][8], towers.sat_e[3][8], towers.sat_h[3][8]),
                         (0, 0, False, False))
        self.assertEqual(towers.e[4][17], 3)
        self.assertEqual(result.counts["masked"], 1)
        self.assertEqual(result.counts["saturated"], 2)
        self.assertEqual((towers.t[6][8], towers.sat_t[6][8], towers.sat_e[6][8]), (1023, True, False))

    def test_masked_tower_in_a_window(self):
        grid = Grid().put(6, 8, e=40).put(6, 9, e=500)
        self.assertEqual(positions(grid.run().em_clusters), [(6, 9)])
        mask = [0] * 32
        mask[6] = 1 << 9
        result = grid.run(mask=mask)
        self.assertEqual(positions(result.em_clusters), [(6, 8)])
        self.assertEqual(result.em_clusters[0].pt, 80)


# Local maxima

class LocalMaxima(unittest.TestCase):
    def em_seeds(self, *towers, values=None):
        grid = Grid()
        for k, (row, column) in enumerate(towers):
            grid.put(row, column, e=values[k] if values else 20)
        return positions(grid.run().em_clusters)

    def test_ties(self):
        self.assertEqual(self.em_seeds((5, 8), (5, 9)), [(5, 8)])
        self.assertEqual(self.em_seeds((5, 8), (6, 8)), [(5, 8)])
        self.assertEqual(self.em_seeds((5, 9), (6, 8)), [(5, 9)])
        self.assertEqual(self.em_seeds((5, 8), (6, 9)), [(5, 8)])
        self.assertEqual(self.em_seeds((5, 8), (7, 10)), [(5, 8)])
        self.assertEqual(self.em_seeds((7, 8), (5, 8)), [(5, 8)])
        self.assertEqual(self.em_seeds((5, 10), (7, 8)), [(5, 10)])
        self.assertEqual(self.em_seeds((5, 7), (5, 8), (5, 9)), [(5, 7)])

    def test_hadronic_ties(self):
        def seeds(*towers):
            grid = Grid()
            for row, column in towers:
                grid.put(row, column, h=10)
            return positions(grid.run().had_clusters)
        self.assertEqual(seeds((5, 8), (5, 9)), [(5, 8)])
        self.assertEqual(seeds((6, 8), (5, 9)), [(5, 9)])
        self.assertEqual(seeds((7, 10), (5, 8)), [(5, 8)])
        self.assertEqual(seeds((5, 7), (5, 10)), [(5, 7), (5, 10)])

    def test_larger_later_tower_wins(self):
        self.assertEqual(self.em_seeds((5, 8), (5, 9), values=(20, 21)), [(5, 9)])
        self.assertEqual(self.em_seeds((5, 8), (7, 10), values=(20, 21)), [(7, 10)])

    def test_distance_three(self):
        self.assertEqual(self.em_seeds((5, 7), (5, 10)), [(5, 7), (5, 10)])
        self.assertEqual(self.em_seeds((5, 8), (8, 8)), [(5, 8), (8, 8)])

    def test_seed_threshold_exactly_met(self):
        self.assertEqual(positions(Grid().put(5, 8, e=4).run().em_clusters), [(5, 8)])
        self.assertEqual(positions(Grid().put(5, 8, e=3).run().em_clusters), [])
        self.assertEqual(positions(Grid().put(5, 8, h=6).run().had_clusters), [(5, 8)])
        self.assertEqual(positions(Grid().put(5, 8, h=5).run().had_clusters), [])

    def test_seeds_on_core_edges(self):
        self.assertEqual(self.em_seeds((6, 6), (6, 7), values=(30, 20)), [])
        self.assertEqual(self.em_seeds((6, 5), (6, 7), values=(30, 20)), [])
        self.assertEqual(self.em_seeds((6, 4), (6, 7), values=(30, 20)), [(6, 7)])
        self.assertEqual(self.em_seeds((6, 10), (6, 12), values=(20, 30)), [])
        self.assertEqual(self.em_seeds((6, 10), (6, 13), values=(20, 30)), [(6, 10)])
        self.assertEqual(self.em_seeds((6, 10), (6, 11), values=(20, 20)), [(6, 10)])
        self.assertEqual(self.em_seeds((6, 6), (6, 7), values=(20, 20)), [])

    def test_eta_edges_read_zero(self):
        self.assertEqual(self.em_seeds((0, 8), (15, 9)), [(0, 8), (15, 9)])

    def test_jet_ties(self):
        def seeds(*towers, value=50):
            grid = Grid(32, 8)
            for row, column in towers:
                grid.put(row, column, e=value)
            return positions(grid.run(jet_thr=0).found)
        self.assertEqual(seeds((12, 9), (12, 13)), [(12, 9)])
        self.assertEqual(seeds((12, 9), (12, 14)), [(12, 9), (12, 14)])
        self.assertEqual(seeds((12, 9), (16, 9)), [(12, 9)])
        self.assertEqual(seeds((12, 13), (16, 9)), [(12, 13)])
        self.assertEqual(seeds((12, 9), (17, 9)), [(12, 9), (17, 9)])

    def test_halo_decided_jets(self):
        def seeds(*towers):
            grid = Grid(32, 8)
            for row, column, value in towers:
                grid.put(row, column, e=value)
            return positions(grid.run(jet_thr=0).found)
        self.assertEqual(seeds((12, 3, 50), (12, 7, 40)), [])
        self.assertEqual(seeds((12, 2, 50), (12, 7, 40)), [(12, 7)])
        self.assertEqual(seeds((16, 18, 50), (12, 14, 40)), [])
        self.assertEqual(seeds((16, 19, 50), (12, 14, 40)), [(12, 14)])
        self.assertEqual(seeds((12, 3, 40), (12, 7, 40)), [])


# EM and hadronic clusters

class Clusters(unittest.TestCase):
    def test_em_cluster_values(self):
        grid = Grid().put(6, 8, e=40, h=3).put(5, 8, e=10).put(7, 8, e=6).put(6, 9, e=5).put(6, 7, e=5)
        grid.put(4, 8, e=7)
        result = grid.run()
        self.assertEqual(positions(result.em_clusters), [(6, 8)])
        cluster = result.em_clusters[0]
        self.assertEqual(cluster.sums, {"e3": 66, "h3": 3, "t5": 76})
        self.assertEqual(fields(cluster.word), {"pt": 132, "eta": 1024 - 28, "phi": 24, "z0": 0, "quality": 3,
                                                "top": 0})
        self.assertEqual(result.em_words, [cluster.word])

        # Covered towers keep only their HCAL, so (4, 8) beats (5, 8)
        self.assertEqual(positions(result.had_clusters), [(4, 8)])
        self.assertEqual(fields(result.had_clusters[0].word),
                         {"pt": 14, "eta": 1024 - 56, "phi": 24, "z0": 0, "quality": 0, "top": 0})

    def test_hoe_at_its_limit(self):
        grid = Grid().put(6, 8, e=64, h=10).put(7, 9, h=6).put(8, 8, h=5)
        result = grid.run()
        self.assertEqual(result.counts["em_sent"], 1)
        self.assertEqual(result.counts["em_failed"], 0)
        self.assertEqual(result.em_clusters[0].sums["h3"], 16)

        grid.put(5, 7, h=1)
        result = grid.run()
        self.assertEqual((result.counts["em_sent"], result.counts["em_failed"]), (0, 1))
        self.assertEqual(result.em_words, [])

    def test_isolation_at_its_limit(self):
        grid = Grid().put(6, 8, e=64).put(8, 8, e=32)
        self.assertEqual(grid.run().em_clusters[0].quality, 3)
        grid.put(8, 8, e=33)
        self.assertEqual(grid.run().em_clusters[0].quality, 1)
        grid.put(8, 8, e=20).put(4, 9, h=12)
        self.assertEqual(grid.run().em_clusters[0].quality, 3)
        self.assertEqual(grid.run(iso_max=31).em_clusters[0].quality, 1)

    def test_hadron_whose_em_seed_fails(self):
        grid = Grid().put(6, 8, e=64, h=10).put(7, 9, h=6).put(5, 7, h=1)
        result = grid.run()
        self.assertEqual(positions(result.had_clusters), [(6, 8)])
        self.assertEqual(result.had_clusters[0].sums["r3"], 81)
        self.assertEqual(result.had_clusters[0].pt, 162)

        grid = Grid().put(6, 8, e=20, h=30)
        result = grid.run()
        self.assertEqual((result.counts["em_failed"], result.counts["had_sent"]), (1, 1))
        self.assertEqual(result.had_clusters[0].pt, 100)

    def test_covered_hadron(self):
        grid = Grid().put(6, 8, e=40, h=5)
        result = grid.run()
        self.assertEqual((result.counts["em_sent"], result.counts["had_sent"]), (1, 0))
        grid.put(6, 8, e=40, h=8).put(6, 10, e=3, h=2)
        result = grid.run()
        self.assertEqual(positions(result.had_clusters), [(6, 8)])
        self.assertEqual(fields(result.had_clusters[0].word)["pt"], 16)

    def test_position_shifts(self):
        def shifts(*towers, row=6, column=8):
            grid = Grid().put(row, column, e=40)
            for r, c, value in towers:
                grid.put(r, c, e=value)
            cluster = grid.run().em_clusters[0]
            return cluster.eta - a.row_centre(16, row), cluster.phi - a.tower_centre(column - 7)
        self.assertEqual(shifts((6, 9, 5)), (0, 4))
        self.assertEqual(shifts((6, 7, 5)), (0, -4))
        self.assertEqual(shifts((6, 7, 5), (6, 9, 5)), (0, 0))
        self.assertEqual(shifts((7, 8, 5)), (4, 0))
        self.assertEqual(shifts((5, 8, 6), (7, 8, 5)), (-4, 0))
        self.assertEqual(shifts((1, 8, 5), row=0), (4, 0))
        self.assertEqual(shifts((14, 8, 5), row=15), (-4, 0))

    def test_hadronic_shift_uses_residual(self):
        grid = Grid().put(6, 8, h=30).put(6, 9, e=10).put(6, 7, h=8)
        cluster = grid.run().had_clusters[0]
        self.assertEqual(cluster.phi, 24 + 4)
        self.assertEqual(cluster.sums["r3"], 48)

    def test_eta_and_phi_fields(self):
        result = Grid().put(0, 7, e=30).put(0, 6, e=5).run(sector_tower=62)
        cluster = result.em_clusters[0]
        self.assertEqual((cluster.tower, cluster.eta, cluster.phi), (62, -120, 1000 - 4))
        self.assertEqual(fields(cluster.word)["eta"], 1024 - 120)
        result = Grid().put(15, 9, e=30).put(15, 8, e=5).run(sector_tower=62)
        cluster = result.em_clusters[0]
        self.assertEqual((cluster.tower, cluster.eta, cluster.phi), (0, 120, 4))

    def test_two_showers_two_and_three_apart(self):
        result = Grid().put(5, 8, e=40).put(5, 10, e=30).run()
        self.assertEqual(positions(result.em_clusters), [(5, 8)])
        self.assertEqual(result.em_clusters[0].sums, {"e3": 40, "h3": 0, "t5": 70})
        self.assertEqual(result.em_clusters[0].quality, 1)
        self.assertEqual(result.em_clusters[0].phi, 24)

        result = Grid().put(5, 7, e=40).put(5, 10, e=30).run()
        self.assertEqual(positions(result.em_clusters), [(5, 7), (5, 10)])
        self.assertEqual([c.pt for c in result.em_clusters], [80, 60])
        self.assertEqual([c.quality for c in result.em_clusters], [3, 3])

    def test_saturated_clusters(self):
        result = Grid().put(6, 8, e=1023, h=10).run()
        em = result.em_clusters[0]
        self.assertEqual((em.pt, em.quality), (0xFFFF, 7))
        self.assertEqual(positions(result.had_clusters), [(6, 8)])
        self.assertEqual((result.had_clusters[0].pt, result.had_clusters[0].quality), (20, 0))

        result = Grid().put(6, 8, e=1023, h=600).run()
        self.assertEqual(result.counts["em_failed"], 1)
        had = result.had_clusters[0]
        self.assertEqual((had.pt, had.quality), (0xFFFF, 4))

        result = Grid().put(6, 8, e=1000, h=20).put(6, 9, h=1023).run(hoe_max=255)
        self.assertEqual(result.em_clusters[0].quality & 4, 0)
        self.assertEqual(result.had_clusters[0].quality, 4)

    def test_halo_em_cluster_covers(self):
        # The EM cluster at (6, 5) is the next sector's, so it is not sent here, but it takes its ECAL out of the
        # residual: the tower at (6, 6) keeps only its HCAL and no hadronic seed is left at (6, 7)
        result = Grid().put(6, 5, e=40).put(6, 6, e=30).put(6, 7, h=20).run()
        self.assertEqual((result.counts["em_sent"], result.counts["em_failed"], result.counts["had_sent"]), (0, 0, 1))
        self.assertEqual(positions(result.had_clusters), [(6, 7)])
        self.assertEqual(result.had_clusters[0].pt, 2 * 20)

        # A seed in column 3 is too far out to cover, so (6, 4) keeps its ECAL in the residual
        result = Grid().put(6, 3, e=40).put(6, 4, e=30).put(6, 7, h=20).run()
        self.assertEqual(positions(result.had_clusters), [(6, 7)])
        self.assertEqual(result.had_clusters[0].pt, 2 * 20)

        # A halo seed failing H/E covers nothing, and it is not counted here either
        result = Grid().put(6, 5, e=40, h=40).put(6, 6, e=30).put(6, 7, h=100).run()
        self.assertEqual(result.counts["em_failed"], 0)
        self.assertEqual(positions(result.had_clusters), [(6, 7)])
        self.assertEqual(result.had_clusters[0].pt, 2 * (30 + 100))


# Jets

def jet_grid(seed_row=12, seed_column=10, seed_e=60, seed_h=40):
    grid = Grid(32, 8).put(seed_row, seed_column, e=seed_e, h=seed_h)
    grid.put(seed_row + 6, seed_column, e=9).put(seed_row - 6, seed_column, e=4)
    grid.put(seed_row, seed_column + 6, e=7).put(seed_row, seed_column - 6, e=12)
    return grid


class Jets(unittest.TestCase):
    def test_jet_values(self):
        grid = jet_grid().put(12, 11, e=20)
        cfg = a.CaloConfig()
        cfg.calib[3][4] = 300
        result = grid.run(cfg)
        self.assertEqual(positions(result.found), [(12, 10)])
        jet = result.found[0]
        self.assertEqual((jet.raw, jet.pu, jet.sub, jet.eta_bin, jet.et_bin, jet.pt), (120, 20, 100, 3, 4, 234))
        self.assertEqual(fields(jet.word), {"pt": 234, "eta": 1024 - 56, "phi": 56, "z0": 0, "quality": 0, "top": 0})
        self.assertEqual(result.jet_words, [jet.word])
        self.assertEqual(a.sums_fields(result.ht_word), (117, -110, -39, 0))
        self.assertEqual(a.sums_fields(result.et_word), (133, -124, -47, 0))

    def test_calibration_bin_edges_exactly_met(self):
        cfg = a.CaloConfig()
        cfg.calib[3][4] = 300
        cfg.calib[3][3] = 200
        jet = jet_grid(seed_h=40).run(cfg).found[0]
        self.assertEqual((jet.sub, jet.et_bin, jet.pt), (80, 4, 188))
        jet = jet_grid(seed_h=39).run(cfg).found[0]
        self.assertEqual((jet.sub, jet.et_bin, jet.pt), (79, 3, 123))
        cfg.et_edge = [240, 160, 120, 80, 60, 40, 20]
        jet = jet_grid(seed_h=40).run(cfg).found[0]
        self.assertEqual((jet.et_bin, jet.pt), (4, 188))
        cfg.et_edge = [0] * 7
        self.assertEqual(jet_grid(seed_h=40).run(cfg).found[0].et_bin, 7)

    def test_raw_below_pileup(self):
        grid = Grid(32, 8).put(12, 10, e=30)
        for row, column in ((18, 10), (18, 11), (6, 10), (6, 11), (12, 16), (13, 16), (12, 4), (13, 4)):
            grid.put(row, column, e=9)
        result = grid.run()
        jet = result.found[0]
        self.assertEqual((jet.raw, jet.pu, jet.sub, jet.pt), (30, 54, 0, 0))
        self.assertEqual((result.counts["jets_found"], result.counts["jets_below"], result.jets), (1, 1, []))
        mask = [0] * 32
        mask[13] = 1 << 4
        jet = grid.run(mask=mask).found[0]
        self.assertEqual((jet.pu, jet.sub), (45, 0))
        grid.put(12, 10, e=54)
        self.assertEqual(grid.run().found[0].sub, 0)
        grid.put(12, 10, e=55)
        self.assertEqual(grid.run().found[0].sub, 1)

    def test_eta_edges(self):
        grid = Grid(32, 8).put(2, 10, e=50).put(8, 10, e=6).put(2, 16, e=5).put(2, 4, e=8)
        jet = grid.run(jet_thr=0).found[0]
        self.assertEqual((jet.raw, jet.pu, jet.sub, jet.eta_bin, jet.et_bin, jet.pt), (50, 11, 39, 13, 1, 78))
        self.assertEqual((jet.eta, jet.quality), (-216, 1))
        for row, edge in ((6, 1), (7, 0), (24, 0), (25, 1), (31, 1)):
            jet = Grid(32, 8).put(row, 10, e=50).run().found[0]
            self.assertEqual((jet.quality, jet.pt), (edge, 100))

    def test_saturation_only_from_the_window(self):
        jet = Grid(32, 8).put(12, 10, e=1023).run().found[0]
        self.assertEqual((jet.pt, jet.quality), (0xFFFF, 4))
        grid = Grid(32, 8).put(12, 10, e=1000, h=1000).put(18, 10, e=1023).put(6, 10, e=1023)
        result = grid.run()
        jet = [j for j in result.found if j.row == 12][0]
        self.assertEqual((jet.raw, jet.pu, jet.sub, jet.et_bin, jet.pt, jet.quality), (2000, 1023, 977, 7, 1954, 0))
        self.assertEqual(positions(result.found), [(6, 10), (12, 10), (18, 10)])

    def test_jet_threshold_exactly_met(self):
        grid = Grid(32, 8).put(12, 10, e=50)
        self.assertEqual(grid.run(jet_thr=100).counts["jets_sent"], 1)
        result = grid.run(jet_thr=101)
        self.assertEqual((result.counts["jets_sent"], result.counts["jets_below"]), (0, 1))

    def test_sorter_and_truncation(self):
        grid = Grid(32, 8).put(4, 8, e=50).put(12, 8, e=60).put(20, 8, e=50).put(28, 8, e=60)
        result = grid.run(n_jets=3)
        self.assertEqual([j.pt for j in result.found], [100, 120, 100, 120])
        self.assertEqual(positions(result.jets), [(12, 8), (28, 8), (4, 8), (20, 8)])
        self.assertEqual(positions(result.sent_jets), [(12, 8), (28, 8), (4, 8)])
        counts = result.counts
        self.assertEqual((counts["jets_found"], counts["jets_below"], counts["jets_sent"], counts["jets_truncated"]),
                         (4, 0, 3, 1))
        self.assertEqual(result.ht[0], 120)

    def test_ht_selection_limits(self):
        grid = Grid(32, 8).put(4, 8, e=50).put(12, 8, e=60).put(20, 8, e=50).put(28, 8, e=60)
        self.assertEqual([j.eta_bin for j in grid.run().found], [11, 3, 4, 12])
        self.assertEqual(grid.run(n_jets=1, ht_min=100, ht_eta_max=11).ht[0], 160)
        self.assertEqual(grid.run(n_jets=1, ht_min=100, ht_eta_max=12).ht[0], 220)
        self.assertEqual(grid.run(n_jets=1, ht_min=101, ht_eta_max=12).ht[0], 120)
        self.assertEqual(grid.run(ht_min=121).ht, (0, 0, 0, False))


# Sums

def synthetic_jet(pt, tower, eta_bin=0, saturated=False):
    return a.Jet(16, 7, tower, 0, 0, 0, eta_bin, 0, pt, 8, a.tower_centre(tower), 0, saturated)


class Sums(unittest.TestCase):
    def test_mht_rounding(self):
        cfg = a.CaloConfig(ht_min=0)
        self.assertEqual(a.ht_sums([synthetic_jet(121, 1)], cfg), (61, -60, -9, False))
        self.assertEqual(a.ht_sums([synthetic_jet(2048, 7)], cfg)[1], -759)
        self.assertEqual(a.ht_sums([synthetic_jet(2048, 24)], cfg)[1], 758)
        self.assertEqual(a.ht_sums([synthetic_jet(2048, 7), synthetic_jet(2048, 24)], cfg)[:2], (2048, 0))
        self.assertEqual(a.ht_sums([synthetic_jet(3, 0), synthetic_jet(4, 9, 1, True)], cfg)[0], 4)
        self.assertTrue(a.ht_sums([synthetic_jet(3, 0), synthetic_jet(4, 9, 1, True)], cfg)[3])
        self.assertFalse(a.ht_sums([synthetic_jet(3, 0), synthetic_jet(4, 9, 1, True)], a.CaloConfig(
            ht_min=0, ht_eta_max=0))[3])

    def test_ht_saturates(self):
        jets = [synthetic_jet(0xFFFF, t) for t in range(17)]
        self.assertEqual(a.ht_sums(jets, a.CaloConfig(ht_min=0))[0], 524287)
        self.assertEqual((a.sat20(600000), a.sat20(-600000), a.sat20(-524288)), (524287, -524288, -524288))

    def test_sums_word(self):
        word = a.sums_word(61, -60, -9, True)
        self.assertEqual(word & 0x7FFFF, 61)
        self.assertEqual((word >> 19) & 0xFFFFF, 0xFFFC4)
        self.assertEqual((word >> 39) & 0xFFFFF, 0xFFFF7)
        self.assertEqual(word >> 59, 1)

    def test_et_over_core_towers(self):
        result = Grid(16, 4).put(3, 7, e=60, h=40).put(3, 6, e=500).put(9, 11, e=500).run()
        self.assertEqual(a.sums_fields(result.et_word), (100, -100, -5, 0))
        result = Grid(16, 4).put(3, 7, e=60, h=40).put(3, 6, e=1023).run()
        self.assertEqual(a.sums_fields(result.et_word)[3], 0)
        result = Grid(16, 4).put(3, 7, e=60, h=1023).run()
        self.assertEqual(a.sums_fields(result.et_word), (1083, -1082, -53, 1))

    def test_met_rounding(self):
        result = Grid(16, 4).put(3, 7, e=1).run(sector_tower=24)
        self.assertEqual(a.sums_fields(result.et_word)[1:3], (1, -1))
        result = Grid(16, 4).put(3, 7, e=1).run(sector_tower=7)
        self.assertEqual(a.sums_fields(result.et_word)[1:3], (-1, -1))

    def test_float_sums(self):
        grid = jet_grid().put(12, 11, e=20)
        cfg = a.CaloConfig()
        cfg.calib[3][4] = 300
        result = grid.run(cfg)
        sums = calo_float.evaluate_sums(result, cfg)
        angle3 = 2 * math.pi * 3.5 / 64
        angle4 = 2 * math.pi * 4.5 / 64
        self.assertAlmostEqual(sums["ht"], 117.0)
        self.assertAlmostEqual(sums["mht_x"], -117.0 * math.cos(angle3))
        self.assertAlmostEqual(sums["mht_y"], -117.0 * math.sin(angle3))
        self.assertAlmostEqual(sums["et"], 133.0)
        self.assertAlmostEqual(sums["met_x"], -(113 * math.cos(angle3) + 20 * math.cos(angle4)))
        self.assertAlmostEqual(sums["met_y"], -(113 * math.sin(angle3) + 20 * math.sin(angle4)))
        self.assertEqual(calo_float.fixed_sums(result),
                         {"ht": 117, "mht_x": -110, "mht_y": -39, "et": 133, "met_x": -124, "met_y": -47})


# Generator and balance

class Generator(unittest.TestCase):
    def test_em_shower_towers(self):
        physics = Physics(random.Random(1), 16, pileup=0, noise=False)
        centre = physics.event([physics.photon(50.0, a.row_centre(16, 5), a.tower_centre(3))])
        corner = physics.event([physics.photon(50.0, 16 * (5 - 8) + 0.2, 16 * 3 + 0.2)])
        edge = physics.event([physics.photon(50.0, a.row_centre(16, 5), 16 * 3 + 0.5)])
        self.assertEqual([int((event.raw()[0] > 0).sum()) for event in (centre, edge, corner)], [1, 2, 4])
        self.assertAlmostEqual(float(corner.ecal.sum()), float(centre.ecal.sum()), delta=5.0)

    def test_particles_and_reproducibility(self):
        def make(seed):
            physics = Physics(random.Random(seed), 32)
            particles = [physics.jet(80.0, 0.0, 40.0), physics.pion(20.0, -50.0, 300.0),
                         physics.neutral(20.0, 90.0, 700.0), physics.electron(30.0, 30.0, 1010.0)]
            return physics.event(particles)
        first, second, other = make(4), make(4), make(5)
        self.assertTrue((first.raw()[0] == second.raw()[0]).all())
        self.assertFalse((first.raw()[1] == other.raw()[1]).all())
        self.assertEqual([p.kind for p in first.particles], ["jet", "pion", "neutral", "electron"])
        self.assertGreater(int(first.raw()[1][10:22, 0:6].sum()), 10)

    def test_pileup_level(self):
        physics = Physics(random.Random(3), 32)
        event = physics.event()
        mean = float(event.ecal.mean() + event.hcal.mean())
        self.assertTrue(0.3 < mean < 1.5, mean)
        quiet = Physics(random.Random(3), 32, pileup=0, noise=False).event()
        self.assertEqual(int(quiet.raw()[0].sum() + quiet.raw()[1].sum()), 0)

    def test_hot_and_masked_towers(self):
        physics = Physics(random.Random(8), 16, pileup=0, noise=False)
        event = physics.event()
        hot = physics.hot_towers(event, 9, 60, 4)
        mask = calo_physics.mask_words(hot)
        cfg = a.CaloConfig(sector_tower=60)
        result = a.evaluate_event(*event.grid(60, 4), cfg, 16, 4, 12)
        self.assertEqual(result.counts["saturated"], 3)
        cfg.mask = mask
        result = a.evaluate_event(*event.grid(60, 4), cfg, 16, 4, 12)
        self.assertEqual((result.counts["masked"], result.counts["saturated"], result.et[0]), (9, 0, 0))

    def test_dense_events_reach_the_bounds(self):
        physics = Physics(random.Random(9), 32)
        cfg = a.CaloConfig.from_words(a.software_words(32, 8, {"jet_thr": 0}))
        for kind, count, bound in (("em", "em_sent", 33), ("had", "had_sent", 33), ("jet", "jets_found", 14)):
            event = physics.event(physics.dense(kind, 0, 8))
            result = a.evaluate_event(*event.grid(0, 8), cfg, 32, 8, 12)
            self.assertEqual(result.counts[count], bound, kind)
        counts = result.counts
        self.assertEqual((counts["jets_sent"], counts["jets_truncated"]), (12, 2))
        physics = Physics(random.Random(9), 16)
        event = physics.event(physics.dense("em", 8, 4))
        result = a.evaluate_event(*event.grid(8, 4), cfg.copy(sector_tower=8), 16, 4, 12)
        self.assertEqual(result.counts["em_sent"], 12)

    def test_balance(self):
        physics = Physics(random.Random(10), 32)
        cfg = a.CaloConfig.from_words(a.software_words(32, 8))
        for _ in range(10):
            particles = [physics.jet(physics.log_et(20, 300), physics.any_eta(), physics.rng.uniform(0, 1024))
                         for _ in range(6)]
            event = physics.event(particles)
            result = a.evaluate_event(*event.grid(0, 8), cfg, 32, 8, 4)
            counts = result.counts
            self.assertEqual(counts["jets_found"],
                             counts["jets_below"] + counts["jets_sent"] + counts["jets_truncated"])
            self.assertEqual((len(result.em_words), len(result.had_words), len(result.jet_words)),
                             (counts["em_sent"], counts["had_sent"], counts["jets_sent"]))
            self.assertLessEqual(counts["jets_sent"], 4)
            pts = [j.pt for j in result.jets]
            self.assertEqual(pts, sorted(pts, reverse=True))


# Ring self-test

class RingModel:
    """Whole-ring evaluation: seeds on every ring tower, phi neighbours across the wrap, nothing shared with the
    sector model but the configuration object."""

    def __init__(self, ecal, hcal, ring_mask, cfg, n_eta):
        self.n_eta = n_eta
        self.cfg = cfg
        self.e, self.h, self.sat_e, self.sat_h = [], [], [], []
        for row in range(n_eta):
            e_row, h_row, se_row, sh_row = [], [], [], []
            for t in range(64):
                raw_e, raw_h = ecal[row][t], hcal[row][t]
                masked = ring_mask[row][t]
                e_row.append(0 if masked or raw_e < cfg.ecal_thr else raw_e)
                h_row.append(0 if masked or raw_h < cfg.hcal_thr else raw_h)
                se_row.append(not masked and raw_e == 1023)
                sh_row.append(not masked and raw_h == 1023)
            self.e.append(e_row)
            self.h.append(h_row)
            self.sat_e.append(se_row)
            self.sat_h.append(sh_row)
        self.t = [[x + y for x, y in zip(er, hr)] for er, hr in zip(self.e, self.h)]
        self.sat_t = [[x or y for x, y in zip(er, hr)] for er, hr in zip(self.sat_e, self.sat_h)]

    def get(self, plane, row, t):
        return plane[row][t % 64] if 0 <= row < self.n_eta else 0

    def window(self, plane, rows, towers):
        return sum(self.get(plane, row, t) for row in rows for t in towers)

    def seed(self, plane, row, t, radius, threshold):
        value = plane[row][t]
        if value < threshold:
            return False
        for dr in range(-radius, radius + 1):
            for dt in range(-radius, radius + 1):
                if dr == 0 and dt == 0:
                    continue
                other = self.get(plane, row + dr, t + dt)
                before = dr < 0 or (dr == 0 and dt < 0)
                if (before and value <= other) or (not before and value < other):
                    return False
        return True

    def shift(self, plane, row, t, d_row, d_t):
        high, low = self.get(plane, row + d_row, t + d_t), self.get(plane, row - d_row, t - d_t)
        return 4 if high > low else -4 if high < low else 0

    def position(self, plane, row, t):
        return 16 * (row - self.n_eta // 2) + 8 + self.shift(plane, row, t, 1, 0), 16 * t + 8 + self.shift(
            plane, row, t, 0, 1)

    def evaluate(self):
        cfg = self.cfg
        near1 = lambda centre: range(centre - 1, centre + 2)  # noqa: E731
        near2 = lambda centre: range(centre - 2, centre + 3)  # noqa: E731
        self.em = {}
        covered = set()
        for row in range(self.n_eta):
            for t in range(64):
                if not self.seed(self.e, row, t, 2, cfg.em_seed_thr):
                    continue
                e3 = self.window(self.e, near1(row), near1(t))
                h3 = self.window(self.h, near1(row), near1(t))
                t5 = self.window(self.t, near2(row), near2(t))
                if 64 * h3 > cfg.hoe_max * e3:
                    continue
                saturated = any(self.get(self.sat_e, r, u) for r in near1(row) for u in near1(t))
                quality = 1 | (2 if 64 * (t5 - e3) <= cfg.iso_max * e3 else 0) | (4 if saturated else 0)
                self.em[(row, t)] = (0xFFFF if saturated else 2 * e3,) + self.position(self.e, row, t) + (quality,)
                covered.update((r, u % 64) for r in near1(row) for u in near1(t))

        residual = [[self.h[r][t] if (r, t) in covered else self.t[r][t] for t in range(64)]
                    for r in range(self.n_eta)]
        residual_sat = [[self.sat_h[r][t] or ((r, t) not in covered and self.sat_e[r][t]) for t in range(64)]
                        for r in range(self.n_eta)]
        self.had = {}
        for row in range(self.n_eta):
            for t in range(64):
                if not self.seed(residual, row, t, 2, cfg.had_seed_thr):
                    continue
                r3 = self.window(residual, near1(row), near1(t))
                saturated = any(self.get(residual_sat, r, u) for r in near1(row) for u in near1(t))
                self.had[(row, t)] = ((0xFFFF if saturated else 2 * r3,) + self.position(residual, row, t)
                                      + (4 if saturated else 0,))

        self.jets = {}
        self.found = 0
        half = self.n_eta // 2
        for row in range(self.n_eta):
            for t in range(64):
                if not self.seed(self.t, row, t, 4, cfg.jet_seed_thr):
                    continue
                self.found += 1
                inner = range(-4, 5)
                raw = self.window(self.t, [row + d for d in inner], [t + d for d in inner])
                saturated = any(self.get(self.sat_t, row + i, t + k) for i in inner for k in inner)
                strips = [self.window(self.t, [row + d for d in rows], [t + d for d in cols])
                          for rows, cols in ((range(5, 8), inner), (range(-7, -4), inner),
                                             (inner, range(5, 8)), (inner, range(-7, -4)))]
                pu = sum(strips) - max(strips)
                sub = max(0, raw - pu)
                b = row - half if row >= half else half - 1 - row
                k = len([edge for edge in cfg.et_edge if sub >= edge])
                pt = 0xFFFF if saturated else min(0xFFFF, (sub * cfg.calib[b][k] + 64) // 128)
                if pt < cfg.jet_thr:
                    continue
                edge = row <= 6 or row >= self.n_eta - 7
                self.jets[(row, t)] = (pt, 16 * (row - half) + 8, 16 * t + 8, int(edge) | (4 if saturated else 0))

        self.columns = {t: (sum(self.t[r][t] for r in range(self.n_eta)),
                            any(self.sat_t[r][t] for r in range(self.n_eta))) for t in range(64)}
        return self


def ring_event(physics, r, kind):
    n_eta = physics.n_eta
    if kind == "physics":
        particles = [physics.jet(physics.log_et(15, 400), physics.any_eta(), r.uniform(0, 1024))
                     for _ in range(r.randint(2, 8))]
        particles += [physics.electron(physics.log_et(3, 200), physics.any_eta(), r.uniform(0, 1024))
                      for _ in range(r.randint(2, 10))]
        particles += [physics.pion(physics.log_et(2, 100), physics.any_eta(), r.uniform(0, 1024))
                      for _ in range(r.randint(2, 10))]
        event = physics.event(particles)
        ecal, hcal = (plane.tolist() for plane in event.raw())
    else:
        values = (0, 0, 0, 0, 3, 5, 5, 8, 8, 12, 20, 40, 80)
        ecal = [[r.choice(values) for _ in range(64)] for _ in range(n_eta)]
        hcal = [[r.choice(values) for _ in range(64)] for _ in range(n_eta)]
    for _ in range(r.randint(0, 6)):
        (ecal if r.random() < 0.5 else hcal)[r.randrange(n_eta)][r.randrange(64)] = 1023
    ring_mask = [[r.random() < 0.02 for _ in range(64)] for _ in range(n_eta)]
    return ecal, hcal, ring_mask


def sector_results(ecal, hcal, ring_mask, cfg, n_eta, n_core):
    for sector in range(64 // n_core):
        sector_tower = sector * n_core
        towers = [a.ring_tower(sector_tower, j) for j in range(a.columns(n_core))]
        mask = [0] * 32
        for row in range(n_eta):
            mask[row] = sum(1 << j for j, t in enumerate(towers) if ring_mask[row][t])
        sector_cfg = cfg.copy(sector_tower=sector_tower, mask=mask)
        grid_e = [[ecal[row][t] for t in towers] for row in range(n_eta)]
        grid_h = [[hcal[row][t] for t in towers] for row in range(n_eta)]
        yield sector_tower, a.evaluate_event(grid_e, grid_h, sector_cfg, n_eta, n_core, 16)


def keyed(objects):
    return {(obj.row, obj.tower): (obj.pt, obj.eta, obj.phi, obj.quality) for obj in objects}


class RingSelfTest(unittest.TestCase):
    """The sectors of one ring give together the clusters, kept jets and column sums of the whole ring."""

    def run_ring(self, n_eta, n_core, events, seed):
        r = random.Random(seed)
        physics = Physics(random.Random(seed + 1), n_eta)
        compared = {"em": 0, "had": 0, "jets": 0}
        for index in range(events):
            kind = "physics" if index % 2 == 0 else "ties"
            cfg = a.CaloConfig.from_words(a.software_words(n_eta, n_core) if index % 3 else a.default_words())
            ecal, hcal, ring_mask = ring_event(physics, r, kind)
            ring = RingModel(ecal, hcal, ring_mask, cfg, n_eta).evaluate()

            em, jets, columns = {}, {}, {}
            found = 0
            for sector_tower, result in sector_results(ecal, hcal, ring_mask, cfg, n_eta, n_core):
                for store, objects in ((em, result.em_clusters), (jets, result.jets)):
                    part = keyed(objects)
                    self.assertFalse(set(part) & set(store))
                    store.update(part)
                found += result.counts["jets_found"]
                for t, total, saturated in result.column_sums:
                    columns[t] = (total, saturated)

                # Hadronic clusters, including those next to an EM cluster of the neighbouring sector
                core = {(row, a.ring_tower(sector_tower, j)) for row in range(n_eta) for j in a.core_columns(n_core)}
                sector_had = keyed(result.had_clusters)
                ring_had = {key: value for key, value in ring.had.items() if key in core}
                self.assertEqual(sector_had, ring_had)
                compared["had"] += len(ring_had)

            self.assertEqual(em, ring.em)
            self.assertEqual(jets, ring.jets)
            self.assertEqual(found, ring.found)
            self.assertEqual(columns, ring.columns)
            compared["em"] += len(em)
            compared["jets"] += len(jets)
        return compared

    def check(self, n_eta, n_core, seed):
        compared = self.run_ring(n_eta, n_core, 12, seed)
        self.assertGreater(compared["em"], 50, compared)
        self.assertGreater(compared["had"], 50, compared)
        self.assertGreater(compared["jets"], 10, compared)

    def test_core_8_eta_32(self):
        self.check(32, 8, 100)

    def test_core_4_eta_32(self):
        self.check(32, 4, 200)

    def test_core_8_eta_16(self):
        self.check(16, 8, 300)

    def test_core_4_eta_16(self):
        self.check(16, 4, 400)

    def test_ring_model_sees_the_wrap(self):
        ecal = [[0] * 64 for _ in range(16)]
        hcal = [[0] * 64 for _ in range(16)]
        ecal[5][63] = 40
        ecal[5][0] = 40
        ecal[5][1] = 10
        ring = RingModel(ecal, hcal, [[False] * 64 for _ in range(16)], a.CaloConfig(), 16).evaluate()
        self.assertEqual(ring.em, {(5, 63): (160, -40, 1020, 3)})

    def test_sectors_match_across_the_wrap(self):
        ecal = [[0] * 64 for _ in range(16)]
        hcal = [[0] * 64 for _ in range(16)]
        ecal[5][63] = 40
        ecal[5][0] = 40
        ecal[5][1] = 10
        em = {}
        for _, result in sector_results(ecal, hcal, [[False] * 64 for _ in range(16)], a.CaloConfig(), 16, 4):
            em.update(keyed(result.em_clusters))
        self.assertEqual(em, {(5, 63): (160, -40, 1020, 3)})


if __name__ == "__main__":
    unittest.main()
