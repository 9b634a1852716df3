#!/usr/bin/env python3
# Noise filter scenes

import argparse
import functools
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, HERE)

from klt_model import cfa, curves, regs  # noqa: E402
import klt_images  # noqa: E402

SCENES = ("static", "edge", "fence")
SCENE_SEED = 0x7A12

# Sensor noise in the 14-bit linear mosaic, as a fraction of full scale
NOISE = 0.012

# Pixels a frame that the moving scenes travel, and the fence pitch
EDGE_SPEED = 3
FENCE_SPEED = 1
FENCE_PITCH = 12.0
MOST_FRAMES = 32

# Filter setting for this noise: the still scene's motion sums stay under
# about 230, x under 29 at shift 3, and a moving edge reaches x = 255
SHIFT = 3
LUMA_WEIGHTS = (24, 40, 72, 128, 192, 240) + (256,) * 11
CHROMA_WEIGHTS = (16, 32, 64, 112, 176, 232) + (256,) * 11


@functools.lru_cache(maxsize=16)
def _canvas(name, width, height):
    """The scene's truth, wide enough for the longest run of a moving scene."""
    if name == "static":
        return klt_images.quantize(klt_images.noisy_ramp(width, height, sigma=0.0))
    if name == "edge":
        return klt_images.quantize(klt_images.colour_edges(width + EDGE_SPEED * MOST_FRAMES, height))
    if name == "fence":
        return klt_images.quantize(klt_images.fence(width + FENCE_SPEED * MOST_FRAMES, height, FENCE_PITCH, "v"))
    raise ValueError(f"no scene {name}; the scenes are {', '.join(SCENES)}")


def truth(name, width, height, frame):
    """(H, W, 3) 14-bit truth of one frame; the moving scenes move right."""
    if not 0 <= frame < MOST_FRAMES:
        raise ValueError(f"frame {frame} is outside the {MOST_FRAMES} frames a scene holds")
    canvas = _canvas(name, width, height)
    speed = {"static": 0, "edge": EDGE_SPEED, "fence": FENCE_SPEED}[name]
    start = speed * (MOST_FRAMES - 1 - frame)
    return canvas[:, start:start + width]


def raw(name, width, height, frame, bayer=cfa.RGGB, noisy=True):
    """12-bit companded mosaic of one frame, with fresh sensor noise or clean."""
    mosaic = cfa.mosaic(truth(name, width, height, frame), bayer)
    if noisy:
        rng = np.random.default_rng([SCENE_SEED, SCENES.index(name), width, height, frame])
        noise = rng.normal(0.0, NOISE * klt_images.FULL_SCALE, mosaic.shape)
        mosaic = np.clip(np.rint(mosaic + noise), 0, klt_images.FULL_SCALE).astype(np.int64)
    inverse = curves.companding_inverse(curves.SENSOR_DEC_KNEES)
    return np.asarray(inverse(mosaic << curves.LINEAR_SHIFT), dtype=np.int64)


def filter_writes(enable=True):
    """Noise filter registers of the scenes' setting."""
    return regs.tnr_writes(LUMA_WEIGHTS, CHROMA_WEIGHTS, shift=SHIFT, enable=enable)


def sequence(name, width, height, frames, bayer=cfa.RGGB, noisy=True):
    return [raw(name, width, height, frame, bayer, noisy) for frame in range(frames)]


def main():
    parser = argparse.ArgumentParser(description="write the noise filter scenes")
    parser.add_argument("outdir")
    parser.add_argument("--width", type=int, default=64)
    parser.add_argument("--height", type=int, default=16)
    parser.add_argument("--frames", type=int, default=8)
    args = parser.parse_args()

    os.makedirs(args.outdir, exist_ok=True)
    print(f"noise filter scenes {args.width}x{args.height}, {args.frames} frames, seed 0x{SCENE_SEED:04X}")
    for name in SCENES:
        noisy = np.stack(sequence(name, args.width, args.height, args.frames))
        clean = np.stack(sequence(name, args.width, args.height, args.frames, noisy=False))
        path = os.path.join(args.outdir, f"tnr_{name}.npz")
        np.savez_compressed(path, raw=noisy, clean=clean)
        print(f"  {name}: {path}, noise {np.std(noisy - clean):.1f} codes rms")
    return 0


if __name__ == "__main__":
    sys.exit(main())
