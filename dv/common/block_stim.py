"""Scenario schedule of a companion block on the slot grid of its lock, and the scenario pieces both blocks share.

A block subclasses Scenario with its model class, its stimulus class and its own traffic. Cycles are absolute.
slot_start(k) is the start S of the k-th processed slot after the lock that start() sets up. APB transfers are kept
at least three cycles apart and moved later when a cycle is taken, unless exact=True. commit_plan() gives the drain
end, the copy end and the decision cycle of a COMMIT from the commits the scenario has made.
"""

import copy
import os
import random

import block_model as bm
import stimulus


class ScenarioError(AssertionError):
    """The model shows that a scenario misses what it was written to cover."""


def require(condition, text):
    if not condition:
        raise ScenarioError(text)


def event_id(base, k):
    return (base + k) & 0xFFFF


class Scenario:
    """Traffic, APB and reset schedule of one test, on the slot grid of the first lock."""

    model_class = None
    stimulus_class = None

    def __init__(self, build, seed, comment):
        self.build = build
        self.stim = self.stimulus_class(build)
        self.stim.comments.append(comment)
        self.rng = random.Random(seed)
        self.lock = None
        self.apb_cycles = set()
        self.shadow = self.default_words()
        self.last_activity = 0
        self.epochs = {}
        self.flips = []

    # block

    def default_words(self):
        return list(self.model_class.defaults_for(self.build))

    @property
    def header_delay(self):
        return self.model_class.delay_for(self.build)

    @property
    def frame_words(self):
        return self.model_class.frame_words_for(self.build)

    @property
    def copy_words(self):
        return self.model_class.CFG_WORDS

    # schedule

    def start(self, release=8, timing=20):
        """Both resets from cycle 0 to release - 1, and the timing source from cycle timing."""
        self.stim.reset(0, 1, 1)
        self.stim.reset(release, 0, 0)
        self.stim.timing(timing)
        self.lock = timing

    def reset(self, cycle, core, apb, length=5):
        """A reset pulse on rst_core, rst_apb or both for length cycles from cycle. Either reset aborts a pending
        commit, and a core reset also loses the events that a flip before it left in flight."""
        self.stim.reset(cycle, core, apb)
        self.stim.reset(cycle + length, 0, 0)
        self.last_activity = max(self.last_activity, cycle + length)
        if apb:
            self.apb_cycles.update(range(cycle, cycle + length))
            self.shadow = self.default_words()
        if core:
            self.flips = [(access, boundary) for access, boundary in self.flips if access >= cycle + length]
        elif apb:
            self.flips = [(access, boundary) for access, boundary in self.flips
                          if access >= cycle + length or boundary <= cycle]

    def timing(self, cycle):
        """Restart the timing source at cycle; later slots follow lock(cycle)."""
        self.stim.timing(cycle)

    def relock(self, cycle):
        """Use the slot grid of a lock at cycle for slot_start and slot_bx from now on."""
        self.lock = cycle

    def marker(self, cycle, bx, orbit):
        self.stim.marker_override(cycle, bx, orbit)
        self.last_activity = max(self.last_activity, cycle)

    def slot_start(self, k):
        return self.lock + bm.SLOT_CYCLES * (k + 1)

    def slot_bx(self, k):
        return ((k + 1) * bm.SLOT_BX) % self.build.orbit_bx

    def slot_of(self, cycle):
        return (cycle - self.lock) // bm.SLOT_CYCLES - 1

    def slot_after(self, cycle):
        """First slot whose start is at or after cycle."""
        return max(0, -(-(cycle - self.lock) // bm.SLOT_CYCLES) - 1)

    def boundary_after(self, cycle):
        """First orbit boundary at or after cycle."""
        period = self.build.orbit_cycles
        n = max(1, -(-(cycle - self.lock) // period))
        return self.lock + n * period

    def finish(self, tail=0):
        """End of run: the last event sent is out, with tail cycles more."""
        self.stim.end = self.last_activity + self.header_delay + self.frame_words + bm.SLOT_CYCLES + 2 + tail

    # APB

    def apb_free(self, cycle):
        return not any(abs(c - cycle) < bm.APB_SPACING for c in self.apb_cycles)

    def _free(self, cycle, exact):
        while not self.apb_free(cycle):
            if exact:
                raise ValueError("APB cycle %d is taken" % cycle)
            cycle += 1
        self.apb_cycles.add(cycle)
        self.last_activity = max(self.last_activity, cycle)
        return cycle

    def write(self, cycle, addr, data, strb=0xF, exact=False):
        """APB write with its access phase in cycle (or the next free cycle). Returns the transfer."""
        return self.stim.write(self._free(cycle, exact), addr, data, strb)

    def read(self, cycle, addr, exact=False):
        return self.stim.read(self._free(cycle, exact), addr)

    def shadow_write(self, cycle, index, data, strb=0xF, exact=False):
        op = self.write(cycle, self.model_class.SHADOW_BASE + 4 * index, data, strb, exact)
        mask = 0
        for byte in range(4):
            if strb >> byte & 1:
                mask |= 0xFF << (8 * byte)
        self.shadow[index] = ((self.shadow[index] & ~mask) | (data & mask)) & self.model_class.word_mask(index)
        return op

    def commit_plan(self, access):
        """(drain end, copy end, decision cycle) of a COMMIT accepted in access. The events of the bank that the
        last flip left are in flight up to the header of the slot before the flip."""
        drain = access + 1
        for _, boundary in self.flips:
            if boundary <= access:
                drain = max(drain, boundary - bm.SLOT_CYCLES + self.header_delay + 1)
        copy_end = drain + self.copy_words
        return drain, copy_end, self.boundary_after(copy_end + 1) - 1

    def apply_boundary(self, access):
        """Orbit boundary at which a commit accepted in access applies or is rejected."""
        return self.commit_plan(access)[2] + 1

    def commit(self, cycle, words, good=True, exact=False):
        """Shadow writes of (index, value) pairs, EXPECTED_CRC and COMMIT from cycle on, or with exact the COMMIT
        in cycle and the writes before it. A bad commit gets a CRC with one bit flipped. Returns the COMMIT
        access cycle."""
        if exact:
            cycle -= bm.APB_SPACING * (len(words) + 1)
        for index, value in words:
            cycle = self.shadow_write(cycle, index, value, exact=exact).cycle + bm.APB_SPACING
        crc = self.model_class.words_crc(self.shadow)
        if not good:
            crc ^= 1 << self.rng.randrange(32)
        cycle = self.write(cycle, bm.REG_EXPECTED_CRC, crc, exact=exact).cycle + bm.APB_SPACING
        op = self.write(cycle, bm.REG_CTRL, 1, exact=exact)
        if good:
            self.flips.append((op.cycle, self.apply_boundary(op.cycle)))
        return op.cycle

    def commit_done(self, access):
        """First cycle after the commit accepted in access: the orbit boundary of its decision."""
        return self.apply_boundary(access)

    def counters(self):
        model = self.model_class
        return sorted(model.EVENT_COUNTERS) + [model.REG_CNT_TIMING, model.REG_CNT_APPLIED,
                                               model.REG_CNT_COMMITS_REJECTED]

    def read_counters(self, cycle):
        for addr in self.counters():
            cycle = self.read(cycle, addr).cycle + bm.APB_SPACING
        return cycle

    def read_ids(self, cycle):
        for addr in (bm.REG_ID, bm.REG_BUILD0, bm.REG_BUILD1, bm.REG_STATUS):
            cycle = self.read(cycle, addr).cycle + bm.APB_SPACING
        return cycle

    # links

    def header(self, link, count, bx, event_id):
        return ((count & 0xFF) | ((bx & 0xFFF) << 32) | ((event_id & 0xFFFF) << 44) |
                (self.model_class.link_type(link) << 60))

    def put(self, cycle, link, eoe, word):
        self.stim.word(cycle, link, eoe, word)
        self.last_activity = max(self.last_activity, cycle)

    def send(self, k, link, words, event_id, offset=0, count=None, bx=None, eoe=True, gap_after=None):
        """Header at S + offset and its object words in the following cycles, eoe on the last word. Returns the
        cycle after the last word."""
        start = self.slot_start(k) + offset
        count = len(words) if count is None else count
        bx = self.slot_bx(k) if bx is None else bx
        self.put(start, link, int(eoe and not words), self.header(link, count, bx, event_id))
        cycle = start + 1
        for i, word in enumerate(words):
            if gap_after is not None and i == gap_after:
                cycle += 1
            self.put(cycle, link, int(eoe and i == len(words) - 1), word)
            cycle += 1
        return cycle

    def expect_epoch(self, k, epoch):
        """The event of slot k must carry this epoch; run() checks it."""
        self.epochs[self.slot_start(k)] = epoch

    # output

    def run(self, out_dir, name):
        """Runs the model and writes NAME.stim and NAME.exp into out_dir. Returns the model."""
        model = self.model_class(self.stim)
        model.run()
        for event in model.events:
            if event.start in self.epochs and event.epoch != self.epochs[event.start]:
                raise AssertionError("slot at %d carries epoch %d, planned %d" % (event.start, event.epoch,
                                                                                 self.epochs[event.start]))
        os.makedirs(out_dir, exist_ok=True)
        with open(os.path.join(out_dir, name + ".stim"), "w") as handle:
            handle.write("\n".join(self.stim.lines()) + "\n")
        with open(os.path.join(out_dir, name + ".exp"), "w") as handle:
            handle.write("\n".join(["# " + c for c in self.stim.comments] + self.expected_comments(model) +
                                   model.expected_lines()) + "\n")
        return model

    def expected_comments(self, model):
        """Comment lines of the expected file after the scenario's own."""
        return []


# Scenario pieces

def probe(sc, centre, registers, parity=0, reach=4, first=0):
    """Reads every third cycle from centre - reach to centre + reach, on the cycles of one phase, taking the
    registers in turn from registers[first]. Cycles too close to another transfer are skipped."""
    reads = []
    for cycle in range(centre - reach, centre + reach + 1):
        if (cycle - centre - parity) % bm.APB_SPACING or not sc.apb_free(cycle):
            continue
        reads.append(sc.read(cycle, registers[(first + len(reads)) % len(registers)], exact=True))
    return reads


def require_all_checked(sc):
    unchecked = ["%03x in cycle %d" % (op.addr, op.cycle) for op in sc.stim.apb if not op.write and op.data is None]
    require(not unchecked, "reads left unchecked: " + ", ".join(unchecked[:8]))


def next_marker(sc, cycle):
    """First orbit marker of the timing source at or after cycle."""
    period = sc.build.orbit_cycles
    return sc.stim.timing_start + -(-(cycle - sc.stim.timing_start) // period) * period


def counter_changes(sc, counters):
    """Cycles from which each counter shows a new value, from a model run of the stimulus as it stands."""
    trial = copy.deepcopy(sc.stim)
    trial.end = sc.last_activity + sc.header_delay + sc.frame_words + bm.SLOT_CYCLES
    model = sc.model_class(trial)
    model.run()
    candidates = {event.header_cycle + 1 for event in model.events}
    candidates |= {cycle + 1 for cycle in model.marker_errors}
    candidates |= {cycle + 1 for cycle, _ in model.decisions}
    changes = {}
    for addr in counters:
        changes[addr] = [cycle for cycle in sorted(candidates)
                         if model._counter(addr, cycle) != model._counter(addr, cycle - 1)]
    return changes


def apb_timing(sc, traffic, probe_word, fixed=()):
    """Transfers at the minimum spacing, reads of every register class whose value changes in their decode or their
    completion cycle, and rst_apb and rst_core in the decode cycle, in the completion cycle and just before a
    decode.

    traffic(sc, k) sends the event of slot k, and the 60 slots of traffic together must change every event counter
    but those in fixed, which the build cannot change. probe_word is a configuration word that takes the values
    written here."""
    model = sc.model_class
    live_probe = model.LIVE_BASE + 4 * probe_word
    shadow_probe = model.SHADOW_BASE + 4 * probe_word
    sc.start()
    r = sc.rng
    gap = bm.APB_SPACING
    sc.write(10, bm.REG_IRQ_MASK, 0xF, exact=True)
    runs = []
    triplets = []
    resets = []

    def run_of(accesses):
        ops = []
        for access, write, addr, data in accesses:
            if write:
                ops.append(sc.write(access, addr, data, exact=True))
            else:
                ops.append(sc.read(access, addr, exact=True))
        runs.append(ops)
        return ops

    def triplet(addr, change, case):
        """Reads of addr in the access cycles A - gap, A and A + gap, where the value changes from A (decode) or
        from A + 1 (completion)."""
        access = change if case == "decode" else change - 1
        ops = [sc.read(access + gap * i, addr, exact=True) for i in (-1, 0, 1)]
        triplets.append((addr, case, change, ops))

    # back-to-back at the minimum spacing: read, write and read of the same register, then constants
    cycle = 40
    written = []
    for addr, value in ((shadow_probe, 77), (bm.REG_EXPECTED_CRC, 0x1234ABCD), (bm.REG_IRQ_MASK, 0x5)):
        ops = run_of([(cycle, False, addr, None), (cycle + gap, True, addr, value),
                      (cycle + 2 * gap, False, addr, None)])
        written.append((ops, value))
        cycle += 3 * gap
    sc.shadow[probe_word] = 77
    run_of([(cycle + gap * i, write, addr, 0) for i, (write, addr) in enumerate(
        ((False, bm.REG_ID), (False, bm.REG_BUILD0), (False, bm.REG_BUILD1), (False, bm.REG_CTRL), (True, bm.REG_ID),
         (False, bm.REG_ID), (True, bm.REG_STATUS), (False, bm.REG_STATUS), (False, bm.REG_IRQ_STATUS),
         (False, bm.REG_IRQ_MASK), (False, live_probe)))])

    # commits whose copy end and decision fall on reads of LAST_CRC, STATUS, LIVE, IRQ_STATUS and the commit
    # counters
    plan = [(True, (bm.REG_LAST_CRC, "decode"), (bm.REG_STATUS, "decode")),
            (True, (bm.REG_LAST_CRC, "completion"), (bm.REG_STATUS, "completion")),
            (True, (bm.REG_STATUS, "decode"), (live_probe, "decode")),
            (True, (bm.REG_STATUS, "completion"), (live_probe, "completion")),
            (True, None, (bm.REG_IRQ_STATUS, "decode")),
            (True, None, (bm.REG_IRQ_STATUS, "completion")),
            (True, None, (model.REG_CNT_APPLIED, "decode")),
            (True, None, (model.REG_CNT_APPLIED, "completion")),
            (False, None, (model.REG_CNT_COMMITS_REJECTED, "decode")),
            (False, None, (model.REG_CNT_COMMITS_REJECTED, "completion"))]
    decisions = []
    now = sc.slot_start(2)
    for index, (good, at_copy, at_decision) in enumerate(plan):
        boundary = sc.boundary_after(now + sc.copy_words + 500)
        copy_end = boundary - 200
        at = sc.commit(copy_end - sc.copy_words - 1, [(probe_word, 100 + 50 * index)], good=good, exact=True)
        _, planned_copy, decision = sc.commit_plan(at)
        require(planned_copy == copy_end, "the copy of the COMMIT in cycle %d does not end in cycle %d" %
                (at, copy_end))
        decisions.append((decision, good))
        if at_copy is not None:
            triplet(at_copy[0], copy_end + 1, at_copy[1])
        triplet(at_decision[0], decision + 1, at_decision[1])
        sc.write(decision + 40, bm.REG_IRQ_STATUS, bm.IRQ_APPLIED | bm.IRQ_REJECTED, strb=0x1)
        now = decision + 60

    # traffic whose events change every counter, and marker errors for CNT_TIMING
    first = sc.slot_of(now) + 2
    last = first + 60
    for k in range(first, last):
        traffic(sc, k)
    for k in (first + 10, first + 30):
        sc.marker(sc.slot_start(k) + 30, 1, 0)
    counters = [addr for addr in sorted(model.EVENT_COUNTERS) if addr not in fixed] + [model.REG_CNT_TIMING]
    changes = counter_changes(sc, counters)
    window = range(sc.slot_start(first), sc.slot_start(last) + sc.header_delay)

    # counters with the fewest changes take their places first
    in_window = {addr: [change for change in changes[addr] if change in window] for addr in counters}
    for addr in sorted(counters, key=lambda addr: len(in_window[addr])):
        for case in ("decode", "completion"):
            offset = 0 if case == "decode" else -1
            spots = [change for change in in_window[addr]
                     if all(sc.apb_free(change + offset + gap * i) for i in (-1, 0, 1))]
            require(spots, "no free change of counter %03x for a read in its %s cycle" % (addr, case))
            triplet(addr, spots[0], case)

    # resets in the decode cycle, in the completion cycle and just before a decode
    start = sc.slot_start(last) + sc.header_delay + 300
    length = 3
    cases = [(0, 1, "decode", True, bm.REG_IRQ_MASK, 0x9), (0, 1, "decode", False, bm.REG_IRQ_MASK, None),
             (0, 1, "completion", True, shadow_probe, 21),
             (0, 1, "completion", False, bm.REG_EXPECTED_CRC, None), (0, 1, "completion", True, bm.REG_CTRL, 1),
             (0, 1, "after", False, bm.REG_EXPECTED_CRC, None),
             (0, 1, "after", True, shadow_probe, 22),
             (1, 0, "decode", False, live_probe, None), (1, 0, "decode", True, bm.REG_CTRL, 1),
             (1, 0, "completion", False, live_probe, None), (1, 0, "completion", True, bm.REG_CTRL, 1),
             (1, 0, "after", False, live_probe, None), (1, 0, "after", False, bm.REG_CNT_EVENTS, None)]
    for core, apb, case, write, addr, data in cases:
        access = start
        pulse = {"decode": access, "completion": access + 1, "after": access - length}[case]
        sc.write(start - 30, bm.REG_EXPECTED_CRC, r.getrandbits(32))
        op = sc.write(access, addr, data, exact=True) if write else sc.read(access, addr, exact=True)
        sc.reset(pulse, core, apb, length)
        resets.append((core, case, op, access, pulse + length))
        start += 2000 if core else 400
    sc.finish()

    def check(model):
        stimulus.check_apb_timing(require, runs, gap, written, triplets, decisions, dict(model.decisions), resets)
    return check


def short_resets(sc, traffic, frame_words, sector_word, values, last_commit_at, abort_after):
    """One-cycle core resets inside an output frame, on its header and on its last word, then in every cycle of a
    slot whose input is arriving, each followed by the relock and more traffic. Then one-cycle APB resets under
    traffic: before a transfer in the first cycle after it, in a completion cycle, in a decode cycle and in the
    copy of a commit.

    traffic(first, last, busy) sends the events of slots first to last - 1, the one of slot busy (None for no such
    slot) with a frame that the resets can cut. frame_words(start, event) gives the objects of that checked frame,
    planned while event is None and from the model's event otherwise. values are the sector word's value of the
    commit in copy at the "last" reset, of the shadow write around an APB reset and of the aborted commit."""
    sc.start()
    busy = 3
    live = sc.model_class.LIVE_BASE + 4 * sector_word
    shadow = sc.model_class.SHADOW_BASE + 4 * sector_word
    sc.write(sc.slot_start(0) - 30, bm.REG_IRQ_MASK, 0xF)

    # core resets, each in its own lock, on the checked frame of the busy slot or in the input of slot busy + 2
    cuts = []
    for case in ["inside", "header", "last"] + list(range(bm.SLOT_CYCLES)):
        frame = isinstance(case, str)
        traffic(0, busy + 1, busy if frame else None)
        if frame:
            header = sc.slot_start(busy) + sc.header_delay
            words = frame_words(sc.slot_start(busy), None)
            cycle = {"inside": header + 1 + words // 2, "header": header, "last": header + words}[case]
        else:
            cycle = sc.slot_start(busy + 2) + case
        if case == "last":
            pending = sc.commit(last_commit_at(cycle), [(sector_word, values[0])])
            require(sc.commit_plan(pending)[1] > cycle, "the commit is not in its copy at the reset")
        sc.reset(cycle, 1, 0, 1)
        cuts.append((case, cycle, sc.slot_start(busy)))
        if case == "inside":
            sc.read(cycle, bm.REG_STATUS, exact=True)
            sc.read(cycle + 3, bm.REG_STATUS, exact=True)
        elif case == "header":
            sc.read(cycle - 1, bm.REG_CNT_EVENTS, exact=True)
            sc.read(cycle + 2, bm.REG_STATUS, exact=True)
        elif case == "last":
            sc.read(cycle, live, exact=True)
            sc.read(cycle + 3, bm.REG_STATUS, exact=True)
        elif case == 30:
            sc.write(cycle + 1, bm.REG_IRQ_MASK, 0xF, exact=True)
            sc.read(cycle + 4, bm.REG_CNT_EVENTS, exact=True)
        lock = next_marker(sc, cycle + 1)
        traffic(busy + 1, sc.slot_of(lock), None)
        sc.relock(lock)
        sc.read(lock + 1, bm.REG_STATUS, exact=True)

    # APB resets under traffic
    traffic(0, 16, None)
    apb_cases = []
    cycle = sc.slot_start(4) + 40
    sc.reset(cycle, 0, 1, 1)
    # the setup phase of the next transfer sits in the reset cycle
    sc.apb_cycles.discard(cycle)
    apb_cases.append(("after", sc.write(cycle + 1, bm.REG_IRQ_MASK, 0xF, exact=True), [cycle + 1]))
    sc.read(cycle + 4, bm.REG_IRQ_MASK, exact=True)

    cycle = sc.slot_start(6) + 20
    sc.write(cycle - 10, bm.REG_EXPECTED_CRC, 0x5EED)
    op = sc.write(cycle - 1, shadow, values[1], exact=True)
    sc.reset(cycle, 0, 1, 1)
    sc.shadow[sector_word] = values[1]
    apb_cases.append(("completion", op, [cycle - 1, cycle + 1]))
    sc.read(cycle + 4, shadow, exact=True)
    sc.read(cycle + 7, bm.REG_EXPECTED_CRC, exact=True)

    cycle = sc.slot_start(8) + 50
    sc.write(cycle - 10, bm.REG_EXPECTED_CRC, 0xC0FFEE)
    op = sc.read(cycle, bm.REG_EXPECTED_CRC, exact=True)
    sc.reset(cycle, 0, 1, 1)
    apb_cases.append(("decode", op, [cycle + 1]))

    aborted = sc.commit(sc.slot_start(9), [(sector_word, values[2])])
    cycle = sc.commit_plan(aborted)[0] + abort_after
    sc.reset(cycle, 0, 1, 1)
    sc.read(cycle + 3, bm.REG_STATUS, exact=True)
    sc.read(cycle + 6, bm.REG_LAST_CRC, exact=True)
    sc.read_counters(sc.slot_start(16) + 40)
    sc.finish()

    def check(model):
        require(not model.decisions, "a commit aborted by a reset was decided")
        levels = model.irq_pin()

        def irq_at(cycle):
            return next((level for first, last, level in levels if first <= cycle <= last), None)

        for case, cycle, start in cuts:
            event = next(e for e in model.events if e.start == start)
            require(all(e.lost for e in model.events if e.start < cycle <= e.header_cycle),
                    "an event in flight at the reset in cycle %d is output" % cycle)
            if case == "header":
                require(event.lost, "the event whose header meets the reset is output")
            elif case in ("inside", "last"):
                require(not event.lost and event.cut == cycle, "the busy event is not cut by the reset")
                position = cycle - event.header_cycle
                words = frame_words(start, event)
                require(0 < position < words if case == "inside" else position == words,
                        "the reset in cycle %d is word %d of a checked frame of %d objects" % (cycle, position, words))
            require(irq_at(cycle) == 1 and irq_at(cycle + 1) == 0, "irq does not fall after the reset in cycle %d"
                    % cycle)
        for case, op, decodes in apb_cases:
            require(op.decodes == decodes, "the %s transfer in cycle %d was decoded in %s, planned %s" %
                    (case, op.cycle, op.decodes, decodes))
        relocks = [e for e in model.output_events() if e.start > cuts[-1][1]]
        require(len(relocks) >= 14, "few events after the last relock")
    return check


def commit_unlocked(sc, changes, sector_word, send):
    """A COMMIT accepted after the resets and more than 4,000 cycles before the first orbit marker. Its drain and
    copy run at once, and it applies at the first orbit boundary after the lock, one orbit after the locking cycle.
    Traffic runs after the lock and around that boundary. changes() gives the commit's (word, value) pairs, and
    send(k) sends the event of slot k."""
    sc.start(timing=4200)
    live = sc.model_class.LIVE_BASE + 4 * sector_word
    applied = sc.model_class.REG_CNT_APPLIED
    sc.write(12, bm.REG_IRQ_MASK, bm.IRQ_APPLIED, exact=True)
    at = sc.commit(20, changes())
    drain, copy_end, decision = sc.commit_plan(at)
    require(decision == sc.lock + sc.build.orbit_cycles - 1, "the commit is not decided one orbit after the lock")

    # drain, copy and orbit wait before the lock
    sc.read(drain + 2, bm.REG_STATUS, exact=True)
    probe(sc, copy_end, [bm.REG_STATUS, bm.REG_LAST_CRC], 1, reach=4)
    middle = (copy_end + sc.lock) // 2
    waiting = sc.read(middle, bm.REG_STATUS, exact=True)
    sc.read(middle + 3, live, exact=True)
    probe(sc, sc.lock, [bm.REG_STATUS], 0, reach=4)

    # traffic after the lock and across the boundary
    first = sc.slot_after(decision + 1)
    for k in list(range(6)) + list(range(first - 4, first + 6)):
        send(k)
    sc.expect_epoch(first - 1, 0)
    sc.expect_epoch(first, 1)

    # decision, interrupt and its clear
    probe(sc, decision + 1, [bm.REG_STATUS, live, applied, bm.REG_IRQ_STATUS], 0, reach=4)
    sc.read(decision + 10, bm.REG_STATUS)
    sc.read(decision + 20, bm.REG_LAST_CRC)
    sc.write(decision + 30, bm.REG_IRQ_STATUS, bm.IRQ_APPLIED)
    sc.read(decision + 33, bm.REG_IRQ_STATUS)
    sc.finish()

    def check(model):
        require(model.decisions == [(decision, True)], "decisions %s, planned one in cycle %d" % (model.decisions,
                                                                                                  decision))
        require(waiting.data & 0x1F == 0x1C, "STATUS before the lock reads %s, planned an orbit wait unlocked" %
                waiting.data)
        epochs = [e.epoch for e in model.output_events()]
        require(0 in epochs and 1 in epochs, "the frames do not show the epoch change")
    return check
