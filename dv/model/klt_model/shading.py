# Shading and gain

import numpy as np

from . import cfa

GRID = 33
LIN_MAX = (1 << 20) - 1


def grid_position(index, cell, step):
    """Grid cell, offset and 16-bit fraction of pixel positions along one axis."""
    cell_index = np.minimum(index // cell, GRID - 2)
    offset = index - cell_index * cell
    fraction = np.minimum(offset * step, 65535)
    return cell_index, fraction


def shading_gain(cfg, geom, grid):
    """Per-pixel 15-bit shading gain (12 fraction bits), (H, W)."""
    height, width = geom["height"], geom["width"]
    if not cfg["enable"]:
        return np.full((height, width), 4096, dtype=np.int64)
    grid = np.asarray(grid, dtype=np.int64)
    rows, cols = np.indices((height, width))
    channel = cfa.cfa_at(geom["bayer"], rows, cols)
    grid_y, frac_y = grid_position(np.arange(height), cfg["cell_h"], cfg["step_y"])
    grid_x, frac_x = grid_position(np.arange(width), cfg["cell_w"], cfg["step_x"])
    grid_y = grid_y[:, None]
    frac_y = frac_y[:, None]
    grid_x = grid_x[None, :]
    frac_x = frac_x[None, :]

    # Interpolate down the column of each grid point, then along the row
    def row_gain(column):
        top = grid[channel, grid_y, column]
        bottom = grid[channel, grid_y + 1, column]
        return top + (((bottom - top) * frac_y + 32768) >> 16)

    left = row_gain(grid_x)
    right = row_gain(grid_x + 1)
    return left + (((right - left) * frac_x + 32768) >> 16)


def run(linear, cfg, geom, grid):
    """Shaded and white-balanced 20-bit frame from a 20-bit linear frame (H, W)."""
    linear = np.asarray(linear, dtype=np.int64)
    height, width = linear.shape
    geom = dict(geom, height=height, width=width)
    rows, cols = np.indices((height, width))
    channel = cfa.cfa_at(geom["bayer"], rows, cols)
    wb_gain = np.asarray(cfg["wb_gain"], dtype=np.int64)[channel]

    gain = np.minimum((shading_gain(cfg, geom, grid) * wb_gain + 2048) >> 12, 65535)
    return np.minimum((linear * gain + 2048) >> 12, LIN_MAX)
