# Bayer sites and mirroring

import numpy as np

# Bayer phases, as in BAYER
RGGB = 0
GRBG = 1
GBRG = 2
BGGR = 3
PHASE_NAMES = {RGGB: "RGGB", GRBG: "GRBG", GBRG: "GBRG", BGGR: "BGGR"}

# Site colours, as cfa_e
CFA_R = 0
CFA_GR = 1
CFA_GB = 2
CFA_B = 3

# Plane of each site colour in an (R, G, B) image
SITE_PLANE = {CFA_R: 0, CFA_GR: 1, CFA_GB: 1, CFA_B: 2}


def cfa_at(bayer, row, col):
    """Site colour at (row, col), the same rule as klt_pkg cfa_at."""
    site = ((row & 1) << 1 | (col & 1)) ^ (bayer & 3)
    return site


def site_map(bayer, height, width):
    """Array of site colours (CFA_*) for a frame."""
    rows = np.arange(height)[:, None]
    cols = np.arange(width)[None, :]
    return cfa_at(bayer, rows, cols)


def mosaic(rgb, bayer):
    """Sample an (H, W, 3) image through the colour filter array."""
    height, width, _ = rgb.shape
    planes = np.vectorize(SITE_PLANE.get)(site_map(bayer, height, width))
    rows, cols = np.indices((height, width))
    return rgb[rows, cols, planes]


def mirror_index(index, size):
    """Reflect indices about the edge pixel (-1 is 1, size is size - 2)."""
    index = np.abs(np.asarray(index))
    period = 2 * (size - 1)
    index = index % period
    return np.where(index >= size, period - index, index)


def pad_mirror(plane, margin):
    """Pad a 2-D plane by margin pixels on every side with edge reflection."""
    height, width = plane.shape[:2]
    rows = mirror_index(np.arange(-margin, height + margin), height)
    cols = mirror_index(np.arange(-margin, width + margin), width)
    return plane[rows[:, None], cols[None, :]]
