#!/usr/bin/env python3
"""Write the files of the chain test: the track finder's stimulus and expected output, and Dahlia-PF's stimulus
(its track links fed with the track finder's predicted frames) and expected output."""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import dpf_model as dpf  # noqa: E402
import tf_model as m  # noqa: E402
from tf_gen import pad, require  # noqa: E402
from tf_stim import Scenario  # noqa: E402

# Dahlia-PF's markers run 18 BX behind, so a track finder header at S + 199 arrives at S' + 1 of the same BX
DELAY = 18 * m.BX_CYCLES
TRACK_LINKS = 2


def track_finder(out, seed):
    """Physics and pile-up events, then back-to-back events with 64 tracks on each link."""
    sc = Scenario(m.Build(16, 32, 64, 72), seed, "chain test, track finder side")
    sc.start()
    r = sc.rng
    words = {m.W_CONTROL: 4, m.W_CHI2_CUT: (1 << 24) - 1, m.W_Z0_MAX: 0xFFFF}
    at = sc.commit(sc.slot_start(20), list(words.items()))
    boundary = sc.apply_boundary(at)
    require(boundary is not None, "commit boundary open")
    first_full = sc.slot_after(boundary)
    n = first_full + 8
    for k in range(n):
        if k < first_full:
            tracks = [sc.physics.track(pt_min=3.0) for _ in range(r.randint(1, 8))] + sc.physics.pileup(
                r.randint(0, 40))
            layers = sc.physics.event(tracks, noise=r.randint(0, 4))
        else:
            tracks = [sc.physics.track(pt_min=3.0, pt_max=20.0, charge=1 - 2 * (i % 2)) for i in range(64)]
            layers = pad(sc, sc.physics.event(tracks))
        sc.send_event(k, layers, (0x4400 + k) & 0xFFFF)
    # Dahlia-PF sends an event's last word 324 cycles after the track finder's header
    sc.finish(tail=DELAY + dpf.DEADLINE + 245 + 2)
    model = sc.run(out, "tf")
    events = [e for e in model.events if not e.lost]
    require(any(e.result.counts["tracks"] == [64, 64] for e in events), "no event with 64 tracks per link")
    return sc, model, events


def dahlia(out, sc, model, events):
    """Dahlia-PF's stimulus: the track finder's predicted frames on links 0 and 1, empty frames elsewhere."""
    build = dpf.Build(6, 24, 72)
    stim = dpf.Stimulus(build)
    stim.comments.append("chain test, Dahlia-PF side")
    for cycle, core, apb in sc.stim.resets:
        stim.reset(cycle, core, apb)
    stim.timing(sc.stim.timing_start + DELAY)
    tracks = {}
    for event in events:
        header = event.header_cycle
        tracks[header - 1] = sum(event.result.counts["tracks"])
        for link in range(TRACK_LINKS):
            words = event.result.tracks[link]
            stim.word(header, link, int(not words), model.header_word(event, link))
            for j, word in enumerate(words):
                stim.word(header + 1 + j, link, int(j == len(words) - 1), word)
        for link in range(TRACK_LINKS, dpf.N_LINKS):
            stim.word(header, link, 1, dpf.header_word(link, 0, event.bx, event.event_id))
    stim.end = sc.stim.end
    cycle = stim.end - 60
    for addr in (dpf.REG_CNT_EVENTS, dpf.REG_CNT_DROPS, dpf.REG_CNT_LINK_BASE, dpf.REG_CNT_LINK_BASE + 4):
        stim.read(cycle, addr)
        cycle += 4
    dmodel = dpf.Model(stim)
    dmodel.run()

    frames = 0
    for event in dmodel.events:
        if event.fate != "F":
            continue
        frames += 1
        for words, _ in event.results.values():
            trailer = words[64]
            require((trailer >> 36) & 0x3F == 0, "Dahlia-PF's model flags a track link in the slot at %d"
                    % event.start)
        require(event.input_count() == tracks.get(event.start, -1),
                "Dahlia-PF's model counts %d input objects in the slot at %d" % (event.input_count(), event.start))
    framed = {e.start for e in dmodel.events if e.fate == "F"}
    for event in events:
        start = event.header_cycle - 1
        if build.last_cycle(start) <= stim.end - 2:
            require(start in framed, "Dahlia-PF's model has no frame for the slot at %d" % start)
        elif sum(event.result.counts["tracks"]):
            raise AssertionError("tracks of the slot at %d arrive too late to be checked" % start)
    with open(os.path.join(out, "dpf.stim"), "w") as handle:
        handle.write("\n".join(stim.lines()) + "\n")
    with open(os.path.join(out, "dpf.exp"), "w") as handle:
        handle.write("\n".join(["# " + c for c in stim.comments] + dmodel.expected_lines()) + "\n")
    return frames


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=2718)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    sc, model, events = track_finder(args.out, args.seed)
    frames = dahlia(args.out, sc, model, events)
    print("chain: %d track finder events, %d Dahlia-PF frames, %d tracks, %d cycles" % (
        len(events), frames, sum(sum(e.result.counts["tracks"]) for e in events), sc.stim.end + 1))


if __name__ == "__main__":
    main()
