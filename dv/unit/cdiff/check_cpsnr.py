#!/usr/bin/env python3
# Colour-difference precision against the floating-point model

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "gen"))

from klt_model import cdiff, cfa, green  # noqa: E402
import klt_images  # noqa: E402

LIMIT_DB = 0.1
PEAK = float((1 << 14) - 1)
CFG = {"ratio": 0x180, "t1": 0x400, "t2": 0x2000, "de": 0x400}
GREEN_CFG = {"ratio": 0x180, "t1": 0x200, "t2": 0x2000, "de": 0x400}


def cpsnr(estimate, truth):
    error = np.mean((np.asarray(estimate, dtype=np.float64) - truth) ** 2)
    return float("inf") if error == 0 else 10.0 * np.log10(PEAK**2 / error)


def main():
    width, height = klt_images.FULL_SIZE
    print(f"synthetic set {width}x{height}, one green plane into both models")
    print(f"{'image':12s} {'phase':>5s} {'fixed dB':>9s} {'float dB':>9s} {'loss dB':>8s}")
    failed = 0
    frames = 0
    for name, truth in klt_images.image_set(width, height).items():
        for bayer in range(4):
            raw = cfa.mosaic(truth, bayer)
            geom = {"width": width, "height": height, "bayer": bayer}
            grn = green.run(raw, GREEN_CFG, geom)
            fixed = cpsnr(cdiff.run(raw, grn, CFG, geom), truth)
            floating = cpsnr(cdiff.run_float(raw, grn, CFG, geom), truth)
            loss = floating - fixed
            verdict = "  over the limit" if loss > LIMIT_DB else ""
            print(f"{name:12s} {bayer:5d} {fixed:9.3f} {floating:9.3f} {loss:8.4f}{verdict}")
            failed += loss > LIMIT_DB
            frames += 1
    print(f"{failed} of {frames} frames lose more than {LIMIT_DB} dB")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
