"""Self-tests of the calorimeter trigger's block model: schedule, links, event ID, commits, registers and files."""

import os
import sys
import tempfile
import unittest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import calo_algo as algo  # noqa: E402
import calo_gen  # noqa: E402
import calo_model as cm  # noqa: E402
from calo_stim import Scenario  # noqa: E402

# The scenario starts the timing source in cycle 20, so the first processed slot starts in cycle 86 and orbit
# boundaries fall every 792 cycles from cycle 812.
LOCK = 20
FIRST_SLOT = 86
ORBIT = 792
BOUNDARY = LOCK + ORBIT


def crc32_bitwise(data):
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def scenario(build=None, seed=1):
    sc = Scenario(build or cm.Build(), seed, "self-test")
    sc.start()
    return sc


def run_model(sc):
    sc.finish()
    model = cm.Model(sc.stim)
    model.run()
    return model


def empty_frames(sc, k, ident, links=range(cm.N_LINKS)):
    for link in links:
        sc.send(k, link, [], ident)


def by_start(model):
    return {event.start: event for event in model.events}


class Words(unittest.TestCase):
    def test_defaults_and_masks(self):
        words = cm.default_words()
        expected = {0: 0x00010001, 1: 0x00060004, 2: 10, 3: 0x00200010, 4: 60, 5: 0x000F0078, 6: 0, 7: 0,
                    8: 20, 9: 40, 10: 60, 11: 80, 12: 120, 13: 160, 14: 240, 15: 0, 16: 0, 47: 0, 48: 0, 63: 0,
                    64: 0x01000100, 127: 0x01000100}
        for index, value in expected.items():
            self.assertEqual(words[index], value, index)
        masks = {0: 0x03FF03FF, 1: 0x07FF03FF, 2: 0x7FF, 3: 0x00FF00FF, 4: 0xFFFF, 5: 0x1FFFFF, 6: 0x3F, 7: 0,
                 8: 0x3FFFF, 14: 0x3FFFF, 15: 0, 16: 0x3FFFFF, 47: 0x3FFFFF, 48: 0, 63: 0, 64: 0x03FF03FF,
                 127: 0x03FF03FF}
        for index, value in masks.items():
            self.assertEqual(cm.word_mask(index), value, index)

    def test_crc_over_512_bytes(self):
        words = cm.default_words()
        words[cm.W_SECTOR] = 5
        data = b"".join(w.to_bytes(4, "little") for w in words)
        self.assertEqual(len(data), 512)
        self.assertEqual(cm.words_crc(words), crc32_bitwise(data))
        dirty = list(words)
        dirty[7] = 0xFFFFFFFF
        dirty[cm.W_SECTOR] |= 0xFFC0
        self.assertEqual(cm.words_crc(dirty), cm.words_crc(words))


class Schedule(unittest.TestCase):
    def test_header_cycle_and_words(self):
        for delay in (199, 142, 240):
            sc = scenario(cm.Build(out_delay=delay))
            for k in range(4):
                empty_frames(sc, k, 0x40 + k)
            model = run_model(sc)
            events = model.output_events()
            self.assertEqual(events[0].start, FIRST_SLOT)
            self.assertEqual(events[0].header_cycle, FIRST_SLOT + delay)
            self.assertEqual([e.learned for e in events[:4]], [False, False, True, True])
            self.assertEqual([e.event_id for e in events[:4]], [0x40, 0x41, 0x42, 0x43])
            lines = model.expected_lines()
            header = FIRST_SLOT + delay
            # slot 0 is at bunch crossing 6, not learned, with the HT and ET words on the jet link
            self.assertIn("H %d 0 2004000600010000" % header, lines)
            self.assertIn("H %d 1 3004000600010000" % header, lines)
            self.assertIn("H %d 2 6004000600010002" % header, lines)
            self.assertIn("K %d 2 0000000000000000 0" % (header + 1), lines)
            self.assertIn("K %d 2 0000000000000000 1" % (header + 2), lines)
            self.assertIn("S %d 64 6 0 0 000 0 0 0 0 0 0 0 0 0 0 0" % header, lines)
            self.assertIn("Q %d %d" % (FIRST_SLOT, FIRST_SLOT), lines)
            self.assertEqual(lines[-1], "E %d" % len(events))

    def test_status_packing(self):
        sc = scenario()
        empty_frames(sc, 0, 0x1234, links=(0, 1, 2))
        model = run_model(sc)
        event = model.output_events()[0]
        value = model.status_value(event)
        self.assertEqual(value >> 102, 0x1234)
        self.assertEqual((value >> 90) & 0xFFF, 6)
        # link 3 is silent, so only bit 11 of link_flags is set, above 1 + 3 x 10 + 3 x 6 + 4 x 5 = 69 bits
        self.assertEqual((value >> 69) & 0xFFF, 0x800)
        self.assertEqual((value >> 81) & 1, 0)
        self.assertLess(value, 1 << 118)


