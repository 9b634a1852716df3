#!/usr/bin/env python3
"""Tone unit vectors from the reference model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from klt_model import pwl, regs, tone  # noqa: E402

KNEES = 16
LIN_MAX = (1 << 20) - 1

# Frame actions the testbench reads from the .frames file
RUN = 0
FLUSH = 1
SINGLE_ROW0 = 2
SINGLE_ROW1 = 3
DOUBLE_ROW0 = 4
DOUBLE_ROW1 = 5
DISCARDED = (FLUSH, DOUBLE_ROW0, DOUBLE_ROW1)


def pack(fields):
    """Pack (value, width) pairs MSB first, as a SystemVerilog packed struct."""
    value = 0
    for field, width in fields:
        value = (value << width) | (int(field) & ((1 << width) - 1))
    return value


def pack_array(values, width):
    return [(v, width) for v in reversed(list(values))]


def compression(kind):
    """Compression knee writes (x, y, slope with 12 fraction bits)."""
    if kind == "identity":
        xs, ys, slopes = [0] + [0xFFFFF] * (KNEES - 1), [0] + [0x3FFF] * (KNEES - 1), [0x40] * KNEES
    else:
        xs = [k * 65536 for k in range(KNEES)]
        slopes = [256, 160, 128, 96, 80, 64, 48, 40, 32, 32, 24, 24, 16, 16, 16, 16]
        ys = [0]
        for k in range(1, KNEES):
            ys.append(min(ys[-1] + ((65536 * slopes[k - 1] + 2048) >> 12), 0x3FFF))
    writes = {}
    for k in range(KNEES):
        writes[0x220 + 8 * k] = xs[k]
        writes[0x224 + 8 * k] = ys[k] | slopes[k] << 16
    return writes


def target_curve(kind):
    """33 target levels at 0.625-stop steps."""
    if kind == "identity":
        return None
    if kind == "flat":
        return [10 * 16384] * 33
    # Lift the shadows and pull the highlights towards mid grey
    return [min(327679, int(10240 * j * 0.6 + 4 * 16384)) for j in range(33)]


def image(rng, kind, height, width, frame):
    rows, cols = np.indices((height, width))
    if kind == "noise":
        return rng.integers(0, LIN_MAX + 1, (height, width))
    if kind == "sweep":
        # Every exponent of the logarithm and the top of the range
        position = (rows * width + cols + 7 * frame) % (height * width)
        return np.minimum(LIN_MAX, (2.0 ** (20.0 * position / (height * width - 1))).astype(np.int64) - 1)
    if kind == "halves":
        dark = rng.integers(0, 64, (height, width))
        bright = rng.integers(LIN_MAX - 4096, LIN_MAX + 1, (height, width))
        sparkle = (rng.integers(0, 16, (height, width)) == 0) & (cols < width // 4)
        return np.where((cols < width // 2) & ~sparkle, dark, bright)
    # Smooth scene with texture, moving from frame to frame
    base = 2.0 ** (4 + 15 * (cols + 3 * frame) / width) * (1 + rows / height)
    texture = rng.integers(0, 256, (height, width))
    return np.minimum(LIN_MAX, base.astype(np.int64) + texture)


# name, width, height, bayer, tone settings, compression, image, frame actions
CASES = [
    ("gain off", 64, 16, 0, dict(strength=0, zones=(4, 2)), "log", "noise", [RUN, RUN]),
    ("full strength", 64, 16, 0, dict(strength=256, alpha=16, zones=(4, 2), curve="lift"), "log", "scene",
     [RUN, RUN, RUN, RUN]),
    ("blend", 64, 16, 1, dict(strength=200, alpha=6, zones=(3, 2), weights=(77, 75, 29), curve="lift",
                               ranges=[255, 240, 200, 160, 120, 90, 60, 40, 30, 20, 12, 8, 6, 4, 3, 2, 1]),
     "identity", "scene", [RUN, RUN, RUN, RUN]),
    ("sweep", 64, 16, 2, dict(strength=256, alpha=16, zones=(2, 2), curve="lift", boost=0x4000), "log", "sweep",
     [RUN, RUN, RUN]),
    ("limits", 64, 16, 3, dict(strength=300, alpha=16, zones=(2, 1), curve="flat",
                                ranges=[255] + [128] * 15 + [9]), "identity", "halves", [RUN, RUN, RUN]),
    ("wide", 320, 24, 0, dict(strength=180, alpha=10, zones=(8, 3), curve="lift"), "log", "scene", [RUN, RUN, RUN]),
    ("flush", 64, 16, 0, dict(strength=256, alpha=12, zones=(4, 2), curve="lift"), "log", "scene",
     [RUN, FLUSH, RUN, RUN]),
    ("flips", 64, 16, 1, dict(strength=256, alpha=16, zones=(4, 2), curve="lift"), "log", "scene",
     [RUN, SINGLE_ROW0, SINGLE_ROW1, DOUBLE_ROW0, RUN, DOUBLE_ROW1, RUN]),
]


def settings(width, height, options):
    options = dict(options)
    options["curve"] = target_curve(options.pop("curve", "identity"))
    return regs.tone_writes(width, height, **options)


def pack_cfg(geom, cfg):
    return pack(
        [(geom["width"], 12), (geom["height"], 12), (geom["bayer"], 2)]
        + [(cfg["strength"], 9), (cfg["alpha"], 5), (cfg["weight_r"], 8), (cfg["weight_g"], 8), (cfg["weight_b"], 8)]
        + [(cfg["zone_cols"], 6), (cfg["zone_rows"], 5), (cfg["zone_w"], 8), (cfg["zone_h"], 8)]
        + [(cfg["step_x"], 16), (cfg["step_y"], 16), (cfg["step_x_last"], 16), (cfg["step_y_last"], 16)]
        + [(cfg["boost"], 15), (cfg["cut"], 15)]
        + pack_array(cfg["recip_mantissa"], 16)
        + pack_array(cfg["recip_shift"], 6)
        + pack_array(cfg["curve"], 19)
        + pack_array(cfg["range"], 8)
        + pack_array(cfg["cmp_x"], 20)
        + pack_array(cfg["cmp_y"], 14)
        + pack_array(cfg["cmp_slope"], 16)
    )


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "build/vectors/tone"
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 31
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(seed)
    print(f"tone vectors, seed {seed}, {len(CASES)} cases into {out_dir}")
    for index, (name, width, height, bayer, options, curve_kind, image_kind, actions) in enumerate(CASES):
        writes = settings(width, height, options)
        writes.update(compression(curve_kind))
        cfg = regs.decode(regs.image(writes))["tone"]
        geom = {"width": width, "height": height, "bayer": bayer}
        base = os.path.join(out_dir, f"case{index}")
        with open(base + ".cfg", "w") as handle:
            handle.write(f"{pack_cfg(geom, cfg):x}\n")

        # Chain the grid through the frames as the swap rule does
        grid = None
        builder = -1
        limits = {"ls_min": 0, "ls_max": 0, "clipped": 0}
        lines = []
        for frame, action in enumerate(actions):
            linear = np.asarray(image(rng, image_kind, height, width, frame), dtype=np.int64)
            expected, _, ls, new_grid = tone.run(linear, bayer, cfg, grid)
            if cfg["strength"] == 0:
                plain = pwl.evaluate(linear, cfg["cmp_x"], cfg["cmp_y"], cfg["cmp_slope"], 12, 14)
                assert np.array_equal(expected, plain), "strength 0 differs from the plain compression"
            gain = np.repeat(np.repeat(tone.linear_gain(ls), 2, axis=0), 2, axis=1)
            limits["clipped"] += int(((linear * gain + 2048) >> 12 > LIN_MAX).sum())
            limits["ls_min"] = min(limits["ls_min"], int(ls.min()))
            limits["ls_max"] = max(limits["ls_max"], int(ls.max()))
            lines.append(f"{(action << 8) | (builder & 0xFF):x}")
            with open(f"{base}_f{frame}.in", "w") as handle:
                for pair in linear.reshape(-1, 2):
                    handle.write(f"{(int(pair[1]) << 20) | int(pair[0]):010x}\n")
            with open(f"{base}_f{frame}.out", "w") as handle:
                for pair in expected.reshape(-1, 2):
                    handle.write(f"{(int(pair[1]) << 14) | int(pair[0]):07x}\n")
            if action not in DISCARDED:
                grid = new_grid
                builder = frame
        with open(base + ".frames", "w") as handle:
            handle.write(f"{len(actions):x}\n" + "\n".join(lines) + "\n")
        print(f"case {index} {name}: {width}x{height}, {len(actions)} frames, ls {limits['ls_min']} to "
              f"{limits['ls_max']}, {limits['clipped']} clipped pixels")
    with open(os.path.join(out_dir, "cases.hex"), "w") as handle:
        handle.write(f"{len(CASES):x}\n")


if __name__ == "__main__":
    main()
