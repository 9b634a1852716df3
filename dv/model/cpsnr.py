#!/usr/bin/env python3
# Demosaic CPSNR table

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

import klt_images  # noqa: E402
from klt_model import cfa, demosaic, regs  # noqa: E402

TARGET_DB = 0.1


def main():
    parser = argparse.ArgumentParser(description="CPSNR table of BI, ECI and the project demosaic")
    parser.add_argument("--reduced", action="store_true", help="use the reduced image size")
    parser.add_argument("--width", type=int)
    parser.add_argument("--height", type=int)
    args = parser.parse_args()

    width, height = klt_images.REDUCED_SIZE if args.reduced else klt_images.FULL_SIZE
    width = args.width or width
    height = args.height or height
    cfg = regs.decode(regs.image())
    names = [name for name, _ in demosaic.METHODS]
    print(f"image set {width}x{height}, noise seed 0x{klt_images.NOISE_SEED:04X}")
    print(f"CPSNR in dB, 14-bit peak, {demosaic.BORDER}-pixel border excluded, four Bayer phases pooled")
    print(f"demosaic thresholds: green {cfg['green']}, cdiff {cfg['cdiff']}")
    print()

    header = f"{'image':<14}" + "".join(f"{name:>9}" for name in names)
    print(header)
    print("-" * len(header))
    table = {}
    for image_name, truth in klt_images.image_set(width, height).items():
        row = []
        for _, method in demosaic.METHODS:
            total, pixels = 0.0, 0
            for phase in cfa.PHASE_NAMES:
                geom = {"width": width, "height": height, "bayer": phase}
                estimate = method(cfa.mosaic(truth, phase), cfg, geom)
                squared, count = demosaic.squared_error(estimate, truth)
                total += squared
                pixels += count
            row.append(demosaic.cpsnr(total, pixels))
        table[image_name] = row
        print(f"{image_name:<14}" + "".join(f"{value:9.2f}" for value in row), flush=True)

    average = np.mean(np.array(list(table.values())), axis=0)
    print("-" * len(header))
    print(f"{'average':<14}" + "".join(f"{value:9.2f}" for value in average))
    print()

    float_index = names.index("float")
    fixed_index = names.index("fixed")
    gap = average[fixed_index] - average[float_index]
    worst_name, worst = max(
        ((name, row[fixed_index] - row[float_index]) for name, row in table.items()), key=lambda item: abs(item[1])
    )
    print(f"fixed minus float: {gap:+.3f} dB on average, largest per image {worst:+.3f} dB ({worst_name})")
    if not np.isfinite(gap) or abs(gap) > TARGET_DB:
        print(f"FAIL: fixed-point demosaic is not within {TARGET_DB} dB of the floating-point model")
        return 1
    print(f"PASS: fixed-point demosaic within {TARGET_DB} dB of the floating-point model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
