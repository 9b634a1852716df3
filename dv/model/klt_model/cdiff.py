# Colour-difference reconstruction

import numpy as np

from . import cfa
from .weights import classify, ratio_greater, select, weight_fixed, weight_float

MARGIN = 3
PIX_MAX = (1 << 14) - 1


def _window(plane, margin):
    height, width = plane.shape
    padded = cfa.pad_mirror(plane, margin)

    def at(dy, dx):
        return padded[margin + dy : margin + dy + height, margin + dx : margin + dx + width]

    return at


def _cases(first_strength, second_strength, total, first_sides, second_sides, cfg):
    """Case 1 to 5 with the first direction in the horizontal role."""
    first = (
        ratio_greater(second_strength, first_strength, cfg["ratio"])
        & (total > cfg["t1"])
        & (first_strength < cfg["t2"])
    )
    second = (
        ratio_greater(first_strength, second_strength, cfg["ratio"])
        & (total > cfg["t1"])
        & (second_strength < cfg["t2"])
    )
    first_side = np.abs(first_sides[0] - first_sides[1]) > cfg["de"]
    second_side = np.abs(second_sides[0] - second_sides[1]) > cfg["de"]
    return classify(first, second, first_side, second_side)


def pass1_terms(raw, green, cfg):
    """Diagonal-class strengths, case and blend terms at every pixel.

    Both passes follow the thesis "Effective color-difference-based
    interpolation algorithm for CFA images demosaicking", Sections 3.2.3 to
    3.2.6, as the demosaic specification states them.
    """
    p = _window(raw, MARGIN)
    g = _window(green, MARGIN)
    centre = p(0, 0)
    diff = p(0, 0) - g(0, 0)
    q = _window(diff, MARGIN)

    # Diagonal half strengths on the X samples
    ne = np.abs(p(-3, 3) - 2 * p(-1, 1) + p(1, -1))
    sw = np.abs(p(3, -3) - 2 * p(1, -1) + p(-1, 1))
    nw = np.abs(p(-3, -3) - 2 * p(-1, -1) + p(1, 1))
    se = np.abs(p(3, 3) - 2 * p(1, 1) + p(-1, -1))

    # Strengths of the centre colour and of green
    ecr = np.abs(p(-2, 2) - 2 * centre + p(2, -2))
    ecf = np.abs(p(-2, -2) - 2 * centre + p(2, 2))
    ech = np.abs(p(0, -2) - 2 * centre + p(0, 2))
    ecv = np.abs(p(-2, 0) - 2 * centre + p(2, 0))
    gc = g(0, 0)
    egh = np.abs(g(0, -2) - gc) + np.abs(g(0, -1) - g(0, 1)) + np.abs(gc - g(0, 2))
    egv = np.abs(g(-2, 0) - gc) + np.abs(g(-1, 0) - g(1, 0)) + np.abs(gc - g(2, 0))
    rising = ecr + ne + sw
    falling = ecf + nw + se
    total = rising + falling + ech + egh + ecv + egv

    case = _cases(rising, falling, total, (ne, sw), (nw, se), cfg)

    q_ne, q_sw, q_nw, q_se = q(-1, 1), q(1, -1), q(-1, -1), q(1, 1)
    zero = np.zeros_like(q_ne)
    base = select(case, [2 * q_sw, 2 * q_se, q_ne + q_sw, q_nw + q_se, q_nw + q_se])
    delta = select(case, [2 * (q_ne - q_sw), 2 * (q_nw - q_se), zero, zero, q_ne + q_sw - q_nw - q_se])
    num = select(case, [sw, se, zero, zero, falling])
    den = select(case, [ne + sw, nw + se, zero, zero, rising + falling])
    return {"case": case, "base": base, "diff": delta, "num": num, "den": den}


