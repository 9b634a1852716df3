# Local tone mapping

import math

import numpy as np

from . import pwl, recip

ZONES_X = 32
ZONES_Y = 18
LOG_FRAC = 14
LOG_MAX = 327679
GAIN_FRAC = 12
GAIN_LIMIT = 16384
FRAC_W = 12
FRAC_MAX = (1 << FRAC_W) - 1
CURVE_NODES = 33
CURVE_STEP = 10240
RANGE_ENTRIES = 17
STRENGTH_MAX = 256
ALPHA_MAX = 16
LIN_MAX = (1 << 20) - 1
PIX_W = 14
CMP_SLOPE_FRAC = 12
TABLE_STEPS = 64

# Node word fields
WORD_W = 56
LEVEL_W = 19
GAIN_W = 16


def _round(value):
    return int(math.floor(value + 0.5))


LOG = np.array([_round(16384 * math.log2(1 + i / TABLE_STEPS)) for i in range(TABLE_STEPS + 1)], dtype=np.int64)
EXP = np.array([_round(32768 * 2 ** (i / TABLE_STEPS)) for i in range(TABLE_STEPS + 1)], dtype=np.int64)


def settings(cfg):
    """Register fields as the unit takes them, with out-of-range values limited."""
    return {
        "strength": min(int(cfg["strength"]), STRENGTH_MAX),
        "alpha": min(int(cfg["alpha"]), ALPHA_MAX),
        "zone_cols": min(max(int(cfg["zone_cols"]), 1), ZONES_X),
        "zone_rows": min(max(int(cfg["zone_rows"]), 1), ZONES_Y),
    }


def zone_grid(cfg, quad_rows, quad_cols):
    """Zone counts, sizes and remainders: (ZC, ZR, ZW, ZH, RW, RH)."""
    limits = settings(cfg)
    columns, rows = limits["zone_cols"], limits["zone_rows"]
    zone_w, zone_h = int(cfg["zone_w"]), int(cfg["zone_h"])
    return columns, rows, zone_w, zone_h, quad_cols - (columns - 1) * zone_w, quad_rows - (rows - 1) * zone_h


def leading_one(values):
    """Position of the leading one of positive int64 values below 2^53."""
    return np.frexp(values.astype(np.float64))[1].astype(np.int64) - 1


def quad_log(y8):
    """Quad log luma lq in 1/16,384 stop from the luma Y8."""
    x = np.asarray(y8, dtype=np.int64) + 256
    e = leading_one(x)
    n = x << (30 - e)
    i = (n >> 24) & (TABLE_STEPS - 1)
    t = (n >> 10) & 16383
    fl = LOG[i] + (((LOG[i + 1] - LOG[i]) * t + 8192) >> 14)
    return np.minimum(LOG_MAX, (e - 8) * 16384 + fl)


def quad_colours(frame, bayer):
    """R, Gr, Gb and B planes of the quads, each (H/2, W/2)."""
    frame = np.asarray(frame, dtype=np.int64)
    planes = []
    for colour in range(4):
        site = colour ^ (bayer & 3)
        planes.append(frame[site >> 1 :: 2, site & 1 :: 2])
    return planes


def luma(frame20, bayer, cfg):
    """Quad luma Y8 with 8 fraction bits, (H/2, W/2)."""
    red, green_r, green_b, blue = quad_colours(frame20, bayer)
    return int(cfg["weight_r"]) * red + int(cfg["weight_g"]) * (green_r + green_b) + int(cfg["weight_b"]) * blue


