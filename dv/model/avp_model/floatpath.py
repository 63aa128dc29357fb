import numpy as np
from scipy import special, stats

from . import fields as F

WEIGHT_TOLERANCE = 2.0 / 256
ALPHA_TOLERANCE = 0.04


def alpha_float(neutral, record):
    """Alpha in GeV and rad over the pairs the integer path selected."""
    if not neutral.pairs:
        return None
    cand = neutral.candidate
    pt = np.array([entry.pt for entry in neutral.pairs], dtype=float) * F.PT_GEV
    deta = np.array([cand.eta - entry.eta for entry in neutral.pairs], dtype=float)
    dphi = np.array([cand.phi - entry.phi for entry in neutral.pairs], dtype=float)
    dphi = np.where(dphi > 719, dphi - 1440, np.where(dphi < -720, dphi + 1440, dphi))
    dr2 = (deta ** 2 + dphi ** 2) * F.ANGLE_RAD ** 2
    floor2 = max(record.floor2, 1) * F.ANGLE_RAD ** 2
    return float(np.log(np.sum(pt ** 2 / np.maximum(dr2, floor2))))


def signed_chi(alpha, mean, ivar):
    d = alpha - mean / 1024.0
    return np.sign(d) * d * d * (ivar / 65536.0)


def weight_float(alpha, mean, ivar):
    if alpha is None:
        return 0.0
    chi = signed_chi(alpha, mean, ivar)
    return float(stats.chi2.cdf(chi, 1)) if chi > 0 else 0.0


def weight_closed_form(alpha, mean, ivar):
    if alpha is None:
        return 0.0
    chi = signed_chi(alpha, mean, ivar)
    return float(special.erf(np.sqrt(chi / 2.0))) if chi > 0 else 0.0


def compare_region(result):
    """Rows of (alpha_hw, alpha_float, w_hw, w_float) for the weighted neutrals."""
    rows = []
    record = result.record
    for neutral in result.neutrals:
        zone = neutral.zone
        alpha = alpha_float(neutral, record)
        weight = weight_float(alpha, record.pu_means[zone], record.pu_ivars[zone])
        alpha_hw = neutral.alpha / 1024.0 if neutral.in_cone else None
        rows.append((alpha_hw, alpha, neutral.weight, weight))
    return rows


def accuracy(results):
    """Shares of neutrals inside the weight and alpha tolerances."""
    weight_ok = weight_total = alpha_ok = alpha_total = 0
    worst_weight = worst_alpha = 0.0
    for result in results:
        if result.record.bypass:
            continue
        for alpha_hw, alpha, w_hw, w_float in compare_region(result):
            error = abs(w_hw / 256.0 - w_float)
            worst_weight = max(worst_weight, error)
            weight_total += 1
            weight_ok += error <= WEIGHT_TOLERANCE
            if alpha is not None:
                error = abs(alpha_hw - alpha)
                worst_alpha = max(worst_alpha, error)
                alpha_total += 1
                alpha_ok += error <= ALPHA_TOLERANCE
    return {
        "weight_share": weight_ok / weight_total if weight_total else float("nan"),
        "alpha_share": alpha_ok / alpha_total if alpha_total else float("nan"),
        "neutrals": weight_total,
        "in_cone": alpha_total,
        "worst_weight": worst_weight,
        "worst_alpha": worst_alpha,
    }
