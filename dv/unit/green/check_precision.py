#!/usr/bin/env python3
# Green plane precision against the floating-point model

import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE))

from klt_model import cfa, green  # noqa: E402
import scenes  # noqa: E402

LIMIT_DB = 0.1
PEAK = float(scenes.PIX_MAX)
CFG = {"ratio": 0x180, "t1": 0x200, "t2": 0x2000, "de": 0x400}


def psnr(estimate, truth):
    error = np.mean((np.asarray(estimate, dtype=np.float64) - truth) ** 2)
    return float("inf") if error == 0 else 10.0 * np.log10(PEAK**2 / error)


def main():
    rng = np.random.default_rng(11)
    images = {
        "zone plate": scenes.zone_plate(64, 128),
        "fast zone plate": scenes.zone_plate(64, 128, rate=1.6),
        "vertical fence": scenes.fence(64, 128, vertical=True),
        "horizontal fence": scenes.fence(64, 128, vertical=False),
        "colour edges": scenes.color_edges(64, 128),
        "ramp": scenes.ramp(64, 128),
        "smooth noise": scenes.smooth_noise(64, 128, rng, amplitude=0.01),
    }
    failed = 0
    print(f"{'image':18s} {'phase':>5s} {'fixed dB':>9s} {'float dB':>9s} {'loss dB':>8s}")
    for name, rgb in images.items():
        truth = rgb[..., 1].astype(np.float64)
        for bayer in range(4):
            raw = cfa.mosaic(rgb, bayer)
            geom = {"width": raw.shape[1], "height": raw.shape[0], "bayer": bayer}
            fixed = psnr(green.run(raw, CFG, geom), truth)
            floating = psnr(green.run_float(raw, CFG, geom), truth)
            loss = 0.0 if fixed == floating else floating - fixed
            verdict = "" if loss <= LIMIT_DB else "  over the limit"
            print(f"{name:18s} {bayer:5d} {fixed:9.3f} {floating:9.3f} {loss:8.4f}{verdict}")
            failed += loss > LIMIT_DB
    print(f"{failed} of {4 * len(images)} frames lose more than {LIMIT_DB} dB")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
