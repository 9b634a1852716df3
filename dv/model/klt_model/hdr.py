# HDR merge

import numpy as np

RAW_MAX = 0xFFF
LIN_MAX = (1 << 20) - 1
RATIO_FRAC = 8
SLOPE_SHIFT = 4
WEIGHT_FRAC = 12
WEIGHT_ONE = 1 << WEIGHT_FRAC


def exposure_count(cfg):
    return max(1, int(cfg["exposures"]))


def phases(shape):
    rows, cols = np.indices(shape)
    return 2 * (rows & 1) + (cols & 1)


def black_corrected(raw, black):
    """Raw samples less the black level of their phase, floored at 0."""
    black = np.asarray(black, dtype=np.int64)[phases(raw.shape)]
    return np.maximum(raw - black, 0)


def scaled(corrected, ratio):
    return np.minimum(LIN_MAX, (corrected * int(ratio) + (1 << (RATIO_FRAC - 1))) >> RATIO_FRAC)


def quad_level(corrected):
    """Largest sample of each 2x2 quad, spread over the quad's four pixels."""
    height, width = corrected.shape
    quads = corrected.reshape(height // 2, 2, width // 2, 2).max(axis=(1, 3))
    return np.repeat(np.repeat(quads, 2, axis=0), 2, axis=1)


def weight(level, low, high, slope):
    ramp = np.minimum(WEIGHT_ONE, ((level - int(low)) * int(slope)) >> SLOPE_SHIFT)
    return np.where(level >= int(high), WEIGHT_ONE, np.where(level <= int(low), 0, ramp))


def merge(exposures, cfg):
    """20-bit merged frame (H, W) from E raw 12-bit exposures of one frame."""
    count = exposure_count(cfg)
    raw = [np.asarray(exposure, dtype=np.int64) & RAW_MAX for exposure in exposures[:count]]
    if count == 1:
        return np.asarray(exposures[0], dtype=np.int64)
    height, width = raw[0].shape
    if height % 2 or width % 2:
        raise ValueError("the merge works on whole 2x2 quads")

    # Black level and ratio of every exposure
    corrected = [black_corrected(raw[e], cfg["black"][e]) for e in range(count)]
    values = [corrected[0]] + [scaled(corrected[e], cfg["ratio"][e - 1]) for e in range(1, count)]

    # Blend the longer input with the next shorter exposure, step by step
    merged = values[0]
    for step in range(count - 1):
        level = quad_level(corrected[step])
        blend = weight(level, cfg["low"][step], cfg["high"][step], cfg["slope"][step])
        merged = merged + (((values[step + 1] - merged) * blend + (WEIGHT_ONE >> 1)) >> WEIGHT_FRAC)

        # Keep a clipped sample as a lower bound of the scene
        clipped = raw[step] >= int(cfg["saturation"][step])
        merged = np.where(clipped, np.maximum(merged, values[step]), merged)
    return merged

