# Synthetic test scenes for the green unit

import numpy as np

PIX_MAX = (1 << 14) - 1


def _scale(rgb):
    return np.clip(np.rint(rgb * PIX_MAX), 0, PIX_MAX).astype(np.int64)


def zone_plate(height, width, rate=0.9):
    rows, cols = np.indices((height, width), dtype=np.float64)
    radius2 = (rows - height / 2) ** 2 + (cols - width / 2) ** 2
    phase = rate * np.pi * radius2 / max(height, width)
    luma = 0.5 + 0.4 * np.cos(phase)
    return _scale(np.stack([luma * 0.9, luma, luma * 0.8 + 0.05], axis=-1))


def fence(height, width, vertical=True):
    rows, cols = np.indices((height, width))
    along = cols if vertical else rows
    pitch = 2 + (np.arange(max(height, width)) // 16) % 6
    pattern = np.zeros((height, width))
    position = 0
    bar = np.zeros(max(height, width))
    for index in range(max(height, width)):
        bar[index] = (position // pitch[index]) % 2
        position += 1
    pattern = bar[along]
    luma = 0.15 + 0.7 * pattern
    return _scale(np.stack([luma, luma * 0.95, luma * 0.85], axis=-1))


def color_edges(height, width):
    rgb = np.zeros((height, width, 3))
    rgb[:, :] = (0.2, 0.6, 0.3)
    rgb[height // 4 : 3 * height // 4, width // 5 : width // 2] = (0.9, 0.1, 0.1)
    rgb[:, 2 * width // 3 :] = (0.1, 0.2, 0.9)
    rows, cols = np.indices((height, width))
    rgb[rows + cols > height + width // 2] = (0.95, 0.9, 0.2)
    return _scale(rgb)


def ramp(height, width):
    rows, cols = np.indices((height, width), dtype=np.float64)
    red = cols / (width - 1)
    green = rows / (height - 1)
    blue = (rows + cols) / (height + width - 2)
    return _scale(np.stack([red, green, 1.0 - blue], axis=-1))


def noise(height, width, rng):
    return rng.integers(0, PIX_MAX + 1, size=(height, width, 3))


def stripes(height, width, vertical, pitch=2, low=0.1, high=0.8):
    rows, cols = np.indices((height, width))
    along = cols if vertical else rows
    luma = np.where((along // pitch) % 2 == 0, low, high)
    return _scale(np.stack([luma, luma, luma], axis=-1))


def stripes_with_step(height, width, vertical, pitch=4):
    """Stripes along one direction with a step across them, for the one-sided cases."""
    rgb = stripes(height, width, vertical, pitch, 0.2, 0.7).astype(np.float64) / PIX_MAX
    rows, cols = np.indices((height, width))
    across = rows if vertical else cols
    period = 11
    rgb[(across % period) >= period // 2] *= 0.45
    return _scale(rgb)


def flat(height, width, level=0.4):
    return _scale(np.full((height, width, 3), level))


def smooth_noise(height, width, rng, amplitude=0.003):
    base = np.full((height, width, 3), 0.5)
    return _scale(base + rng.normal(0.0, amplitude, size=(height, width, 3)))


def _signed_step(base, step, rng):
    """base + step or base - step, whichever lands in range (either at random when both do)."""
    options = [value for value in (base + step, base - step) if 0 <= value <= PIX_MAX]
    if not options:
        return None
    return int(options[rng.integers(len(options))])


def _cross_patch(row, column):
    """7x7 patch whose middle row and column hold the cross, centre shared."""
    patch = np.zeros((7, 7), dtype=np.int64)
    patch[3, :] = row
    patch[:, 3] = column
    return patch


def one_sided_cross(denominator, rng):
    """Horizontal cross with no left strength and a right strength of exactly denominator.

    Returns None when the draw leaves the sample range, so the caller draws again.
    """
    left1, right1, left2, right2 = (int(value) for value in rng.integers(0, PIX_MAX + 1, 4))
    centre = (left2 + right2) // 2 + int(rng.integers(-256, 257))
    left3 = 2 * left1 - right1
    right3 = _signed_step(2 * right1 - left1, denominator, rng)
    if right3 is None or not 0 <= left3 <= PIX_MAX or not 0 <= centre <= PIX_MAX:
        return None

    # Bend the column hard, so the vertical strength wins
    far = 0 if centre > PIX_MAX // 2 else PIX_MAX
    low = rng.integers(0, PIX_MAX // 4, 2)
    high = rng.integers(3 * PIX_MAX // 4, PIX_MAX + 1, 2)
    if rng.integers(2):
        up3, down1, up1, down3 = high[0], high[1], low[0], low[1]
    else:
        up3, down1, up1, down3 = low[0], low[1], high[0], high[1]
    row = [left3, left2, left1, centre, right1, right2, right3]
    column = [up3, far, up1, centre, down1, far, down3]
    return _cross_patch(row, column)


def blend_cross(denominator, rng):
    """Cross with a straight column (no vertical strength) and a horizontal strength of exactly denominator.

    Returns None when the draw leaves the sample range, so the caller draws again.
    """
    centre = int(rng.integers(PIX_MAX // 4, 3 * PIX_MAX // 4))
    slope = int(rng.integers(-PIX_MAX // 16, PIX_MAX // 16 + 1))
    column = [centre + slope * step for step in range(-3, 4)]
    if min(column) < 0 or max(column) > PIX_MAX:
        return None

    # Split the strength over the centre, left and right terms
    cuts = np.sort(rng.integers(0, denominator + 1, 2))
    centre_part, left_part, right_part = int(cuts[0]), int(cuts[1] - cuts[0]), int(denominator - cuts[1])
    left1, right1, left2 = (int(value) for value in rng.integers(0, PIX_MAX + 1, 3))
    right2 = _signed_step(2 * centre - left2, centre_part, rng)
    left3 = _signed_step(2 * left1 - right1, left_part, rng)
    right3 = _signed_step(2 * right1 - left1, right_part, rng)
    if right2 is None or left3 is None or right3 is None:
        return None
    row = [left3, left2, left1, centre, right1, right2, right3]
    return _cross_patch(row, column)
