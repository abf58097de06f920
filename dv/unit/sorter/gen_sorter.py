#!/usr/bin/env python3
"""Write region candidate records and expected output frames for the sorter unit testbench."""

import argparse
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

import dpf_model as m  # noqa: E402

SORT_LAT = 24
FIRST_EVENT = 40
RESET_CYCLES = 8


class Event:
    def __init__(self, build, name):
        self.build = build
        self.name = name
        self.cands = [{} for _ in range(build.n_regions)]
        self.trunc = [0] * build.n_regions
        self.pileup = [0] * build.n_regions
        self.tag = {"event_id": 0, "bx": 0, "bank": 0, "epoch": 0, "link_flags": 0, "timing_err": 0,
                    "id_learned": 0, "drops": 0, "outside": 0}
        self.start = None
        self.lost = False

    def expected(self):
        build = self.build
        output, region_trunc, sector_trunc = m.sort_event(self.cands, build)
        boundary = m.boundary_counts(self.cands)
        counts = {
            "drops": self.tag["drops"], "outside": self.tag["outside"],
            "regz_trunc": sum(self.trunc), "pileup": sum(self.pileup), "boundary": sum(boundary),
            "region_trunc": sum(region_trunc), "sector_trunc": sum(sector_trunc),
            "regz": self.trunc, "region": region_trunc, "sector": sector_trunc,
        }
        flags = [tuple(bool(self.tag["link_flags"] >> (3 * link + bit) & 1) for bit in range(3))
                 for link in range(m.N_LINKS)]
        tag = {"event_id": self.tag["event_id"], "bx": self.tag["bx"], "epoch": self.tag["epoch"], "flags": flags,
               "timing_err": self.tag["timing_err"], "learned": self.tag["id_learned"]}
        words = m.frame(output, tag, counts, build)
        causes = [counts[k] for k in ("drops", "outside", "regz_trunc", "region_trunc", "sector_trunc", "pileup",
                                      "boundary")]
        return words, causes

    def lost_count(self):
        words, _ = self.expected()
        return (words[64] >> 52) & 0x3FF


# Candidate makers

def slot_kind(slot, build):
    if slot < build.n_trk:
        return "trk"
    if slot < build.n_trk + m.N_HAD:
        return "had"
    if slot < build.n_trk + m.N_HAD + m.N_EM:
        return "em"
    return "mu"


def make_cand(rng, slot, build, pt, halo=False, removed=False):
    """Candidate as the linker forms it. A linked object on the other side of a boundary lowers the object count by
    one, and a halo candidate counts only the home object that it carries."""
    kind = slot_kind(slot, build)
    eta = rng.randint(-512, 511)
    phi = rng.randint(0, 1023)
    z0 = rng.randint(-512, 511)
    if kind == "trk":
        ctype = rng.choice((m.CT_CHARGED, m.CT_CHARGED, m.CT_ELECTRON, m.CT_MUON))
        linked = ctype != m.CT_CHARGED or rng.random() < 0.3
        nobj = int(not halo) + int(linked and rng.random() < 0.7)
        cand = m.Cand(ctype, pt, eta, phi, z0, nobj, slot, halo=halo)
    elif kind == "had":
        cand = m.Cand(m.CT_NEUTRAL, pt, eta, phi, 0, int(not halo), slot, halo=halo)
    elif kind == "em":
        cand = m.Cand(m.CT_PHOTON, pt, eta, phi, 0, int(not halo), slot, halo=halo)
    else:
        cand = m.Cand(m.CT_MUON, pt, eta, phi, 0, int(not halo), slot, halo=halo)
    cand.removed = removed
    return cand


def pileup_count(cands):
    return sum(c.nobj for c in cands.values() if c.removed and not c.halo)


def n_cand(build):
    return build.n_trk + m.N_HAD + m.N_EM + m.N_MU


def random_pt(rng, style):
    if style == "narrow":
        return rng.randint(0, 7)
    if style == "wide":
        return rng.randint(0, 0xFFFF)
    return rng.choice((rng.randint(0, 40), rng.randint(0, 400), rng.randint(0, 0xFFFF)))


