"""Self-tests of the track finder model."""

import math
import os
import random
import sys
import unittest
import zlib
from decimal import Decimal, getcontext
from fractions import Fraction

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import tf_float  # noqa: E402
import tf_model as m  # noqa: E402
from tf_stim import Physics, Scenario, kept_stubs  # noqa: E402

DEFAULT = m.decode(m.default_words(16))


def crc32_bitwise(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def half_up(value):
    # value is a Fraction or Decimal
    return math.floor(value + Fraction(1, 2)) if isinstance(value, Fraction) else int((value + Decimal("0.5")) // 1)


def with_words(changes, n_qpt=16):
    words = m.default_words(n_qpt)
    for index, value in changes.items():
        words[index] = value
    return words


def single_column_windows(words, columns):
    """Layer l with bend b takes only column columns[b + 8] (None: no column)."""
    for l in range(m.N_LAYERS):
        for bend in range(-8, 8):
            column = columns[bend + 8]
            first, last = (31, 0) if column is None else (column, column)
            m.set_window(words, l, bend, first, last)
    return words


class Crc(unittest.TestCase):
    def test_default_words_against_zlib_and_bitwise(self):
        for n_qpt in (8, 16, 32):
            words = m.default_words(n_qpt)
            data = b"".join(w.to_bytes(4, "little") for w in words)
            self.assertEqual(len(data), 2048)
            self.assertEqual(m.words_crc(words), zlib.crc32(data))
            self.assertEqual(m.words_crc(words), crc32_bitwise(data))

    def test_unused_bits_do_not_count(self):
        words = m.default_words(16)
        dirty = list(words)
        dirty[m.W_R_T] |= 0xFFFFF000
        dirty[9] = 0x12345678
        dirty[400] = 1
        self.assertEqual(m.words_crc(dirty), m.words_crc(words))
        dirty[m.W_R_T] ^= 1
        self.assertNotEqual(m.words_crc(dirty), m.words_crc(words))


class Tables(unittest.TestCase):
    def test_recip(self):
        self.assertEqual(len(m.RECIP), 256)
        for i, value in enumerate(m.RECIP):
            self.assertEqual(value, half_up(Fraction(2**26) / (256 + i + Fraction(1, 2))), i)

    def test_asinh(self):
        getcontext().prec = 40
        pi = Decimal("3.141592653589793238462643383279502884197")

        def reference(numerator):
            v = Decimal(numerator) / Decimal(4096)
            return half_up((v + (v * v + 1).sqrt()).ln() * 512 / pi)

        self.assertEqual(len(m.ASINH_LO), 1024)
        self.assertEqual(len(m.ASINH_HI), 768)
        for k, value in enumerate(m.ASINH_LO):
            self.assertEqual(value, reference(8 * k + 4), k)
        for k, value in enumerate(m.ASINH_HI):
            self.assertEqual(value, reference(8192 + 32 * k + 16), k)

    def test_pt_field_close_to_reciprocal(self):
        for n in list(range(1, 5000, 7)) + [65535, 65536, 70000]:
            exact = min(65535, 2**18 / min(n, 65536))
            self.assertLessEqual(abs(m.pt_field(n) - exact), 1.0 + 0.0025 * exact, n)
        self.assertEqual(m.pt_field(0), 65535)
        self.assertEqual(m.pt_field(-1), 65535)
        self.assertEqual(m.pt_field(4), 65408)
        self.assertEqual(m.pt_field(-8), m.pt_field(8))

    def test_eta_field(self):
        for t in range(-32768, 32768, 37):
            exact = math.asinh(min(abs(t), 32767) / 4096.0) * 512 / math.pi
            self.assertLessEqual(abs(abs(m.eta_field(t)) - exact), 1.0, t)
            self.assertEqual(m.eta_field(t), -m.eta_field(-t) if t != -32768 else m.eta_field(t))


class Patterns(unittest.TestCase):
    def test_order(self):
        self.assertEqual(len(m.PATTERNS), 22)
        self.assertEqual(m.PATTERNS[0], 15)
        self.assertEqual(m.PATTERNS[21], 63)
        self.assertEqual(list(m.PATTERNS), sorted(m.PATTERNS))
        self.assertEqual(m.pattern_index(0b011110), m.PATTERNS.index(0b011110))
        self.assertEqual(m.pattern_index(0b101111), 10)
        self.assertIsNone(m.pattern_index(0b000111))
        for mask in range(64):
            self.assertEqual(m.pattern_index(mask) is not None, bin(mask).count("1") >= 4)


class Weights(unittest.TestCase):
    def test_against_lstsq(self):
        kr, r_t = 6088, 1160
        for p, mask in enumerate(m.PATTERNS):
            layers = [l for l in range(6) if mask >> l & 1]
            bend = np.array([max(-32768, min(32767, (kr * (2 * m.RADII_MM[l] - r_t)) >> 10)) / 4096.0
                             for l in layers])
            phi_rows = np.linalg.pinv(np.column_stack([np.ones(len(layers)), -bend]))
            z_rows = np.linalg.pinv(np.column_stack([np.ones(len(layers)), [float(m.RADII_MM[l]) for l in layers]]))
            row = m.WEIGHT_DEFAULT[p]
            for k, l in enumerate(layers):
                for index, exact in ((l, phi_rows[1][k] * 2**14), (6 + l, phi_rows[0][k] * 2**14),
                                     (12 + l, z_rows[0][k] * 2**14), (18 + l, z_rows[1][k] * 2**20)):
                    self.assertLessEqual(abs(row[index] - exact), 0.5 + 1e-6, (p, index))
            for l in range(6):
                if l not in layers:
                    self.assertEqual([row[l], row[6 + l], row[12 + l], row[18 + l]], [0, 0, 0, 0])

    def test_words_decode_back(self):
        cfg = m.decode(m.default_words(16))
        self.assertEqual([list(r) for r in cfg.weight], m.WEIGHT_DEFAULT)
        self.assertEqual(cfg.x_step, 2731)
        self.assertEqual(m.default_x_step(8), 5461)
        self.assertEqual((cfg.kr, cfg.r_t, cfg.min_layers, cfg.dup_enable, cfg.chi2_cut, cfg.z0_max),
                         (6088, 1160, 5, True, 128, 3200))
        self.assertEqual(cfg.e_shift, (11,) * 6)
        self.assertEqual(cfg.f_shift, (8, 8, 8, 16, 16, 16))
        self.assertEqual(cfg.window[3][0], (0, 15))


class Fill(unittest.TestCase):
    def fills(self, cfg, layer, r, phi, bend=0, n_qpt=16, n_phi=32):
        return m.stub_rows(cfg, n_qpt, n_phi, layer, m.Stub(0, r, phi, 0, bend))

    def test_row_edges_at_reference_radius(self):
        # r = r_T gives g = u = 0, so every column sees row (phi + 8192) // 512
        self.assertEqual(self.fills(DEFAULT, 0, 1160, -8192 + 512 * 5), {c: [5] for c in range(16)})
        self.assertEqual(self.fills(DEFAULT, 0, 1160, -8192 + 512 * 5 - 1), {c: [4] for c in range(16)})
        self.assertEqual(self.fills(DEFAULT, 0, 1160, -8192), {c: [0] for c in range(16)})
        self.assertEqual(self.fills(DEFAULT, 0, 1160, 8191), {c: [31] for c in range(16)})

    def test_sloped_line(self):
        # r = 2160: g = 6088 * 1000 >> 10 = 5945, u = 5945 * 2731 >> 12 = 3963, rows q_e >> 13
        # phi 0: q_8 = 131072 (row 16), q_9 = 135035 (16), q_10 = 138998 (16), q_11 = 142961 (17)
        fills = self.fills(DEFAULT, 5, 2160, 0)
        self.assertEqual(m.bend_terms(DEFAULT, 2160), (5945, 3963))
        self.assertEqual(fills[8], [16])
        self.assertEqual(fills[9], [16])
        self.assertEqual(fills[10], [16, 17])
        # q_0 = 131072 - 8 * 3963 = 99368 (row 12), q_1 = 103331 (12), q_15 = 158813 (19), q_16 = 162776 (19)
        self.assertEqual(fills[0], [12])
        self.assertEqual(fills[15], [19])

    def test_column_edge_fills_both_columns(self):
        # windows of columns 7 and 8 only
        words = m.default_words(16)
        for bend in range(-8, 8):
            m.set_window(words, 2, bend, 7, 8)
        cfg = m.decode(words)
        self.assertEqual(self.fills(cfg, 2, 1160, 0), {7: [16], 8: [16]})
        # r = 2160, phi 512: q_7 = 135301 (row 16), q_8 = 139264 exactly on the edge of row 17, q_9 = 143227 (17)
        fills = self.fills(cfg, 2, 2160, 512)
        self.assertEqual(fills[7], [16, 17])
        self.assertEqual(fills[8], [17])

    def test_rows_outside_are_dropped(self):
        # phi 8191: q_0 = 230424 (row 28), q_8 = 262128 (31), q_9 = 266091 (32, outside)
        fills = self.fills(DEFAULT, 5, 2160, 8191)
        self.assertEqual(fills[0], [28])
        self.assertEqual(fills[8], [31])
        self.assertEqual(sorted(fills), list(range(9)))
        # phi -8192: q_7 = -3963 (row -1), q_8 = 0 (row 0)
        fills = self.fills(DEFAULT, 5, 2160, -8192)
        self.assertEqual(fills[7], [0])
        self.assertEqual(sorted(fills), list(range(7, 16)))

    def test_window_selects_columns(self):
        words = m.default_words(16)
        m.set_window(words, 1, -3, 3, 5)
        cfg = m.decode(words)
        self.assertEqual(sorted(self.fills(cfg, 1, 1160, 0, bend=-3)), [3, 4, 5])
        self.assertEqual(sorted(self.fills(cfg, 1, 1160, 0, bend=-2)), list(range(16)))
        m.set_window(words, 1, -3, 31, 0)
        self.assertEqual(self.fills(m.decode(words), 1, 1160, 0, bend=-3), {})

    def test_cell_ids_and_overflow(self):
        # four stubs on layer 0 in one cell: IDs 0 and 1 kept, h = 3, two overflows per cell
        stubs = [[(i, 1160, 100, 0, 0) for i in range(4)]] + [[(0, 1160, 100, 0, 0)] for _ in range(5)]
        result = m.hough(DEFAULT, 16, 32, stubs)
        self.assertEqual(result.cells[4][16][0], (3, 0, 1))
        self.assertEqual(result.cells[4][16][1], (1, 0, 0))
        self.assertEqual(result.overflow, 2 * 16)


class Readout(unittest.TestCase):
    def test_order_and_truncation(self):
        columns = [None] * 16
        for bend, column in enumerate(range(16)):
            columns[bend] = column
        cfg = m.decode(single_column_windows(m.default_words(16), columns))
        cells = [(3, 7), (7, 2), (7, 30), (8, 5), (8, 1), (15, 0), (0, 31), (12, 12)]
        stubs = [[] for _ in range(6)]
        for column, row in cells:
            for l in range(6):
                stubs[l].append((len(stubs[l]), 1160, row * 512 - 8192 + 100, 0, column - 8))
        result = m.hough(cfg, 16, 32, stubs)
        lane0 = [(c.column, c.row) for c in result.lanes[0].candidates]
        lane1 = [(c.column, c.row) for c in result.lanes[1].candidates]
        self.assertEqual(lane0, [(7, 2), (7, 30), (3, 7), (0, 31)])
        self.assertEqual(lane1, [(8, 1), (8, 5), (12, 12), (15, 0)])
        self.assertEqual(result.lanes[1].candidates[0].hits, (1,) * 6)

    def test_min_layers(self):
        stubs = [[(0, 1160, 0, 0, 0)] for _ in range(4)] + [[], []]
        self.assertEqual(m.hough(DEFAULT, 16, 32, stubs).lanes[0].count, 0)
        for value, count in ((0, 8), (4, 8), (5, 0), (7, 0)):
            cfg = m.decode(with_words({m.W_CONTROL: value}))
            self.assertEqual(m.hough(cfg, 16, 32, stubs).lanes[0].count, count, value)

    def test_truncation_at_64(self):
        # a flat line in every column and 9 rows: 72 candidates per lane
        stubs = [[(i, 1160, -8192 + 512 * (2 * i) + 7, 0, 0) for i in range(9)] for _ in range(6)]
        result = m.evaluate(DEFAULT, 16, 32, stubs)
        for lane in range(2):
            self.assertEqual(result.hough.lanes[lane].count, 72)
            self.assertEqual(result.counts["truncated"][lane], 8)
            self.assertEqual(len(result.fits[lane]), 64)


class PerfectTrack(unittest.TestCase):
    def test_track_through_cell_centre(self):
        n_qpt, n_phi = 16, 32
        cfg = DEFAULT
        column, row = 9, 20
        x_units = ((2 * column - n_qpt + 1) * cfg.x_step) / 2.0
        x = x_units / m.X_UNITS
        phi_t = m.cell_centre(n_phi, row) * 2 * math.pi / m.PHI_COUNTS
        physics = Physics(random.Random(3), phi_sigma=0.0, z_sigma=0.0, bend_sigma=0.0)
        track = physics.track(pt=1.0 / x, charge=1, phi_t=phi_t, z0=12.0, eta=0.3)
        stubs = []
        for l in range(6):
            r, phi, _, bend = physics.stub(track, l)
            stubs.append([(0, r, phi, m.round_half_up(track.z_at(m.RADII_MM[l])), bend)])
        result = m.hough(cfg, n_qpt, n_phi, stubs)
        cand = [c for lane in result.lanes for c in lane.candidates if (c.column, c.row) == (column, row)][0]
        fit = m.fit(cfg, n_qpt, n_phi, cand, stubs)
        self.assertEqual(fit.pattern, 63)
        self.assertLessEqual(abs(fit.dx), 20)
        self.assertLessEqual(abs(fit.dphi), 16)
        self.assertTrue(all(abs(e) <= 16 for e in fit.e), fit.e)
        self.assertTrue(all(abs(f) <= 8 for f in fit.f), fit.f)
        self.assertEqual(fit.outcome, "kept")
        pt, eta, phi, z0, quality, charge, mask = m.track_fields(fit.word)
        self.assertAlmostEqual(pt, 4.0 / x, delta=max(1.0, 0.01 * 4.0 / x))
        self.assertLessEqual(abs(eta - 0.3 * 512 / math.pi), 1)
        self.assertLessEqual(abs(phi - track.phi0 * 512 / math.pi), 1)
        self.assertEqual(z0, 24)
        self.assertEqual((quality, charge, mask), (15, 0, 63))

    def test_float_agrees(self):
        physics = Physics(random.Random(9))
        cfg = m.decode(m.software_words(16))
        checked = 0
        for _ in range(20):
            stubs = kept_stubs(physics.event([physics.track()]))
            result = m.evaluate(cfg, 16, 32, stubs)
            for lane in range(2):
                for cand, fit in zip(result.hough.lanes[lane].candidates, result.fits[lane]):
                    fields = tf_float.fields(cfg, *tf_float.fit_float(cfg, 16, 32, cand, fit.selected, stubs))
                    fixed = m.track_fields(fit.word)[:4]
                    self.assertLessEqual(abs(fixed[1] - fields[1]), 1)
                    self.assertLessEqual(abs(fixed[3] - fields[3]), 1)
                    checked += 1
        self.assertGreater(checked, 20)


class Balance(unittest.TestCase):
    def test_random_events(self):
        physics = Physics(random.Random(11))
        for n_qpt, n_phi in ((16, 32), (8, 64), (32, 16)):
            for index in range(6):
                words = m.software_words(n_qpt) if index % 2 else m.default_words(n_qpt)
                if index == 4:
                    words[m.W_CONTROL] = 4
                cfg = m.decode(words)
                tracks = physics.jet(12) if index % 3 == 0 else physics.pileup(30) + [physics.track()]
                stubs = kept_stubs(physics.event(tracks, noise=10))
                result = m.evaluate(cfg, n_qpt, n_phi, stubs)
                counts = result.counts
                for lane in range(2):
                    self.assertEqual(counts["candidates"][lane], counts["truncated"][lane] + counts["rejected"][lane]
                                     + counts["duplicates"][lane] + counts["tracks"][lane])
                    self.assertLessEqual(counts["tracks"][lane], 64)


def scenario(seed=1, build=None):
    sc = Scenario(build or m.Build(), seed, "self-test")
    sc.start()
    return sc


def run_model(sc):
    model = m.Model(sc.stim)
    model.run()
    return model


class Timeline(unittest.TestCase):
    def test_schedule_and_status(self):
        sc = scenario()
        physics = sc.physics
        for k in range(4):
            sc.send_event(k, physics.event([physics.track()], noise=2), 0x40 + k)
        sc.finish()
        model = run_model(sc)
        events = model.output_events()
        self.assertEqual(events[0].start, 20 + 66)
        lines = model.expected_lines()
        headers = [l for l in lines if l.startswith("H ")]
        self.assertEqual(headers[0].split()[1], str(86 + 199))
        self.assertEqual(int(headers[0].split()[3], 16) >> 60, 1)
        self.assertEqual([e.event_id for e in events[:4]], [0x40, 0x41, 0x42, 0x43])
        self.assertEqual([e.learned for e in events[:4]], [False, False, True, True])
        self.assertEqual(lines[-1], "E %d" % len(events))

    def test_id_learning_four_of_six(self):
        sc = scenario()
        for k in range(12):
            good = 0x100 + k if k < 6 else 0x500 + k
            ids = [good] * 4 + [0x777, 0x777] if k != 1 else [good] * 3 + [0x777] * 3
            for link in range(6):
                sc.send(k, link, [], ids[link])
        sc.finish()
        model = run_model(sc)
        learned = [e.learned for e in model.events[:12]]
        self.assertEqual(learned[:5], [False, False, False, False, True])
        # slot 1 has no majority, so slots 2 and 3 learn the ID
        self.assertEqual(model.events[1].majority, None)
        self.assertEqual(model.events[1].event_id, 0)
        self.assertEqual(model.events[5].event_id, 0x105)
        # slots 6 to 9 carry other consecutive IDs, so slot 10 expects 0x50A
        self.assertEqual(model.events[9].event_id, 0x109)
        self.assertEqual(model.events[10].event_id, 0x50A)
        self.assertEqual(model.events[6].flags()[0], (False, False, True))
        self.assertEqual(model.events[10].flags()[0], (False, False, False))

    def test_links_and_drops(self):
        sc = scenario(build=m.Build(n_stubs=16))
        words = [m.stub_word(460, 10 * i, 0, 0) for i in range(20)]
        for link in range(6):
            sc.send(0, link, words if link == 0 else [], 0x10)
        sc.put(sc.slot_start(1) + 2, 3, 0, m.stub_word(460, 0, 0, 0))
        for link in range(6):
            sc.send(1, link, [], 0x11, offset=4, bx=0 if link == 5 else None)
        sc.finish()
        model = run_model(sc)
        first, second = model.events[:2]
        self.assertEqual(first.dropped, 4)
        self.assertEqual(len(first.stubs[0]), 16)
        self.assertEqual(second.dropped, 1)
        self.assertEqual(second.flags()[3], (False, False, True))
        self.assertEqual(second.flags()[5], (False, False, True))
        self.assertEqual(second.flags()[0], (False, False, False))

    def test_commit_and_registers(self):
        sc = scenario()
        sc.read_ids(12)
        sc.write(40, m.REG_IRQ_MASK, 0x3)
        at = sc.commit(100, [(m.W_CHI2_CUT, 200)])
        boundary = sc.apply_boundary(at)
        bad = sc.commit(sc.commit_done(at), [(m.W_CHI2_CUT, 300)], good=False)
        status = sc.read(sc.commit_done(bad), m.REG_STATUS)
        live = sc.read(status.cycle + 2, m.LIVE_BASE + 4 * m.W_CHI2_CUT)
        wrong = sc.write(status.cycle + 4, m.REG_ID, 1)
        odd = sc.read(status.cycle + 6, 0x1802)
        for k in range(sc.slot_of(live.cycle) + 2):
            for link in range(6):
                sc.send(k, link, [], k)
        sc.finish()
        model = run_model(sc)
        self.assertEqual(sc.stim.apb[0].data, m.BLOCK_ID)
        epochs = {e.start: e.epoch for e in model.events}
        self.assertEqual(epochs[boundary - 66], 0)
        self.assertEqual(epochs[boundary], 1)
        self.assertEqual(max(epochs.values()), 1)
        self.assertEqual(status.data & 0xFF40, 0x0140)
        self.assertEqual(live.data, 200)
        self.assertEqual((wrong.err, odd.err, odd.data), (1, 1, 0))
        pin = model.irq_pin()
        rises = [first for first, _, level in pin if level == 1]
        self.assertEqual(rises[0], boundary)

    def test_commit_phases_to_the_cycle(self):
        sc = scenario()
        period = sc.build.orbit_cycles
        boundary = sc.boundary_after(600)
        # copy ends in the decision cycle S - 1, so it applies at S
        at = sc.commit(boundary - 1 - m.COPY_WORDS - 1, [(m.W_SECTOR_PHI, 5)], exact=True)
        self.assertEqual(sc.commit_plan(at), (at + 1, at + 1 + m.COPY_WORDS, boundary - 1))
        reads = {}
        for offset in (3, 6, 513, 516):
            reads[offset] = sc.read(at + offset, m.REG_STATUS, exact=True)
        crc_before = sc.read(boundary - 7, m.REG_LAST_CRC, exact=True)
        live = sc.read(boundary - 4, m.LIVE_BASE + 4 * m.W_SECTOR_PHI, exact=True)
        crc_after = sc.read(boundary + 5, m.REG_LAST_CRC, exact=True)
        live_after = sc.read(boundary + 8, m.LIVE_BASE + 4 * m.W_SECTOR_PHI, exact=True)
        # one cycle later it waits a whole orbit
        late = sc.commit(boundary + period - m.COPY_WORDS - 1, [(m.W_SECTOR_PHI, 6)], exact=True)
        wait = sc.read(boundary + period + 1, m.REG_STATUS, exact=True)
        second = sc.read(boundary + 2 * period + 1, m.REG_STATUS, exact=True)
        sc.finish()
        model = run_model(sc)
        self.assertEqual([good for _, good in model.decisions], [True, True])
        self.assertEqual(model.decisions[0][0], boundary - 1)
        self.assertEqual(model.decisions[1][0], boundary + 2 * period - 1)
        self.assertEqual(sc.commit_plan(late)[2], boundary + 2 * period - 1)
        phases = {offset: (op.data >> 3) & 3 for offset, op in reads.items()}
        self.assertEqual(phases, {3: 2, 6: 2, 513: 2, 516: 0})
        self.assertEqual(reads[516].data >> 8, 1)
        self.assertEqual(crc_before.data, 0)
        self.assertEqual(crc_after.data, m.words_crc(sc.shadow[:m.W_SECTOR_PHI] + [5] +
                                                     sc.shadow[m.W_SECTOR_PHI + 1:]))
        self.assertEqual((live.data, live_after.data), (0, 5))
        self.assertEqual(wait.data & 0x1C, 0x1C)
        self.assertEqual(second.data >> 8, 2)

    def test_counters_keep_an_increment_at_the_clear(self):
        sc = scenario()
        for k in range(4):
            for link in range(6):
                sc.send(k, link, [], 0x30 + k)
        header = sc.slot_start(1) + m.HEADER_CYCLE
        before = sc.read(header, m.REG_CNT_EVENTS, exact=True)
        sc.write(header + 66, m.REG_CTRL, 2, exact=True)
        kept = sc.read(header + 69, m.REG_CNT_EVENTS, exact=True)
        sc.finish()
        run_model(sc)
        self.assertEqual((before.data, kept.data), (1, 1))

    def test_clear_meets_set_and_apb_reset_aborts(self):
        sc = scenario()
        sc.write(30, m.REG_IRQ_MASK, 0x4)
        for k in range(6):
            for link in range(5):
                sc.send(k, link, [], 0x60 + k)
        # link 5 silent, so every event sets bit 2 at its header cycle
        first_header = sc.slot_start(0) + 199
        sc.write(first_header, m.REG_IRQ_STATUS, 0x4, exact=True)
        sc.write(sc.slot_start(1) + 200, m.REG_IRQ_STATUS, 0x4, exact=True)
        after = sc.read(sc.slot_start(1) + 203, m.REG_IRQ_STATUS, exact=True)
        at = sc.commit(sc.slot_start(1) + 210, [(m.W_Z0_MAX, 100)])
        sc.reset(at + 100, 0, 1, length=3)
        sc.finish()
        model = run_model(sc)
        self.assertEqual(after.data, 0)
        pin = model.irq_pin()
        self.assertIn((first_header + 1, sc.slot_start(1) + 200, 1), pin)
        self.assertTrue(any(first == sc.slot_start(1) + 201 and level == 0 for first, _, level in pin))
        self.assertTrue(all(e.epoch == 0 for e in model.events))
        self.assertEqual(model.decisions, [])
        # the APB reset clears IRQ_MASK, so irq stays low after it
        self.assertEqual(pin[-1][2], 0)
        self.assertLessEqual(pin[-1][0], at + 101)

    def test_core_reset_loses_events_in_flight(self):
        sc = scenario()
        for k in range(8):
            sc.send_event(k, sc.physics.event([sc.physics.track()]), 0x20 + k)
        cut = sc.slot_start(3) + 10
        sc.reset(cut, 1, 0, length=4)
        sc.finish()
        model = run_model(sc)
        out = [e.start for e in model.output_events()]
        self.assertIn(sc.slot_start(0), out)
        for k in (1, 2, 3):
            self.assertNotIn(sc.slot_start(k), out)
        self.assertTrue(all(s > cut for s in out[1:]))
        self.assertIn("K %d 0" % (sc.slot_start(0) + 200), " ".join(model.expected_lines()))
        self.assertEqual(model.expected_lines()[-1], "E %d" % len(out))


if __name__ == "__main__":
    unittest.main()
