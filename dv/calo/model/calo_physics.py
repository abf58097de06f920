"""Calorimeter towers of the barrel ring from generated particles and pile-up."""

import math
import random
from collections import namedtuple

import numpy as np

import calo_algo as a

COUNTS_PER_RAD = 1024 / (2 * math.pi)
RAD_PER_COUNT = 2 * math.pi / 1024
TOWER_RAD = a.TOWER_COUNTS * RAD_PER_COUNT

# Pile-up per interaction and unit of eta: charged hadrons, photons from neutral pions, neutral hadrons
PILEUP_DEFAULT = 200
PU_CHARGED = 5.5
PU_PHOTONS = 4.5
PU_NEUTRAL = 0.8
PU_CHARGED_MEAN = 0.275
PU_PHOTON_MEAN = 0.25
PU_NEUTRAL_MEAN = 0.35
REACH_PT = 0.735
MIP_GEV = 0.25

# Electronic noise per tower, GeV
NOISE_ECAL = 0.15
NOISE_HCAL = 0.25

# Showers
EM_SPREAD = 0.1
HAD_SPREAD = 0.3
EARLY_CHARGED = 0.6
EARLY_NEUTRAL = 0.45
BEND_RAD_GEV = 0.735
JET_PROFILE = 0.05
JET_ECAL_FRACTION = 0.3
JET_RADIUS_RAD = 0.4

Particle = namedtuple("Particle", "kind et eta phi charge profile ecal_fraction", defaults=(0, None, None))
Particle.__doc__ = """kind (electron, photon, pion, neutral, jet), transverse energy in GeV, and eta and phi of its axis
in object counts (2 pi / 1024 per count), phi in 0 to 1024."""


def hadron_response(energy):
    return 1.0 - 0.45 * max(energy, 0.5) ** -0.15


def border_shares(position, scale):
    """Shares of a shower at position (in towers) between its own tower and the neighbour across the nearer border."""
    inside = position - math.floor(position)
    distance = min(inside, 1.0 - inside)
    leak = 0.5 * math.exp(-distance / scale)
    step = -1 if inside < 0.5 else 1
    return ((0, 1.0 - leak), (step, leak))


class CaloEvent:
    """Tower Et of the whole ring in GeV, the raw values forced on some towers, and the generated particles."""

    def __init__(self, n_eta):
        self.n_eta = n_eta
        self.ecal = np.zeros((n_eta, a.RING_TOWERS))
        self.hcal = np.zeros((n_eta, a.RING_TOWERS))
        self.forced = {}
        self.particles = []

    def add(self, plane, eta, phi, et, scale):
        """Spreads et over the one to four towers nearest to (eta, phi); rows outside the grid lose their share."""
        if et <= 0:
            return
        rows = eta / a.TOWER_COUNTS + self.n_eta / 2
        towers = (phi % 1024) / a.TOWER_COUNTS
        base_row = math.floor(rows)
        base_tower = math.floor(towers)
        for d_row, row_share in border_shares(rows, scale):
            row = base_row + d_row
            if not 0 <= row < self.n_eta:
                continue
            for d_tower, tower_share in border_shares(towers, scale):
                plane[row, (base_tower + d_tower) % a.RING_TOWERS] += et * row_share * tower_share

    def force(self, row, tower, part, raw):
        self.forced[(row, tower, part)] = raw

    def raw(self):
        """Raw 10-bit ECAL and HCAL values, 0.5 GeV per count, truncated and saturated at 1023."""
        planes = []
        for part, gev in (("ecal", self.ecal), ("hcal", self.hcal)):
            raw = np.clip(np.floor(2.0 * np.maximum(gev, 0.0)), 0, a.ET_SATURATED).astype(np.int64)
            for (row, tower, forced_part), value in self.forced.items():
                if forced_part == part:
                    raw[row, tower] = value
            planes.append(raw)
        return planes[0], planes[1]

    def grid(self, sector_tower, n_core):
        """ecal_in and hcal_in of one sector, n_eta rows of n_core + 14 columns from the ring."""
        ecal, hcal = self.raw()
        towers = [a.ring_tower(sector_tower, j) for j in range(a.columns(n_core))]
        return ecal[:, towers].tolist(), hcal[:, towers].tolist()


