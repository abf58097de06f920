"""Reference model of the calorimeter trigger at its ports."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "common"))

import block_model as bm  # noqa: E402
import calo_algo as algo  # noqa: E402
import stimulus  # noqa: E402

# Schedule
APB_SPACING = bm.APB_SPACING
SLOT_CYCLES = bm.SLOT_CYCLES
MAX_LINK_OBJ = bm.MAX_LINK_OBJ
OUT_DELAY_MIN = 142
OUT_DELAY_MAX = 240
OUT_DELAY_DEFAULT = 199

# Links and frames
N_LINKS = algo.LINKS
N_OUT = 3
OUT_HAD = 0
OUT_EM = 1
OUT_JET = 2
TOWER_TYPE = 5
OUT_TYPES = (2, 3, 6)
HALO = algo.HALO
CLUSTER_WORDS_MAX = 33
SUMS_WORDS = 2

# Status field widths, in S line order after the cycle
STATUS_WIDTHS = (16, 12, 8, 1, 12, 1, 10, 10, 10, 6, 6, 6, 5, 5, 5, 5)

# Configuration words
CFG_WORDS = algo.CFG_WORDS
W_TOWER_THR = 0
W_SEED_THR = 1
W_JET_SEED = 2
W_SHAPE = 3
W_JET_THR = 4
W_HT = 5
W_SECTOR = 6
W_EDGE = algo.W_EDGE
W_MASK = algo.W_MASK
W_CALIB = algo.W_CALIB

# Registers
REG_ID = bm.REG_ID
REG_BUILD0 = bm.REG_BUILD0
REG_BUILD1 = bm.REG_BUILD1
REG_CTRL = bm.REG_CTRL
REG_STATUS = bm.REG_STATUS
REG_EXPECTED_CRC = bm.REG_EXPECTED_CRC
REG_LAST_CRC = bm.REG_LAST_CRC
REG_IRQ_STATUS = bm.REG_IRQ_STATUS
REG_IRQ_MASK = bm.REG_IRQ_MASK
REG_CNT_EVENTS = bm.REG_CNT_EVENTS
REG_CNT_DROPPED = 0x044
REG_CNT_MASKED = 0x048
REG_CNT_SATURATED = 0x04C
REG_CNT_EM_SENT = 0x050
REG_CNT_EM_FAILED = 0x054
REG_CNT_HAD_SENT = 0x058
REG_CNT_JETS_FOUND = 0x05C
REG_CNT_JETS_BELOW = 0x060
REG_CNT_JETS_SENT = 0x064
REG_CNT_JETS_TRUNCATED = 0x068
REG_CNT_TIMING = 0x06C
REG_CNT_APPLIED = 0x070
REG_CNT_COMMITS_REJECTED = 0x074
REG_CNT_LINK_BASE = 0x078
SHADOW_BASE = 0x200
LIVE_BASE = 0x400
ADDR_SPACE = 0x800
BLOCK_ID = 0x44504301

EVENT_COUNTERS = {
    REG_CNT_EVENTS: "events",
    REG_CNT_DROPPED: "dropped",
    REG_CNT_MASKED: "masked",
    REG_CNT_SATURATED: "saturated",
    REG_CNT_EM_SENT: "em_sent",
    REG_CNT_EM_FAILED: "em_failed",
    REG_CNT_HAD_SENT: "had_sent",
    REG_CNT_JETS_FOUND: "jets_found",
    REG_CNT_JETS_BELOW: "jets_below",
    REG_CNT_JETS_SENT: "jets_sent",
    REG_CNT_JETS_TRUNCATED: "jets_truncated",
}
for _link in range(N_LINKS):
    EVENT_COUNTERS[REG_CNT_LINK_BASE + 4 * _link] = "link%d" % _link

IRQ_APPLIED = bm.IRQ_APPLIED
IRQ_REJECTED = bm.IRQ_REJECTED
IRQ_LINK = bm.IRQ_LINK
IRQ_TIMING = bm.IRQ_TIMING

word_mask = algo.word_mask
words_crc = algo.words_crc
default_words = algo.default_words


def header_word(kind, count, epoch, learned, flags, timing_err, bx, event_id):
    """Output header of link kind; flags is (short, long, misaligned) over the four tower links."""
    short, long_, misaligned = flags
    return ((count & 0xFF) | ((epoch & 0xFF) << 8) | (int(not learned) << 16) | (int(short) << 17) |
            (int(long_) << 18) | (int(misaligned) << 19) | (int(timing_err) << 20) | ((bx & 0xFFF) << 32) |
            ((event_id & 0xFFFF) << 44) | (OUT_TYPES[kind] << 60))


def max_clusters(n_eta, n_core):
    """Most clusters of one kind: seeds are at least three rows or three columns apart."""
    return -(-n_eta // 3) * -(-n_core // 3)


def max_jets(n_eta, n_core):
    return -(-n_eta // 5) * -(-n_core // 5)


class Build:
    """Build parameters of one test."""

    def __init__(self, n_eta=32, n_core=8, n_jets=12, out_delay=OUT_DELAY_DEFAULT, orbit_bx=72):
        if n_eta % 2 or not 16 <= n_eta <= 32:
            raise ValueError("N_ETA must be even, 16 to 32")
        if n_core not in (4, 8):
            raise ValueError("N_CORE must be 4 or 8")
        if not 4 <= n_jets <= 16:
            raise ValueError("N_JETS must be 4 to 16")
        if not OUT_DELAY_MIN <= out_delay <= OUT_DELAY_MAX:
            raise ValueError("OUT_DELAY must be %d to %d" % (OUT_DELAY_MIN, OUT_DELAY_MAX))
        if orbit_bx % 6 or orbit_bx < 36:
            raise ValueError("ORBIT_BX must be a multiple of 6, at least 36")
        self.n_eta = n_eta
        self.n_core = n_core
        self.n_jets = n_jets
        self.out_delay = out_delay
        self.orbit_bx = orbit_bx
        self.orbit_cycles = orbit_bx * bm.BX_CYCLES
        self.columns = n_core + 2 * HALO


class Apb(stimulus.Apb):
    """One APB transfer, given by its access cycle."""


class Stimulus(stimulus.Stimulus):
    apb_class = Apb
    word_mask = 2**64 - 1

    def header_lines(self):
        b = self.build
        return ["P N_ETA %d" % b.n_eta, "P N_CORE %d" % b.n_core, "P N_JETS %d" % b.n_jets,
                "P OUT_DELAY %d" % b.out_delay, "P ORBIT_BX %d" % b.orbit_bx]


class Event(bm.Event):
    """One processed slot: its tag, bank and the tower words taken from the links."""

    def __init__(self, slot, start, bx, learned, expected_id, bank, epoch, words, out_delay):
        super().__init__(slot, start, bx, learned, expected_id, bank, epoch, words, N_LINKS, out_delay)
        self.objects = [[] for _ in range(N_LINKS)]
        self.grid = None

    def link_flags(self):
        """Status link flags, bits 3l to 3l + 2 for link l."""
        value = 0
        for link, (short, long_, misaligned) in enumerate(self.flags()):
            value |= (int(short) | (int(long_) << 1) | (int(misaligned) << 2)) << (3 * link)
        return value

    def header_flags(self):
        """(short, long, misaligned) of any link, as in the output headers."""
        flags = self.flags()
        return tuple(any(f[i] for f in flags) for i in range(3))


class Model(bm.Model):
    """Replays a stimulus cycle by cycle and gives the expected lines and APB results."""

    N_LINKS = N_LINKS
    MAJORITY = 3
    CFG_WORDS = CFG_WORDS
    BLOCK_ID = BLOCK_ID
    EVENT_COUNTERS = EVENT_COUNTERS
    REG_CNT_TIMING = REG_CNT_TIMING
    REG_CNT_APPLIED = REG_CNT_APPLIED
    REG_CNT_COMMITS_REJECTED = REG_CNT_COMMITS_REJECTED
    SHADOW_BASE = SHADOW_BASE
    LIVE_BASE = LIVE_BASE

    word_mask = staticmethod(word_mask)
    words_crc = staticmethod(words_crc)

    @classmethod
    def defaults_for(cls, build):
        return default_words()

    @classmethod
    def delay_for(cls, build):
        return build.out_delay

    @classmethod
    def frame_words_for(cls, build):
        return max(CLUSTER_WORDS_MAX, build.n_jets + SUMS_WORDS)

    @staticmethod
    def link_type(link):
        return TOWER_TYPE

    def decode(self, words):
        return algo.CaloConfig.from_words(words)

    def build_words(self):
        b = self.build
        return b.n_eta | (b.n_core << 8) | (b.n_jets << 16), b.out_delay | (b.orbit_bx << 16)

    def new_event(self, slot, start, bx, learned, expected_id, bank, epoch, words):
        return Event(slot, start, bx, learned, expected_id, bank, epoch, words, self.build.out_delay)

    def take(self, event, link, index, word):
        event.objects[link].append(word)
        return False

    def evaluate(self, event):
        b = self.build
        event.grid = algo.words_to_grid(event.objects, None, b.n_eta, b.n_core)
        result = algo.evaluate_event(event.grid[0], event.grid[1], self.config(event.words), b.n_eta, b.n_core,
                                     b.n_jets)
        self.check_result(event, result)
        return result

    def check_result(self, event, result):
        """The balance, the field widths and the frame rules of one event."""
        b = self.build
        counts = result.counts
        problems = []
        if counts["em_sent"] != len(result.em_words) or counts["had_sent"] != len(result.had_words):
            problems.append("cluster counts differ from the cluster words")
        if counts["jets_sent"] != len(result.jet_words) or counts["jets_sent"] > b.n_jets:
            problems.append("jets_sent differs from the jet words or exceeds N_JETS")
        if counts["jets_found"] != counts["jets_below"] + counts["jets_sent"] + counts["jets_truncated"]:
            problems.append("jets_found is not the sum of below, sent and truncated")
        if counts["jets_truncated"] and counts["jets_sent"] != b.n_jets:
            problems.append("jets truncated while fewer than N_JETS were sent")
        if counts["em_sent"] + counts["em_failed"] > max_clusters(b.n_eta, b.n_core) or \
                counts["had_sent"] > max_clusters(b.n_eta, b.n_core) or \
                counts["jets_found"] > max_jets(b.n_eta, b.n_core):
            problems.append("more seeds than the grid can hold")
        if counts["masked"] > b.n_eta * b.columns or counts["saturated"] > b.n_eta * b.columns:
            problems.append("tower counts exceed the grid")
        if event.dropped >= 1 << 10:
            problems.append("dropped does not fit its field")
        for _, words in self.frames_of(result):
            if len(words) > self.frame_words_for(b):
                problems.append("a frame is longer than the schedule allows")
            if any(word >> 60 for word in words):
                problems.append("an output object word has a header-shaped type field")
        if problems:
            raise AssertionError("event of S %d: %s" % (event.start, "; ".join(problems)))

    @staticmethod
    def frames_of(result):
        return [(OUT_HAD, result.had_words), (OUT_EM, result.em_words),
                (OUT_JET, result.jet_words + [result.ht_word, result.et_word])]

    def event_counts(self, event):
        counts = event.result.counts
        values = {"events": 1, "dropped": event.dropped}
        for key in ("masked", "saturated", "em_sent", "em_failed", "had_sent", "jets_found", "jets_below",
                    "jets_sent", "jets_truncated"):
            values[key] = counts[key]
        for link, flags in enumerate(event.flags()):
            values["link%d" % link] = int(any(flags))
        return values

    # expected file

    def header_word(self, event, kind, count):
        return header_word(kind, count, event.epoch, event.learned, event.header_flags(), event.timing_err, event.bx,
                           event.event_id)

    def frames(self, event):
        return [(self.header_word(event, kind, len(words)), words) for kind, words in self.frames_of(event.result)]

    def status_fields(self, event):
        """The event status in S line order."""
        c = event.result.counts
        return (event.event_id, event.bx, event.epoch, int(event.learned), event.link_flags(), int(event.timing_err),
                event.dropped, c["masked"], c["saturated"], c["em_sent"], c["em_failed"], c["had_sent"],
                c["jets_found"], c["jets_below"], c["jets_sent"], c["jets_truncated"])

    def status_text(self, event):
        fields = self.status_fields(event)
        for value, width in zip(fields, STATUS_WIDTHS):
            if not 0 <= value < 1 << width:
                raise AssertionError("event of S %d: status field %d does not fit %d bits" %
                                     (event.start, value, width))
        return " ".join("%03x" % value if index == 4 else "%d" % value for index, value in enumerate(fields))

    def status_value(self, event):
        """The packed status port, event_id in the most significant bits."""
        value = 0
        for field, width in zip(self.status_fields(event), STATUS_WIDTHS):
            value = (value << width) | field
        return value

    def reached(self):
        """Largest per-event counts over the output events."""
        names = ("em_sent", "em_failed", "had_sent", "jets_found", "jets_below", "jets_sent", "jets_truncated",
                 "masked", "saturated")
        top = dict.fromkeys(names, 0)
        top["dropped"] = 0
        for event in self.output_events():
            for name in names:
                top[name] = max(top[name], event.result.counts[name])
            top["dropped"] = max(top["dropped"], event.dropped)
        return top
