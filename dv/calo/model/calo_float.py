"""Floating-point HT, MHT, ET and MET of the calorimeter trigger, the accuracy reference for the fixed-point sums."""

import numpy as np

import calo_algo as a

SUMS = ("ht", "mht_x", "mht_y", "et", "met_x", "met_y")


def tower_angle(towers):
    return 2 * np.pi * (np.asarray(towers, dtype=np.float64) + 0.5) / a.RING_TOWERS


def jet_sums(jets, cfg):
    """HT and MHT in 0.5 GeV counts from the jets' fixed-point pT, without rounding or saturation."""
    selected = a.ht_jets(jets, cfg)
    pt = np.array([jet.pt for jet in selected], dtype=np.float64) / 2.0
    angle = tower_angle([jet.tower for jet in selected])
    return pt.sum(), -(pt * np.cos(angle)).sum(), -(pt * np.sin(angle)).sum()


def tower_sums(towers, sector_tower):
    """ET and MET in 0.5 GeV counts over the core towers after mask and thresholds."""
    core = list(a.core_columns(towers.n_core))
    t = np.array(towers.t, dtype=np.float64)[:, core]
    angle = tower_angle([a.ring_tower(sector_tower, j) for j in core])
    return t.sum(), -(t * np.cos(angle)).sum(), -(t * np.sin(angle)).sum()


def evaluate_sums(result, cfg):
    """The six sums of an evaluated event, keyed as SUMS, on the same towers and kept jets."""
    ht, mht_x, mht_y = jet_sums(result.jets, cfg)
    et, met_x, met_y = tower_sums(result.towers, cfg.sector_tower)
    return dict(zip(SUMS, (ht, mht_x, mht_y, et, met_x, met_y)))


def fixed_sums(result):
    ht, mht_x, mht_y, _ = result.ht
    et, met_x, met_y, _ = result.et
    return dict(zip(SUMS, (ht, mht_x, mht_y, et, met_x, met_y)))
