# Green reconstruction

import numpy as np

from . import cfa
from .weights import classify, ratio_greater, select, weight_fixed, weight_float

MARGIN = 3
PIX_MAX = (1 << 14) - 1


def _cross(padded, height, width):
    """Samples of the cross through every pixel, keyed by name."""

    def at(dy, dx):
        return padded[MARGIN + dy : MARGIN + dy + height, MARGIN + dx : MARGIN + dx + width]

    cross = {"C": at(0, 0)}
    for step in (1, 2, 3):
        cross[f"L{step}"] = at(0, -step)
        cross[f"R{step}"] = at(0, step)
        cross[f"U{step}"] = at(-step, 0)
        cross[f"D{step}"] = at(step, 0)
    return cross


def analyse(raw, cfg):
    """Strengths, case and the blend terms b, t, n, m at every pixel.

    The equations are those of the thesis "Effective color-difference-based
    interpolation algorithm for CFA images demosaicking", Section 3.2.2, as
    the demosaic specification states them.
    """
    raw = np.asarray(raw, dtype=np.int64)
    height, width = raw.shape
    p = _cross(cfa.pad_mirror(raw, MARGIN), height, width)
    c = p["C"]

    # Edge strengths (Equations 3-1 and 3-2)
    ech = np.abs(p["L2"] - 2 * c + p["R2"])
    left = np.abs(p["L3"] - 2 * p["L1"] + p["R1"])
    right = np.abs(p["R3"] - 2 * p["R1"] + p["L1"])
    ecv = np.abs(p["U2"] - 2 * c + p["D2"])
    up = np.abs(p["U3"] - 2 * p["U1"] + p["D1"])
    down = np.abs(p["D3"] - 2 * p["D1"] + p["U1"])
    horizontal = ech + left + right
    vertical = ecv + up + down

    # Case selection (Equation 3-7)
    total = horizontal + vertical
    hor = ratio_greater(vertical, horizontal, cfg["ratio"]) & (total > cfg["t1"]) & (horizontal < cfg["t2"])
    ver = ratio_greater(horizontal, vertical, cfg["ratio"]) & (total > cfg["t1"]) & (vertical < cfg["t2"])
    side_h = np.abs(left - right) > cfg["de"]
    side_v = np.abs(up - down) > cfg["de"]
    case = classify(hor, ver, side_h, side_v)

    # Base and weighted difference in quarter codes
    est_h = 2 * (p["L1"] + p["R1"]) + (c - p["L2"]) + (c - p["R2"])
    est_v = 2 * (p["U1"] + p["D1"]) + (c - p["U2"]) + (c - p["D2"])
    zero = np.zeros_like(c)
    base = select(
        case,
        [
            2 * (p["L1"] + p["R1"]) + c - p["R2"],
            2 * (p["U1"] + p["D1"]) + c - p["D2"],
            est_h,
            est_v,
            est_h,
        ],
    )
    diff = select(case, [p["R2"] - p["L2"], p["D2"] - p["U2"], zero, zero, est_v - est_h])
    num = select(case, [right, down, zero, zero, horizontal])
    den = select(case, [left + right, up + down, zero, zero, total])
    weighted = (case == 1) | (case == 2) | (case == 5)
    return {
        "case": case,
        "eh": horizontal,
        "ev": vertical,
        "base": base,
        "diff": diff,
        "num": num,
        "den": den,
        "weighted": weighted,
    }


def _green_sites(raw, bayer):
    sites = cfa.site_map(bayer, *raw.shape)
    return (sites == cfa.CFA_GR) | (sites == cfa.CFA_GB)


def run(raw, cfg, geom):
    """Bit-exact green plane (H, W) of a 14-bit mosaic."""
    raw = np.asarray(raw, dtype=np.int64)
    terms = analyse(raw, cfg)
    weight = weight_fixed(terms["num"], terms["den"], terms["weighted"])
    blend = 1024 * terms["base"] + weight * terms["diff"]
    green = np.clip((blend + 2048) >> 12, 0, PIX_MAX)
    return np.where(_green_sites(raw, geom["bayer"]), raw, green)


def run_float(raw, cfg, geom):
    """Floating-point green plane (H, W) of a 14-bit mosaic."""
    raw = np.asarray(raw, dtype=np.int64)
    terms = analyse(raw, cfg)
    weight = weight_float(terms["num"], terms["den"], terms["weighted"])
    green = np.clip((terms["base"] + weight * terms["diff"]) / 4.0, 0.0, PIX_MAX)
    return np.where(_green_sites(raw, geom["bayer"]), raw.astype(np.float64), green)


def cases(raw, cfg, geom):
    """Case number (1 to 5) at red and blue sites, 0 at green sites."""
    raw = np.asarray(raw, dtype=np.int64)
    return np.where(_green_sites(raw, geom["bayer"]), 0, analyse(raw, cfg)["case"])
