"""Stimulus and expected files of the track finder, scenario building blocks and the physics generator.

A scenario is built on the slot grid of the first lock, then run through the model, which writes NAME.stim and
NAME.exp. For example:

    import tf_model as m
    from tf_stim import Scenario

    sc = Scenario(m.Build(n_qpt=16, n_phi=32, n_stubs=64, orbit_bx=72), seed=5, comment="tracks and a commit")
    sc.start()                                     # both resets 0 to 7, timing from cycle 20
    sc.read_ids(12)
    for k in range(30):
        tracks = [sc.physics.track(pt_min=3.0) for _ in range(3)]
        layers = sc.physics.event(tracks, noise=4)  # six lists of stub words, one per link
        sc.send_event(k, layers, event_id=0x100 + k, offsets=[k % 16] * 6)
    sc.send(30, 2, [], event_id=0x999)             # one link with a wrong event ID
    at = sc.commit(sc.slot_start(8), sc.software_changes())   # shadow words, EXPECTED_CRC, COMMIT
    sc.expect_epoch(sc.slot_after(sc.apply_boundary(at)), 1)
    sc.read(sc.slot_start(20), m.REG_STATUS)
    sc.write(sc.slot_start(21), m.REG_IRQ_MASK, 0xF)
    sc.read_counters(sc.slot_start(28))
    sc.finish()
    model = sc.run("/work/build_M/tests", "example")

Cycles are absolute. slot_start(k) is the start S of the k-th processed slot after the lock that start() sets up.
APB transfers are kept at least three cycles apart and moved later when a cycle is taken, unless exact=True.
commit_plan() gives the drain end, the copy end and the decision cycle of a COMMIT from the commits the scenario
has made, so a scenario can place reads and resets on any phase of a commit.
"""

import math
import os
import random

import tf_model as m


# Physics

class Track:
    """Helix parameters: x = q/pT (GeV^-1), phi0 at r = 0 (rad, from the sector centre), z0 (mm), tan(lambda)."""

    __slots__ = ("x", "phi0", "z0", "tan_lambda")

    def __init__(self, x, phi0, z0, tan_lambda):
        self.x = x
        self.phi0 = phi0
        self.z0 = z0
        self.tan_lambda = tan_lambda

    @property
    def pt(self):
        return math.inf if self.x == 0 else 1.0 / abs(self.x)

    @property
    def eta(self):
        return math.asinh(self.tan_lambda)

    def phi_at(self, r_mm):
        return self.phi0 - math.asin(m.K_FIELD * r_mm / 1000.0 * self.x)

    def z_at(self, r_mm):
        return self.z0 + r_mm * self.tan_lambda

    def __repr__(self):
        return "Track(pt %.2f q %+d phi0 %.4f z0 %.1f eta %.3f)" % (self.pt, 1 if self.x >= 0 else -1, self.phi0,
                                                                  self.z0, self.eta)


