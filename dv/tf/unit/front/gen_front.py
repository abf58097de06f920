#!/usr/bin/env python3
"""Stimulus and expected values for the track finder front unit test.

Writes PREFIX.stim for tb_front and, from the reference model in dv/tf/model, PREFIX.exp.
"""
import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import tf_model  # noqa: E402

N_LAYERS = 6
MAX_OBJ = 64
SLOT = 66
LAYER_R = [2 * r for r in tf_model.RADII_MM]


def stub_word(r, phi, z, bend, rng):
    assert 0 <= r < 4096 and -8192 <= phi < 8192 and -8 <= bend < 8
    word = (phi & 0x3FFF) | (r << 14) | ((z & 0xFFF) << 26) | ((bend & 0xF) << 38)
    return word | (rng.getrandbits(18) << 42)


class Builder:
    """Events of one run. Stub phi values of track cases are aimed with the fill terms, which only shape the
    stimulus. Expected values come from the model alone."""

    def __init__(self, args, rng):
        self.args = args
        self.rng = rng
        self.n_qpt = args.qpt
        self.n_phi = args.phi
        self.half = args.qpt // 2
        self.rs = 16384 // args.phi
        self.banks = [tf_model.default_words(args.qpt), tf_model.software_words(args.qpt, args.phi)]
        self.configs = None
        self.events = []
        self.resets = []
        self.cycle = 20

    def bank_fields(self, bank):
        words = self.banks[bank]
        return words[0] & 0xFFFF, words[1] & 0xFFF, words[2] & 0xFFFF

    def aim(self, bank, r, x, position):
        """phi of a stub at radius r on the line through phi position (1/16 counts at the reference radius) at
        q/pT x (x units)."""
        g, _ = tf_model.bend_terms(self.configs[bank], r)
        return (position - (g * x >> 12)) >> 4

    def layer_r(self, layer, spread=30):
        return max(0, min(4095, LAYER_R[layer] + self.rng.randint(-spread, spread)))

    def add(self, stubs, bank=0, gap=0):
        self.cycle += gap * SLOT
        self.events.append({"first": self.cycle, "bank": bank, "stubs": stubs})
        self.cycle += SLOT

    def reset(self, offset, length):
        """A core reset offset cycles after the last event's lanes.first, during its readout. The event builder
        sends no event whose lane window meets the reset, so the next event follows after it."""
        start = self.events[-1]["first"] + offset
        self.resets.append((start, start + length))
        self.cycle = max(self.cycle, start + length + self.rng.randint(1, 40))

    def empty(self):
        return [[] for _ in range(N_LAYERS)]

    def random_stub(self, layer):
        return (self.layer_r(layer), self.rng.randint(-8192, 8191), self.rng.randint(-2048, 2047),
                self.rng.randint(-8, 7))

    def random_event(self, most):
        stubs = self.empty()
        for layer in range(N_LAYERS):
            for _ in range(self.rng.randint(0, most)):
                stubs[layer].append(self.random_stub(layer))
        return stubs

    def tracks(self, stubs, bank, count, x_range, phi_range, layers=range(N_LAYERS)):
        for _ in range(count):
            x = self.rng.randint(*x_range)
            position = self.rng.randint(*phi_range)
            for layer in layers:
                r = self.layer_r(layer, 10)
                phi = self.aim(bank, r, x, position)
                bend = round(r / 2000.0 * x / tf_model.X_UNITS / tf_model.BEND_K[layer])
                if -8192 <= phi < 8192:
                    stubs[layer].append((r, phi, self.rng.randint(-200, 200), max(-8, min(7, bend))))

    def x_max(self, bank):
        return self.half * self.bank_fields(bank)[2]

    def build(self):
        rng = self.rng
        n_stubs = self.args.stubs

        # Bank 1: the software bend windows, another reference radius and column width, and four layers
        b1 = self.banks[1]
        b1[tf_model.W_R_T] = 1100
        b1[tf_model.W_X_STEP] = max(1, b1[tf_model.W_X_STEP] - 300)
        b1[tf_model.W_CONTROL] = 0x103
        tf_model.set_window(b1, 5, 7, 20, 3)
        self.configs = [tf_model.decode(words) for words in self.banks]

        # Random stubs, both banks
        for bank in (0, 1, 0, 1):
            self.add(self.random_event(24), bank)

        # Tracks at x = 0 and at the array's edges
        for bank in (0, 1):
            stubs = self.empty()
            xm = self.x_max(bank)
            for x in (0, xm, -xm, xm - 1, -xm + 1, 1, -1):
                self.tracks(stubs, bank, 2, (x, x), (-100000, 100000))
            self.add(stubs, bank)

        # Row and column edges: lines through a row edge, at a column edge or anywhere
        for bank in (0, 1):
            stubs = self.empty()
            kr, r_t, x_step = self.bank_fields(bank)
            for layer in range(N_LAYERS):
                for _ in range(6):
                    row = rng.randint(0, self.n_phi - 1)
                    stubs[layer].append((r_t if layer == 3 else self.layer_r(layer), row * self.rs - 8192, 0,
                                         rng.randint(-8, 7)))
            for _ in range(8):
                row = rng.randint(0, self.n_phi)
                position = (row * self.rs - 8192) << 4
                edge = rng.randint(0, self.n_qpt) - self.half
                self.tracks(stubs, bank, 1, (edge * x_step, edge * x_step), (position, position))
            self.add(stubs, bank)

        # Stubs outside the array: far phi, extreme radius, closed bend window
        stubs = self.empty()
        for layer in range(N_LAYERS):
            stubs[layer].append((4095, 8191, 0, 0))
            stubs[layer].append((0, -8192, 0, 0))
            stubs[layer].append((4095, -8192, 0, 3))
            stubs[layer].append((0, 8191, 0, -3))
            stubs[layer].append((self.layer_r(layer), 8191, 0, 7))
        self.add(stubs, 1)
        stubs = self.empty()
        for layer in range(N_LAYERS):
            stubs[layer] += [(4095, 8191, 5, -8), (0, -8192, 5, 7)]
        self.tracks(stubs, 0, 3, (-self.x_max(0), self.x_max(0)), (-100000, 100000))
        self.add(stubs, 0)

        # Three or more stubs in one cell and layer
        stubs = self.empty()
        for layer in range(N_LAYERS):
            for repeat in (3, 4, 2, 5):
                stub = self.random_stub(layer)
                stubs[layer] += [stub] * repeat
        self.tracks(stubs, 0, 2, (-100, 100), (0, 0))
        for layer in range(N_LAYERS):
            stubs[layer] = stubs[layer] * 3
        self.add(stubs, 0)

        # Dense jets, one per lane, pushing the lanes past 64
        for bank in (0, 1):
            stubs = self.empty()
            xm = self.x_max(bank)
            self.tracks(stubs, bank, 10, (-xm, -xm // 4), (-20000, 20000))
            self.tracks(stubs, bank, 10, (xm // 4, xm), (-20000, 20000))
            self.add(stubs, bank, gap=1)

        # Full occupancy back to back, and the stubs past N_STUBS
        for bank in (0, 1, 0, 0):
            stubs = self.empty()
            for layer in range(N_LAYERS):
                stubs[layer] = [self.random_stub(layer) for _ in range(MAX_OBJ)]
            self.add(stubs, bank)
        stubs = self.random_event(MAX_OBJ)
        for layer in (0, 5):
            stubs[layer] = [self.random_stub(layer) for _ in range(max(0, n_stubs - 2))]
        self.add(stubs, 1, gap=2)

        # Core resets during a readout and just before the counts leave
        for offset, length in ((75, 3), (142, 1)):
            stubs = self.empty()
            self.tracks(stubs, 0, 80, (-self.x_max(0), self.x_max(0)), (-131072, 131071))
            for layer in range(N_LAYERS):
                stubs[layer] = stubs[layer][:MAX_OBJ]
            self.add(stubs, 0)
            self.add(self.random_event(30), 1)
            self.reset(offset, length)

        # More random events, a few sparse and a few jets
        for _ in range(self.args.random):
            bank = rng.randint(0, 1)
            stubs = self.random_event(rng.choice((4, 16, 64)))
            if rng.random() < 0.5:
                xm = self.x_max(bank)
                self.tracks(stubs, bank, rng.randint(1, 12), (-xm, xm), (-131072, 131071))
            for layer in range(N_LAYERS):
                rng.shuffle(stubs[layer])
                stubs[layer] = stubs[layer][:MAX_OBJ]
            self.add(stubs, bank, gap=rng.choice((0, 0, 0, 1)))

    def write_stim(self, path):
        end = self.cycle + 200
        with open(path, "w") as f:
            f.write(f"P {self.n_qpt} {self.n_phi} {self.args.stubs} {end}\n")
            for start, stop in self.resets:
                f.write(f"R {start} {stop}\n")
            for bank in (0, 1):
                for index, word in enumerate(self.banks[bank]):
                    f.write(f"K {bank} {index} {word:x}\n")
            for event in self.events:
                f.write(f"E {event['first']} {event['bank']}\n")
                for layer in range(N_LAYERS):
                    assert len(event["stubs"][layer]) <= MAX_OBJ
                    for index, (r, phi, z, bend) in enumerate(event["stubs"][layer]):
                        f.write(f"S {layer} {index} {stub_word(r, phi, z, bend, self.rng):x}\n")
            f.write("END\n")


def write_expected(builder, path):
    n_stubs = builder.args.stubs
    configs = [tf_model.decode(words) for words in builder.banks]
    with open(path, "w") as f:
        for number, event in enumerate(builder.events):
            kept = [[(i, r, phi, z, bend) for i, (r, phi, z, bend) in enumerate(layer[:n_stubs])]
                    for layer in event["stubs"]]
            excess = sum(max(0, len(layer) - n_stubs) for layer in event["stubs"])
            result = tf_model.hough(configs[event["bank"]], builder.n_qpt, builder.n_phi, kept)
            for lane, found in enumerate(result.lanes):
                for cand in found.candidates[:tf_model.LANE_TRACKS]:
                    cells = " ".join(f"{cand.hits[l]} {cand.ids[l][0]} {cand.ids[l][1]}" for l in range(N_LAYERS))
                    f.write(f"C {number} {lane} {cand.column} {cand.row} {cells}\n")
            counts = [found.count for found in result.lanes]
            truncated = [found.truncated for found in result.lanes]
            f.write(f"N {number} {excess} {result.overflow} {counts[0]} {counts[1]} {truncated[0]} {truncated[1]}\n")
        f.write("END\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--qpt", type=int, default=16)
    parser.add_argument("--phi", type=int, default=32)
    parser.add_argument("--stubs", type=int, default=64)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=12, help="extra random events")
    parser.add_argument("--smoke", action="store_true", help="stimulus only, no expected values")
    parser.add_argument("--out", required=True, help="output prefix")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    builder = Builder(args, rng)
    builder.build()
    builder.write_stim(args.out + ".stim")
    if not args.smoke:
        write_expected(builder, args.out + ".exp")
    print(f"gen_front: {len(builder.events)} events, {'no expected values' if args.smoke else 'expected from model'}")


if __name__ == "__main__":
    main()
