"""Port-level timeline of a companion block: slots, input links, event ID, commits, registers and interrupts."""

import bisect

import regfile_model as regs
import stimulus

# Schedule, cycles from the slot start S
BX_CYCLES = stimulus.BX_CYCLES
APB_SPACING = stimulus.APB_SPACING
SLOT_BX = 6
SLOT_CYCLES = 66
LINK_WINDOW = 16
LEARN_SHOWN = regs.LEARN_SHOWN
DEADLINE = 79
MAX_LINK_OBJ = 64

# Registers common to the companion blocks
REG_ID = 0x000
REG_BUILD0 = 0x004
REG_BUILD1 = 0x008
REG_CTRL = 0x00C
REG_STATUS = 0x010
REG_EXPECTED_CRC = 0x014
REG_LAST_CRC = 0x018
REG_IRQ_STATUS = 0x020
REG_IRQ_MASK = 0x024
REG_CNT_EVENTS = 0x040

# IRQ_STATUS bits
IRQ_APPLIED = 0x1
IRQ_REJECTED = 0x2
IRQ_LINK = 0x4
IRQ_TIMING = 0x8


class Event:
    """One processed slot: its tag, bank and link flags. A block adds what it takes from the links."""

    def __init__(self, slot, start, bx, learned, expected_id, bank, epoch, words, n_links, header_delay):
        self.slot = slot
        self.start = start
        self.bx = bx
        self.learned = learned
        self.expected_id = expected_id
        self.bank = bank
        self.epoch = epoch
        self.words = words
        self.header_delay = header_delay
        self.majority = None
        self.dropped = 0
        self.short = [False] * n_links
        self.long = [False] * n_links
        self.accepted = [False] * n_links
        self.misaligned = [False] * n_links
        self.wellformed = {}
        self.window_used = [False] * n_links
        self.last_input = -1
        self.timing_err = False
        self.lost = False
        self.cut = None
        self.result = None

    @property
    def header_cycle(self):
        return self.start + self.header_delay

    @property
    def event_id(self):
        if self.learned:
            return self.expected_id
        return self.majority if self.majority is not None else 0

    def flags(self):
        return [(self.short[l], self.long[l], self.misaligned[l] or not self.accepted[l])
                for l in range(len(self.short))]

    def any_flag(self):
        return any(any(f) for f in self.flags())


class Frame:
    __slots__ = ("event", "accepted", "n", "taken", "deadline")

    def __init__(self, event, accepted, count):
        self.event = event
        self.accepted = accepted
        self.n = min(count, MAX_LINK_OBJ)
        self.taken = 0
        self.deadline = event.start + DEADLINE


