"""Floating-point pile-up weighting, the accuracy reference for the fixed-point alpha and weight."""

import math

import numpy as np


def true_dr2(eta, phi, etas, phis):
    """dR2 in counts without the 127 cap on the deltas."""
    d_eta = np.asarray(etas, dtype=np.float64) - eta
    d_phi = np.mod(np.asarray(phis, dtype=np.float64) - phi + 512.0, 1024.0) - 512.0
    return d_eta * d_eta + d_phi * d_phi


def alpha(eta, phi, charged_pt, charged_eta, charged_phi, cone, dr2_min, alpha_floor):
    """ln of the sum of pT^2 / max(dR2, dr2_min) over the charged candidates in the cone.

    pT is in counts and dR2 in counts squared, as in the fixed-point model. alpha_floor is in natural units.
    """
    pts = np.asarray(charged_pt, dtype=np.float64)
    if pts.size == 0:
        return alpha_floor
    d = true_dr2(eta, phi, charged_eta, charged_phi)
    inside = (d <= cone) & (pts > 0)
    if not np.any(inside):
        return alpha_floor
    total = np.sum(pts[inside] ** 2 / np.maximum(np.maximum(d[inside], dr2_min), 1.0))
    return math.log(total)


def weight(alpha_value, median, inv_rms):
    """erf((alpha - median) * inv_rms / sqrt 2) above the median, else 0, all in natural units."""
    if alpha_value <= median:
        return 0.0
    return math.erf((alpha_value - median) * inv_rms / math.sqrt(2.0))
