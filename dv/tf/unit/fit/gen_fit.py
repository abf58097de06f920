#!/usr/bin/env python3
"""Stimulus of the fit lane unit testbench, with expected outcomes and words from the reference model."""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import tf_model as m  # noqa: E402
import tf_stim  # noqa: E402

OUTCOMES = {"kept": 0, "rejected": 1, "duplicate": 2}
STORE_BUFFERS = 3
MAX_ID = 64
CHI2_MAX = (1 << 24) - 1


class Writer:
    """Stimulus lines: configuration words per bank, stubs per store buffer, events of candidates."""

    def __init__(self, n_qpt, n_phi):
        self.n_qpt = n_qpt
        self.n_phi = n_phi
        self.lines = []
        self.banks = [list(m.default_words(n_qpt)), list(m.default_words(n_qpt))]
        self.buffer = 0
        self.counts = {}
        self.cover_counts = {}

    def set_bank(self, bank, words):
        for index, value in enumerate(words):
            value &= m.word_mask(index)
            if value != self.banks[bank][index] & m.word_mask(index):
                self.lines.append("C %d %d %d" % (bank, index, value))
                self.banks[bank][index] = value

    def event(self, group, bank, words, candidates, stubs):
        """One event of candidates (the model's Candidate tuples) over stubs (six lists of Stub) under words."""
        assert len(candidates) <= m.LANE_TRACKS
        self.set_bank(bank, words)
        cfg = m.decode(self.banks[bank])
        buffer = self.buffer
        self.buffer = (self.buffer + 1) % STORE_BUFFERS
        for layer in range(m.N_LAYERS):
            for stub in stubs[layer]:
                self.lines.append("S %d %d %d %d %d %d" % (buffer, layer, stub.id, stub.r, stub.phi, stub.z))
        self.lines.append("E %d %d %d" % (bank, buffer, len(candidates)))
        results = []
        for cand in candidates:
            result = m.fit(cfg, self.n_qpt, self.n_phi, cand, stubs)
            cells = " ".join("%d %d %d" % (cand.hits[l], cand.ids[l][0], cand.ids[l][1]) for l in range(m.N_LAYERS))
            self.lines.append("K %d %d %s %d %016x" % (cand.column, cand.row, cells, OUTCOMES[result.outcome],
                                                       result.word))
            self.counts[group] = self.counts.get(group, 0) + 1
            self.cover(cfg, result)
            results.append(result)
        return results

    def cover(self, cfg, result):
        """Counts the saturations and clamps that the candidate reaches."""
        limits = (-32768, 32767)
        points = {
            "sat_g": any(g in limits for g in result.g),
            "sat_u": any(u in limits for u in result.u),
            "sat_rr": any(rr in limits for values in result.rr for rr in values),
            "sat_fit": any(v in limits for v in (result.dx, result.dphi, result.z0, result.t)),
            "sat_ef": any(v in limits for v in result.e + result.f),
            "clamp_term": any(result.pattern >> l & 1 and ((result.e[l] ** 2) >> cfg.e_shift[l] > m.CHI2_TERM_MAX or
                                                          (result.f[l] ** 2) >> cfg.f_shift[l] > m.CHI2_TERM_MAX)
                              for l in range(m.N_LAYERS)),
            "clamp_pt": abs(result.x_fit) >= 65536 or m.pt_field(result.x_fit) == 65535,
            "clamp_eta": abs(result.t) >= 32767,
            "clamp_z0": not -512 <= (result.z0 + 4) >> 3 <= 511,
            "x_fit_zero": result.x_fit == 0,
            result.outcome: True,
        }
        for name, hit in points.items():
            if hit:
                self.cover_counts[name] = self.cover_counts.get(name, 0) + 1

    def reset(self, length):
        self.lines.append("R %d" % length)

    def write(self, path):
        with open(path, "w", encoding="ascii") as handle:
            handle.write("\n".join(self.lines) + "\n")