class Model(regs.TimingSteps, regs.CommitSteps):
    """Replays a stimulus cycle by cycle and gives the expected lines and APB results.

    A block sets the class attributes below and gives its configuration words, its event evaluation, its counter
    increments and its output frames."""

    N_LINKS = None
    MAJORITY = None
    CFG_WORDS = None
    BLOCK_ID = None
    EVENT_COUNTERS = None
    REG_CNT_TIMING = None
    REG_CNT_APPLIED = None
    REG_CNT_COMMITS_REJECTED = None
    SHADOW_BASE = None
    LIVE_BASE = None

    # block hooks

    @classmethod
    def defaults_for(cls, build):
        """Reset words of the shadow and live banks."""
        raise NotImplementedError

    @classmethod
    def delay_for(cls, build):
        """Cycles from the slot start to the output headers."""
        raise NotImplementedError

    @classmethod
    def frame_words_for(cls, build):
        """Most words an output frame sends after its header."""
        raise NotImplementedError

    @staticmethod
    def word_mask(index):
        raise NotImplementedError

    @staticmethod
    def words_crc(words):
        raise NotImplementedError

    @staticmethod
    def link_type(link):
        raise NotImplementedError

    def decode(self, words):
        raise NotImplementedError

    def build_words(self):
        """BUILD0 and BUILD1."""
        raise NotImplementedError

    def new_event(self, slot, start, bx, learned, expected_id, bank, epoch, words):
        raise NotImplementedError

    def take(self, event, link, index, word):
        """Object index of the accepted frame of link; True when it is dropped."""
        raise NotImplementedError

    def evaluate(self, event):
        raise NotImplementedError

    def event_counts(self, event):
        """Counter increments of one output event, by counter name."""
        raise NotImplementedError

    def frames(self, event):
        """(header word, object words) of each output link."""
        raise NotImplementedError

    def status_text(self, event):
        """The S line after its cycle."""
        raise NotImplementedError

    # state

    def __init__(self, stim):
        self.stim = stim
        self.build = stim.build
        self.defaults = tuple(self.defaults_for(self.build))
        self.delay = self.delay_for(self.build)
        self.cfg_cache = {}
        self.events = []
        self.marker_errors = []
        self.count_from = []
        self.decisions = []
        self.learns = []
        self.shadow = list(self.defaults)
        self.expected_crc = 0
        self.irq_mask = None
        self.irq_status = None
        self.irq_levels = []
        self._core_reset()

    def _core_reset(self):
        self.locked = False
        self.lock_cycle = None
        self.links = [None] * self.N_LINKS
        self.learned = False
        self.learned_shown = None
        self.expected_next = 0
        self.prev_majority = None
        self.relearn_run = 0
        self.relearn_last = None
        self.live = [self.defaults, self.defaults]
        self.active = 0
        self.epoch = 0
        self.commit = None
        self.current = None
        self.slot_count = 0
        self.rejected_bit = 0
        self.last_crc = 0

    def config(self, words):
        cfg = self.cfg_cache.get(words)
        if cfg is None:
            cfg = self.decode(words)
            self.cfg_cache[words] = cfg
        return cfg

    # main loop

    def run(self):
        stim = self.stim
        if stim.end is None:
            raise ValueError("the stimulus has no end cycle")
        resets = sorted(stim.resets)
        reset_index = 0
        core = apb_rst = None
        transfers = regs.Transfers(stim.apb)
        self.core_rises = []
        previous_core = 0
        for cycle in range(stim.end + 1):
            while reset_index < len(resets) and resets[reset_index][0] <= cycle:
                _, core, apb_rst = resets[reset_index]
                reset_index += 1
            if core is None or apb_rst is None:
                raise ValueError("the stimulus must set both resets in cycle 0")

            if core and not previous_core:
                self.core_rises.append(cycle)
                self._lose_in_flight(cycle)
            previous_core = core
            self.core_level = core
            self.irq_clear = 0
            self.irq_set = 0
            self.mask_write = None

            op = transfers.decode(cycle, apb_rst)
            if op is not None:
                self._apb(op, cycle, core)

            if apb_rst:
                self._apb_reset(cycle)
            if core:
                self._core_reset()
                self.count_from.append(cycle + 1)
            else:
                self._core_cycle(cycle)
                self._commit_cycle(cycle)

            self._irq_edge(cycle, core, apb_rst)

        transfers.check_done()
        self.core_rises.append(stim.end + 1)
        for event in self.events:
            cut = self.core_rises[bisect.bisect_right(self.core_rises, event.start)]
            event.cut = min(cut, stim.end + 1)
            if event.header_cycle >= event.cut:
                event.lost = True
        self._finish_events()
        self._finish_reads()

    def _lose_in_flight(self, cycle):
        for event in self.events:
            if event.start < cycle <= event.header_cycle:
                event.lost = True

    def _core_cycle(self, cycle):
        stim = self.stim
        timing = self._timing_cycle(cycle, *stim.markers(cycle))
        if timing is None:
            return
        offset, bx = timing
        if offset % SLOT_CYCLES == 0 and offset >= SLOT_CYCLES:
            self._slot_start(cycle, bx)
        if self.current is not None and cycle == self.current.start + LINK_WINDOW:
            self._learn(self.current, cycle)
        if self.current is not None:
            words = stim.words.get(cycle, {})
            for link in range(self.N_LINKS):
                if link in words or self.links[link] is not None:
                    self._link_cycle(link, cycle, words.get(link))

    # timing, slots and commits

    def _slot_start(self, cycle, bx):
        event = self.new_event(self.slot_count, cycle, bx, self.learned,
                               self.expected_next if self.learned else None, self.active, self.epoch,
                               self.live[self.active])
        self.slot_count += 1
        self.events.append(event)
        self.current = event

    def _decided(self, good):
        self.irq_set |= IRQ_APPLIED if good else IRQ_REJECTED

    def _drain_end(self, access):
        """First cycle after access in which no event of the inactive bank is in flight. An event counts from
        the cycle after its slot start to its header cycle."""
        inactive = 1 - self.active
        spans = [(event.start + 1, event.header_cycle) for event in self.events[-8:]
                 if event.bank == inactive and not event.lost]
        return regs.drain_end(access, spans)

    def _learn(self, event, cycle):
        counts = {}
        for value in event.wellformed.values():
            counts[value] = counts.get(value, 0) + 1
        majority = None
        for value, count in counts.items():
            if count >= self.MAJORITY:
                majority = value
        event.majority = majority
        was_learned = self.learned
        if not self.learned:
            if majority is not None and self.prev_majority is not None and \
                    majority == (self.prev_majority + 1) & 0xFFFF:
                self.learned = True
                self.expected_next = (majority + 1) & 0xFFFF
                self.relearn_run = 0
        else:
            expected = event.expected_id
            self.expected_next = (expected + 1) & 0xFFFF
            if majority is not None and majority != expected:
                if self.relearn_run and majority == (self.relearn_last + 1) & 0xFFFF:
                    self.relearn_run += 1
                else:
                    self.relearn_run = 1
                self.relearn_last = majority
                if self.relearn_run >= 4:
                    self.expected_next = (majority + 1) & 0xFFFF
                    self.relearn_run = 0
            else:
                self.relearn_run = 0

        # STATUS bit 1 lags the learned state by three cycles
        if self.learned and not was_learned:
            self.learned_shown = event.start + LEARN_SHOWN
            self.learns.append(self.learned_shown)
        self.prev_majority = majority

    # links

    def _close(self, link):
        frame = self.links[link]
        self.links[link] = None
        if frame.accepted and frame.taken < frame.n:
            frame.event.short[link] = True

    def _link_cycle(self, link, cycle, sample):
        frame = self.links[link]
        if frame is not None and cycle > frame.deadline:
            self._close(link)
            frame = None
        if frame is not None:
            if sample is None:
                self._close(link)
                return
            eoe, word = sample
            event = frame.event
            if not frame.accepted or self.take(event, link, frame.taken, word):
                event.dropped += 1
            event.last_input = max(event.last_input, cycle)
            frame.taken += 1
            if eoe:
                self._close(link)
            elif frame.taken == frame.n:
                if frame.accepted:
                    event.long[link] = True
                self._close(link)
            return
        if sample is None:
            return
        eoe, word = sample
        event = self.current
        event.last_input = max(event.last_input, cycle)
        if (word >> 60) != self.link_type(link):
            event.dropped += 1
            event.misaligned[link] = True
            return
        count = word & 0xFF
        word_bx = (word >> 32) & 0xFFF
        word_id = (word >> 44) & 0xFFFF
        in_window = cycle - event.start < LINK_WINDOW
        first = in_window and not event.window_used[link]
        if in_window:
            event.window_used[link] = True
        wellformed = first and word_bx == event.bx
        if wellformed:
            event.wellformed[link] = word_id
        accepted = wellformed and (not event.learned or word_id == event.expected_id)
        frame = Frame(event, accepted, count)
        if accepted:
            event.accepted[link] = True
            if count > MAX_LINK_OBJ:
                event.long[link] = True
        else:
            event.misaligned[link] = True
        self.links[link] = frame
        if eoe or frame.n == 0:
            if accepted and frame.n == 0 and not eoe:
                event.long[link] = True
            self._close(link)

    # interrupts

    def _irq_edge(self, cycle, core, apb_rst):
        """IRQ_STATUS and IRQ_MASK at the end of cycle, and the irq level of cycle."""
        if self.irq_status is not None and self.irq_mask is not None:
            level = int(bool(self.irq_status & self.irq_mask))
        else:
            level = None
        if not self.irq_levels or self.irq_levels[-1][1] != level:
            self.irq_levels.append((cycle, level))

        if not core:
            for event in self._events_at_header(cycle):
                bits = (IRQ_LINK if event.any_flag() else 0) | (IRQ_TIMING if event.timing_err else 0)
                self.irq_set |= bits
        if core:
            self.irq_status = 0
        elif self.irq_status is not None:
            self.irq_status = (self.irq_status & ~self.irq_clear) | self.irq_set
        if apb_rst:
            self.irq_mask = 0
        elif self.mask_write is not None:
            self.irq_mask = self.mask_write

    def _events_at_header(self, cycle):
        start = cycle - self.delay
        found = []
        for event in reversed(self.events):
            if event.start < start:
                break
            if event.start == start and not event.lost:
                if event.timing_err is False:
                    position = bisect.bisect_left(self.marker_errors, event.start)
                    event.timing_err = position < len(self.marker_errors) and \
                        self.marker_errors[position] <= event.start + SLOT_CYCLES - 1
                found.append(event)
        return found

    def irq_pin(self):
        """[first, last, level] ranges of the irq pin where the level is known."""
        end = self.stim.end
        ranges = []
        for index, (first, level) in enumerate(self.irq_levels):
            last = self.irq_levels[index + 1][0] - 1 if index + 1 < len(self.irq_levels) else end
            if level is not None:
                ranges.append((first, last, level))
        return ranges

    # APB

    def _apb_reset(self, cycle):
        self.shadow = list(self.defaults)
        self.expected_crc = 0
        self.commit = None

    def _apb(self, op, cycle, core):
        addr = op.addr
        if op.write:
            op.err = self._apb_write(op, cycle, core)
            return
        err = 0
        data = None
        op.query = None
        window = 4 * self.CFG_WORDS
        if addr == REG_ID:
            data = self.BLOCK_ID
        elif addr == REG_BUILD0:
            data = self.build_words()[0]
        elif addr == REG_BUILD1:
            data = self.build_words()[1]
        elif addr == REG_CTRL:
            data = 0
        elif addr == REG_STATUS:
            data = self._status(cycle, core)
        elif addr == REG_EXPECTED_CRC:
            data = self.expected_crc
        elif addr == REG_LAST_CRC:
            data = self.last_crc
        elif addr == REG_IRQ_STATUS:
            data = self.irq_status
        elif addr == REG_IRQ_MASK:
            data = self.irq_mask
        elif addr in self.EVENT_COUNTERS or addr in (self.REG_CNT_TIMING, self.REG_CNT_APPLIED,
                                                     self.REG_CNT_COMMITS_REJECTED):
            if core:
                err, data = 1, 0
            else:
                op.query = ("counter", cycle, addr)
        elif self.SHADOW_BASE <= addr < self.SHADOW_BASE + window and addr % 4 == 0:
            data = self.shadow[(addr - self.SHADOW_BASE) // 4]
        elif self.LIVE_BASE <= addr < self.LIVE_BASE + window and addr % 4 == 0:
            if core:
                err, data = 1, 0
            else:
                index = (addr - self.LIVE_BASE) // 4
                data = self.live[self.active][index] & self.word_mask(index)
        else:
            err, data = 1, 0
        op.err = err
        if op.query is None:
            op.data = data

    def _apb_write(self, op, cycle, core):
        addr = op.addr
        if addr == REG_CTRL:
            commit = bool(op.data & 1) and bool(op.strb & 1)
            clear = bool(op.data & 2) and bool(op.strb & 1)
            commit_bad = False
            if commit:
                if core:
                    commit_bad = True
                else:
                    commit_bad = self.commit is not None
            if commit_bad or (clear and core):
                return 1
            if commit:
                self.commit = regs.Commit(cycle, self.shadow, self.words_crc(self.shadow), self.expected_crc,
                                          self._drain_end(cycle), self.CFG_WORDS)

            # an increment in the cycle of the clear is kept
            if clear:
                self.count_from.append(cycle)
            return 0
        if addr == REG_IRQ_STATUS:
            if op.strb & 1:
                self.irq_clear = op.data & 0xF
            return 0
        if addr == REG_IRQ_MASK:
            if op.strb & 1:
                self.mask_write = op.data & 0xF
            return 0
        shadow = self.SHADOW_BASE <= addr < self.SHADOW_BASE + 4 * self.CFG_WORDS and addr % 4 == 0
        if addr == REG_EXPECTED_CRC or shadow:
            if self.commit is not None:
                return 1
            mask = 0
            for byte in range(4):
                if op.strb >> byte & 1:
                    mask |= 0xFF << (8 * byte)
            if addr == REG_EXPECTED_CRC:
                self.expected_crc = (self.expected_crc & ~mask) | (op.data & mask)
            else:
                index = (addr - self.SHADOW_BASE) // 4
                self.shadow[index] = ((self.shadow[index] & ~mask) | (op.data & mask)) & self.word_mask(index)
            return 0
        return 1

    def _status(self, cycle, core):
        return regs.status_word(cycle, core, self.locked, self.learned_shown, self.commit, self.active,
                                self.rejected_bit, self.epoch)

    # results

    def _finish_events(self):
        errors = self.marker_errors
        for event in self.events:
            position = bisect.bisect_left(errors, event.start)
            event.timing_err = position < len(errors) and errors[position] <= event.start + SLOT_CYCLES - 1
            if event.lost:
                continue
            event.result = self.evaluate(event)

    def _finish_reads(self):
        for op in self.stim.apb:
            if op.query is None:
                continue
            _, cycle, addr = op.query
            op.data = self._counter(addr, cycle)

    def _counter(self, addr, cycle):
        """Counter value read in cycle: the increments made from the last clear or core reset to the cycle
        before."""
        first = regs.count_first(self.count_from, cycle)
        if addr == self.REG_CNT_TIMING:
            return regs.count_sorted(self.marker_errors, first, cycle)
        if addr in (self.REG_CNT_APPLIED, self.REG_CNT_COMMITS_REJECTED):
            wanted = addr == self.REG_CNT_APPLIED
            return sum(1 for decided, good in self.decisions if good == wanted and first <= decided < cycle)
        key = self.EVENT_COUNTERS[addr]
        total = 0
        for event in self.events:
            if not event.lost and first <= event.header_cycle < cycle:
                total += self.event_counts(event)[key]
        return min(total, 0xFFFFFFFF)

    # expected file

    def output_events(self):
        return [event for event in self.events if not event.lost]

    def expected_lines(self):
        timed = []
        shown = 0
        for event in self.output_events():
            header = event.header_cycle
            shown += 1
            for link, (head, words) in enumerate(self.frames(event)):
                timed.append((header, 0, link, "H %d %d %016x" % (header, link, head)))
                for j, word in enumerate(words):
                    cycle = header + 1 + j
                    if cycle < event.cut:
                        timed.append((cycle, 1, link, "K %d %d %016x %d" % (cycle, link, word,
                                                                               int(j == len(words) - 1))))
            timed.append((header, 2, 0, "S %d %s" % (header, self.status_text(event))))
            timed.append((header, 3, 0, "Q %d %d" % (event.start, event.last_input)))
        timed.sort(key=lambda item: item[:3])
        lines = [line for _, _, _, line in timed]
        lines += ["I %d %d %d" % r for r in self.irq_pin()]
        lines.append("E %d" % shown)
        return lines
