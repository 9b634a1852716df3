# Demosaic chain and CPSNR

import numpy as np

from . import cdiff, green, interp_ref

PIX_MAX = (1 << 14) - 1
BORDER = 8


def fixed(raw, cfg, geom):
    """Bit-exact green then colour-difference reconstruction."""
    greens = green.run(raw, cfg["green"], geom)
    return cdiff.run(raw, greens, cfg["cdiff"], geom)


def floating(raw, cfg, geom):
    """Floating-point green then colour-difference reconstruction on the real greens."""
    greens = green.run_float(raw, cfg["green"], geom)
    return cdiff.run_float(raw, greens, cfg["cdiff"], geom)


def bilinear(raw, cfg, geom):
    return np.clip(interp_ref.bilinear(raw, geom["bayer"]), 0, PIX_MAX)


def eci(raw, cfg, geom):
    return np.clip(interp_ref.eci(raw, geom["bayer"]), 0, PIX_MAX)


METHODS = (("BI", bilinear), ("ECI", eci), ("float", floating), ("fixed", fixed))


def squared_error(estimate, truth, border=BORDER):
    """Sum of squared errors over R, G and B and the pixel count, border excluded."""
    inner = (slice(border, -border or None), slice(border, -border or None))
    error = np.asarray(estimate, dtype=np.float64)[inner] - np.asarray(truth, dtype=np.float64)[inner]
    return float(np.sum(error * error)), error.shape[0] * error.shape[1]


def cpsnr(total_squared, pixels):
    """CPSNR in dB of a summed squared error over pixels x 3 samples."""
    mse = total_squared / (3 * pixels)
    if mse == 0:
        return float("inf")
    return 10 * np.log10(PIX_MAX * PIX_MAX / mse)
