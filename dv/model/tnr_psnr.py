#!/usr/bin/env python3
# Noise filter PSNR table

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

import klt_tnr_scenes as scenes  # noqa: E402
from klt_model import curves, dma, ingress, regs, tnr, top  # noqa: E402

FORMATS = ((dma.FMT_NV12, "NV12", 255), (dma.FMT_P010, "P010", 1023))
Y_BASE, UV_BASE, Y_BASE2, UV_BASE2, META_BASE = 0x10_0000, 0x20_0000, 0x50_0000, 0x60_0000, 0x30_0000


def writes(width, height, fmt, enable):
    out = curves.registers()
    stride = tnr.row_bytes(width, fmt)
    out.update({0x100: height << 16 | width, 0x600: Y_BASE, 0x608: UV_BASE, 0x610: stride, 0x614: stride,
                0x620: META_BASE, regs.DMA_CTRL: fmt})
    regs.alternate_writes(out, Y_BASE2, UV_BASE2)
    out.update(scenes.filter_writes(enable))
    return out


def stored(results, fmt):
    """Stored luma and chroma samples of each frame, in the format's own codes."""
    planes = []
    for result in results:
        rows = [np.frombuffer(row, dtype="<u2") >> 6 if fmt == dma.FMT_P010 else np.frombuffer(row, dtype=np.uint8)
                for row in result["y_rows"] + result["uv_rows"]]
        height = len(result["y_rows"])
        planes.append((np.array(rows[:height], dtype=np.float64), np.array(rows[height:], dtype=np.float64)))
    return planes


def psnr(planes, clean, plane, peak):
    error = np.mean([np.mean((seen[plane] - wanted[plane]) ** 2) for seen, wanted in zip(planes, clean)])
    return float("inf") if error == 0 else 10 * np.log10(peak * peak / error)


def model(name, width, height, frames, fmt, enable, noisy=True):
    images = scenes.sequence(name, width, height, frames, noisy=noisy)
    beats = [beat for image in images for beat in ingress.beats_from_image(image)]
    results = top.run([{"beats": beats, "regs": writes(width, height, fmt, enable)}])
    used = [result["ref_used"] for result in results]
    if enable and used != [0] + [1] * (frames - 1):
        raise RuntimeError(f"{name}: frames used a reference as {used}, expected all but the first")
    return stored(results, fmt)


def main():
    parser = argparse.ArgumentParser(description="PSNR of the noise filter on the project's scenes")
    parser.add_argument("--width", type=int, default=128)
    parser.add_argument("--height", type=int, default=32)
    parser.add_argument("--frames", type=int, default=8)
    args = parser.parse_args()
    if args.frames < 2:
        parser.error("at least two frames are needed, because the first has no reference")

    print(f"scenes {args.width}x{args.height}, {args.frames} frames, noise {scenes.NOISE:.3f} of full scale, "
          f"seed 0x{scenes.SCENE_SEED:04X}")
    print(f"filter: shift {scenes.SHIFT}, luma weights {list(scenes.LUMA_WEIGHTS[:7])}..., chroma weights "
          f"{list(scenes.CHROMA_WEIGHTS[:7])}...")
    print(f"PSNR in dB of the stored planes against the clean scene with the filter off, frames 2 to {args.frames}, "
          "peak 255 in NV12 and 1023 in P010")
    print("mean Y: the stored luma's mean level in 10-bit steps (an NV12 byte b counts as 4b)")
    print()
    header = (f"{'scene':<8}{'format':<8}{'Y off':>8}{'Y on':>8}{'gain':>7}{'UV off':>8}{'UV on':>8}{'gain':>7}"
              f"{'mean Y clean':>14}{'off':>8}{'on':>8}")
    print(header)
    print("-" * len(header))

    for name in scenes.SCENES:
        for fmt, label, peak in FORMATS:
            scale = 4 if fmt == dma.FMT_NV12 else 1
            clean = model(name, args.width, args.height, args.frames, fmt, False, noisy=False)[1:]
            off = model(name, args.width, args.height, args.frames, fmt, False)[1:]
            on = model(name, args.width, args.height, args.frames, fmt, True)[1:]
            figures = [psnr(planes, clean, plane, peak) for plane in (0, 1) for planes in (off, on)]
            means = [scale * np.mean([frame[0] for frame in planes]) for planes in (clean, off, on)]
            print(f"{name:<8}{label:<8}{figures[0]:8.2f}{figures[1]:8.2f}{figures[1] - figures[0]:+7.2f}"
                  f"{figures[2]:8.2f}{figures[3]:8.2f}{figures[3] - figures[2]:+7.2f}"
                  f"{means[0]:14.2f}{means[1]:8.2f}{means[2]:8.2f}", flush=True)
    print()
    print("These are figures, not targets.")
    return 0


if __name__ == "__main__":
    sys.exit(main())