class Links(unittest.TestCase):
    def test_tower_word_places(self):
        sc = scenario()
        words = [[0] * 64 for _ in range(cm.N_LINKS)]
        # column 10 is tower 1 of word 1 on link 1, so row 5 is word 11 there
        words[1][11] = (100 << 20) | (3 << 30)
        # column 21 is tower 0 of word 1 on link 3, column 22 is past the grid
        words[3][2 * 31 + 1] = 7 | (9 << 10) | (55 << 20)
        for link in range(cm.N_LINKS):
            sc.send(0, link, words[link], 0x10)
        model = run_model(sc)
        ecal, hcal = by_start(model)[FIRST_SLOT].grid
        self.assertEqual((ecal[5][10], hcal[5][10]), (100, 3))
        self.assertEqual((ecal[31][21], hcal[31][21]), (7, 9))
        self.assertEqual(sum(map(sum, ecal)) + sum(map(sum, hcal)), 119)

    def test_flags_drops_and_missing_words(self):
        sc = scenario()
        full = [(1 + i) | (1 << 10) for i in range(64)]
        for k in range(3):
            empty_frames(sc, k, 0x20 + k)
        # slot 3: link 0 short (eoe on word 10 of 64), link 1 long (no eoe), link 2 silent, link 3 a stray first
        sc.send(3, 0, full[:10], 0x23, count=64)
        sc.send(3, 1, full, 0x23, eoe=False)
        sc.put(sc.slot_start(3), 3, 0, 0x123)
        sc.send(3, 3, full[:4], 0x23, offset=2)
        model = run_model(sc)
        event = by_start(model)[sc.slot_start(3)]
        self.assertEqual(event.flags(), [(True, False, False), (False, True, False), (False, False, True),
                                         (False, False, True)])
        self.assertEqual(event.link_flags(), 0x1 | 0x10 | 0x100 | 0x800)
        self.assertEqual(event.dropped, 1)
        self.assertEqual([len(o) for o in event.objects], [10, 64, 0, 4])
        ecal = event.grid[0]
        # word 10 of link 0 was never delivered, so row 5 of columns 0 to 2 reads 0
        self.assertEqual((ecal[4][0], ecal[5][0]), (9, 0))
        status = model.status_fields(event)
        self.assertEqual(status[4], 0x911)

    def test_header_window_and_deadline(self):
        sc = scenario()
        words = [1 << 20] * 64
        # link 0 opens at S + 15 and runs to the deadline S + 79, link 1 opens at S + 16 and is rejected
        sc.send(0, 0, words, 0x70, offset=15)
        sc.send(0, 1, words[:4], 0x70, offset=16)
        sc.send(0, 2, words[:30], 0x70, offset=4, gap_after=20)
        model = run_model(sc)
        event = by_start(model)[FIRST_SLOT]
        self.assertEqual(event.flags()[:3], [(False, False, False), (False, False, True), (True, False, True)])
        self.assertEqual([len(o) for o in event.objects], [64, 0, 20, 0])
        self.assertEqual(event.dropped, 4 + 10)
        self.assertEqual(event.last_input, FIRST_SLOT + 79)

    def test_id_learned_from_three_of_four(self):
        sc = scenario()
        for k in range(10):
            good = 0x100 + k
            ids = [good] * 3 + [0x777]
            if k == 1:
                ids = [good, good, 0x777, 0x777]
            for link in range(cm.N_LINKS):
                sc.send(k, link, [], ids[link])
        model = run_model(sc)
        events = model.events[:10]
        # slot 1 has no majority, so slots 2 and 3 learn and slot 4 is the first learned event
        self.assertEqual([e.learned for e in events[:5]], [False, False, False, False, True])
        self.assertIsNone(events[1].majority)
        self.assertEqual(events[1].event_id, 0)
        self.assertEqual(events[0].event_id, 0x100)
        self.assertEqual(events[6].event_id, 0x106)
        # the fourth link carries a wrong ID: well-formed but rejected once learned
        self.assertEqual(events[2].flags()[3], (False, False, False))
        self.assertEqual(events[6].flags()[3], (False, False, True))
        self.assertEqual(model.learns, [sc.slot_start(3) + 19])


