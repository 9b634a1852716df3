# Front end

import numpy as np

from . import cfa, pwl

LIN_W = 20
DEC_SLOPE_FRAC = 8


def decompand(raw, cfg):
    return pwl.evaluate(raw, cfg["dec_x"], cfg["dec_y"], cfg["dec_slope"], DEC_SLOPE_FRAC, LIN_W)


def black_level(linear, cfg):
    """Subtract the black level chosen by row and column parity."""
    height, width = linear.shape
    rows, cols = np.indices((height, width))
    black = np.asarray(cfg["black"], dtype=np.int64)[2 * (rows & 1) + (cols & 1)]
    return np.maximum(linear - black, 0)


def defect_correct(plane, cfg):
    """Clamp a sample to its eight same-colour neighbours when it stands out by more than the threshold."""
    if not cfg["dpc_enable"]:
        return plane
    height, width = plane.shape
    padded = cfa.pad_mirror(plane, 2)
    neighbours = [
        padded[2 + dy : 2 + dy + height, 2 + dx : 2 + dx + width]
        for dy in (-2, 0, 2)
        for dx in (-2, 0, 2)
        if dy or dx
    ]
    high = np.max(neighbours, axis=0)
    low = np.min(neighbours, axis=0)
    threshold = cfg["dpc_threshold"]
    out = np.where((plane > high) & (plane - high > threshold), high, plane)
    return np.where((plane < low) & (low - plane > threshold), low, out)


def run(raw, cfg, geom=None):
    """20-bit linear frame from a 12-bit companded frame (H, W).

    With linear_input set the frame already holds the merged, black-corrected
    20-bit values, which only defect correction sees.
    """
    if cfg.get("linear_input"):
        return defect_correct(np.asarray(raw, dtype=np.int64) & ((1 << LIN_W) - 1), cfg)
    raw = np.asarray(raw, dtype=np.int64) & 0xFFF
    return defect_correct(black_level(decompand(raw, cfg), cfg), cfg)
