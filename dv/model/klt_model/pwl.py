# Piecewise-linear curves

import numpy as np


def evaluate(x, knee_x, knee_y, slope, slope_frac, out_width):
    """Map x through a 16-knee curve as the shared PWL evaluator does.

    Segment k is the largest k with x >= knee_x[k];
    y = knee_y[k] + ((x - knee_x[k]) * slope[k] + 2^(slope_frac-1)) >> slope_frac,
    clamped to 2^out_width - 1. Below every knee the segment is 0 and the
    offset is taken as zero, so y = knee_y[0].
    """
    x = np.asarray(x, dtype=np.int64)
    knee_x = np.asarray(knee_x, dtype=np.int64)
    knee_y = np.asarray(knee_y, dtype=np.int64)
    slope = np.asarray(slope, dtype=np.int64)

    # Pick the segment: the last knee at or below x
    reached = x[..., None] >= knee_x
    segment = np.where(reached.any(axis=-1), len(knee_x) - 1 - np.argmax(reached[..., ::-1], axis=-1), 0)

    offset = np.maximum(x - knee_x[segment], 0)
    y = knee_y[segment] + ((offset * slope[segment] + (1 << (slope_frac - 1))) >> slope_frac)
    return np.clip(y, 0, (1 << out_width) - 1)


def inverse_table(forward_codes):
    """Inverse of a non-decreasing code-to-value table.

    Returns a function that maps values to the largest code whose value
    does not exceed them, or the code with the nearest value, whichever is
    closer; ties go to the lower code.
    """
    forward_codes = np.asarray(forward_codes, dtype=np.int64)
    if np.any(np.diff(forward_codes) < 0):
        raise ValueError("curve is not monotonic")

    def inverse(values):
        values = np.asarray(values, dtype=np.int64)
        upper = np.clip(np.searchsorted(forward_codes, values, side="left"), 0, len(forward_codes) - 1)
        lower = np.clip(upper - 1, 0, len(forward_codes) - 1)
        pick_lower = np.abs(values - forward_codes[lower]) <= np.abs(forward_codes[upper] - values)
        return np.where(pick_lower, lower, upper)

    return inverse