class Commits(unittest.TestCase):
    def test_commit_phases_to_the_cycle(self):
        sc = scenario()
        # copy ends in cycle 811, the cycle before the boundary, so the commit applies at 812
        at = sc.commit(BOUNDARY - 1 - 128 - 1, [(cm.W_SECTOR, 5)], exact=True)
        self.assertEqual(at, 682)
        self.assertEqual(sc.commit_plan(at), (683, 811, 811))
        phase = sc.read(700, cm.REG_STATUS, exact=True)
        live_before = sc.read(808, cm.LIVE_BASE + 4 * cm.W_SECTOR, exact=True)
        crc_before = sc.read(811, cm.REG_LAST_CRC, exact=True)
        crc_after = sc.read(814, cm.REG_LAST_CRC, exact=True)
        live_after = sc.read(817, cm.LIVE_BASE + 4 * cm.W_SECTOR, exact=True)
        status = sc.read(820, cm.REG_STATUS, exact=True)
        # a COMMIT right after the flip waits for the old bank's last event, slot 10 from cycle 746
        second = sc.commit(BOUNDARY + 20, [(cm.W_SECTOR, 6)], exact=True)
        drain, copy_end, decision = sc.commit_plan(second)
        self.assertEqual((drain, copy_end, decision), (746 + 199 + 1, 746 + 199 + 1 + 128, BOUNDARY + ORBIT - 1))
        waiting = sc.read(900, cm.REG_STATUS, exact=True)
        sc.read(BOUNDARY + ORBIT + 5, cm.REG_STATUS)
        model = run_model(sc)
        self.assertEqual(model.decisions, [(811, True), (BOUNDARY + ORBIT - 1, True)])
        self.assertEqual(phase.data, 0x1 | 0x4 | (2 << 3))
        self.assertEqual(waiting.data, 0x121 | 0x4 | (1 << 3))
        self.assertEqual(crc_before.data, 0)
        words = cm.default_words()
        words[cm.W_SECTOR] = 5
        self.assertEqual(crc_after.data, cm.words_crc(words))
        self.assertEqual((live_before.data, live_after.data), (0, 5))
        self.assertEqual(status.data, 0x121)
        epochs = {e.start: e.epoch for e in model.events}
        self.assertEqual((epochs[BOUNDARY - 66], epochs[BOUNDARY]), (0, 1))

    def test_drain_at_the_shortest_delay(self):
        sc = scenario(cm.Build(out_delay=142))
        sc.commit(BOUNDARY - 1 - 128 - 1, [(cm.W_SECTOR, 5)], exact=True)
        second = sc.commit(BOUNDARY + 20, [(cm.W_SECTOR, 6)], exact=True)
        self.assertEqual(sc.commit_plan(second)[0], 746 + 142 + 1)
        sc.read(BOUNDARY + ORBIT + 5, cm.REG_STATUS)
        model = run_model(sc)
        self.assertEqual([good for _, good in model.decisions], [True, True])

    def test_bad_crc_and_refusals(self):
        sc = scenario()
        sc.write(30, cm.REG_IRQ_MASK, 0x3)
        at = sc.commit(100, [(cm.W_JET_THR, 80)], good=False)
        again = sc.write(at + 3, cm.REG_CTRL, 1)
        shadow = sc.write(at + 6, cm.SHADOW_BASE + 4 * cm.W_JET_THR, 90)
        locked = sc.read(at + 9, cm.SHADOW_BASE + 4 * cm.W_JET_THR)
        status = sc.read(BOUNDARY + 3, cm.REG_STATUS, exact=True)
        rejected = sc.read(BOUNDARY + 6, cm.REG_CNT_COMMITS_REJECTED, exact=True)
        irq = sc.read(BOUNDARY + 9, cm.REG_IRQ_STATUS, exact=True)
        live = sc.read(BOUNDARY + 12, cm.LIVE_BASE + 4 * cm.W_JET_THR, exact=True)
        model = run_model(sc)
        self.assertEqual(model.decisions, [(BOUNDARY - 1, False)])
        self.assertEqual((again.err, shadow.err, locked.data), (1, 1, 80))
        self.assertEqual(status.data, 0x41)
        # the links are silent, so every event also sets the link error bit
        self.assertEqual((rejected.data, irq.data, live.data), (1, cm.IRQ_REJECTED | cm.IRQ_LINK, 60))
        self.assertIn((BOUNDARY, 1), [(first, level) for first, _, level in model.irq_pin()])

    def test_commit_in_core_reset(self):
        sc = scenario()
        sc.reset(300, 1, 0, length=8)
        commit = sc.write(301, cm.REG_CTRL, 1, exact=True)
        clear = sc.write(304, cm.REG_CTRL, 2, exact=True)
        live = sc.read(307, cm.LIVE_BASE, exact=True)
        status = sc.read(310, cm.REG_STATUS, exact=True)
        model = run_model(sc)
        self.assertEqual((commit.err, clear.err, live.err, live.data), (1, 1, 1, 0))
        self.assertEqual(status.data, 0)
        self.assertEqual(model.decisions, [])