def words_with(n_qpt, **fields):
    """Default words with some fields replaced: kr, r_t, x_step, control, chi2_cut, z0_max, sector_phi, e_shift,
    f_shift (lists of six) and weights (22 lists of 24)."""
    words = list(m.default_words(n_qpt))
    simple = {"kr": m.W_KR, "r_t": m.W_R_T, "x_step": m.W_X_STEP, "control": m.W_CONTROL,
              "chi2_cut": m.W_CHI2_CUT, "z0_max": m.W_Z0_MAX, "sector_phi": m.W_SECTOR_PHI}
    for name, value in fields.items():
        if name in simple:
            words[simple[name]] = value
        elif name in ("e_shift", "f_shift"):
            index = m.W_E_SHIFT if name == "e_shift" else m.W_F_SHIFT
            words[index] = sum((v & 31) << (5 * l) for l, v in enumerate(value))
        elif name == "weights":
            m.set_weights(words, value)
        else:
            raise KeyError(name)
    return words


def weight_rows(words):
    return [list(row) for row in m.decode(words).weight]


# Events from helix tracks

def physics_events(rng, n_qpt, n_phi, count, tracks_range, noise_range, missing=0.0):
    physics = tf_stim.Physics(rng)
    cfg = m.decode(m.default_words(n_qpt))
    for _ in range(count):
        tracks = [physics.track() for _ in range(rng.randint(*tracks_range))]
        layers = physics.event(tracks, noise=rng.randint(*noise_range), missing=missing)
        stubs = tf_stim.kept_stubs(layers)
        hough = m.hough(cfg, n_qpt, n_phi, stubs)
        yield stubs, [lane.candidates[:m.LANE_TRACKS] for lane in hough.lanes]


def single_track_candidates(rng, n_qpt, n_phi, need=6):
    """Stubs of one clean track and its Hough candidates with at least need layers."""
    physics = tf_stim.Physics(rng)
    cfg = m.decode(m.default_words(n_qpt))
    while True:
        layers = physics.event([physics.track()], noise=0)
        stubs = tf_stim.kept_stubs(layers)
        lanes = m.hough(cfg, n_qpt, n_phi, stubs).lanes
        found = [c for lane in lanes for c in lane.candidates if sum(1 for h in c.hits if h) >= need]
        if found:
            return stubs, found


def with_mask(cand, mask):
    hits = tuple(cand.hits[l] if mask >> l & 1 else 0 for l in range(m.N_LAYERS))
    ids = tuple(cand.ids[l] if mask >> l & 1 else (0, 0) for l in range(m.N_LAYERS))
    return m.Candidate(cand.column, cand.row, hits, ids)


# Random candidates over random stubs, for arithmetic corners

def random_stubs(rng, wide=True):
    layers = []
    for layer in range(m.N_LAYERS):
        stubs = []
        for stub_id in range(MAX_ID):
            if wide:
                r = rng.randint(0, 4095)
                phi = rng.randint(-8192, 8191)
                z = rng.randint(-2048, 2047)
            else:
                r = 2 * m.RADII_MM[layer] + rng.randint(-20, 20)
                phi = rng.randint(-3000, 3000)
                z = rng.randint(-600, 600)
            stubs.append(m.Stub(stub_id, r, phi, z, 0))
        layers.append(stubs)
    return layers


def random_candidate(rng, n_qpt, n_phi, mask=None):
    if mask is None:
        mask = rng.choice(m.PATTERNS)
    hits = []
    ids = []
    for l in range(m.N_LAYERS):
        if mask >> l & 1:
            h = rng.choice((1, 1, 2, 2, 3))
            first, second = sorted(rng.sample(range(MAX_ID), 2))
            hits.append(h)
            ids.append((first, second) if h >= 2 else (first, rng.randrange(MAX_ID)))
        else:
            hits.append(0)
            ids.append((rng.randrange(MAX_ID), rng.randrange(MAX_ID)))
    return m.Candidate(rng.randrange(n_qpt), rng.randrange(n_phi), tuple(hits), tuple(ids))


def random_words(rng, n_qpt, extreme):
    def pick(bits, low=0):
        return rng.choice((low, (1 << bits) - 1, rng.randint(low, (1 << bits) - 1)))

    if extreme:
        weights = [[rng.choice((-32768, 32767, rng.randint(-32768, 32767))) for _ in range(m.N_WEIGHTS)]
                   for _ in range(m.N_PATTERNS)]
        return words_with(n_qpt, kr=pick(16), r_t=pick(12), x_step=pick(16), control=rng.choice((0x105, 0x005, 0x106)),
                          chi2_cut=pick(24), z0_max=pick(16), sector_phi=pick(10),
                          e_shift=[pick(5) for _ in range(6)], f_shift=[pick(5) for _ in range(6)], weights=weights)
    base = weight_rows(m.default_words(n_qpt))
    weights = [[w + rng.randint(-64, 64) if w else 0 for w in row] for row in base]
    return words_with(n_qpt, kr=rng.randint(3000, 9000), r_t=rng.randint(900, 1400),
                      x_step=rng.randint(1000, 5000), chi2_cut=rng.randint(16, 4096), z0_max=rng.randint(100, 4000),
                      sector_phi=rng.randint(0, 1023), e_shift=[rng.randint(6, 14) for _ in range(6)],
                      f_shift=[rng.randint(4, 18) for _ in range(6)], weights=weights)


