"""Stimulus timeline and APB transfer records shared by the reference models of both blocks."""

BX_CYCLES = 11

# Every transfer takes one wait state, so access phases start at least this many cycles apart
APB_SPACING = 3


class Apb:
    """One APB transfer. data (reads) and err are filled in by the model when left as None. The model lists the
    cycles that decoded it in decodes and its completion cycle in done."""

    def __init__(self, cycle, addr, write, data=None, strb=0xF, err=None):
        self.cycle = cycle
        self.addr = addr
        self.write = write
        self.data = data
        self.strb = strb
        self.err = err
        self.given_err = err
        self.query = None
        self.decodes = []
        self.done = None

    @property
    def access(self):
        """First cycle of the access phase."""
        return self.cycle


class Stimulus:
    """Timeline of resets, markers, link words and APB transfers, in absolute cycles. A block gives its
    parameter lines in header_lines() and its transfer record in apb_class."""

    apb_class = Apb
    word_mask = None

    def __init__(self, build):
        self.build = build
        self.resets = []
        self.timing_start = None
        self.overrides = {}
        self.words = {}
        self.apb = []
        self.end = None
        self.comments = []

    def header_lines(self):
        raise NotImplementedError

    def reset(self, cycle, core, apb):
        self.resets.append((cycle, int(core), int(apb)))

    def timing(self, cycle):
        self.timing_start = cycle

    def marker_override(self, cycle, bx, orbit):
        self.overrides[cycle] = (int(bx), int(orbit))

    def word(self, cycle, link, eoe, word):
        slots = self.words.setdefault(cycle, {})
        if link in slots:
            raise ValueError("two words on link %d in cycle %d" % (link, cycle))
        if self.word_mask is not None:
            word &= self.word_mask
        slots[link] = (int(eoe), word)

    def write(self, cycle, addr, data, strb=0xF):
        op = self.apb_class(cycle, addr, True, data & 0xFFFFFFFF, strb)
        self.apb.append(op)
        return op

    def read(self, cycle, addr):
        op = self.apb_class(cycle, addr, False)
        self.apb.append(op)
        return op

    def markers(self, cycle):
        bx = orbit = 0
        if self.timing_start is not None and cycle >= self.timing_start:
            offset = cycle - self.timing_start
            bx = int(offset % BX_CYCLES == 0)
            orbit = int(offset % self.build.orbit_cycles == 0)
        return self.overrides.get(cycle, (bx, orbit))

    def lines(self):
        out = ["# " + text for text in self.comments]
        out += self.header_lines() + ["P END %d" % self.end]
        timed = []
        for cycle, core, apb in self.resets:
            timed.append((cycle, 0, "R %d %d %d" % (cycle, core, apb)))
        if self.timing_start is not None:
            timed.append((self.timing_start, 1, "T %d" % self.timing_start))
        for cycle, (bx, orbit) in self.overrides.items():
            timed.append((cycle, 2, "TX %d %d %d" % (cycle, bx, orbit)))
        for cycle, slots in self.words.items():
            for link, (eoe, word) in sorted(slots.items()):
                timed.append((cycle, 3, "L %d %d %d %016x" % (cycle, link, eoe, word)))
        for op in self.apb:
            if op.write:
                timed.append((op.cycle, 4, "W %d %03x %08x %d %d" % (op.cycle, op.addr, op.data, op.strb, op.err)))
            else:
                data = "x" if op.data is None else "%08x" % op.data
                timed.append((op.cycle, 4, "RD %d %03x %s %d" % (op.cycle, op.addr, data, op.err)))
        timed.sort(key=lambda item: (item[0], item[1]))
        return out + [line for _, _, line in timed]


def check_apb_timing(require, runs, gap, written, triplets, decisions, decided, resets):
    """Checks of the apb_timing scenarios of both blocks on the model's results. Each transfer is identified by its
    first access cycle, and require raises the generator's own error."""
    for ops in runs:
        for op in ops:
            require(op.decodes == [op.access] and op.done == op.access + 1,
                    "the transfer in cycle %d was decoded in %s and completed in %s" % (op.access, op.decodes, op.done))
        for before, after in zip(ops, ops[1:]):
            require(after.access - before.access == gap, "transfers in cycles %d and %d are not back to back" %
                    (before.access, after.access))
    for (before, write, after), value in written:
        require(after.data == value and before.data != value,
                "read after write of %03x gives %s, written %08x" % (write.addr, after.data, value))
    for addr, case, change, ops in triplets:
        values = [op.data for op in ops]
        if case == "decode":
            happened = values[0] != values[1] == values[2]
        else:
            happened = values[0] == values[1] != values[2]
        require(happened and not any(op.err for op in ops),
                "%03x around its change in cycle %d reads %s, planned a change in the %s cycle" %
                (addr, change, values, case))
    for decision, good in decisions:
        require(decided.get(decision) == good, "no commit decided in cycle %d" % decision)
    for core, case, op, access, release in resets:
        if core:
            planned = [access]
        elif case == "decode":
            planned = [release]
        elif case == "completion":
            planned = [access, release]
        else:
            planned = [access]
        require(op.decodes == planned and op.done == planned[-1] + 1,
                "the transfer in cycle %d was decoded in %s, planned %s" % (access, op.decodes, planned))
        if core:
            require(op.err == int(case == "decode"), "the transfer in cycle %d with rst_core in its %s cycle gives "
                    "pslverr %d" % (access, case, op.err))
