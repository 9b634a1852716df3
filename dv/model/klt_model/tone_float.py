# Local tone mapping in floating point

import numpy as np

from . import pwl, tone

# Log values in stops, log gains in stops


def quad_log(y8):
    return np.log2(np.asarray(y8, dtype=np.float64) / 256.0 + 1.0)


def luma(frame20, bayer, cfg):
    return tone.luma(frame20, bayer, cfg).astype(np.float64)


def zone_means(lq, cfg):
    """Exact mean log luma of every zone, (ZR, ZC)."""
    quad_rows, quad_cols = lq.shape
    columns, rows, zone_w, zone_h, _, _ = tone.zone_grid(cfg, quad_rows, quad_cols)
    row_of = tone.zone_index(quad_rows, zone_h, rows)
    column_of = tone.zone_index(quad_cols, zone_w, columns)
    sums = np.zeros((rows, columns))
    counts = np.zeros((rows, columns))
    np.add.at(sums, (row_of[:, None], column_of[None, :]), lq)
    np.add.at(counts, (row_of[:, None], column_of[None, :]), 1.0)
    return sums / np.maximum(counts, 1.0)


def target(level, curve):
    """Target curve interpolated exactly between its nodes at 0.625 stops."""
    stops = np.asarray(curve, dtype=np.float64) / 2 ** tone.LOG_FRAC
    nodes = np.arange(tone.CURVE_NODES) * tone.CURVE_STEP / 2 ** tone.LOG_FRAC
    return np.interp(level, nodes, stops)


def build(lq, cfg, grid_prev):
    level = zone_means(lq, cfg)
    boost = int(cfg["boost"]) / 2 ** tone.GAIN_FRAC
    cut = int(cfg["cut"]) / 2 ** tone.GAIN_FRAC
    raw = np.clip(target(level, cfg["curve"]) - level, -cut, boost)
    previous = np.zeros_like(raw) if grid_prev is None else np.asarray(grid_prev["gain"], dtype=np.float64)
    alpha = tone.settings(cfg)["alpha"] / 16.0
    return {"level": level, "gain": previous + (raw - previous) * alpha}


def node_axis(count, zones, size, remainder):
    """Node indices and the exact fraction of quad positions along one axis."""
    centre = tone.centres(zones, size, remainder)
    p = 2 * np.arange(count, dtype=np.int64) + 1
    inside = (p >= centre[0]) & (p < centre[zones - 1])
    lower = np.clip(np.searchsorted(centre, p, side="right") - 1, 0, max(zones - 2, 0))
    upper = np.minimum(lower + 1, zones - 1)
    span = np.maximum(centre[upper] - centre[lower], 1)
    fraction = (p - centre[lower]) / span
    outer = np.where(p < centre[0], 0, zones - 1)
    return np.where(inside, lower, outer), np.where(inside, lower + 1, outer), np.where(inside, fraction, 0.0)


def spatial_weights(quad_rows, quad_cols, cfg):
    columns, rows, zone_w, zone_h, rest_w, rest_h = tone.zone_grid(cfg, quad_rows, quad_cols)
    c0, c1, fx = node_axis(quad_cols, columns, zone_w, rest_w)
    r0, r1, fy = node_axis(quad_rows, rows, zone_h, rest_h)
    ax = (1.0 - fx, fx)
    ay = (1.0 - fy, fy)
    node_row = (r0, r0, r1, r1)
    node_col = (c0, c1, c0, c1)
    shape = (quad_rows, quad_cols)
    rows_out = np.stack([np.broadcast_to(node_row[n][:, None], shape) for n in range(4)])
    cols_out = np.stack([np.broadcast_to(node_col[n][None, :], shape) for n in range(4)])
    weights = np.stack([ax[n & 1][None, :] * ay[n >> 1][:, None] for n in range(4)])
    return rows_out, cols_out, weights


def range_weight(distance, table):
    """The range table interpolated exactly between quarter stops, flat past 4 stops."""
    table = np.asarray(table, dtype=np.float64)
    return np.interp(distance * 4.0, np.arange(tone.RANGE_ENTRIES), table)


def log_gains(lq, cfg, grid):
    """Quad log gain lg in stops, before strength."""
    if grid is None:
        return np.zeros(lq.shape)
    rows, cols, weights = spatial_weights(*lq.shape, cfg)
    level = np.asarray(grid["level"], dtype=np.float64)[rows, cols]
    gain = np.asarray(grid["gain"], dtype=np.float64)[rows, cols]
    w = weights * range_weight(np.abs(lq[None] - level), cfg["range"])
    den = w.sum(axis=0)
    lg = np.divide((w * gain).sum(axis=0), den, out=np.zeros(lq.shape), where=den > 0)
    return np.clip(lg, -4.0, 4.0)


def gains(lq, cfg, grid):
    return log_gains(lq, cfg, grid) * tone.settings(cfg)["strength"] / 256.0


def apply(frame20, ls, cfg):
    """14-bit frame from the exact gain 2^ls and the global curve."""
    gain = np.repeat(np.repeat(2.0 ** ls, 2, axis=0), 2, axis=1)
    scaled = np.minimum(tone.LIN_MAX, np.rint(np.asarray(frame20, dtype=np.float64) * gain)).astype(np.int64)
    return pwl.evaluate(scaled, cfg["cmp_x"], cfg["cmp_y"], cfg["cmp_slope"], tone.CMP_SLOPE_FRAC, tone.PIX_W)


def run(frame20, bayer, cfg, grid):
    lq = quad_log(luma(frame20, bayer, cfg))
    ls = gains(lq, cfg, grid)
    return apply(frame20, ls, cfg), lq, ls, build(lq, cfg, grid)