class Registers(unittest.TestCase):
    def test_constants_and_errors(self):
        sc = scenario(cm.Build(n_eta=20, n_core=4, n_jets=9, out_delay=150))
        ident = sc.read(12, cm.REG_ID)
        build0 = sc.read(15, cm.REG_BUILD0)
        build1 = sc.read(18, cm.REG_BUILD1)
        unused = sc.read(21, 0x01C)
        unaligned = sc.read(24, cm.SHADOW_BASE + 2)
        past = sc.read(27, 0x600)
        written = sc.write(30, cm.REG_BUILD0, 0)
        unused_word = sc.shadow_write(33, 7, 0xFFFFFFFF)
        unused_back = sc.read(36, cm.SHADOW_BASE + 4 * 7)
        bytes_written = sc.shadow_write(39, cm.W_HT, 0x12345678, strb=0x4)
        bytes_back = sc.read(42, cm.SHADOW_BASE + 4 * cm.W_HT)
        run_model(sc)
        self.assertEqual((ident.data, build0.data, build1.data), (0x44504301, 0x00090414, 0x00480096))
        self.assertEqual([(op.err, op.data) for op in (unused, unaligned, past)], [(1, 0)] * 3)
        self.assertEqual((written.err, unused_word.err, unused_back.data), (1, 0, 0))
        self.assertEqual((bytes_written.err, bytes_back.data), (0, 0x00140078))

    def test_counters_at_the_header_cycle(self):
        sc = scenario()
        for k in range(4):
            empty_frames(sc, k, 0x30 + k, links=(0, 1, 2))
        header = FIRST_SLOT + 199
        before = sc.read(header, cm.REG_CNT_EVENTS, exact=True)
        after = sc.read(header + 3, cm.REG_CNT_EVENTS, exact=True)
        link3 = sc.read(header + 6, cm.REG_CNT_LINK_BASE + 12, exact=True)
        link0 = sc.read(header + 9, cm.REG_CNT_LINK_BASE, exact=True)
        # CLEAR_COUNTERS in the header cycle of slot 1 keeps that event's increment
        sc.write(header + 66, cm.REG_CTRL, 2, exact=True)
        kept = sc.read(header + 69, cm.REG_CNT_EVENTS, exact=True)
        irq = sc.read(header + 72, cm.REG_IRQ_STATUS, exact=True)
        model = run_model(sc)
        self.assertEqual((before.data, after.data, link3.data, link0.data), (0, 1, 1, 0))
        self.assertEqual(kept.data, 1)
        self.assertEqual(irq.data, cm.IRQ_LINK)
        self.assertEqual(model.irq_pin()[0][2], 0)

    def test_event_counts_follow_the_status(self):
        sc = scenario()
        grid = sc.grid()
        grid.add(10, 9, 200, 0)
        grid.add(20, 12, 30, 300)
        grid.set(3, 0, ecal=algo.ET_SATURATED)
        for k in range(2):
            sc.send_grid(k, grid, 0x50 + k)
        header = FIRST_SLOT + 199
        reads = {addr: sc.read(header + 66 + 1 + 3 * i, addr, exact=True)
                 for i, addr in enumerate((cm.REG_CNT_EM_SENT, cm.REG_CNT_EM_FAILED, cm.REG_CNT_HAD_SENT,
                                           cm.REG_CNT_SATURATED, cm.REG_CNT_JETS_FOUND))}
        model = run_model(sc)
        counts = model.output_events()[0].result.counts
        # one electron, one hadron that fails H/E, both hadronic clusters, one saturated halo tower, two jets
        self.assertEqual((counts["em_sent"], counts["em_failed"], counts["had_sent"], counts["saturated"],
                          counts["jets_found"]), (1, 1, 1, 1, 2))
        self.assertEqual([reads[addr].data for addr in sorted(reads)], [2, 2, 2, 2, 4])


