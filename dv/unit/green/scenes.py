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
