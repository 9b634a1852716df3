#!/usr/bin/env python3
# Tone gain precision, fixed point against floating point

import argparse
import glob
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

import klt_hdr_scenes  # noqa: E402
import klt_tone_scenes  # noqa: E402
from klt_model import frontend, hdr, regs, shading, tone, tone_float  # noqa: E402

CASES = os.path.join(HERE, "..", "tests", "cases")
GAIN_UNIT = 4096

# Targets in 1/256 stop
MEAN_TARGET = 1.0
WORST_TARGET = 8.0

# Merge settings of the HDR scenes
BLEND = (2800, 3600)
SATURATION = 4000

WINDOW_SIZE = (640, 360)
STATIC_SIZE = (256, 128)
STATIC_FRAMES = 120


def tone_cfg(width, height, zones, alpha=16):
    """A compressive target curve, T = 0.55 L + 4.5 stops, and a range kernel of about 1.5 stops."""
    curve = [min(round((0.55 * 0.625 * j + 4.5) * 16384), (1 << 19) - 1) for j in range(33)]
    ranges = [max(round(255 * math.exp(-((n / 4) ** 2) / (2 * 1.5 ** 2))), 8) for n in range(17)]
    writes = regs.tone_writes(width, height, strength=256, alpha=alpha, zones=zones, curve=curve, ranges=ranges)
    return regs.decode(regs.image(writes))["tone"]


def hdr_frame(path):
    """The tone unit's input for an HDR case: merged, black-corrected and shaded at unit gain."""
    with np.load(path) as data:
        exposures = [data[f"exposure{index}"].astype(np.int64) for index in range(len(data.files))]
    count = len(exposures)
    height, width = exposures[0].shape
    writes = regs.hdr_writes(count, black=[list(levels) for levels in klt_hdr_scenes.BLACK],
                             ratio=klt_hdr_scenes.ratio_registers(count), low=(BLEND[0],) * 2, high=(BLEND[1],) * 2,
                             saturation=(SATURATION,) * 2)
    writes[0x100] = height << 16 | width
    cfg = regs.decode(regs.image(writes))
    linear = frontend.run(hdr.merge(exposures, cfg["hdr"]), cfg["frontend"], cfg["geom"])
    return shading.run(linear, cfg["shading"], cfg["geom"], regs.shading_reset())


def compare(frame, cfg, frames=2):
    """lg of the last of frames passes over one frame, fixed against floating point, in 1/256 stop."""
    lq = tone.quad_log(tone.luma(frame, 0, cfg))
    lq_float = tone_float.quad_log(tone_float.luma(frame, 0, cfg))
    grid = grid_float = None
    for _ in range(frames - 1):
        grid = tone.build(lq, cfg, grid)
        grid_float = tone_float.build(lq_float, cfg, grid_float)
    fixed = tone.log_gains(lq, cfg, grid) / GAIN_UNIT
    exact = tone_float.log_gains(lq_float, cfg, grid_float)
    error = np.abs(fixed - exact) * 256
    return error.mean(), error.max(), np.abs(exact).max()


def scenes(paths):
    """(name, 20-bit frame, tone settings, passes) of every scene."""
    out = []
    for path in paths:
        frame = hdr_frame(path)
        height, width = frame.shape
        out.append((os.path.basename(path)[:-4], frame, tone_cfg(width, height, (4, 2)), 2))
    window_w, window_h = WINDOW_SIZE
    out.append((f"window {window_w}x{window_h}", klt_tone_scenes.linear("window", window_w, window_h),
                tone_cfg(window_w, window_h, (16, 9)), 2))
    static_w, static_h = STATIC_SIZE
    out.append((f"static {static_w}x{static_h}, {STATIC_FRAMES} frames at alpha 1",
                klt_tone_scenes.linear("static", static_w, static_h),
                tone_cfg(static_w, static_h, (8, 4), alpha=1), STATIC_FRAMES + 1))
    return out


def main():
    argparse.ArgumentParser(description="tone gain precision against the floating-point model").parse_args()
    paths = sorted(glob.glob(os.path.join(CASES, "hdr_*.npz")))
    if not paths:
        print(f"FAIL: no HDR scenes in {CASES}")
        return 1

    print(f"targets: mean <= {MEAN_TARGET:g}/256 stop, worst <= {WORST_TARGET:g}/256 stop")
    print(f"{'scene':44} {'mean':>8} {'worst':>8} {'max |lg|':>9}   (1/256 stop, max |lg| in stops)")
    missed = []
    for name, frame, cfg, passes in scenes(paths):
        mean, worst, largest = compare(frame, cfg, passes)
        verdict = "ok" if mean <= MEAN_TARGET and worst <= WORST_TARGET else "MISSED"
        print(f"{name:44} {mean:8.3f} {worst:8.3f} {largest:9.2f}   {verdict}", flush=True)
        if verdict != "ok":
            missed.append(name)
    if missed:
        print(f"FAIL: {len(missed)} scenes miss a target: {', '.join(missed)}")
        return 1
    print("PASS: every scene within both targets")
    return 0


if __name__ == "__main__":
    sys.exit(main())
