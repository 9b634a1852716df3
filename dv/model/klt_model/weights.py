# Demosaic weights

import numpy as np

from . import recip

WEIGHT_ONE = 1024
WEIGHT_HALF = 512


def ratio_greater(larger, smaller, ratio):
    """larger > R * smaller with R = ratio / 256, as a product."""
    return 256 * larger > ratio * smaller


def weight_fixed(numerator, denominator, weighted):
    """10-fraction-bit weight n / m through the reciprocal; 0 where not weighted, 512 for m = 0."""
    mantissa, shift = recip.lookup(denominator)
    rounding = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
    quotient = np.minimum(WEIGHT_ONE, (numerator * mantissa + rounding) >> shift)
    quotient = np.where(denominator == 0, WEIGHT_HALF, quotient)
    return np.where(weighted, quotient, 0)


def weight_float(numerator, denominator, weighted):
    """Exact weight n / m; 0 where not weighted, one half for m = 0."""
    safe = np.where(denominator == 0, 1.0, denominator)
    quotient = np.where(denominator == 0, 0.5, numerator / safe)
    return np.where(weighted, quotient, 0.0)


def select(cases, values):
    """Pick values[k] where cases == k + 1."""
    out = np.zeros_like(values[0])
    for index, value in enumerate(values):
        out = np.where(cases == index + 1, value, out)
    return out


def classify(first, second, first_side, second_side):
    """Case number 1 to 5 from the two directional tests and the two side tests."""
    return np.where(
        first & first_side,
        1,
        np.where(second & second_side, 2, np.where(first, 3, np.where(second, 4, 5))),
    )