# Weight construction for fitted points on chosen values

def solve_weights(rr, target):
    """Six weights w with floor(sum w_l rr_l / 2^14) == target, or None."""
    goal = target * (1 << 14) + (1 << 13)
    weights = [0] * m.N_LAYERS
    for l in sorted(range(m.N_LAYERS), key=lambda k: -abs(rr[k])):
        if rr[l] == 0:
            continue
        w = max(-32768, min(32767, round(goal / rr[l])))
        weights[l] = w
        goal -= w * rr[l]
    total = sum(w * v for w, v in zip(weights, rr))
    return weights if total >> 14 == target else None


def placed_fit(writer, bank, stubs, cand, base_words, dx=None, dphi=None):
    """Words whose weights give the candidate the wanted dx and dphi (0 where None), or None."""
    n_qpt, n_phi = writer.n_qpt, writer.n_phi
    result = m.fit(m.decode(base_words), n_qpt, n_phi, cand, stubs)
    rows = weight_rows(base_words)
    row = rows[result.pattern_index]
    a = solve_weights(result.rr_sel, dx or 0)
    b = solve_weights(result.rr_sel, dphi or 0)
    if a is None or b is None:
        return None
    row[0:6] = a
    row[6:12] = b
    words = list(base_words)
    m.set_weights(words, rows)
    check = m.fit(m.decode(words), n_qpt, n_phi, cand, stubs)
    if check.dx != (dx or 0) or check.dphi != (dphi or 0):
        return None
    return words


