#!/usr/bin/env python3
# Test patterns against a per-pixel loop

import numpy as np

import model_test
from klt_model import testframe

checker = model_test.Checker("testframe")

# Site colours by phase and (row parity, column parity)
SITES = {
    0: {(0, 0): "R", (0, 1): "G", (1, 0): "G", (1, 1): "B"},
    1: {(0, 0): "G", (0, 1): "R", (1, 0): "B", (1, 1): "G"},
    2: {(0, 0): "G", (0, 1): "B", (1, 0): "R", (1, 1): "G"},
    3: {(0, 0): "B", (0, 1): "G", (1, 0): "G", (1, 1): "R"},
}
BARS = ["RGB", "RG", "GB", "G", "RB", "R", "B", ""]


def scalar_pattern(kind, width, height, bayer):
    out = np.zeros((height, width), dtype=np.int64)
    state = 0xACE1
    for y in range(height):
        for x in range(width):
            if kind == 0:
                site = SITES[bayer][(y % 2, x % 2)]
                out[y, x] = 0xFFF if site in BARS[x // (width // 8)] else 0
            elif kind == 1:
                out[y, x] = (67 * x + 131 * y) % 4096
            elif kind == 2:
                out[y, x] = state & 0xFFF
                state = (state >> 1) ^ (0xB400 if state & 1 else 0)
            else:
                out[y, x] = 0xFFF if ((x >> 3) ^ (y >> 3)) & 1 else 0
    return out


# Every pattern in every phase at a few legal sizes
for width, height in ((64, 16), (80, 18), (128, 32)):
    for kind in range(4):
        for bayer in range(4):
            got = testframe.pattern(kind, width, height, bayer)
            same = got.shape == (height, width) and np.array_equal(got, scalar_pattern(kind, width, height, bayer))
            checker.check(same, f"pattern {kind} phase {bayer} at {width}x{height}")
            checker.check(got.min() >= 0 and got.max() <= 0xFFF, f"pattern {kind} phase {bayer}: 12-bit codes")
    print(f"patterns at {width}x{height}")

# The LFSR starts at 0xACE1 and runs on across lines
print("LFSR continuity")
frame = testframe.pattern(testframe.LFSR, 64, 16, 0)
checker.check(frame[0, 0] == 0xCE1, "pixel (0, 0) holds the low bits of 0xACE1")
cycle = testframe.lfsr_cycle()
checker.check(frame[1, 0] == cycle[64] & 0xFFF and frame[0, 63] == cycle[63] & 0xFFF, "line 1 follows line 0")
checker.check(len(set(cycle.tolist())) == 0xFFFF and 0 not in cycle, "LFSR visits every non-zero state")

# A frame past the LFSR period wraps to the seed
width, height = 512, 130
got = testframe.pattern(testframe.LFSR, width, height, 0)
checker.check(np.array_equal(got, scalar_pattern(2, width, height, 0)), "LFSR past one period")
checker.check(got.reshape(-1)[0xFFFF] == 0xCE1, "pixel 65,535 repeats the seed")

# Bars: white at the left, black at the right, in every phase
for bayer in range(4):
    frame = testframe.pattern(testframe.BARS, 64, 16, bayer)
    checker.check(np.all(frame[:, :8] == 0xFFF) and np.all(frame[:, 56:] == 0), f"bars ends in phase {bayer}")

checker.finish()
