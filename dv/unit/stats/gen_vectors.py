#!/usr/bin/env python3
"""Statistics unit vectors from the reference model."""

import argparse
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve()
sys.path.insert(0, str(HERE.parents[2] / "model"))
sys.path.insert(0, str(HERE.parents[2] / "gen"))

import klt_images  # noqa: E402
from klt_model import cfa, curves, regs, stats, top  # noqa: E402

PIX_MAX = (1 << 14) - 1
LANE_SHIFT = 14
LANE_W = 3 * LANE_SHIFT


def flat(height, width, rgb):
    return np.broadcast_to(np.asarray(rgb, dtype=np.int64), (height, width, 3)).copy()


def noise(height, width, rng):
    return rng.integers(0, PIX_MAX + 1, (height, width, 3))


def grey_of_bin(number, rng, shape):
    """Pixels whose luma falls in the given bin, with a little colour."""
    base = 64 * number + 8
    spread = rng.integers(-6, 7, shape + (3,))
    return np.clip(base + spread, 0, PIX_MAX)


def alternating(height, width, first, second, rng, swap_lanes):
    """Pairs that change bin every cycle: (a, b) then (b, a), or (a, a) then (b, b)."""
    one = grey_of_bin(first, rng, (height, width))
    two = grey_of_bin(second, rng, (height, width))
    columns = np.arange(width)
    cycle_odd = (columns // 2) % 2 == 1
    lane_odd = columns % 2 == 1
    use_second = (lane_odd ^ cycle_odd) if swap_lanes else cycle_odd
    return np.where(use_second[None, :, None], two, one)


def few_bins(height, width, numbers, rng):
    """Pixels drawn at random from a few bins, so that the two lanes and the
    pairs in a row keep meeting in one bin."""
    chosen = rng.choice(np.asarray(numbers), (height, width))
    spread = rng.integers(-6, 7, (height, width, 3))
    return np.clip(64 * chosen[..., None] + 8 + spread, 0, PIX_MAX)


def lone_bins(height, width, background, marks, rng):
    """One bin everywhere but at the marked pixels, given as (pair, lane, bin)."""
    rgb = grey_of_bin(background, rng, (height, width))
    for pair, lane, number in marks:
        row, column = divmod(2 * pair + lane, width)
        rgb[row, column] = grey_of_bin(number, rng, (1,))[0]
    return rgb


def flip_pair(height, width):
    """The pair at which the testbench arms a histogram flip."""
    return height * width // 4 + 3


def around_clip(height, width, clip, rng):
    levels = np.clip(np.array([clip - 1, clip, clip + 1]), 0, PIX_MAX)
    rgb = rng.choice(levels, (height, width, 3))
    low = rng.integers(0, max(clip - 1, 1), (height, width, 3))
    keep = rng.random((height, width, 3)) < 0.5
    return np.where(keep, rgb, low)


def scene(height, width):
    """A demosaiced zone plate, the stream the unit sees in the block."""
    writes = curves.registers()
    writes.update({0x100: height << 16 | width})
    cfg = regs.decode(regs.image(writes))
    truth = klt_images.image_set(width, height)["zone_colour"]
    inverse = curves.companding_inverse(curves.SENSOR_DEC_KNEES)
    raw = inverse(cfa.mosaic(truth, cfa.RGGB) << curves.LINEAR_SHIFT)
    return top.pipeline(raw, cfg, regs.shading_reset(), regs.gamma_reset())["rgb"]


def write_frame(handle, rgb, zone_w, zone_h, clip):
    height, width, _ = rgb.shape
    cfg = {"zone_w": zone_w, "zone_h": zone_h, "clip_level": clip}
    words = stats.words(stats.block(rgb, cfg))
    lanes = rgb[..., 0] | rgb[..., 1] << LANE_SHIFT | rgb[..., 2] << (2 * LANE_SHIFT)
    handle.write(f"F {width} {height} 0 {zone_w} {zone_h} {clip}\n")
    for row in range(height):
        for pair in range(width // 2):
            value = int(lanes[row, 2 * pair + 1]) << LANE_W | int(lanes[row, 2 * pair])
            handle.write(f"P {value:021x}\n")
    for word in words:
        handle.write(f"W {word:032x}\n")


def cases(rng):
    return {
        "flat": [
            (flat(32, 128, (1000, 2000, 3000)), 255, 255, PIX_MAX),
            (flat(32, 128, (PIX_MAX, PIX_MAX, PIX_MAX)), 8, 3, PIX_MAX),
            (flat(32, 128, (0, 0, 0)), 4, 2, 0),
            (flat(64, 256, (5000, 5000, 5000)), 16, 6, 5001),
        ],
        "noise": [
            (noise(32, 128, rng), 5, 3, 9000),
            (noise(48, 256, rng), 11, 2, 8000),
            (noise(16, 64, rng), 4, 2, PIX_MAX),
            (noise(32, 128, rng), 1, 1, 100),
            (scene(32, 64), 4, 3, 12000),
        ],
        "alternate": [
            (alternating(32, 128, 100, 101, rng, True), 255, 255, PIX_MAX),
            (alternating(32, 128, 3, 250, rng, False), 1, 1, PIX_MAX),
            (alternating(16, 64, 64, 67, rng, True), 2, 1, 6000),
            (alternating(16, 64, 200, 201, rng, False), 3, 5, 13000),
        ],
        "zones": [
            (noise(32, 128, rng), 3, 5, 10000),
            (noise(32, 128, rng), 7, 1, 10000),
            (noise(16, 64, rng), 1, 1, 10000),
            (noise(48, 192, rng), 9, 3, 10000),
            (noise(16, 64, rng), 0, 5, 10000),
            (noise(16, 64, rng), 5, 0, 10000),
            (noise(16, 64, rng), 0, 0, 10000),
            (noise(16, 64, rng), 255, 255, 10000),
            (noise(16, 64, rng), 13, 7, 10000),
            (noise(16, 64, rng), 3, 5, 10000),
        ],
        "clip": [(around_clip(16, 64, clip, rng), 4, 2, clip) for clip in (0, 1, 2, 0x1000, PIX_MAX - 1, PIX_MAX)],
        "frames": [
            (noise(16, 64, rng), 4, 2, 9000),
            (noise(16, 128, rng), 3, 5, 12000),
            (noise(16, 64, rng), 1, 1, 0),
            (noise(32, 64, rng), 7, 3, PIX_MAX),
            (noise(16, 128, rng), 8, 2, 4000),
            (noise(16, 64, rng), 2, 2, 15000),
        ],
        "hist": [
            (noise(16, 64, rng), 4, 2, 9000),
            (lone_bins(16, 64, 40, [(flip_pair(16, 64), 0, 200), (flip_pair(16, 64), 1, 200)], rng), 4, 2, PIX_MAX),
            (lone_bins(16, 64, 40, [(flip_pair(16, 64), 0, 7), (flip_pair(16, 64) + 41, 1, 7)], rng), 4, 2, PIX_MAX),
            (grey_of_bin(123, rng, (16, 64)), 4, 2, PIX_MAX),
            (noise(16, 128, rng), 3, 5, 12000),
            (noise(16, 64, rng), 2, 2, 15000),
        ],
        "hazard": [
            (few_bins(32, 128, [17, 18], rng), 4, 2, 9000),
            (few_bins(16, 64, [0, 128, 255], rng), 3, 5, PIX_MAX),
            (few_bins(32, 64, [60, 61, 62, 63], rng), 1, 1, 12000),
            (few_bins(16, 128, [90], rng), 8, 2, 4000),
        ],
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    print(f"seed {args.seed}")
    rng = np.random.default_rng(args.seed)
    args.output.mkdir(parents=True, exist_ok=True)
    for name, frames in cases(rng).items():
        path = args.output / f"{name}.txt"
        with open(path, "w") as handle:
            for rgb, zone_w, zone_h, clip in frames:
                write_frame(handle, np.asarray(rgb, dtype=np.int64), zone_w, zone_h, clip)
        print(f"{path}: {len(frames)} frames")


if __name__ == "__main__":
    main()