def centred_stubs(rng, n_qpt, n_phi, cand, words, spread):
    """Stubs on the nominal radii whose residuals to the candidate's centre line are within spread / 16 x 16."""
    cfg = m.decode(words)
    phi_c = m.cell_centre(n_phi, cand.row)
    layers = []
    for layer in range(m.N_LAYERS):
        r = 2 * m.RADII_MM[layer]
        _, u = m.bend_terms(cfg, r)
        shift = ((2 * cand.column - n_qpt + 1) * u) >> 1
        stubs = []
        for stub_id in range(MAX_ID):
            phi = max(-8192, min(8191, phi_c - shift // 16 + rng.randint(-spread, spread)))
            stubs.append(m.Stub(stub_id, r, phi, rng.randint(-600, 600), 0))
        layers.append(stubs)
    return layers


def edge_cases(writer, rng, n_qpt, n_phi):
    """Fitted points on and next to the cell edges, and x_fit = 0, with cuts open and dup_enable set."""
    half = n_qpt // 2
    rs = 16384 // n_phi
    for k in range(8):
        cand = random_candidate(rng, n_qpt, n_phi, mask=rng.choice(m.PATTERNS))
        if k < 2:
            cand = m.Candidate(rng.choice((half - 1, half)), cand.row, cand.hits, cand.ids)
        x_step = rng.choice((2731, 1000, 64, 4095))
        base = words_with(n_qpt, x_step=x_step, chi2_cut=CHI2_MAX, z0_max=65535, control=0x105)
        stubs = centred_stubs(rng, n_qpt, n_phi, cand, base, 400)
        x_c = ((2 * cand.column - n_qpt + 1) * x_step) >> 1
        x_lo = (cand.column - half) * x_step
        phi_c = m.cell_centre(n_phi, cand.row)
        phi_lo = (cand.row * rs - 8192) << 4
        targets = []
        for x in (x_lo - 1, x_lo, x_lo + 1, x_lo + x_step - 1, x_lo + x_step, x_lo + x_step + 1):
            targets.append(("x", x - x_c, None))
        for p in (phi_lo - 1, phi_lo, phi_lo + 1, phi_lo + 16 * rs - 1, phi_lo + 16 * rs, phi_lo + 16 * rs + 1):
            targets.append(("phi", None, p - (phi_c << 4)))
        for x in (-1, 0, 1):
            targets.append(("x0", x - x_c, None))
        for kind, dx, dphi in targets:
            if (dx is not None and abs(dx) > 32767) or (dphi is not None and abs(dphi) > 32767):
                continue
            words = placed_fit(writer, 1, stubs, cand, base, dx=dx, dphi=dphi)
            if words is None:
                writer.counts["edge_missed"] = writer.counts.get("edge_missed", 0) + 1
                continue
            writer.event("edge_" + kind, 1, words, [cand], stubs)


def cut_cases(writer, rng, n_qpt, n_phi):
    """chi2 and |z0| exactly at their cuts and one above, and chi2 on the quality steps."""
    done = 0
    while done < 4:
        stubs, found = single_track_candidates(rng, n_qpt, n_phi, need=5)
        cand = found[0]
        open_words = words_with(n_qpt, chi2_cut=CHI2_MAX, z0_max=65535)
        result = m.fit(m.decode(open_words), n_qpt, n_phi, cand, stubs)
        chi2 = result.chi2
        z0 = abs(result.z0)
        if chi2 == 0 or z0 == 0:
            continue
        cuts = {chi2, chi2 - 1}
        for step in (1, 2, 3):
            cuts |= {chi2 << step, (chi2 << step) - 1, (chi2 << step) + (1 << step) - 1, (chi2 << step) + (1 << step)}
        for cut in sorted(c for c in cuts if 0 <= c <= CHI2_MAX):
            writer.event("chi2_cut", 1, words_with(n_qpt, chi2_cut=cut, z0_max=65535), [cand], stubs)
        for z0_max in (z0, z0 - 1, z0 + 1):
            writer.event("z0_cut", 1, words_with(n_qpt, chi2_cut=CHI2_MAX, z0_max=z0_max), [cand], stubs)
        done += 1


def tie_cases(writer, rng, n_qpt, n_phi):
    """Two stubs on a layer with equal |rr|, the same rr or mirrored, and a different z so the choice shows."""
    cfg = m.decode(m.default_words(n_qpt))
    made = 0
    while made < 12:
        stubs, found = single_track_candidates(rng, n_qpt, n_phi)
        cand = found[0]
        layer = rng.randrange(m.N_LAYERS)
        first = next(s for s in stubs[layer] if s.id == cand.ids[layer][0])
        extra_id = len(stubs[layer])
        phi_c = m.cell_centre(n_phi, cand.row)
        _, u = m.bend_terms(cfg, first.r)
        shift = ((2 * cand.column - n_qpt + 1) * u) >> 1
        rr0 = m.sat16(((first.phi - phi_c) << 4) + shift)
        choices = [first.phi]
        mirror = 2 * phi_c - first.phi - (2 * shift) // 16
        choices += [mirror + k for k in (-1, 0, 1)]
        for phi in choices:
            if not -8192 <= phi <= 8191:
                continue
            rr1 = m.sat16(((phi - phi_c) << 4) + shift)
            if abs(rr1) != abs(rr0):
                continue
            z = first.z + rng.choice((-40, 40))
            layers = [list(s) for s in stubs]
            layers[layer] = list(stubs[layer]) + [m.Stub(extra_id, first.r, phi, z, 0)]
            ids = list(cand.ids)
            hits = list(cand.hits)
            ids[layer] = (first.id, extra_id)
            hits[layer] = 2
            tied = m.Candidate(cand.column, cand.row, tuple(hits), tuple(ids))
            result = m.fit(cfg, n_qpt, n_phi, tied, layers)
            assert abs(result.rr[layer][0]) == abs(result.rr[layer][1])
            writer.event("tie", 0, m.default_words(n_qpt), [tied], layers)
            made += 1


def pattern_cases(writer, rng, n_qpt, n_phi):
    """Every pattern of four, five and six layers on the stubs of one track, a few tracks each."""
    for _ in range(3):
        stubs, found = single_track_candidates(rng, n_qpt, n_phi)
        cand = found[0]
        cands = [with_mask(cand, mask) for mask in m.PATTERNS]
        writer.event("pattern", 0, m.default_words(n_qpt), cands, stubs)


def second_stub_cases(writer, rng, n_qpt, n_phi):
    """Track candidates with a second, displaced stub on some layers (h of 2 and 3)."""
    for _ in range(4):
        stubs, found = single_track_candidates(rng, n_qpt, n_phi)
        cands = []
        layers = [list(s) for s in stubs]
        for cand in found[:8]:
            hits = list(cand.hits)
            ids = list(cand.ids)
            for layer in range(m.N_LAYERS):
                if hits[layer] == 1 and rng.random() < 0.6:
                    first = next(s for s in stubs[layer] if s.id == ids[layer][0])
                    extra = m.Stub(len(layers[layer]), first.r, max(-8192, min(8191, first.phi + rng.randint(-60, 60))),
                                   first.z + rng.randint(-30, 30), 0)
                    if extra.id >= MAX_ID:
                        continue
                    layers[layer].append(extra)
                    lo, hi = sorted((first.id, extra.id))
                    ids[layer] = (lo, hi)
                    hits[layer] = rng.choice((2, 3))
            cands.append(m.Candidate(cand.column, cand.row, tuple(hits), tuple(ids)))
        writer.event("two_stubs", 0, m.default_words(n_qpt), cands, layers)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--n-qpt", type=int, default=16)
    parser.add_argument("--n-phi", type=int, default=32)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True, help="output prefix, PREFIX.stim is written")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    n_qpt, n_phi = args.n_qpt, args.n_phi
    writer = Writer(n_qpt, n_phi)

    # Helix tracks through the Hough readout, both lanes' lists through this lane
    defaults = m.default_words(n_qpt)
    for stubs, lanes in physics_events(rng, n_qpt, n_phi, 6, (1, 12), (0, 12), missing=0.05):
        for cands in lanes:
            if cands:
                writer.event("physics", 0, defaults, cands, stubs)

    pattern_cases(writer, rng, n_qpt, n_phi)
    tie_cases(writer, rng, n_qpt, n_phi)
    second_stub_cases(writer, rng, n_qpt, n_phi)
    cut_cases(writer, rng, n_qpt, n_phi)
    edge_cases(writer, rng, n_qpt, n_phi)

    # Random candidates, full 64 per event, alternating banks with realistic and extreme configurations
    for k in range(16):
        bank = k % 2
        words = random_words(rng, n_qpt, extreme=k % 4 >= 2)
        stubs = random_stubs(rng, wide=k % 3 == 0)
        cands = [random_candidate(rng, n_qpt, n_phi) for _ in range(m.LANE_TRACKS)]
        writer.event("random", bank, words, cands, stubs)

    # Random candidates with the cuts open and no duplicate test, so every word is checked
    for k in range(8):
        words = random_words(rng, n_qpt, extreme=k % 2 == 1)
        words[m.W_CHI2_CUT] = CHI2_MAX
        words[m.W_Z0_MAX] = 65535
        words[m.W_CONTROL] = 0x005
        stubs = random_stubs(rng, wide=k % 4 < 2)
        cands = [random_candidate(rng, n_qpt, n_phi) for _ in range(m.LANE_TRACKS)]
        writer.event("random_open", k % 2, words, cands, stubs)

    # Back-to-back events on both banks with different configurations, then a reset with results in flight
    words = [random_words(rng, n_qpt, extreme=False), random_words(rng, n_qpt, extreme=False)]
    writer.set_bank(0, words[0])
    writer.set_bank(1, words[1])
    for k in range(6):
        stubs = random_stubs(rng, wide=False)
        cands = [random_candidate(rng, n_qpt, n_phi) for _ in range(rng.choice((1, 17, 64)))]
        writer.event("bank_switch", k % 2, words[k % 2], cands, stubs)
    writer.event("lost", 0, words[0], [random_candidate(rng, n_qpt, n_phi) for _ in range(20)],
                 random_stubs(rng, wide=False))
    writer.reset(3)
    writer.event("empty", 0, words[0], [], random_stubs(rng))
    writer.event("after_reset", 1, words[1], [random_candidate(rng, n_qpt, n_phi) for _ in range(30)],
                 random_stubs(rng, wide=False))

    writer.write(args.out + ".stim")
    summary = ", ".join("%s %d" % item for item in sorted(writer.counts.items()))
    print("gen_fit: %s" % summary)
    print("gen_fit: reached %s" % ", ".join("%s %d" % item for item in sorted(writer.cover_counts.items())))


if __name__ == "__main__":
    main()
