"""Timing lock, commit engine and register timing shared by the reference models of both blocks."""

import bisect

from stimulus import APB_SPACING, BX_CYCLES

# STATUS bit 1 reads as set from this cycle of the slot that learns the event ID
LEARN_SHOWN = 19


class Commit:
    """A pending commit: drain up to drain_end, copy in the copy_words cycles after it, then the orbit wait."""

    def __init__(self, access, words, crc, expected, drain_end, copy_words):
        self.access = access
        self.words = tuple(words)
        self.crc = crc
        self.good = crc == expected
        self.drain_end = drain_end
        self.copy_end = drain_end + copy_words
        self.boundary = None

    def phase(self, cycle):
        if cycle <= self.drain_end:
            return 1
        if cycle <= self.copy_end:
            return 2
        return 3


class Transfers:
    """APB transfers with one wait state, held by the master across an APB reset.

    A transfer is decoded in the first cycle of its access phase without rst_apb and completes in the next one.
    When rst_apb is high in that cycle, pready stays low, so the master holds the transfer and it is decoded again
    in the first cycle after the reset."""

    def __init__(self, ops):
        self.ops = sorted(ops, key=lambda op: op.access)
        for first, second in zip(self.ops, self.ops[1:]):
            if second.access - first.access < APB_SPACING:
                raise ValueError("APB transfers in cycles %d and %d are too close" % (first.access, second.access))
        self.index = 0
        self.last_done = None

    def decode(self, cycle, apb_rst):
        """The transfer to decode in cycle, or None. Completes the one decoded in the cycle before."""
        if self.index == len(self.ops):
            return None
        op = self.ops[self.index]
        if op.decodes and op.decodes[-1] == cycle - 1:
            if not apb_rst:
                op.done = cycle
                self.last_done = cycle
                self.index += 1
            return None
        if cycle < op.access or apb_rst:
            return None
        if not op.decodes and self.last_done is not None and op.access - 1 <= self.last_done:
            raise ValueError("APB transfer due in cycle %d starts before the one before completes in cycle %d" %
                             (op.access, self.last_done))
        op.decodes.append(cycle)
        return op

    def check_done(self):
        if self.index < len(self.ops):
            raise ValueError("APB transfer due in cycle %d does not complete before the end" %
                             self.ops[self.index].access)


def drain_end(access, spans):
    """First cycle after access in which none of the (first, last) in-flight spans of the inactive bank holds."""
    end = access + 1
    moved = True
    while moved:
        moved = False
        for first, last in spans:
            if first <= end <= last:
                end = last + 1
                moved = True
    return end


def boundary_next(cycle, lock_cycle, orbit_cycles):
    """True when cycle is the cycle before the slot start of an orbit boundary."""
    if lock_cycle is None:
        return False
    offset = cycle + 1 - lock_cycle
    return offset >= orbit_cycles and offset % orbit_cycles == 0


def status_word(cycle, core, locked, learned_shown, commit, active, rejected, epoch):
    pending = int(commit is not None)
    phase = commit.phase(cycle) if pending else 0
    learned = int(learned_shown is not None and cycle >= learned_shown)
    return (int(locked) | (learned << 1) | (pending << 2) | (phase << 3) | (active << 5) | (rejected << 6) |
            (int(bool(core)) << 7) | (epoch << 8))


def count_first(count_from, cycle):
    """First cycle whose increments a counter read in cycle still holds, from the clears and core reset cycles."""
    return count_from[bisect.bisect_right(count_from, cycle) - 1]


def count_sorted(cycles, first, cycle):
    """Increments made at the end of the sorted cycles from first to the cycle before cycle."""
    return min(bisect.bisect_left(cycles, cycle) - bisect.bisect_left(cycles, first), 0xFFFFFFFF)


class TimingSteps:
    """Lock and marker check of the timing unit, for a model that keeps locked, lock_cycle and marker_errors."""

    def _timing_cycle(self, cycle, bx_marker, orbit_marker):
        """(offset from the locking cycle, bunch crossing) of cycle, or None while unlocked and in the locking
        cycle. A marker that differs from the locked counters is a marker error."""
        if not self.locked:
            if orbit_marker:
                self.locked = True
                self.lock_cycle = cycle
            return None
        offset = cycle - self.lock_cycle
        phase = offset % BX_CYCLES
        bx = (offset // BX_CYCLES) % self.build.orbit_bx
        if bx_marker != int(phase == 0) or orbit_marker != int(phase == 0 and bx == 0):
            self.marker_errors.append(cycle)
        return offset, bx


class CommitSteps:
    """End-of-cycle steps of a pending commit, for a model that keeps the commit, banks and epoch by these names."""

    def _commit_cycle(self, cycle):
        commit = self.commit
        if commit is None:
            return
        if cycle == commit.copy_end:
            self.last_crc = commit.crc
        if cycle >= commit.copy_end and boundary_next(cycle, self.lock_cycle, self.build.orbit_cycles):
            self._decide(cycle)

    def _decide(self, cycle):
        """Apply or reject at the end of cycle, the cycle before the orbit boundary."""
        commit = self.commit
        commit.boundary = cycle + 1
        self.decisions.append((cycle, commit.good))
        inactive = 1 - self.active
        self.live[inactive] = commit.words
        if commit.good:
            self.active = inactive
            self.epoch = (self.epoch + 1) & 0xFF
            self.rejected_bit = 0
        else:
            self.rejected_bit = 1
        self._decided(commit.good)
        self.commit = None

    def _decided(self, good):
        """Called at the decision, for a block whose interrupt bits are set there."""