def random_event(rng, build, name):
    event = Event(build, name)
    style = rng.choice(("narrow", "wide", "mixed", "mixed"))
    load = rng.choice(("empty", "light", "medium", "heavy", "full"))
    fill = {"empty": 0.0, "light": 0.1, "medium": 0.35, "heavy": 0.7, "full": 1.0}[load]
    for r in range(build.n_regions):
        for slot in range(n_cand(build)):
            if rng.random() >= fill:
                continue
            halo = rng.random() < 0.15
            removed = rng.random() < 0.12
            event.cands[r][slot] = make_cand(rng, slot, build, random_pt(rng, style), halo, removed)
        event.pileup[r] = pileup_count(event.cands[r]) + rng.choice((0, 0, 3))
        event.trunc[r] = rng.choice((0, 0, 0, rng.randint(0, 20), rng.randint(100, 200)))
    randomize_tag(rng, event)
    fit_lost(rng, event)
    return event


def randomize_tag(rng, event):
    event.tag.update({
        "event_id": rng.randint(0, 0xFFFF), "bx": rng.randint(0, 0xFFF), "bank": rng.randint(0, 1),
        "epoch": rng.randint(0, 255), "link_flags": rng.choice((0, 0, rng.randint(0, 0x7FFF))),
        "timing_err": rng.randint(0, 1), "id_learned": rng.randint(0, 1),
        "drops": rng.choice((0, rng.randint(0, 40), rng.randint(0, 300))),
        "outside": rng.choice((0, rng.randint(0, 40), rng.randint(0, 300))),
    })


