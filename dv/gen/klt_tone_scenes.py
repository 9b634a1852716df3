#!/usr/bin/env python3
# Tone mapping scenes

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from klt_model import cfa, curves  # noqa: E402

SCENES = ("window", "static")
SCENE_SEED = 0x7011
CASE_SIZE = (64, 16)

# Radiance 1.0 is 2^14 in the 20-bit linear frame
LINEAR_ONE = 1 << 14
LIN_MAX = (1 << 20) - 1
SENSOR_MAX = (1 << 18) - 1

WALL_STOPS = (-8.0, -5.5)
SKY_STOPS = (3.5, 6.0)
WALL_TINT = np.array([0.9, 0.75, 0.6])
SKY_TINT = np.array([0.75, 0.9, 1.0])


def _coordinates(width, height):
    return np.indices((height, width), dtype=np.float64)


def window(width, height, rng):
    """A bright window with mullions in the right half of a dark, textured wall."""
    rows, cols = _coordinates(width, height)
    left, right = 0.5 * width, 0.92 * width
    top, bottom = 0.12 * height, 0.88 * height
    inside = (cols >= left) & (cols < right) & (rows >= top) & (rows < bottom)
    pitch = max((right - left) / 3.0, 4.0)
    mullion = inside & (((cols - left) % pitch) < max(pitch / 8.0, 1.0))

    # Wall texture in whole pixels of about an eighth of the height
    grain = max(height // 8, 1)
    texture = rng.uniform(0.0, 1.0, (height // grain + 1, width // grain + 1))
    texture = np.repeat(np.repeat(texture, grain, axis=0), grain, axis=1)[:height, :width]
    wall = WALL_STOPS[0] + (WALL_STOPS[1] - WALL_STOPS[0]) * (0.6 * cols / max(width - 1, 1) + 0.4 * texture)
    sky = SKY_STOPS[1] - (SKY_STOPS[1] - SKY_STOPS[0]) * rows / max(height - 1, 1)

    stops = np.where(inside & ~mullion, sky, wall)
    tint = np.where((inside & ~mullion)[..., None], SKY_TINT, WALL_TINT)
    return tint * (2.0 ** stops)[..., None]


def static(width, height, rng):
    """A lit floor with a few discs and a shadowed corner, for long runs of one frame."""
    rows, cols = _coordinates(width, height)
    stops = -3.0 + 5.0 * cols / max(width - 1, 1) - 2.0 * rows / max(height - 1, 1)
    for _ in range(6):
        centre_x, centre_y = rng.uniform(0, width), rng.uniform(0, height)
        size = rng.uniform(0.08, 0.25) * min(width, height) + 1.0
        level = rng.uniform(-6.0, 5.0)
        disc = (cols - centre_x) ** 2 + (rows - centre_y) ** 2 <= size ** 2
        stops = np.where(disc, level, stops)
    shadow = (cols < width / 4) & (rows > height / 2)
    stops = np.where(shadow, stops - 4.0, stops)
    colour = np.stack([np.full_like(stops, 0.85), np.ones_like(stops), np.full_like(stops, 0.7)], axis=-1)
    return colour * (2.0 ** stops)[..., None]


DRAW = {"window": window, "static": static}


def radiance(name, width, height, seed=SCENE_SEED):
    rng = np.random.default_rng([seed, SCENES.index(name), width, height])
    return DRAW[name](width, height, rng)


def linear(name, width, height, bayer=cfa.RGGB, seed=SCENE_SEED):
    """20-bit linear Bayer frame of a scene, the tone unit's input with unit shading."""
    mosaic = cfa.mosaic(radiance(name, width, height, seed), bayer)
    return np.minimum(np.rint(mosaic * LINEAR_ONE), LIN_MAX).astype(np.int64)


def raw(name, width, height, bayer=cfa.RGGB, seed=SCENE_SEED):
    """12-bit sensor codes of a scene under the test sensor's square-law companding.

    The sensor holds 18 bits, so the scene is taken at a quarter of its linear level.
    """
    inverse = curves.companding_inverse(curves.SENSOR_DEC_KNEES)
    return inverse(np.minimum(linear(name, width, height, bayer, seed) >> 2, SENSOR_MAX))


def write_cases(folder, width, height):
    os.makedirs(folder, exist_ok=True)
    names = []
    for name in SCENES:
        arrays = {"linear": linear(name, width, height).astype(np.uint32),
                  "raw": raw(name, width, height).astype(np.uint16)}
        path = os.path.join(folder, f"tone_{name}.npz")
        with open(path, "wb") as out:
            np.savez_compressed(out, **arrays)
        names.append(os.path.basename(path))
    return names


def main():
    arguments = argparse.ArgumentParser(description="write the tone mapping scenes")
    arguments.add_argument("outdir")
    arguments.add_argument("--width", type=int, default=CASE_SIZE[0])
    arguments.add_argument("--height", type=int, default=CASE_SIZE[1])
    args = arguments.parse_args()
    for name in write_cases(args.outdir, args.width, args.height):
        print(f"wrote {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