class Physics:
    """Helix tracks through the six barrel layers at the nominal radii, smeared into stubs.

    phi is smeared by a Gaussian of phi_sigma counts on every layer, z by a Gaussian of z_sigma mm on layers 0 to 2
    and to the centre of a strip_mm strip on layers 3 to 5, and bend by a Gaussian of bend_sigma strips before
    rounding and clamping to -8..7.
    """

    PHI_RANGE = 8191
    RADIAN = m.PHI_COUNTS / (2.0 * math.pi)

    def __init__(self, rng, phi_sigma=3.0, z_sigma=1.0, strip_mm=50.0, bend_sigma=0.3, r_t_mm=580.0):
        self.rng = rng
        self.phi_sigma = phi_sigma
        self.z_sigma = z_sigma
        self.strip_mm = strip_mm
        self.bend_sigma = bend_sigma
        self.r_t_mm = r_t_mm

    # tracks

    def track(self, pt=None, pt_min=3.0, pt_max=100.0, charge=None, phi_t=None, z0=None, z0_sigma=50.0,
              z0_max=150.0, eta=None, eta_max=1.0):
        """A track with the given parameters; the others are drawn. phi_t is phi at the reference radius in rad,
        drawn so that every stub stays inside the sector. pT is drawn flat in 1/pT."""
        r = self.rng
        if pt is None:
            pt = 1.0 / r.uniform(1.0 / pt_max, 1.0 / pt_min)
        if charge is None:
            charge = r.choice((-1, 1))
        x = charge / pt
        if eta is None:
            eta = r.uniform(-eta_max, eta_max)
        if z0 is None:
            z0 = max(-z0_max, min(z0_max, r.gauss(0.0, z0_sigma)))
        turn = math.asin(min(1.0, m.K_FIELD * self.r_t_mm / 1000.0 * abs(x))) * (1 if x >= 0 else -1)
        if phi_t is None:
            spread = max(abs(math.asin(min(1.0, m.K_FIELD * rad / 1000.0 * abs(x)))
                             - abs(turn)) for rad in m.RADII_MM)
            limit = self.PHI_RANGE / self.RADIAN - spread - 0.002
            phi_t = r.uniform(-limit, limit)
        return Track(x, phi_t + turn, z0, math.sinh(eta))

    def jet(self, n, pt_min=3.0, pt_max=30.0, charge=None, width=0.02, eta_width=0.1):
        """n tracks of one charge near one phi and eta."""
        r = self.rng
        charge = r.choice((-1, 1)) if charge is None else charge
        centre = self.track(pt=pt_max, charge=charge, eta_max=0.8)
        phi_t = centre.phi0 - math.asin(m.K_FIELD * self.r_t_mm / 1000.0 * centre.x)
        tracks = []
        for _ in range(n):
            tracks.append(self.track(pt_min=pt_min, pt_max=pt_max, charge=charge,
                                     phi_t=max(-0.35, min(0.35, phi_t + r.uniform(-width, width))),
                                     z0=centre.z0 + r.gauss(0.0, 1.0),
                                     eta=centre.eta + r.uniform(-eta_width, eta_width)))
        return tracks

    def pileup(self, n, soft_fraction=0.8):
        """n tracks from a spread of vertices, most of them below 3 GeV and outside the Hough range."""
        tracks = []
        for _ in range(n):
            if self.rng.random() < soft_fraction:
                tracks.append(self.track(pt_min=1.5, pt_max=3.0, z0_sigma=60.0, z0_max=200.0))
            else:
                tracks.append(self.track(pt_min=3.0, pt_max=50.0, z0_sigma=60.0, z0_max=200.0))
        return tracks

    # stubs

    def bend(self, layer, r_mm, x):
        value = r_mm / 1000.0 * x / m.BEND_K[layer] + self.rng.gauss(0.0, self.bend_sigma)
        return max(-8, min(7, m.round_half_up(value)))

    def stub(self, track, layer):
        """(r, phi, z, bend) fields of the stub of a track on a layer, or None when it leaves the sector."""
        r = self.rng
        radius = m.RADII_MM[layer]
        if abs(m.K_FIELD * radius / 1000.0 * track.x) >= 1.0:
            return None
        phi = m.round_half_up(track.phi_at(radius) * self.RADIAN + r.gauss(0.0, self.phi_sigma))
        z_true = track.z_at(radius)
        if layer < 3:
            z = m.round_half_up(z_true + r.gauss(0.0, self.z_sigma))
        else:
            z = m.round_half_up((math.floor(z_true / self.strip_mm) + 0.5) * self.strip_mm)
        if abs(phi) > 8191 or abs(z) > 2047:
            return None
        return 2 * radius, phi, z, self.bend(layer, radius, track.x)

    def noise_stub(self, layer):
        r = self.rng
        return 2 * m.RADII_MM[layer], r.randint(-8191, 8191), r.randint(-1200, 1200), r.randint(-8, 7)

    def event(self, tracks, noise=0, missing=0.0, shuffle=True):
        """Stub words of one event per layer, in the order they are sent: the stubs of the tracks, each layer
        missed with probability missing, and noise stubs on every layer."""
        r = self.rng
        layers = [[] for _ in range(m.N_LAYERS)]
        for track in tracks:
            for layer in range(m.N_LAYERS):
                if missing and r.random() < missing:
                    continue
                fields = self.stub(track, layer)
                if fields is not None:
                    layers[layer].append(m.stub_word(*fields))
        for layer in range(m.N_LAYERS):
            for _ in range(noise):
                layers[layer].append(m.stub_word(*self.noise_stub(layer)))
            if shuffle:
                r.shuffle(layers[layer])
        return layers


def kept_stubs(layers, n_stubs=64):
    """The stubs of stub words per layer as the model keeps them: IDs in sending order, the first n_stubs."""
    return [[m.Stub(i, *m.stub_fields(word)) for i, word in enumerate(words[:min(n_stubs, 64)])]
            for words in layers]


# Scenarios

