#!/usr/bin/env python3
"""Shading unit vectors from the reference model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from klt_model import shading  # noqa: E402

GRID = 33
LANE_WORDS = 273
HALF_WORDS = 545


def pack(fields):
    """Pack (value, width) pairs MSB first, as a SystemVerilog packed struct."""
    value = 0
    for field, width in fields:
        value = (value << width) | (int(field) & ((1 << width) - 1))
    return value


def pack_array(values, width):
    return [(v, width) for v in reversed(list(values))]


def grid_of(rng, kind):
    if kind == "unity":
        return np.full((4, GRID, GRID), 4096, dtype=np.int64)
    if kind == "bowl":
        gy, gx = np.indices((GRID, GRID))
        radius = (gx - 16) ** 2 + (gy - 16) ** 2
        base = 4096 + radius * 12
        return np.stack([base + 300 * c for c in range(4)]).astype(np.int64)
    if kind == "max":
        return rng.integers(20000, 32768, (4, GRID, GRID))
    return rng.integers(1024, 12288, (4, GRID, GRID))


def lane_words(grid):
    """Table words per lane and address, as the register block copies them."""
    words = np.zeros((8, LANE_WORDS), dtype=np.int64)
    for channel in range(4):
        points = list(grid[channel].reshape(-1)) + [0]
        for word in range(HALF_WORDS):
            value = (int(points[2 * word + 1]) << 15) | int(points[2 * word])
            half, addr = divmod(word, LANE_WORDS)
            words[2 * channel + half, addr] = value
    return words


def image(rng, kind, height, width):
    rows, cols = np.indices((height, width))
    if kind == "ramp":
        return (rows * 5000 + cols * 3000) % (1 << 20)
    if kind == "bright":
        return rng.integers(600_000, 1 << 20, (height, width))
    return rng.integers(0, 1 << 20, (height, width))


CASES = [
    # name, width, height, bayer, enable, cell w, cell h, grid, image, wb gains
    ("flat", 64, 16, 0, 1, 2, 2, "unity", "ramp", [4096, 4096, 4096, 4096]),
    ("random", 64, 16, 0, 1, 2, 2, "random", "noise", [6000, 4096, 4200, 7000]),
    ("grbg", 96, 18, 1, 1, 3, 2, "random", "noise", [5000, 4000, 4100, 9000]),
    ("off", 64, 16, 3, 0, 2, 2, "random", "noise", [4096, 8191, 3000, 4096]),
    ("clamp", 96, 16, 2, 1, 4, 3, "max", "bright", [65535, 40000, 20000, 65535]),
    ("short grid", 96, 18, 3, 1, 2, 2, "bowl", "ramp", [4096, 4096, 4096, 4096]),
    ("odd cells", 64, 18, 2, 1, 3, 5, "random", "noise", [5000, 4500, 4400, 6000]),
    # Offsets of 64 and more, so the high halves of both fraction products are nonzero
    ("wide cells", 96, 72, 0, 1, 100, 70, "random", "ramp", [4500, 4096, 4300, 5200]),
    ("last cell", 512, 8, 3, 1, 2, 2, "random", "noise", [4096, 4800, 4096, 3900]),
    ("tall cells", 64, 120, 1, 1, 200, 110, "random", "ramp", [5100, 4096, 4096, 4700]),
    # Last, because the full-rate run takes the last case
    ("free steps", 96, 16, 1, 1, 5, 4, "random", "noise", [4096, 4096, 5000, 5000]),
]

# Steps that differ from 65536 / cell, which the registers allow
STEPS = {"free steps": (0x3000, 0x2000)}


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "build/vectors/shading"
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 23
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(seed)
    print(f"shading vectors, seed {seed}, {len(CASES)} cases into {out_dir}")
    for index, case in enumerate(CASES):
        name, width, height, bayer, enable, cell_w, cell_h, grid_kind, image_kind, wb = case
        step_x = min(round(65536 / cell_w), 0xFFFF)
        step_y = min(round(65536 / cell_h), 0xFFFF)
        step_x, step_y = STEPS.get(name, (step_x, step_y))
        cfg = {
            "enable": enable,
            "cell_w": cell_w,
            "cell_h": cell_h,
            "step_x": step_x,
            "step_y": step_y,
            "wb_gain": wb,
        }
        geom = {"width": width, "height": height, "bayer": bayer}
        grid = grid_of(rng, grid_kind)
        linear = np.asarray(image(rng, image_kind, height, width), dtype=np.int64)
        expected = shading.run(linear, cfg, geom, grid)

        packed = pack(
            [(width, 12), (height, 12), (bayer, 2)]
            + [(enable, 1), (cell_w, 8), (cell_h, 8), (step_x, 16), (step_y, 16)]
            + pack_array(wb, 16)
        )
        base = os.path.join(out_dir, f"case{index}")
        with open(base + ".cfg", "w") as handle:
            handle.write(f"{packed:x}\n")
        with open(base + ".grid", "w") as handle:
            words = lane_words(grid)
            for addr in range(LANE_WORDS):
                value = 0
                for lane in reversed(range(8)):
                    value = (value << 30) | int(words[lane, addr])
                handle.write(f"{value:060x}\n")
        with open(base + ".in", "w") as handle:
            for pair in linear.reshape(-1, 2):
                handle.write(f"{(int(pair[1]) << 20) | int(pair[0]):010x}\n")
        with open(base + ".out", "w") as handle:
            for pair in expected.reshape(-1, 2):
                handle.write(f"{(int(pair[1]) << 20) | int(pair[0]):010x}\n")
        print(f"case {index} {name}: {width}x{height}, output range {expected.min()} to {expected.max()}")
    with open(os.path.join(out_dir, "cases.hex"), "w") as handle:
        handle.write(f"{len(CASES):x}\n")


if __name__ == "__main__":
    main()
