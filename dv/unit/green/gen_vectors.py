#!/usr/bin/env python3
# Green unit test vectors

import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE))

from klt_model import cfa, green  # noqa: E402
import scenes  # noqa: E402

SEED = 7
RESET_CFG = {"ratio": 0x180, "t1": 0x200, "t2": 0x2000, "de": 0x400}


def frame(rgb, bayer, cfg=None):
    cfg = dict(RESET_CFG if cfg is None else cfg)
    raw = cfa.mosaic(rgb, bayer).astype(np.int64)
    return raw, bayer, cfg


def directed_set(rng):
    frames = []
    builders = [
        lambda: scenes.stripes(16, 64, vertical=False),
        lambda: scenes.stripes(16, 64, vertical=True),
        lambda: scenes.stripes_with_step(16, 64, vertical=False),
        lambda: scenes.stripes_with_step(32, 64, vertical=True),
        lambda: scenes.flat(16, 64),
        lambda: scenes.noise(16, 64, rng),
    ]
    for build in builders:
        rgb = build()
        for bayer in range(4):
            frames.append(frame(rgb, bayer))
    return frames


def image_set(rng):
    frames = [
        frame(scenes.zone_plate(18, 96), cfa.RGGB),
        frame(scenes.fence(16, 96, vertical=True), cfa.GRBG),
        frame(scenes.fence(18, 64, vertical=False), cfa.GBRG),
        frame(scenes.color_edges(16, 64), cfa.BGGR),
        frame(scenes.ramp(18, 64), cfa.GRBG),
        frame(scenes.noise(16, 96, rng), cfa.RGGB),
        frame(scenes.smooth_noise(18, 96, rng), cfa.BGGR),
        frame(scenes.zone_plate(32, 128, rate=1.6), cfa.GBRG),
        # Widest line, so every line-buffer address is used
        frame(scenes.fence(16, 3840, vertical=True), cfa.BGGR),
        # Ratio below one, so both directions can pass
        frame(scenes.zone_plate(18, 64), cfa.RGGB, {"ratio": 0xC0, "t1": 0x40, "t2": 0x8000, "de": 0x100}),
        # Thresholds at their extremes
        frame(scenes.color_edges(16, 64), cfa.GRBG, {"ratio": 0x100, "t1": 0, "t2": 0xFFFFF, "de": 0}),
        frame(scenes.noise(16, 64, rng), cfa.BGGR, {"ratio": 0xFFF, "t1": 0xFFFFF, "t2": 0, "de": 0xFFFFF}),
    ]
    return frames


def write_set(path, frames):
    totals = np.zeros(6, dtype=np.int64)
    with open(path, "w") as out:
        out.write(f"{len(frames)}\n")
        for raw, bayer, cfg in frames:
            height, width = raw.shape
            geom = {"width": width, "height": height, "bayer": bayer}
            expected = green.run(raw, cfg, geom)
            totals += np.bincount(green.cases(raw, cfg, geom).ravel(), minlength=6)
            out.write(f"{width} {height} {bayer} {cfg['ratio']} {cfg['t1']} {cfg['t2']} {cfg['de']}\n")
            for plane in (raw, expected):
                for row in plane:
                    out.write(" ".join(f"{int(value):04x}" for value in row) + "\n")
    print(f"{path.name}: {len(frames)} frames, cases 1 to 5: {' '.join(str(n) for n in totals[1:])}")
    return totals


def main():
    if len(sys.argv) != 2:
        print("usage: gen_vectors.py OUTPUT_DIR")
        return 2
    out_dir = Path(sys.argv[1])
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    directed = write_set(out_dir / "directed.hex", directed_set(rng))
    write_set(out_dir / "frames.hex", image_set(rng))
    missing = [str(index) for index in range(1, 6) if directed[index] == 0]
    if missing:
        print(f"directed set misses case {', '.join(missing)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
