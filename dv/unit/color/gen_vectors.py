#!/usr/bin/env python3
"""Colour unit vectors from the reference model."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from klt_model import color  # noqa: E402

PIX_MAX = (1 << 14) - 1


def image(kind, height, width, rng):
    """A 14-bit RGB test image."""
    rows, columns = np.mgrid[0:height, 0:width]
    if kind == "ramp":
        base = (columns * PIX_MAX) // max(width - 1, 1)
        rgb = np.stack([base, (rows * PIX_MAX) // max(height - 1, 1), PIX_MAX - base], axis=-1)
    elif kind == "edges":
        level = np.where((columns // 8 + rows // 4) % 2 == 0, 1000, 15000)
        rgb = np.stack([level, PIX_MAX - level, (level * 3) % PIX_MAX], axis=-1)
    elif kind == "flat":
        rgb = np.full((height, width, 3), 8192)
    else:
        rgb = rng.integers(0, PIX_MAX + 1, size=(height, width, 3))
    return np.asarray(rgb, dtype=np.int64)


def curve(kind, rng):
    """A 1,024-entry 12-bit gamma table."""
    index = np.arange(1024)
    if kind == "identity":
        return 4 * index
    if kind == "power":
        return np.minimum(4095, np.round(4095 * (index / 1023.0) ** (1 / 2.2))).astype(np.int64)
    steps = rng.integers(0, 9, size=1024)
    return np.minimum(4095, np.cumsum(steps)).astype(np.int64)


def matrix(kind, rng):
    """CCM coefficients (16-bit two's complement) and offsets (15-bit)."""
    if kind == "unity":
        ccm = [0x1000 if row == column else 0 for row in range(3) for column in range(3)]
        return ccm, [0, 0, 0]
    if kind == "saturate":
        values = [0x3000, -0x1800, -0x0800, -0x0400, 0x2000, -0x0C00, 0x0100, -0x2000, 0x7FFF]
        return [value & 0xFFFF for value in values], [0x0200, (-0x0300) & 0x7FFF, 0x3FFF]
    values = rng.integers(-0x8000, 0x8000, size=9)
    offsets = rng.integers(-0x4000, 0x4000, size=3)
    return [int(value) & 0xFFFF for value in values], [int(value) & 0x7FFF for value in offsets]


def write_frame(handle, rgb, cfg, lut):
    height, width, _ = rgb.shape
    luma, chroma = color.run(rgb, cfg, lut)
    handle.write(f"F {width} {height} {int(cfg['gamma_enable'])} {int(cfg['full_range'])}\n")
    handle.write("C " + " ".join(f"{value:x}" for value in cfg["ccm"] + cfg["offset"]) + "\n")
    handle.write("L " + " ".join(f"{int(value):x}" for value in lut) + "\n")
    for row in range(height):
        for pair in range(width // 2):
            values = rgb[row, 2 * pair : 2 * pair + 2].reshape(-1)
            handle.write("P " + " ".join(f"{int(value):x}" for value in values) + "\n")
    for row in range(height):
        for pair in range(width // 2):
            handle.write(f"Y {int(luma[row, 2 * pair]):x} {int(luma[row, 2 * pair + 1]):x}\n")
    for row in range(height // 2):
        for pair in range(width // 2):
            handle.write(f"U {int(chroma[row, pair, 0]):x} {int(chroma[row, pair, 1]):x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    args.output.mkdir(parents=True, exist_ok=True)

    cases = [
        ("ramp", 64, 16, "unity", "identity", 1, 1),
        ("noise", 96, 18, "random", "power", 1, 0),
        ("edges", 64, 16, "saturate", "random", 0, 1),
        ("noise", 64, 18, "random", "random", 0, 0),
        ("flat", 96, 16, "unity", "power", 1, 1),
        ("noise", 96, 16, "saturate", "power", 1, 0),
        ("noise", 96, 18, "random", "random", 1, 1),
        ("edges", 64, 16, "random", "random", 1, 0),
    ]
    path = args.output / "frames.txt"
    with path.open("w") as handle:
        for kind, width, height, ccm_kind, lut_kind, gamma_enable, full_range in cases:
            ccm, offset = matrix(ccm_kind, rng)
            cfg = {
                "ccm": ccm,
                "offset": offset,
                "gamma_enable": gamma_enable,
                "full_range": full_range,
            }
            write_frame(handle, image(kind, height, width, rng), cfg, curve(lut_kind, rng))
            print(f"frame {kind} {width}x{height} ccm {ccm_kind} lut {lut_kind} "
                  f"gamma {gamma_enable} full {full_range}")
    print(f"wrote {path}")


if __name__ == "__main__":
    main()
