# Known-answer test frame

import numpy as np

from . import cfa

BARS = 0
RAMP = 1
LFSR = 2
CHECKER = 3

FULL = 0xFFF
LFSR_SEED = 0xACE1
LFSR_FEEDBACK = 0xB400
LFSR_PERIOD = 0xFFFF

# Lines between the exposures of a staggered test frame
STAGGER_LINES = 2
LINE_IDLE = 16

# Colours of the eight bars, left to right, as (R, G, B) presence
BAR_COLOURS = (
    (1, 1, 1),
    (1, 1, 0),
    (0, 1, 1),
    (0, 1, 0),
    (1, 0, 1),
    (1, 0, 0),
    (0, 0, 1),
    (0, 0, 0),
)

_lfsr_cycle = None


def lfsr_cycle():
    """Every state of the LFSR from the seed, one period long."""
    global _lfsr_cycle
    if _lfsr_cycle is None:
        states = np.empty(LFSR_PERIOD, dtype=np.int64)
        state = LFSR_SEED
        for index in range(LFSR_PERIOD):
            states[index] = state
            state = (state >> 1) ^ (LFSR_FEEDBACK if state & 1 else 0)
        if state != LFSR_SEED:
            raise RuntimeError("LFSR is not maximal length")
        _lfsr_cycle = states
    return _lfsr_cycle


def pattern(kind, width, height, bayer):
    """(H, W) 12-bit codes of test pattern kind (TEST_FRAME[1:0])."""
    rows = np.arange(height, dtype=np.int64)[:, None]
    cols = np.arange(width, dtype=np.int64)[None, :]

    if kind == BARS:
        bar = np.broadcast_to(np.minimum(cols // (width // 8), 7), (height, width))
        planes = np.vectorize(cfa.SITE_PLANE.get)(cfa.site_map(bayer, height, width))
        lit = np.asarray(BAR_COLOURS, dtype=np.int64)[bar, planes]
        return lit * FULL
    if kind == RAMP:
        return (67 * cols + 131 * rows) % 4096
    if kind == LFSR:
        index = np.arange(width * height, dtype=np.int64) % LFSR_PERIOD
        return (lfsr_cycle()[index] & FULL).reshape(height, width)
    if kind == CHECKER:
        return np.where(((cols >> 3) ^ (rows >> 3)) & 1, FULL, 0)
    raise ValueError(f"no test pattern {kind}")


def exposures(kind, width, height, bayer, count):
    """The E exposures of a staggered test frame, exposure e shifted right by e."""
    image = pattern(kind, width, height, bayer)
    return [np.roll(image, exposure, axis=1) for exposure in range(count)]


def delays(count):
    return [STAGGER_LINES * exposure for exposure in range(count)]
