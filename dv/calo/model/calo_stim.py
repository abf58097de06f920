"""Stimulus and expected files of the calorimeter trigger, and the tower grids that scenarios are built from."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "common"))

import block_stim  # noqa: E402
import calo_algo as algo  # noqa: E402
import calo_model as cm  # noqa: E402
import calo_physics  # noqa: E402

MAX_ET = algo.ET_SATURATED - 1


class Grid:
    """Raw ECAL and HCAL values of one event's grid, rows by columns."""

    def __init__(self, build):
        self.build = build
        self.n_eta = build.n_eta
        self.width = build.columns
        self.ecal = [[0] * self.width for _ in range(self.n_eta)]
        self.hcal = [[0] * self.width for _ in range(self.n_eta)]

    @classmethod
    def of(cls, build, ecal, hcal):
        grid = cls(build)
        grid.ecal = [list(row) for row in ecal]
        grid.hcal = [list(row) for row in hcal]
        return grid

    def inside(self, row, column):
        return 0 <= row < self.n_eta and 0 <= column < self.width

    def set(self, row, column, ecal=None, hcal=None):
        if not self.inside(row, column):
            return
        if ecal is not None:
            self.ecal[row][column] = min(max(ecal, 0), algo.ET_SATURATED)
        if hcal is not None:
            self.hcal[row][column] = min(max(hcal, 0), algo.ET_SATURATED)

    def add(self, row, column, ecal=0, hcal=0):
        """Adds energy, clamped below the saturation value so that only set() saturates."""
        if not self.inside(row, column):
            return
        self.ecal[row][column] = min(self.ecal[row][column] + ecal, MAX_ET)
        self.hcal[row][column] = min(self.hcal[row][column] + hcal, MAX_ET)

    def words(self):
        return algo.tower_words(self.ecal, self.hcal, self.n_eta, self.build.n_core)


class Scenario(block_stim.Scenario):
    """Traffic, APB and reset schedule of one calorimeter trigger test, on the slot grid of the first lock."""

    model_class = cm.Model
    stimulus_class = cm.Stimulus

    def __init__(self, build, seed, comment, **physics):
        super().__init__(build, seed, comment)
        self.physics = calo_physics.Physics(self.rng, n_eta=build.n_eta, **physics)
        self.busy = {}

    def grid(self):
        return Grid(self.build)

    def config(self):
        """The shadow bank as this scenario wrote it, decoded."""
        return algo.CaloConfig.from_words(self.shadow)

    def software_changes(self, overrides=None):
        """(index, value) of the words where software_words differs from the shadow as this scenario wrote it."""
        target = algo.software_words(self.build.n_eta, self.build.n_core, overrides)
        return [(i, v) for i, v in enumerate(target) if v != self.shadow[i]]

    def physics_grid(self, particles=(), pileup=None, sector_tower=None):
        """Grid of generated particles and pile-up in the sector of sector_tower (the shadow's by default)."""
        if sector_tower is None:
            sector_tower = self.config().sector_tower
        event = self.physics.event(particles, pileup=pileup)
        return Grid.of(self.build, *event.grid(sector_tower, self.build.n_core))

    def send_links(self, k, links, event_id, offsets=None):
        """One frame per link; a link whose entry is None sends nothing. A frame must not start while the link's
        last frame sent this way is still running."""
        for link in range(cm.N_LINKS):
            if links[link] is None:
                continue
            words = links[link][:cm.MAX_LINK_OBJ]
            start = self.slot_start(k) + (0 if offsets is None else offsets[link])
            if start <= self.busy.get(link, -1):
                raise ValueError("the frame of slot %d on link %d starts before the one before it ends" % (k, link))
            self.send(k, link, words, event_id, start - self.slot_start(k))
            self.busy[link] = start + len(words)

    def send_grid(self, k, grid, event_id, offsets=None, silent=()):
        links = grid.words()
        for link in silent:
            links[link] = None
        self.send_links(k, links, event_id, offsets)

    def expected_comments(self, model):
        top = model.reached()
        b = self.build
        return ["# most per event: " + ", ".join("%s %d" % item for item in sorted(top.items())),
                "# bounds: clusters %d, jet seeds %d, N_JETS %d" % (cm.max_clusters(b.n_eta, b.n_core),
                                                                   cm.max_jets(b.n_eta, b.n_core), b.n_jets)]
