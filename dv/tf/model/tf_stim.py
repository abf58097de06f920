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
import sys

import tf_model as m

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "common"))

import block_stim  # noqa: E402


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

class Scenario(block_stim.Scenario):
    """Traffic, APB and reset schedule of one track finder test, on the slot grid of the first lock."""

    model_class = m.Model
    stimulus_class = m.Stimulus

    def __init__(self, build, seed, comment, **physics):
        super().__init__(build, seed, comment)
        self.physics = Physics(self.rng, **physics)

    def software_changes(self, **kw):
        """(index, value) of the words where software_words differs from the shadow as this scenario wrote it."""
        target = m.software_words(self.build.n_qpt, self.build.n_phi, **kw)
        return [(i, v) for i, v in enumerate(target) if v != self.shadow[i]]

    def send_event(self, k, layers, event_id, offsets=None):
        """One frame per link; a link whose entry is None sends nothing."""
        for link in range(m.N_LAYERS):
            if layers[link] is not None:
                self.send(k, link, layers[link][:m.MAX_LINK_OBJ], event_id, 0 if offsets is None else offsets[link])
