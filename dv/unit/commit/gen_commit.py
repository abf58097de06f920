#!/usr/bin/env python3
"""Write shadow images, strobe writes and their CRCs for the commit unit testbench."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import dpf_model as m  # noqa: E402

DIRECTED_IMAGES = 16
RANDOM_COMMITS = 200


def strobe_merge(old, data, strb, index):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return ((old & ~mask) | (data & mask)) & m.word_mask(index)


def image(rng, good):
    """Full write of all 256 shadow words, then a few strobe writes on top."""
    writes = [(i, rng.getrandbits(32), 0xF) for i in range(m.CFG_WORDS)]
    for _ in range(rng.randint(0, 6)):
        writes.append((rng.randrange(m.CFG_WORDS), rng.getrandbits(32), rng.randint(0, 15)))
    words = [0] * m.CFG_WORDS
    for index, data, strb in writes:
        words[index] = strobe_merge(words[index], data, strb, index)
    crc = m.words_crc(words)
    expected = crc if good else crc ^ (rng.getrandbits(32) or 1)
    return writes, words, crc, expected


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--regions", type=int, default=6)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed * 7919 + args.regions)

    lines = []
    default = m.default_words(args.regions)
    lines.append("P %d %d" % (args.regions, DIRECTED_IMAGES + RANDOM_COMMITS))
    lines.append("D " + " ".join("%08x" % w for w in default))
    lines.append("C %08x" % m.words_crc(default))

    # strobe writes on the default shadow
    shadow = list(default)
    strobe_lines = []
    for _ in range(40):
        index = rng.randrange(m.CFG_WORDS)
        data = rng.getrandbits(32)
        strb = rng.randint(0, 15)
        shadow[index] = strobe_merge(shadow[index], data, strb, index)
        strobe_lines.append("s %d %08x %d %08x" % (index, data, strb, shadow[index]))
    lines.append("S %d" % len(strobe_lines))
    lines += strobe_lines

    # directed images alternate good and bad, random ones pick at random
    for number in range(DIRECTED_IMAGES + RANDOM_COMMITS):
        good = number % 2 == 0 if number < DIRECTED_IMAGES else rng.random() < 0.6
        writes, words, crc, expected = image(rng, good)
        lines.append("I %d %d %08x %08x %d" % (number, int(good), crc, expected, len(writes)))
        lines += ["w %d %08x %d" % write for write in writes]
        lines.append("M " + " ".join("%08x" % w for w in words))
    lines.append("E")

    with open(args.out + ".data", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("gen_commit: %d images, seed %d" % (DIRECTED_IMAGES + RANDOM_COMMITS, args.seed))


if __name__ == "__main__":
    main()