def pass2_terms(green, value, cfg):
    """Axial-class strengths, case and blend terms for one difference plane V."""
    g = _window(green, 1)
    v = _window(value, 1)
    gc = g(0, 0)
    north = np.abs(g(-1, 0) - gc)
    south = np.abs(g(1, 0) - gc)
    west = np.abs(g(0, -1) - gc)
    east = np.abs(g(0, 1) - gc)
    v_u, v_d, v_l, v_r = v(-1, 0), v(1, 0), v(0, -1), v(0, 1)
    horizontal = west + east + np.abs(v_l - v_r)
    vertical = north + south + np.abs(v_u - v_d)

    case = _cases(horizontal, vertical, horizontal + vertical, (west, east), (north, south), cfg)

    zero = np.zeros_like(v_u)
    base = select(case, [2 * v_l, 2 * v_d, v_l + v_r, v_u + v_d, v_u + v_d])
    delta = select(case, [2 * (v_r - v_l), 2 * (v_u - v_d), zero, zero, v_l + v_r - v_u - v_d])
    num = select(case, [west, south, zero, zero, vertical])
    den = select(case, [west + east, north + south, zero, zero, horizontal + vertical])
    return {"case": case, "base": base, "diff": delta, "num": num, "den": den}


def _weighted(case):
    return (case == 1) | (case == 2) | (case == 5)


def _blend_fixed(terms):
    weight = weight_fixed(terms["num"], terms["den"], _weighted(terms["case"]))
    return (1024 * terms["base"] + weight * terms["diff"] + 1024) >> 11


def _blend_float(terms):
    weight = weight_float(terms["num"], terms["den"], _weighted(terms["case"]))
    return (terms["base"] + weight * terms["diff"]) / 2.0


def _reconstruct(raw, green, geom, cfg, blend):
    sites = cfa.site_map(geom["bayer"], *raw.shape)
    is_red = sites == cfa.CFA_R
    is_blue = sites == cfa.CFA_B
    is_green = ~(is_red | is_blue)
    known = raw - green

    # Pass 1: the other colour's difference at red and blue sites
    diagonal = blend(pass1_terms(raw, green, cfg))
    red_diff = np.where(is_red, known, np.where(is_blue, diagonal, 0))
    blue_diff = np.where(is_blue, known, np.where(is_red, diagonal, 0))

    # Pass 2: both differences at green sites
    red_diff = np.where(is_green, blend(pass2_terms(green, red_diff, cfg)), red_diff)
    blue_diff = np.where(is_green, blend(pass2_terms(green, blue_diff, cfg)), blue_diff)

    red = np.clip(green + red_diff, 0, PIX_MAX)
    blue = np.clip(green + blue_diff, 0, PIX_MAX)
    return np.stack([red, green, blue], axis=-1), red_diff, blue_diff


def run(raw, green, cfg, geom):
    """Bit-exact (H, W, 3) R, G, B from 14-bit samples and greens."""
    raw = np.asarray(raw, dtype=np.int64)
    green = np.asarray(green, dtype=np.int64)
    return _reconstruct(raw, green, geom, cfg, _blend_fixed)[0]


def run_float(raw, green, cfg, geom):
    """Floating-point (H, W, 3) R, G, B from 14-bit samples and (real) greens."""
    raw = np.asarray(raw, dtype=np.float64)
    green = np.asarray(green, dtype=np.float64)
    return _reconstruct(raw, green, geom, cfg, _blend_float)[0]


def differences(raw, green, cfg, geom):
    """Bit-exact R-G and B-G planes after both passes, for unit vectors."""
    raw = np.asarray(raw, dtype=np.int64)
    green = np.asarray(green, dtype=np.int64)
    _, red_diff, blue_diff = _reconstruct(raw, green, geom, cfg, _blend_fixed)
    return red_diff, blue_diff


def cases(raw, green, cfg, geom):
    """Pass-1 case at red and blue sites and pass-2 cases (R-G, B-G) at green sites, 0 elsewhere."""
    raw = np.asarray(raw, dtype=np.int64)
    green = np.asarray(green, dtype=np.int64)
    sites = cfa.site_map(geom["bayer"], *raw.shape)
    is_red = sites == cfa.CFA_R
    is_blue = sites == cfa.CFA_B
    is_green = ~(is_red | is_blue)
    known = raw - green
    diagonal_terms = pass1_terms(raw, green, cfg)
    diagonal = _blend_fixed(diagonal_terms)
    red_diff = np.where(is_red, known, np.where(is_blue, diagonal, 0))
    blue_diff = np.where(is_blue, known, np.where(is_red, diagonal, 0))
    pass1 = np.where(is_green, 0, diagonal_terms["case"])
    pass2_red = np.where(is_green, pass2_terms(green, red_diff, cfg)["case"], 0)
    pass2_blue = np.where(is_green, pass2_terms(green, blue_diff, cfg)["case"], 0)
    return pass1, pass2_red, pass2_blue