def fit_lost(rng, event):
    # the trailer holds an exact lost count of at most 1023, so trim the inputs until it fits
    while event.lost_count_safe() > 1023:
        if event.tag["drops"] or event.tag["outside"]:
            event.tag["drops"] //= 2
            event.tag["outside"] //= 2
            continue
        if any(event.trunc) or any(p > 0 for p in event.pileup):
            event.trunc = [t // 2 for t in event.trunc]
            event.pileup = [p // 2 for p in event.pileup]
            continue
        r = max(range(event.build.n_regions), key=lambda i: len(event.cands[i]))
        event.cands[r].pop(rng.choice(sorted(event.cands[r])))


def _lost_count_safe(self):
    try:
        return self.lost_count()
    except m.ModelAmbiguity:
        return 1024


Event.lost_count_safe = _lost_count_safe


# Directed events

def directed(rng, build):
    events = []
    nr = build.n_regions
    nc = n_cand(build)

    event = Event(build, "empty")
    events.append(event)

    event = Event(build, "empty_with_counts")
    event.tag.update({"event_id": 0xFFFF, "bx": 0xFFF, "epoch": 0xFF, "drops": 17, "outside": 5,
                      "link_flags": 0x7FFF, "timing_err": 1, "id_learned": 1, "bank": 1})
    event.trunc = [3] * nr
    events.append(event)

    event = Event(build, "ties_all_equal")
    for r in range(nr):
        for slot in rng.sample(range(nc), 20):
            event.cands[r][slot] = make_cand(rng, slot, build, 100)
    events.append(event)

    event = Event(build, "ties_two_levels")
    for r in range(nr):
        for slot in range(nc):
            if rng.random() < 0.5:
                event.cands[r][slot] = make_cand(rng, slot, build, rng.choice((50, 51)))
    events.append(event)

    event = Event(build, "ties_region_boundary")
    for r in range(nr):
        for slot in range(nc):
            event.cands[r][slot] = make_cand(rng, slot, build, 7 if slot % 3 else 9)
    fit_lost(rng, event)
    events.append(event)

    event = Event(build, "region_over_32")
    for slot in range(nc):
        event.cands[nr - 1][slot] = make_cand(rng, slot, build, rng.randint(1, 1000))
    events.append(event)

    event = Event(build, "region_over_32_lowest")
    for slot in range(50):
        event.cands[0][slot % nc] = make_cand(rng, slot % nc, build, 1000 - slot)
    events.append(event)

    event = Event(build, "sector_over_64")
    for r in range(nr):
        for slot in rng.sample(range(nc), 20):
            event.cands[r][slot] = make_cand(rng, slot, build, rng.randint(0, 0xFFFF))
    events.append(event)

    event = Event(build, "all_full")
    for r in range(nr):
        for slot in range(nc):
            event.cands[r][slot] = make_cand(rng, slot, build, rng.randint(0, 0xFFFF))
    fit_lost(rng, event)
    events.append(event)

    event = Event(build, "halo_and_removed_high")
    for r in range(nr):
        for slot in range(nc):
            if slot % 2:
                event.cands[r][slot] = make_cand(rng, slot, build, 0xFFFF - slot, halo=True, removed=slot % 4 == 1)
            elif slot % 3 == 0:
                event.cands[r][slot] = make_cand(rng, slot, build, 0xFFF0 - slot, removed=True)
            elif slot % 3 == 1:
                event.cands[r][slot] = make_cand(rng, slot, build, rng.randint(0, 300))
        event.pileup[r] = pileup_count(event.cands[r])
    fit_lost(rng, event)
    events.append(event)

    event = Event(build, "only_halo_removed")
    for r in range(nr):
        for slot in range(build.n_trk):
            event.cands[r][slot] = make_cand(rng, slot, build, 500, halo=bool(slot % 2), removed=not slot % 2)
        event.pileup[r] = pileup_count(event.cands[r])
    events.append(event)

    # halo candidates of every type, every one carrying a home object where its type allows
    event = Event(build, "halo_carrying_home")
    for r in range(nr):
        for slot in range(nc):
            if rng.random() < 0.6:
                event.cands[r][slot] = make_cand(rng, slot, build, rng.randint(0, 0xFFFF), halo=True,
                                                 removed=rng.random() < 0.3)
                if slot < build.n_trk:
                    event.cands[r][slot].nobj = 1
        event.pileup[r] = pileup_count(event.cands[r])
    fit_lost(rng, event)
    events.append(event)

    # halo candidates alone in the event, none of them output
    event = Event(build, "boundary_only")
    for r in range(nr):
        for slot in range(0, build.n_trk, 2):
            event.cands[r][slot] = make_cand(rng, slot, build, 0xFFFF, halo=True, removed=slot % 4 == 2)
            event.cands[r][slot].nobj = 1
    events.append(event)

    event = Event(build, "pt_extremes")
    for r in range(nr):
        for slot in rng.sample(range(nc), 12):
            event.cands[r][slot] = make_cand(rng, slot, build, rng.choice((0, 0, 1, 0xFFFF, 0xFFFE)))
    events.append(event)

    event = Event(build, "trailer_saturation")
    event.trunc = [0] * nr
    event.trunc[0] = 200
    event.trunc[nr - 1] = 127
    if nr > 2:
        event.trunc[1] = 128
    events.append(event)

    event = Event(build, "last_region_only")
    for slot in range(5):
        event.cands[nr - 1][slot] = make_cand(rng, slot, build, 10 + slot)
    events.append(event)

    event = Event(build, "one_per_region")
    for r in range(nr):
        event.cands[r][nc - 1] = make_cand(rng, nc - 1, build, 300 + r)
    events.append(event)

    # a full event straight after an empty one and back
    for name in ("full_after_empty", "empty_after_full"):
        event = Event(build, name)
        if name == "full_after_empty":
            for r in range(nr):
                for slot in range(nc):
                    event.cands[r][slot] = make_cand(rng, slot, build, rng.randint(1, 60000))
            fit_lost(rng, event)
        events.append(event)

    for event in events:
        if event.name not in ("empty", "empty_with_counts", "trailer_saturation"):
            randomize_tag(rng, event)
            event.tag["drops"] = rng.randint(0, 9)
            event.tag["outside"] = rng.randint(0, 9)
            fit_lost(rng, event)
    return events


# Files

def record_lines(event, build):
    lines = []
    lanes = build.lanes
    for r in range(build.n_regions):
        lane = r % lanes
        i = r // lanes
        cycle = event.start + m.BX_CYCLES * i
        last = int(r + lanes >= build.n_regions)
        tag = event.tag
        cands = event.cands[r]
        lines.append((cycle, lane, "V %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d" % (
            cycle, lane, r, last, event.trunc[r], event.pileup[r], len(cands),
            tag["event_id"], tag["bx"], tag["bank"], tag["epoch"], tag["link_flags"], tag["timing_err"],
            tag["id_learned"], tag["drops"], tag["outside"])))
        for slot in sorted(cands):
            c = cands[slot]
            lines.append((cycle, lane, "C %d %d %d %d %d %d %d %d %d" % (
                slot, c.ctype, int(c.halo), int(c.removed), c.nobj, c.pt, c.eta & 0x3FF, c.phi, c.z0 & 0x3FF)))
    return lines


def last_record(event, build):
    return event.start + m.BX_CYCLES * (build.lane_regions - 1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--regions", type=int, default=6)
    parser.add_argument("--tracks", type=int, default=24)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--events", type=int, default=500)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    build = m.Build(args.regions, args.tracks, 72)
    rng = random.Random(args.seed * 1000 + args.regions * 40 + args.tracks)

    # directed events, then random ones, back to back; then a run cut by a reset
    events = directed(rng, build)
    events += [random_event(rng, build, "random%d" % i) for i in range(args.events)]
    cycle = FIRST_EVENT
    for event in events:
        event.start = cycle
        cycle += m.SLOT_CYCLES
    resets = [(0, RESET_CYCLES)]

    cut = [random_event(rng, build, "cut%d" % i) for i in range(4)]
    cycle = last_record(events[-1], build) + 89 + 200
    for event in cut:
        event.start = cycle
        cycle += m.SLOT_CYCLES
    # the reset lands while cut1 is in the sorter and cut0 is being sent
    reset_start = last_record(cut[0], build) + SORT_LAT + 30
    resets.append((reset_start, reset_start + 3))
    for event in cut:
        if event.start <= reset_start + 3 and last_record(event, build) + 89 >= reset_start:
            event.lost = True
    for event in cut:
        if event.start <= reset_start + 3:
            continue
        event.start = max(event.start, reset_start + 3 + 20)
    starts = [event.start for event in cut if not event.lost]
    for a, b in zip(starts, starts[1:]):
        if b - a < m.SLOT_CYCLES:
            raise AssertionError("events after the reset overlap")
    # records of lost events are only sent up to the reset
    events += cut
    end = max(last_record(e, build) + 89 for e in events) + 40

    stim = ["P %d %d %d %d" % (build.n_regions, build.n_trk, end, len(events))]
    for start, stop in resets:
        stim.append("R %d %d" % (start, stop))
    records = []
    for event in events:
        for cycle, lane, line in record_lines(event, build):
            if event.lost and cycle >= resets[-1][0]:
                continue
            records.append((cycle, lane, line))
    records.sort(key=lambda item: (item[0], item[1]))
    stim += [line for _, _, line in records]
    stim.append("E")

    exp = []
    checked = 0
    for event in events:
        words, causes = event.expected()
        first = last_record(event, build) + SORT_LAT
        # words that left before the reset are still seen, the rest of the frame is not
        for i, word in enumerate(words):
            if not event.lost or first + i < resets[-1][0]:
                exp.append("W %d %d %d %016x" % (first + i, int(i == 0), int(i == 65), word))
        if event.lost:
            continue
        tag = event.tag
        exp.append("D %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d" % (
            first + 65, tag["event_id"], tag["bx"], tag["bank"], tag["epoch"], tag["link_flags"],
            tag["timing_err"], tag["id_learned"], tag["drops"], tag["outside"], *causes))
        checked += 1
    exp.append("E")

    with open(args.out + ".stim", "w") as handle:
        handle.write("\n".join(stim) + "\n")
    with open(args.out + ".exp", "w") as handle:
        handle.write("\n".join(exp) + "\n")
    print("gen_sorter: %d events (%d checked, %d cut by reset), r%d t%d seed %d" % (
        len(events), checked, sum(e.lost for e in events), build.n_regions, build.n_trk, args.seed))


if __name__ == "__main__":
    main()
