"""Floating-point fit of the track finder, the accuracy reference for the fixed-point fit."""

import math

import numpy as np

import tf_model as m

# 1/16 phi counts per x unit and per mm of radius, from K = 0.57 rad per m per GeV^-1
K_COUNTS_PER_MM = m.K_FIELD / 1000.0 * 16.0 * m.PHI_COUNTS / (2.0 * math.pi) / m.X_UNITS


def line_fit(xs, ys):
    """Intercept and slope of the unweighted least-squares line through (xs, ys)."""
    design = np.column_stack([np.ones(len(xs)), np.asarray(xs, dtype=np.float64)])
    solution, *_ = np.linalg.lstsq(design, np.asarray(ys, dtype=np.float64), rcond=None)
    return solution[0], solution[1]


def fit_float(cfg, n_qpt, n_phi, candidate, selected, stubs_per_layer):
    """Fits the selected stubs of a candidate (selected[l] an ID or None, as the fixed-point fit chose them) in
    floating point, with the nominal radii and no rounding or saturation. Returns x_fit (x units), phi0 (1/16 phi
    counts at r = 0, sector-relative), z0 (mm) and tan(lambda)."""
    column, row, _, _ = candidate
    half = n_qpt // 2
    rs = 16384 // n_phi
    phi_c = row * rs + rs / 2.0 - 8192
    x_c = (column - half + 0.5) * cfg.x_step
    r_t_mm = cfg.r_t / 2.0
    by_id = [{m.Stub(*s).id: m.Stub(*s) for s in stubs_per_layer[l]} for l in range(m.N_LAYERS)]

    bends, residuals, radii, zs = [], [], [], []
    for l in range(m.N_LAYERS):
        if selected[l] is None:
            continue
        stub = by_id[l][selected[l]]
        g = K_COUNTS_PER_MM * (stub.r / 2.0 - r_t_mm)
        residuals.append((stub.phi - phi_c) * 16.0 + g * x_c)
        bends.append(-K_COUNTS_PER_MM * (m.RADII_MM[l] - r_t_mm))
        radii.append(float(m.RADII_MM[l]))
        zs.append(float(stub.z))
    dphi, dx = line_fit(bends, residuals)
    z0, tan_lambda = line_fit(radii, zs)
    x_fit = x_c + dx
    phi0 = phi_c * 16.0 + dphi + K_COUNTS_PER_MM * r_t_mm * x_fit
    return x_fit, phi0, z0, tan_lambda


def fields(cfg, x_fit, phi0, z0, tan_lambda):
    """pT, eta, phi and z0 in output counts, each rounded to the nearest count as the track word does."""
    pt = 65535 if x_fit == 0 else min(65535, m.round_half_up(2.0**18 / abs(x_fit)))
    eta = m.round_half_up(math.asinh(tan_lambda) * 512.0 / math.pi)
    phi = (m.round_half_up(phi0 / 2048.0) + cfg.sector_phi) % 1024
    z0_counts = max(-512, min(511, m.round_half_up(z0 * 2.0)))
    return pt, eta, phi, z0_counts


def true_fields(track, sector_phi=0):
    """pT, eta, phi and z0 of a generated track in output counts, unrounded."""
    pt = math.inf if track.x == 0 else 4.0 / abs(track.x)
    eta = track.eta * 512.0 / math.pi
    phi = (track.phi0 * 512.0 / math.pi + sector_phi) % 1024
    return pt, eta, phi, track.z0 * 2.0