class Resets(unittest.TestCase):
    def test_core_reset_loses_events_in_flight(self):
        sc = scenario()
        for k in range(16):
            empty_frames(sc, k, 0x60 + k)
        cut = sc.slot_start(3) + 10
        sc.reset(cut, 1, 0, length=4)
        model = run_model(sc)
        out = [e.start for e in model.output_events()]
        self.assertIn(sc.slot_start(0), out)
        for k in (1, 2, 3):
            self.assertNotIn(sc.slot_start(k), out)
        # the relock waits for the next orbit marker, at 812, so the next event starts at 878
        self.assertEqual(out[1], BOUNDARY + 66)
        lines = model.expected_lines()
        self.assertIn("K %d 2 0000000000000000 0" % (sc.slot_start(0) + 200), lines)


class Files(unittest.TestCase):
    """Frame rules and the balance of every event in generated expected files, read back from the text."""

    def check_file(self, path, build):
        status = {}
        headers = {}
        words = {}
        starts = {}
        count = None
        with open(path) as handle:
            for line in handle:
                tokens = line.split()
                if not tokens or tokens[0].startswith("#"):
                    continue
                kind = tokens[0]
                if kind == "S":
                    self.assertEqual(len(tokens), 18)
                    status[int(tokens[1])] = [int(t, 16) if i == 5 else int(t) for i, t in enumerate(tokens[2:], 1)]
                elif kind == "H":
                    headers[(int(tokens[1]), int(tokens[2]))] = int(tokens[3], 16)
                elif kind == "K":
                    words[(int(tokens[1]), int(tokens[2]))] = (int(tokens[3], 16), int(tokens[4]))
                elif kind == "Q":
                    starts[int(tokens[1]) + build.out_delay] = int(tokens[2])
                elif kind == "E":
                    count = int(tokens[1])
        self.assertEqual(count, len(status))
        for cycle, fields in status.items():
            (event_id, bx, epoch, learned, flags, timing, dropped, masked, saturated, em_sent, em_failed,
             had_sent, found, below, sent, truncated) = fields
            self.assertIn(cycle, starts)
            self.assertEqual(found, below + sent + truncated)
            self.assertLessEqual(sent, build.n_jets)
            self.assertTrue(truncated == 0 or sent == build.n_jets)
            for link, (kind, number) in enumerate(((2, had_sent), (3, em_sent), (6, sent + 2))):
                head = headers[(cycle, link)]
                self.assertEqual((head & 0xFF, head >> 60), (number, kind))
                self.assertEqual(((head >> 8) & 0xFF, (head >> 16) & 1, (head >> 20) & 1), (epoch, 1 - learned,
                                                                                           timing))
                self.assertEqual(((head >> 32) & 0xFFF, (head >> 44) & 0xFFFF), (bx, event_id))
                short = any(flags >> (3 * l) & 1 for l in range(cm.N_LINKS))
                self.assertEqual((head >> 17) & 1, int(short))
                self.assertEqual(head & 0xFFE0_0000, 0)
                for j in range(number):
                    word, last = words[(cycle + 1 + j, link)]
                    self.assertEqual((word >> 60, last), (0, int(j == number - 1)))
                self.assertNotIn((cycle + 1 + number, link), words)
        for cycle, link in words:
            self.assertTrue(any((cycle - j, link) in headers for j in range(1, 35)))

    def test_generated_files(self):
        build = cm.Build(n_eta=16, n_core=4, n_jets=4, out_delay=142)
        with tempfile.TemporaryDirectory() as out:
            for name in ("dense_jets", "link_errors", "dense_clusters"):
                sc = Scenario(build, 7, name)
                check = calo_gen.SCENARIOS[name](sc)
                model = sc.run(out, name)
                check(model)
                self.check_file(os.path.join(out, name + ".exp"), build)
                with open(os.path.join(out, name + ".stim")) as handle:
                    text = handle.read()
                for line in ("P N_ETA 16", "P N_CORE 4", "P N_JETS 4", "P OUT_DELAY 142", "P ORBIT_BX 72"):
                    self.assertIn(line + "\n", text)


if __name__ == "__main__":
    unittest.main()