class Scenario:
    """Traffic, APB and reset schedule of one test, on the slot grid of the first lock."""

    def __init__(self, build, seed, comment, **physics):
        self.build = build
        self.stim = m.Stimulus(build)
        self.stim.comments.append(comment)
        self.rng = random.Random(seed)
        self.physics = Physics(self.rng, **physics)
        self.lock = None
        self.apb_cycles = set()
        self.shadow = m.default_words(build.n_qpt)
        self.last_activity = 0
        self.epochs = {}
        self.flips = []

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
            self.shadow = m.default_words(self.build.n_qpt)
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
        return self.lock + m.SLOT_CYCLES * (k + 1)

    def slot_bx(self, k):
        return ((k + 1) * m.SLOT_BX) % self.build.orbit_bx

    def slot_of(self, cycle):
        return (cycle - self.lock) // m.SLOT_CYCLES - 1

    def slot_after(self, cycle):
        """First slot whose start is at or after cycle."""
        return max(0, -(-(cycle - self.lock) // m.SLOT_CYCLES) - 1)

    def boundary_after(self, cycle):
        """First orbit boundary at or after cycle."""
        period = self.build.orbit_cycles
        n = max(1, -(-(cycle - self.lock) // period))
        return self.lock + n * period

    def finish(self, tail=0):
        """End of run: the last event sent is out, with tail cycles more."""
        self.stim.end = self.last_activity + m.HEADER_CYCLE + m.LANE_TRACKS + m.SLOT_CYCLES + 2 + tail

    # APB

    def apb_free(self, cycle):
        return not any(abs(c - cycle) < m.APB_SPACING for c in self.apb_cycles)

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
        op = self.write(cycle, m.SHADOW_BASE + 4 * index, data, strb, exact)
        mask = 0
        for byte in range(4):
            if strb >> byte & 1:
                mask |= 0xFF << (8 * byte)
        self.shadow[index] = ((self.shadow[index] & ~mask) | (data & mask)) & m.word_mask(index)
        return op

    def software_changes(self, **kw):
        """(index, value) of the words where software_words differs from the shadow as this scenario wrote it."""
        target = m.software_words(self.build.n_qpt, self.build.n_phi, **kw)
        return [(i, v) for i, v in enumerate(target) if v != self.shadow[i]]

    def commit_plan(self, access):
        """(drain end, copy end, decision cycle) of a COMMIT accepted in access. The events of the bank that the
        last flip left are in flight up to the header of the slot before the flip."""
        drain = access + 1
        for _, boundary in self.flips:
            if boundary <= access:
                drain = max(drain, boundary - m.SLOT_CYCLES + m.HEADER_CYCLE + 1)
        copy_end = drain + m.COPY_WORDS
        return drain, copy_end, self.boundary_after(copy_end + 1) - 1

    def apply_boundary(self, access):
        """Orbit boundary at which a commit accepted in access applies or is rejected."""
        return self.commit_plan(access)[2] + 1

    def commit(self, cycle, words, good=True, exact=False):
        """Shadow writes of (index, value) pairs, EXPECTED_CRC and COMMIT from cycle on, or with exact the COMMIT
        in cycle and the writes before it. A bad commit gets a CRC with one bit flipped. Returns the COMMIT
        access cycle."""
        if exact:
            cycle -= m.APB_SPACING * (len(words) + 1)
        for index, value in words:
            cycle = self.shadow_write(cycle, index, value, exact=exact).cycle + m.APB_SPACING
        crc = m.words_crc(self.shadow)
        if not good:
            crc ^= 1 << self.rng.randrange(32)
        cycle = self.write(cycle, m.REG_EXPECTED_CRC, crc, exact=exact).cycle + m.APB_SPACING
        op = self.write(cycle, m.REG_CTRL, 1, exact=exact)
        if good:
            self.flips.append((op.cycle, self.apply_boundary(op.cycle)))
        return op.cycle

    def commit_done(self, access):
        """First cycle after the commit accepted in access: the orbit boundary of its decision."""
        return self.apply_boundary(access)

    def read_counters(self, cycle):
        for addr in sorted(m.EVENT_COUNTERS) + [m.REG_CNT_TIMING, m.REG_CNT_APPLIED, m.REG_CNT_COMMITS_REJECTED]:
            cycle = self.read(cycle, addr).cycle + m.APB_SPACING
        return cycle

    def read_ids(self, cycle):
        for addr in (m.REG_ID, m.REG_BUILD0, m.REG_BUILD1, m.REG_STATUS):
            cycle = self.read(cycle, addr).cycle + m.APB_SPACING
        return cycle

    # links

    def header(self, link, count, bx, event_id):
        return (count & 0xFF) | ((bx & 0xFFF) << 32) | ((event_id & 0xFFFF) << 44) | ((m.STUB_TYPE_BASE + link) << 60)

    def put(self, cycle, link, eoe, word):
        self.stim.word(cycle, link, eoe, word)
        self.last_activity = max(self.last_activity, cycle)

    def send(self, k, link, words, event_id, offset=0, count=None, bx=None, eoe=True, gap_after=None):
        """Header at S + offset and its stub words in the following cycles, eoe on the last word. Returns the cycle
        after the last word."""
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

    def send_event(self, k, layers, event_id, offsets=None):
        """One frame per link; a link whose entry is None sends nothing."""
        for link in range(m.N_LAYERS):
            if layers[link] is not None:
                self.send(k, link, layers[link][:m.MAX_LINK_OBJ], event_id, 0 if offsets is None else offsets[link])

    def expect_epoch(self, k, epoch):
        """The event of slot k must carry this epoch; run() checks it."""
        self.epochs[self.slot_start(k)] = epoch

    # output

    def run(self, out_dir, name):
        """Runs the model and writes NAME.stim and NAME.exp into out_dir. Returns the model."""
        model = m.Model(self.stim)
        model.run()
        for event in model.events:
            if event.start in self.epochs and event.epoch != self.epochs[event.start]:
                raise AssertionError("slot at %d carries epoch %d, planned %d" % (event.start, event.epoch,
                                                                                 self.epochs[event.start]))
        os.makedirs(out_dir, exist_ok=True)
        with open(os.path.join(out_dir, name + ".stim"), "w") as handle:
            handle.write("\n".join(self.stim.lines()) + "\n")
        with open(os.path.join(out_dir, name + ".exp"), "w") as handle:
            handle.write("\n".join(["# " + c for c in self.stim.comments] + model.expected_lines()) + "\n")
        return model
