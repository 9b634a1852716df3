#!/usr/bin/env python3
"""Front-end unit vectors from the reference model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from klt_model import frontend  # noqa: E402

KNEES = 16
LIN_MAX = (1 << 20) - 1


def pack(fields):
    """Pack (value, width) pairs MSB first, as a SystemVerilog packed struct."""
    value = 0
    for field, width in fields:
        value = (value << width) | (int(field) & ((1 << width) - 1))
    return value


def pack_array(values, width):
    """Packed array [N-1:0][width-1:0]: element N-1 is the most significant."""
    return [(v, width) for v in reversed(list(values))]


def curve(kind):
    """Decompanding knees (x, y, slope) with 8 slope fraction bits."""
    if kind == "identity":
        xs = [0] + [0xFFF] * (KNEES - 1)
        ys = [0] + [0xFFF] * (KNEES - 1)
        slopes = [0x100] * KNEES
        return xs, ys, slopes
    xs = [k * 256 for k in range(KNEES)]
    if kind == "hdr":
        slopes = [256 << (k // 2) for k in range(KNEES)]
    else:
        slopes = [256 << (k // 2) for k in range(KNEES - 1)] + [0xFFFF]
    ys = [0]
    for k in range(1, KNEES):
        ys.append(ys[-1] + ((256 * slopes[k - 1]) >> 8))
    if kind == "clamp":
        ys[-1] = 1_040_000
    return xs, ys, slopes


def frame(rng, kind, height, width):
    rows, cols = np.indices((height, width))
    if kind == "ramp":
        raw = (rows * 97 + cols * 61) % 4096
    elif kind == "edges":
        raw = np.where((cols // 5 + rows // 3) % 2 == 0, 300, 3900) + rng.integers(0, 40, (height, width))
    else:
        raw = rng.integers(0, 4096, (height, width))
    raw = np.asarray(raw, dtype=np.int64)
    if kind == "threshold":
        # Samples exactly at and one past the threshold of 50 above and below a flat field
        raw = np.full((height, width), 1000, dtype=np.int64)
        for index, value in enumerate([1050, 1051, 950, 949] * 6):
            raw[2 + 5 * (index // 8) + (index % 2), 3 + 7 * (index % 8)] = value
    if kind in ("noise_defects", "noise_upper", "edges"):
        for _ in range(12):
            y = int(rng.integers(0, height))
            x = int(rng.integers(0, width))
            raw[y, x] = 4095 if rng.integers(0, 2) else 0
    return np.clip(raw, 0, 4095)


def linear_frame(rng, kind, height, width):
    """20-bit linear, black-corrected samples as the merge unit sends them."""
    rows, cols = np.indices((height, width))
    if kind == "ramp":
        linear = (rows * 65_537 + cols * 16_411) % (LIN_MAX + 1)
    elif kind == "top":
        # Flat field near full scale with outliers at and past the threshold
        linear = np.full((height, width), LIN_MAX - 2000, dtype=np.int64)
        for index, value in enumerate([LIN_MAX, LIN_MAX - 999, LIN_MAX - 3000, LIN_MAX - 3001] * 6):
            linear[2 + 5 * (index // 8) + (index % 2), 3 + 7 * (index % 8)] = value
    else:
        linear = rng.integers(0, LIN_MAX + 1, (height, width))
        for _ in range(16):
            y = int(rng.integers(0, height))
            x = int(rng.integers(0, width))
            linear[y, x] = LIN_MAX if rng.integers(0, 2) else 0
    return np.clip(np.asarray(linear, dtype=np.int64), 0, LIN_MAX)


def expected_linear(linear, cfg):
    """Decompanding and black level are bypassed; defect correction runs as for companded input."""
    return frontend.defect_correct(linear, cfg)


CASES = [
    # name, width, height, bayer, image, curve, black, dpc enable, threshold, linear input
    ("ramp", 64, 16, 0, "ramp", "identity", [0, 0, 0, 0], 0, 0, 0),
    ("noise", 64, 16, 1, "noise_defects", "hdr", [64, 80, 96, 112], 1, 100, 0),
    ("defects", 96, 18, 2, "noise_defects", "hdr", [4096, 0, 20000, 100], 1, 0, 0),
    ("edges", 64, 18, 3, "edges", "clamp", [256, 256, 256, 256], 1, 20, 0),
    ("wide", 96, 16, 0, "edges", "identity", [10, 20, 30, 40], 1, 1_000_000, 0),
    ("threshold", 64, 16, 1, "threshold", "identity", [0, 0, 0, 0], 1, 50, 0),
    # The curve and black levels are set, so a missed bypass changes every sample
    ("linear_ramp", 64, 16, 2, "ramp", "hdr", [64, 80, 96, 112], 0, 0, 1),
    ("linear_defects", 96, 18, 3, "noise_defects", "clamp", [4096, 0, 20000, 100], 1, 5000, 1),
    ("linear_top", 64, 16, 0, "top", "hdr", [256, 256, 256, 256], 1, 1000, 1),
    ("upper_bits", 64, 16, 1, "noise_upper", "hdr", [64, 80, 96, 112], 1, 100, 0),
]


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "build/vectors/frontend"
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 11
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(seed)
    print(f"front-end vectors, seed {seed}, {len(CASES)} cases into {out_dir}")
    for index, (name, width, height, bayer, image, kind, black, dpc_enable, threshold, linear) in enumerate(CASES):
        xs, ys, slopes = curve(kind)
        cfg = {
            "dec_x": xs,
            "dec_y": ys,
            "dec_slope": slopes,
            "black": black,
            "dpc_enable": dpc_enable,
            "dpc_threshold": threshold,
        }
        if linear:
            raw = linear_frame(rng, image, height, width)
            expected = expected_linear(raw, cfg)
            unchanged = raw
        else:
            raw = frame(rng, image, height, width)
            expected = frontend.run(raw, cfg, {"width": width, "height": height, "bayer": bayer})
            unchanged = frontend.black_level(frontend.decompand(raw, cfg), cfg)
        stimulus = raw
        if image == "noise_upper":
            # Fill lane bits [19:12], which companded input must leave unused
            stimulus = raw | (rng.integers(1, 256, raw.shape) << 12)

        packed = pack(
            [(width, 12), (height, 12), (bayer, 2)]
            + pack_array(xs, 12)
            + pack_array(ys, 20)
            + pack_array(slopes, 16)
            + pack_array(black, 20)
            + [(dpc_enable, 1), (threshold, 20), (linear, 1)]
        )
        base = os.path.join(out_dir, f"case{index}")
        with open(base + ".cfg", "w") as handle:
            handle.write(f"{packed:x}\n")
        with open(base + ".in", "w") as handle:
            for pair in stimulus.reshape(-1, 2):
                handle.write(f"{(int(pair[1]) << 20) | int(pair[0]):010x}\n")
        with open(base + ".out", "w") as handle:
            for pair in expected.reshape(-1, 2):
                handle.write(f"{(int(pair[1]) << 20) | int(pair[0]):010x}\n")
        changed = int(np.count_nonzero(expected != unchanged))
        mode = "linear" if linear else "companded"
        print(f"case {index} {name}: {width}x{height}, {mode}, {changed} samples replaced")
    with open(os.path.join(out_dir, "cases.hex"), "w") as handle:
        handle.write(f"{len(CASES):x}\n")


if __name__ == "__main__":
    main()
