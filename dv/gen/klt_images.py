#!/usr/bin/env python3
# Synthetic test image set

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from klt_model import cfa, curves  # noqa: E402

FULL_SCALE = (1 << 14) - 1
NOISE_SEED = 0x4B4C
FULL_SIZE = (256, 192)
REDUCED_SIZE = (64, 48)

# Fence pitches in pixels and bar direction
FENCES = (
    ("fence_v8", 8.0, "v"),
    ("fence_v5", 5.0, "v"),
    ("fence_v3p5", 3.5, "v"),
    ("fence_v2p5", 2.5, "v"),
    ("fence_h3", 3.0, "h"),
    ("fence_d4", 4.0, "d"),
)

# Fence colours: light pickets on a dark brown ground
PICKET = np.array([0.85, 0.82, 0.78])
GROUND = np.array([0.20, 0.12, 0.06])

# Saturated colours for the edge image
EDGE_COLOURS = np.array(
    [
        [0.95, 0.05, 0.05],
        [0.05, 0.90, 0.05],
        [0.05, 0.05, 0.95],
        [0.95, 0.90, 0.05],
        [0.05, 0.90, 0.95],
        [0.95, 0.05, 0.90],
        [0.95, 0.95, 0.95],
        [0.03, 0.03, 0.03],
    ]
)


def _grid(width, height, oversample):
    """Pixel-centre sample positions, oversample x oversample per pixel."""
    offsets = (np.arange(oversample) + 0.5) / oversample - 0.5
    ys = (np.arange(height)[:, None] + offsets[None, :]).reshape(-1)
    xs = (np.arange(width)[:, None] + offsets[None, :]).reshape(-1)
    return np.meshgrid(ys, xs, indexing="ij")


def _box_down(field, width, height, oversample):
    """Average oversampled values back to one value a pixel."""
    shape = (height, oversample, width, oversample) + field.shape[2:]
    return field.reshape(shape).mean(axis=(1, 3))


def zone_plate(width, height, peak=0.45, colour=False):
    """Circular zone plate whose frequency reaches peak cycles/pixel at the corners."""
    oversample = 4
    ys, xs = _grid(width, height, oversample)
    ys = ys - (height - 1) / 2
    xs = xs - (width - 1) / 2
    radius_max = np.hypot(width / 2, height / 2)
    rate = np.pi * peak / radius_max
    phase = rate * (xs * xs + ys * ys)
    if colour:
        planes = [0.5 + 0.4 * np.cos(phase + shift) for shift in (0.0, 0.7, 1.4)]
        field = np.stack(planes, axis=-1) * np.array([0.9, 0.8, 0.6])
    else:
        field = np.repeat((0.5 + 0.45 * np.cos(phase))[..., None], 3, axis=-1)
    return _box_down(field, width, height, oversample)


def fence(width, height, pitch, direction):
    """Square-wave fence, pickets half the pitch wide, area sampled."""
    oversample = 8
    ys, xs = _grid(width, height, oversample)
    if direction == "v":
        position = xs
    elif direction == "h":
        position = ys
    else:
        position = (xs + ys) / np.sqrt(2.0)
    picket = (np.mod(position, pitch) < pitch / 2).astype(np.float64)[..., None]
    field = picket * PICKET + (1 - picket) * GROUND
    return _box_down(field, width, height, oversample)


def colour_edges(width, height):
    """Tiles of saturated colours with a disk and a diagonal band, hard edges."""
    rows, cols = np.indices((height, width))
    tiles_x, tiles_y = 4, 3
    tile = (rows * tiles_y // height) * tiles_x + cols * tiles_x // width
    image = EDGE_COLOURS[tile % len(EDGE_COLOURS)]
    disk = np.hypot(rows - height * 0.5, cols - width * 0.5) < min(width, height) * 0.22
    image[disk] = EDGE_COLOURS[3]
    band = np.abs((rows - cols * height / width)) < height * 0.04
    image[band] = EDGE_COLOURS[5]
    return image


def noisy_ramp(width, height, sigma=0.025):
    """Smooth colour ramp with Gaussian noise from NOISE_SEED."""
    rng = np.random.default_rng(NOISE_SEED)
    rows, cols = np.indices((height, width))
    ramp = np.stack(
        [
            0.15 + 0.7 * cols / (width - 1),
            0.5 + 0.3 * np.sin(2 * np.pi * rows / height),
            0.85 - 0.7 * (rows + cols) / (width + height - 2),
        ],
        axis=-1,
    )
    return ramp + rng.normal(0.0, sigma, ramp.shape)


def quantize(field):
    """Scale [0, 1] to 14-bit codes, rounding and clipping."""
    return np.clip(np.rint(field * FULL_SCALE), 0, FULL_SCALE).astype(np.int64)


def image_set(width, height):
    """The full-RGB ground truth set, name to (H, W, 3) 14-bit array."""
    images = {
        "zone_grey": zone_plate(width, height),
        "zone_colour": zone_plate(width, height, peak=0.3, colour=True),
    }
    for name, pitch, direction in FENCES:
        images[name] = fence(width, height, pitch, direction)
    images["edges"] = colour_edges(width, height)
    images["noise"] = noisy_ramp(width, height)
    return {name: quantize(field) for name, field in images.items()}


def main():
    parser = argparse.ArgumentParser(description="write the synthetic image set")
    parser.add_argument("outdir")
    parser.add_argument("--width", type=int, default=FULL_SIZE[0])
    parser.add_argument("--height", type=int, default=FULL_SIZE[1])
    args = parser.parse_args()

    os.makedirs(args.outdir, exist_ok=True)
    print(f"image set {args.width}x{args.height}, noise seed 0x{NOISE_SEED:04X}")
    inverse = curves.companding_inverse(curves.SENSOR_DEC_KNEES)
    for name, truth in image_set(args.width, args.height).items():
        arrays = {"truth": truth}
        for phase, phase_name in cfa.PHASE_NAMES.items():
            raw = cfa.mosaic(truth, phase)
            arrays[f"mosaic_{phase_name}"] = raw
            arrays[f"companded_{phase_name}"] = inverse(raw << curves.LINEAR_SHIFT)
        path = os.path.join(args.outdir, f"{name}.npz")
        np.savez_compressed(path, **arrays)
        print(f"  {name}: {path}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