def zone_index(count, size, zones):
    return np.minimum(zones - 1, np.arange(count) // max(size, 1))


def area_class(rows, columns):
    """Zone-area class of every zone: 0 inner, 1 last column, 2 last row, 3 both."""
    row = np.arange(rows)[:, None] == rows - 1
    column = np.arange(columns)[None, :] == columns - 1
    return column.astype(np.int64) + 2 * row.astype(np.int64)


def zone_sums(lq, cfg):
    """40-bit sums of lq per zone, (ZR, ZC)."""
    quad_rows, quad_cols = lq.shape
    columns, rows, zone_w, zone_h, _, _ = zone_grid(cfg, quad_rows, quad_cols)
    row_of = zone_index(quad_rows, zone_h, rows)
    column_of = zone_index(quad_cols, zone_w, columns)
    sums = np.zeros((rows, columns), dtype=np.int64)
    np.add.at(sums, (row_of[:, None], column_of[None, :]), np.asarray(lq, dtype=np.int64))
    return sums & ((1 << 40) - 1)


def zone_means(lq, cfg):
    """Mean log luma Lz of every zone from its sum and its area reciprocal."""
    sums = zone_sums(lq, cfg)
    classes = area_class(*sums.shape)
    mantissa = np.asarray(cfg["recip_mantissa"], dtype=np.int64)[classes]
    shift = np.asarray(cfg["recip_shift"], dtype=np.int64)[classes]
    rounding = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
    return np.minimum(LOG_MAX, (sums * mantissa + rounding) >> shift)


def target(level, curve):
    """Target log luma T of the curve at the levels Lz."""
    curve = np.asarray(curve, dtype=np.int64)
    j = ((level >> 11) * 205) >> 10
    f = ((level - CURVE_STEP * j) * 3277) >> 11
    return curve[j] + (((curve[j + 1] - curve[j]) * f + 8192) >> 14)


def build(lq, cfg, grid_prev):
    """The grid that a pass over lq builds while grid_prev is in use."""
    level = zone_means(lq, cfg)
    cut, boost = min(int(cfg["cut"]), GAIN_LIMIT), min(int(cfg["boost"]), GAIN_LIMIT)
    raw = np.clip((target(level, cfg["curve"]) - level + 2) >> 2, -cut, boost)
    previous = np.zeros_like(raw) if grid_prev is None else np.asarray(grid_prev["gain"], dtype=np.int64)
    alpha = settings(cfg)["alpha"]
    gain = previous + (((raw - previous) * alpha + 8) >> 4)
    return {"level": level, "gain": gain}


def node_words(grid):
    """56-bit node words of a grid at address 32 row + column, 576 entries."""
    words = np.zeros(ZONES_X * ZONES_Y, dtype=np.int64)
    if grid is None:
        return words
    rows, columns = grid["level"].shape
    address = (ZONES_X * np.arange(rows)[:, None] + np.arange(columns)[None, :]).reshape(-1)
    level = np.asarray(grid["level"], dtype=np.int64).reshape(-1) & ((1 << LEVEL_W) - 1)
    gain = np.asarray(grid["gain"], dtype=np.int64).reshape(-1) & ((1 << GAIN_W) - 1)
    words[address] = level | gain << LEVEL_W
    return words


def centres(zones, size, remainder):
    """Node centres in half quads."""
    centre = 2 * np.arange(zones, dtype=np.int64) * size + size
    centre[zones - 1] = 2 * (zones - 1) * size + remainder
    return centre


def node_axis(count, zones, size, remainder, step, step_last):
    """Node indices c0, c1 and the 12-bit fraction of quad positions along one axis."""
    centre = centres(zones, size, remainder)
    p = 2 * np.arange(count, dtype=np.int64) + 1
    inside = (p >= centre[0]) & (p < centre[zones - 1])
    lower = np.clip(np.searchsorted(centre, p, side="right") - 1, 0, max(zones - 2, 0))
    step_of = np.where(lower == zones - 2, int(step_last), int(step))
    fraction = np.minimum(FRAC_MAX, ((p - centre[lower]) * step_of) >> 4)
    outer = np.where(p < centre[0], 0, zones - 1)
    first = np.where(inside, lower, outer)
    second = np.where(inside, lower + 1, outer)
    return first, second, np.where(inside, fraction, 0)


def spatial_weights(quad_rows, quad_cols, cfg):
    """Node rows, columns and spatial weights ws of every quad, each (4, QH, QW)."""
    columns, rows, zone_w, zone_h, rest_w, rest_h = zone_grid(cfg, quad_rows, quad_cols)
    c0, c1, fx = node_axis(quad_cols, columns, zone_w, rest_w, cfg["step_x"], cfg["step_x_last"])
    r0, r1, fy = node_axis(quad_rows, rows, zone_h, rest_h, cfg["step_y"], cfg["step_y_last"])
    ax = (FRAC_MAX - fx, fx)
    ay = (FRAC_MAX - fy, fy)
    node_row = (r0, r0, r1, r1)
    node_col = (c0, c1, c0, c1)
    shape = (quad_rows, quad_cols)
    rows_out = np.stack([np.broadcast_to(node_row[n][:, None], shape) for n in range(4)])
    cols_out = np.stack([np.broadcast_to(node_col[n][None, :], shape) for n in range(4)])
    weights = np.stack([(ax[n & 1][None, :] * ay[n >> 1][:, None]) >> 8 for n in range(4)])
    return rows_out, cols_out, weights


def range_weight(distance, table):
    """Range weight wr (1/16) of log distances d."""
    table = np.asarray(table, dtype=np.int64)
    n = np.minimum(distance >> 12, RANGE_ENTRIES - 2)
    inner = (table[n] * 4096 + (table[n + 1] - table[n]) * (distance & 4095)) >> 8
    return np.where(distance >> 12 >= RANGE_ENTRIES - 1, table[RANGE_ENTRIES - 1] * 16, inner)


def normalize(num, den):
    """num / den by the shared reciprocal and one Newton-Raphson step, limited to +-4 stops."""
    den = np.asarray(den, dtype=np.int64)
    q, s = recip.lookup(den)
    dn = np.where(s >= 15, den >> np.maximum(s - 15, 0), den << np.maximum(15 - s, 0))
    c = (1 << 26) - dn * q
    y = np.minimum(65535, (q * c + (1 << 18)) >> 19)
    return np.clip((num * y + np.left_shift(1, s + 15)) >> (s + 16), -GAIN_LIMIT, GAIN_LIMIT)


def last_built_row(quad_rows, cfg):
    """Node row that holds the frame's last quad row, the last one that a pass builds."""
    return min(settings(cfg)["zone_rows"] - 1, (quad_rows - 1) // max(int(cfg["zone_h"]), 1))


def log_gains(lq, cfg, grid):
    """Quad log gain lg in 1/4,096 stop, before strength (all 0 without a grid).

    A zone grid that reaches below the frame leaves node rows that no pass
    builds. They are read as copies of the last row built.
    """
    lq = np.asarray(lq, dtype=np.int64)
    if grid is None:
        return np.zeros_like(lq)
    rows, cols, weights = spatial_weights(*lq.shape, cfg)
    rows = np.minimum(rows, last_built_row(lq.shape[0], cfg))
    level = np.asarray(grid["level"], dtype=np.int64)[rows, cols]
    gain = np.asarray(grid["gain"], dtype=np.int64)[rows, cols]
    w = (weights * range_weight(np.abs(lq[None] - level), cfg["range"])) >> 12
    return normalize((w * gain).sum(axis=0), w.sum(axis=0))


def gains(lq, cfg, grid):
    """Quad log gain ls in 1/4,096 stop after strength, (QH, QW)."""
    strength = settings(cfg)["strength"]
    if grid is None or strength == 0:
        return np.zeros(np.shape(lq), dtype=np.int64)
    return (log_gains(lq, cfg, grid) * strength + 128) >> 8


def linear_gain(ls):
    """Linear gain G (12 fraction bits) of log gains ls."""
    ls = np.asarray(ls, dtype=np.int64)
    n = ls >> 12
    f = ls & 4095
    i = f >> 6
    t = f & 63
    h = EXP[i] + (((EXP[i + 1] - EXP[i]) * t + 32) >> 6)
    return ((h << (n + 4)) + 64) >> 7


def apply(frame20, ls, cfg):
    """14-bit frame: each quad times its gain, then the global curve."""
    frame20 = np.asarray(frame20, dtype=np.int64)
    gain = np.repeat(np.repeat(linear_gain(ls), 2, axis=0), 2, axis=1)
    scaled = np.minimum(LIN_MAX, (frame20 * gain + 2048) >> 12)
    return pwl.evaluate(scaled, cfg["cmp_x"], cfg["cmp_y"], cfg["cmp_slope"], CMP_SLOPE_FRAC, PIX_W)


def run(frame20, bayer, cfg, grid):
    """One frame's pass: (frame14, lq, ls, new_grid), mapped with grid and building new_grid."""
    lq = quad_log(luma(frame20, bayer, cfg))
    ls = gains(lq, cfg, grid)
    return apply(frame20, ls, cfg), lq, ls, build(lq, cfg, grid)
