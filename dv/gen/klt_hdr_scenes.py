#!/usr/bin/env python3
# Staggered HDR scenes

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from klt_model import cfa  # noqa: E402

SCENES = ("zone_plate", "fences", "edges", "noise", "pulsed_light")
SCENE_SEED = 0x4844
CASE_SIZE = (64, 16)

# Radiance 1.0 reaches FULL_CODE in exposure 0; the scenes span 2^-10 to 2^6
FULL_CODE = 3900
DARKEST = -10.0
BRIGHTEST = 6.0
RAW_MAX = 0xFFF
READ_NOISE = 1.5

# Exposure time of exposure 0 over that of exposures 1 and 2, by exposure count
RATIOS = {1: (), 2: (32.0,), 3: (8.0, 64.0)}
BLACK = (
    (64, 66, 62, 65),
    (60, 63, 61, 64),
    (66, 62, 64, 63),
)

# Fence pitches in pixels, one band of rows each
PITCHES = (2.5, 3.0, 3.5, 5.0, 8.0)
EDGE_COLOURS = np.array([[1.0, 0.05, 0.05], [0.05, 1.0, 0.05], [0.05, 0.05, 1.0], [1.0, 1.0, 0.05],
                         [0.05, 1.0, 1.0], [1.0, 0.05, 1.0], [1.0, 1.0, 1.0], [0.3, 0.3, 0.3]])
LAMP_LEVEL = 2.0 ** 5


def _coordinates(width, height):
    rows, cols = np.indices((height, width), dtype=np.float64)
    return rows, cols


def _grey(stops):
    return np.repeat((2.0 ** stops)[..., None], 3, axis=2)


def zone_plate(width, height, rng):
    """Rings of rising frequency whose brightness sweeps the whole range."""
    rows, cols = _coordinates(width, height)
    radius2 = (cols - width / 2) ** 2 + (rows - height / 2) ** 2
    phase = np.pi * radius2 / (0.9 * max(width, height))
    stops = DARKEST + (BRIGHTEST - DARKEST) * (0.5 + 0.5 * np.cos(phase))
    tint = np.array([1.0, 0.9, 0.75])
    return _grey(stops) * tint


def fences(width, height, rng):
    """Bright pickets on a dark ground, a pitch to each band of rows, brighter to the right."""
    rows, cols = _coordinates(width, height)
    band = np.minimum((rows * len(PITCHES) // max(height, 1)).astype(int), len(PITCHES) - 1)
    pitch = np.asarray(PITCHES)[band]
    picket = ((cols % pitch) < pitch / 2)
    bright = -2.0 + (BRIGHTEST + 2.0) * cols / max(width - 1, 1)
    stops = np.where(picket, bright, DARKEST + 1.0)
    return _grey(stops) * np.array([0.85, 0.82, 0.78])


def edges(width, height, rng):
    """Hard-edged patches of saturated colour at levels from deep shadow to highlight."""
    rows, cols = _coordinates(width, height)
    patch_w = max(width // 8, 4)
    patch_h = max(height // 4, 2)
    column = (cols // patch_w).astype(int)
    row = (rows // patch_h).astype(int)
    colour = EDGE_COLOURS[(column + 3 * row) % len(EDGE_COLOURS)]
    # Whole stops from 0.7 above the darkest level, so that one of them falls in the blend band
    stops = DARKEST + 0.7 + (column * 5 + row * 7) % 16
    return colour * (2.0 ** stops)[..., None]


def noise(width, height, rng):
    """Log-normal texture over the whole range."""
    stops = rng.uniform(DARKEST, BRIGHTEST, (height, width, 1))
    colour = rng.uniform(0.4, 1.0, (height, width, 3))
    return colour * 2.0 ** stops


def pulsed_light(width, height, rng):
    """A dim ramp; the lamp that pulses during exposure 0 is added in exposed()."""
    rows, cols = _coordinates(width, height)
    stops = DARKEST + 4.0 + 6.0 * cols / max(width - 1, 1) + 2.0 * rows / max(height - 1, 1)
    return _grey(stops) * np.array([0.9, 1.0, 0.8])


def lamp(width, height):
    """Mask of the pulsed lamp: a disc in the upper left part of the frame."""
    rows, cols = _coordinates(width, height)
    centre_x, centre_y = width / 4, height / 3
    size = max(2.0, min(width, height) / 5)
    return ((cols - centre_x) ** 2 + (rows - centre_y) ** 2) <= size ** 2


DRAW = {"zone_plate": zone_plate, "fences": fences, "edges": edges, "noise": noise, "pulsed_light": pulsed_light}


def radiance(name, width, height, seed=SCENE_SEED):
    rng = np.random.default_rng([seed, SCENES.index(name), width, height])
    return DRAW[name](width, height, rng)


def exposed(name, width, height, count, bayer=cfa.RGGB, seed=SCENE_SEED):
    """The count raw 12-bit exposures of a scene, exposure 0 the longest."""
    scene = radiance(name, width, height, seed)
    mosaic = cfa.mosaic(scene, bayer)
    rng = np.random.default_rng([seed, SCENES.index(name), width, height, count, bayer])
    rows, cols = np.indices((height, width))
    phase = 2 * (rows & 1) + (cols & 1)
    times = (1.0,) + tuple(1.0 / ratio for ratio in RATIOS[count])
    out = []
    for exposure, time in enumerate(times):
        signal = mosaic * FULL_CODE * time
        if name == "pulsed_light" and exposure == 0:
            signal = np.where(lamp(width, height), signal + LAMP_LEVEL * FULL_CODE, signal)
        shot = rng.normal(0.0, 1.0, signal.shape) * np.sqrt(np.minimum(signal, 1e6) / 16.0)
        read = rng.normal(0.0, READ_NOISE, signal.shape)
        black = np.asarray(BLACK[exposure])[phase]
        code = np.rint(signal + shot + read + black)
        out.append(np.clip(code, 0, RAW_MAX).astype(np.int64))
    return out


def ratio_registers(count):
    """HDR_RATIO1 and HDR_RATIO2 of the scenes' exposure times."""
    ratios = RATIOS[count] + (1.0,) * (2 - len(RATIOS[count]))
    return tuple(int(round(ratio * 256)) for ratio in ratios)


def write_cases(folder, width, height):
    os.makedirs(folder, exist_ok=True)
    names = []
    for name in SCENES:
        for count in (2, 3):
            arrays = {f"exposure{index}": image.astype(np.uint16)
                      for index, image in enumerate(exposed(name, width, height, count))}
            path = os.path.join(folder, f"hdr_{name}_e{count}.npz")
            with open(path, "wb") as out:
                np.savez_compressed(out, **arrays)
            names.append(os.path.basename(path))
    return names


def main():
    arguments = argparse.ArgumentParser(description="write the staggered HDR scenes")
    arguments.add_argument("outdir")
    arguments.add_argument("--width", type=int, default=CASE_SIZE[0])
    arguments.add_argument("--height", type=int, default=CASE_SIZE[1])
    args = arguments.parse_args()
    for name in write_cases(args.outdir, args.width, args.height):
        print(f"wrote {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
