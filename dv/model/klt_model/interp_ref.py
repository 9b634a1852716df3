# Bilinear and ECI interpolators

import numpy as np

from . import cfa

MARGIN = 2


def _shift(padded, dy, dx, height, width):
    """View of a padded plane moved by (dy, dx) relative to the frame."""
    return padded[MARGIN + dy : MARGIN + dy + height, MARGIN + dx : MARGIN + dx + width]


def _site_masks(bayer, height, width):
    sites = cfa.site_map(bayer, height, width)
    is_red = sites == cfa.CFA_R
    is_blue = sites == cfa.CFA_B
    is_green = ~(is_red | is_blue)
    red_row = (sites == cfa.CFA_R) | (sites == cfa.CFA_GR)
    return is_red, is_green, is_blue, red_row


def bilinear(raw, bayer):
    """Bilinear demosaic of a mosaic, float RGB out.

    Both interpolators follow the thesis "Effective color-difference-based
    interpolation algorithm for CFA images demosaicking", Sections 2.1 and 2.3.
    """
    raw = np.asarray(raw, dtype=np.float64)
    height, width = raw.shape
    is_red, is_green, is_blue, _ = _site_masks(bayer, height, width)
    out = np.zeros((height, width, 3))
    cross = np.array([[0, 1, 0], [1, 4, 1], [0, 1, 0]]) / 4.0
    square = np.array([[1, 2, 1], [2, 4, 2], [1, 2, 1]]) / 4.0

    # Filter each sparse plane; mirroring keeps the phase, so the
    # kernels see the same sample layout at the edges
    for plane, mask, kernel in ((0, is_red, square), (1, is_green, cross), (2, is_blue, square)):
        padded = cfa.pad_mirror(np.where(mask, raw, 0.0), MARGIN)
        acc = np.zeros((height, width))
        for dy in (-1, 0, 1):
            for dx in (-1, 0, 1):
                weight = kernel[dy + 1, dx + 1]
                if weight:
                    acc += weight * _shift(padded, dy, dx, height, width)
        out[..., plane] = acc
    return out


def eci(raw, bayer):
    """Effective colour interpolation (ECI), float RGB out."""
    raw = np.asarray(raw, dtype=np.float64)
    height, width = raw.shape
    is_red, is_green, is_blue, red_row = _site_masks(bayer, height, width)
    padded = cfa.pad_mirror(raw, MARGIN)

    def at(dy, dx, source=padded):
        return _shift(source, dy, dx, height, width)

    # Green at R and B sites from the colour differences of the four greens
    north = at(-1, 0) - (at(-2, 0) + raw) / 2
    south = at(1, 0) - (at(2, 0) + raw) / 2
    west = at(0, -1) - (at(0, -2) + raw) / 2
    east = at(0, 1) - (at(0, 2) + raw) / 2
    green = np.where(is_green, raw, raw + (north + south + west + east) / 4)

    # Differences G - R and G - B at the sampled sites
    diff_red = np.where(is_red, green - raw, 0.0)
    diff_blue = np.where(is_blue, green - raw, 0.0)

    # Opposite colour at R and B sites from the four diagonals
    diag = []
    for plane in (diff_red, diff_blue):
        padded_diff = cfa.pad_mirror(plane, MARGIN)
        diag.append(
            (at(-1, -1, padded_diff) + at(-1, 1, padded_diff) + at(1, -1, padded_diff) + at(1, 1, padded_diff))
            / 4
        )
    diff_red = np.where(is_blue, diag[0], diff_red)
    diff_blue = np.where(is_red, diag[1], diff_blue)

    # R and B at green sites from the two neighbours that sampled them
    padded_red = cfa.pad_mirror(diff_red, MARGIN)
    padded_blue = cfa.pad_mirror(diff_blue, MARGIN)
    horizontal_red = (at(0, -1, padded_red) + at(0, 1, padded_red)) / 2
    vertical_red = (at(-1, 0, padded_red) + at(1, 0, padded_red)) / 2
    horizontal_blue = (at(0, -1, padded_blue) + at(0, 1, padded_blue)) / 2
    vertical_blue = (at(-1, 0, padded_blue) + at(1, 0, padded_blue)) / 2
    green_red = np.where(red_row, horizontal_red, vertical_red)
    green_blue = np.where(red_row, vertical_blue, horizontal_blue)
    diff_red = np.where(is_green, green_red, diff_red)
    diff_blue = np.where(is_green, green_blue, diff_blue)

    red = np.where(is_red, raw, green - diff_red)
    blue = np.where(is_blue, raw, green - diff_blue)
    return np.stack([red, green, blue], axis=-1)