class Physics:
    """Events of one ring from a random.Random (or a seed), with pile-up of `pileup` interactions on average."""

    def __init__(self, rng, n_eta=32, pileup=PILEUP_DEFAULT, noise=True):
        self.rng = random.Random(rng) if isinstance(rng, int) else rng
        self.np_rng = np.random.default_rng(self.rng.getrandbits(64))
        self.n_eta = n_eta
        self.pileup = pileup
        self.noise = noise

    # Positions

    def eta_limit(self):
        return a.TOWER_COUNTS * self.n_eta / 2

    def core_phi(self, sector_tower, n_core, margin=0.0):
        low = a.TOWER_COUNTS * sector_tower + margin
        return (low + self.rng.random() * (a.TOWER_COUNTS * n_core - 2 * margin)) % 1024

    def any_eta(self, limit=None):
        limit = self.eta_limit() if limit is None else limit
        return self.rng.uniform(-limit, limit)

    def log_et(self, low, high):
        return low * math.exp(self.rng.random() * math.log(high / low))

    # Particles

    def electron(self, et, eta, phi):
        return Particle("electron", et, eta, phi, self.rng.choice((-1, 1)))

    def photon(self, et, eta, phi):
        return Particle("photon", et, eta, phi)

    def pion(self, et, eta, phi):
        return Particle("pion", et, eta, phi, self.rng.choice((-1, 1)))

    def neutral(self, et, eta, phi):
        return Particle("neutral", et, eta, phi)

    def jet(self, et, eta, phi, profile=JET_PROFILE, ecal_fraction=JET_ECAL_FRACTION):
        return Particle("jet", et, eta, phi, 0, profile, ecal_fraction)

    def dense(self, kind, sector_tower, n_core, et=60.0):
        """Particles on the densest seed lattice of the sector core: electrons (kind em) or charged pions (had) every
        3 towers, or narrow jets every 5 towers (jet), at tower centres."""
        step = 5 if kind == "jet" else 3
        particles = []
        for row in range(0, self.n_eta, step):
            for column in range(a.HALO, a.HALO + n_core, step):
                eta = a.row_centre(self.n_eta, row)
                phi = a.tower_centre(a.ring_tower(sector_tower, column))
                if kind == "em":
                    particles.append(self.electron(et, eta, phi))
                elif kind == "had":
                    particles.append(self.pion(et, eta, phi))
                else:
                    particles.append(self.jet(et, eta, phi, profile=0.01))
        return particles

    # Event

    def event(self, particles=(), pileup=None):
        event = CaloEvent(self.n_eta)
        for particle in particles:
            self.deposit(event, particle)
            event.particles.append(particle)
        level = self.pileup if pileup is None else pileup
        if level:
            self.add_pileup(event, level)
        if self.noise:
            event.ecal += self.np_rng.normal(0.0, NOISE_ECAL, event.ecal.shape)
            event.hcal += self.np_rng.normal(0.0, NOISE_HCAL, event.hcal.shape)
        return event

    def deposit(self, event, particle):
        kind = particle.kind
        if kind in ("electron", "photon"):
            self.em_shower(event, particle)
        elif kind in ("pion", "neutral"):
            self.hadron_shower(event, particle.et, particle.eta, particle.phi, kind == "pion")
        elif kind == "jet":
            self.jet_shower(event, particle)
        else:
            raise ValueError("unknown particle kind %s" % kind)

    def em_shower(self, event, particle):
        r = self.rng
        et, eta, phi = particle.et, particle.eta, particle.phi
        energy = et * math.cosh(eta * RAD_PER_COUNT)
        resolution = math.hypot(0.03 / math.sqrt(max(energy, 0.1)), 0.005)
        et *= max(0.0, r.gauss(1.0, resolution))

        # Bremsstrahlung photons land between the vertex direction and the impact point
        if particle.kind == "electron":
            brem = min(0.5, r.expovariate(1 / 0.12))
            offset = particle.charge * r.random() * BEND_RAD_GEV / max(et, 1.0) * COUNTS_PER_RAD
            event.add(event.ecal, eta, phi + offset, brem * et, EM_SPREAD)
            et *= 1.0 - brem

        leak = 0.005 * et
        event.add(event.ecal, eta, phi, et - leak, EM_SPREAD)
        event.add(event.hcal, eta, phi, leak, HAD_SPREAD)

    def hadron_shower(self, event, et, eta, phi, charged):
        r = self.rng
        cosh = math.cosh(eta * RAD_PER_COUNT)
        early = r.random() < (EARLY_CHARGED if charged else EARLY_NEUTRAL)
        fraction = r.uniform(0.1, 0.7) if early else 0.0
        em_part = fraction * et
        had_part = (1.0 - fraction) * et
        had_part *= hadron_response(had_part * cosh)
        had_part *= max(0.0, r.gauss(1.0, 1.0 / math.sqrt(max(had_part * cosh, 0.5))))
        if charged and not early:
            em_part += MIP_GEV / cosh
        event.add(event.ecal, eta, phi, em_part, 2 * EM_SPREAD)
        event.add(event.hcal, eta, phi, had_part, HAD_SPREAD)

    def jet_shower(self, event, particle):
        r = self.rng
        pieces = max(2, round(2 + 2.5 * math.log(max(particle.et, 1.0))))
        weights = [r.gammavariate(0.6, 1.0) for _ in range(pieces)]
        total = sum(weights)
        fragments = []
        for weight in weights:
            distance = min(JET_RADIUS_RAD, r.gammavariate(2.0, particle.profile))
            angle = r.uniform(0, 2 * math.pi)
            fragments.append((particle.et * weight / total, distance * math.cos(angle), distance * math.sin(angle)))

        # The axis is the Et-weighted direction of the fragments, as a jet algorithm would find it
        centre_eta = sum(et * d_eta for et, d_eta, _ in fragments) / particle.et
        centre_phi = sum(et * d_phi for et, _, d_phi in fragments) / particle.et
        for et, d_eta, d_phi in fragments:
            eta = particle.eta + (d_eta - centre_eta) * COUNTS_PER_RAD
            phi = particle.phi + (d_phi - centre_phi) * COUNTS_PER_RAD
            if r.random() < particle.ecal_fraction:
                event.add(event.ecal, eta, phi, et, EM_SPREAD)
            elif r.random() < 2 / 3:
                if et >= REACH_PT:
                    self.hadron_shower(event, et, eta, phi, True)
            else:
                self.hadron_shower(event, et, eta, phi, False)

    def add_pileup(self, event, level):
        """Soft particles of `level` interactions on average, summed per tower."""
        g = self.np_rng
        interactions = g.poisson(level)
        per_tower = interactions * TOWER_RAD / a.RING_TOWERS
        shape = event.ecal.shape
        eta = (np.arange(self.n_eta) - self.n_eta / 2 + 0.5) * TOWER_RAD
        cosh = np.cosh(eta)[:, None]

        photons = g.poisson(PU_PHOTONS * per_tower, shape)
        event.ecal += g.gamma(photons, PU_PHOTON_MEAN)

        # Charged hadrons with pT below about 0.74 GeV curl up before the barrel
        reach = math.exp(-REACH_PT / PU_CHARGED_MEAN) * (1 + REACH_PT / PU_CHARGED_MEAN)
        charged = g.poisson(PU_CHARGED * reach * per_tower, shape)
        neutral = g.poisson(PU_NEUTRAL * per_tower, shape)
        hadron_et = charged * REACH_PT + g.gamma(charged, 0.35) + g.gamma(2 * neutral, PU_NEUTRAL_MEAN)
        fraction = g.uniform(0.05, 0.5, shape)
        event.ecal += fraction * hadron_et + 0.4 * charged * MIP_GEV / cosh
        event.hcal += (1.0 - fraction) * hadron_et * hadron_response(1.5)

    # Masked and saturated towers

    def hot_towers(self, event, count, sector_tower, n_core):
        """Noisy towers somewhere in the sector's grid, every third one saturated. Returns their (row, column)."""
        positions = set()
        width = a.columns(n_core)
        while len(positions) < count:
            positions.add((self.rng.randrange(self.n_eta), self.rng.randrange(width)))
        positions = sorted(positions)
        for k, (row, column) in enumerate(positions):
            tower = a.ring_tower(sector_tower, column)
            part = self.rng.choice(("ecal", "hcal"))
            event.force(row, tower, part, a.ET_SATURATED if k % 3 == 0 else self.rng.randint(100, 1022))
        return positions

    def saturate(self, event, row, tower, part="ecal"):
        event.force(row, tower, part, a.ET_SATURATED)


def mask_words(positions):
    """Mask of the sector grid towers at (row, column), one int per row of 32."""
    mask = [0] * a.MASK_ROWS
    for row, column in positions:
        mask[row] |= 1 << column
    return mask
