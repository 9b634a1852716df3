#!/usr/bin/env python3
"""Noise filter unit vectors from the reference model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from klt_model import tnr  # noqa: E402

NV12, P010 = tnr.FMT_NV12, tnr.FMT_P010

# Frame actions the testbench reads from the frame files
RUN = 0
FLUSH = 1
SINGLE = 2
DOUBLE = 3
BUS_FAULT = 4

# Bus faults of the memory model
BUS_KINDS = {"slverr": 1, "decerr": 2, "withhold": 3, "early_last": 4}

# Codeword bits of the injection targets
CODEWORD = {30: 48, 31: 62, 32: 72, 33: 72}

# Reference planes sit in one 1 MB window, two buffers a plane
WINDOW = 0xA5A5A << 20
Y_OFFSETS = (0x00F40, 0x40F40)
UV_OFFSETS = (0x80F40, 0xC0F40)
RESP_LIMIT = 1000


def ramp(start, step):
    return [min(256, max(0, start + step * i)) for i in range(tnr.ENTRIES)]


TABLES = {
    "soft": ramp(32, 16),
    "steep": ramp(0, 64),
    "gentle": ramp(64, 8),
    "zero": [0] * 17,
    "full": [256] * 17,
    "falling": ramp(256, -16),
    "above": [300, 511, 257, 256, 400, 0, 128, 300, 511, 0, 256, 257, 64, 320, 480, 200, 511],
    "mixed": [0, 256, 0, 256, 128, 300, 16, 240, 1, 255, 100, 511, 0, 50, 256, 7, 300],
}


def scene(kind, frame, height, width, rng):
    """10-bit luma (H, W) and chroma (H/2, W/2, 2) of one frame."""
    rows, cols = np.indices((height, width))
    crow, ccol = np.indices((height // 2, width // 2))
    if kind == "static":
        luma = 420 + 250 * np.sin(cols / 7.0) * np.cos(rows / 5.0) + rng.normal(0, 14, (height, width))
        cb = 512 + 90 * np.sin(ccol / 5.0) + rng.normal(0, 8, crow.shape)
        cr = 480 - 70 * np.cos(crow / 3.0 + ccol / 9.0) + rng.normal(0, 8, crow.shape)
    elif kind == "edge":
        edge = width // 3 + 5 * frame
        luma = np.where(cols < edge, 180, 820) + rng.normal(0, 6, (height, width))
        left = 2 * ccol < edge
        cb = np.where(left, 380, 660) + rng.normal(0, 4, crow.shape)
        cr = np.where(left, 610, 350) + rng.normal(0, 4, crow.shape)
    elif kind == "fence":
        # Pickets of pitch 8 moving a pixel a frame, reaching both rails
        bright = ((cols + frame) // 4) % 2 == 0
        luma = np.where(bright, 980, 40) + rng.normal(0, 3, (height, width))
        cbright = ((2 * ccol + frame) // 4) % 2 == 0
        cb = np.where(cbright, 1000, 20) + rng.normal(0, 2, crow.shape)
        cr = np.where(cbright, 20, 1000) + rng.normal(0, 2, crow.shape)
    elif kind == "noise":
        luma = rng.integers(0, 1024, (height, width))
        cb = rng.integers(0, 1024, crow.shape)
        cr = rng.integers(0, 1024, crow.shape)
    else:
        raise ValueError(kind)
    luma = np.clip(np.rint(luma), 0, 1023).astype(np.int64)
    chroma = np.clip(np.rint(np.stack([cb, cr], axis=-1)), 0, 1023).astype(np.int64)
    return luma, chroma


# Frame steps: (action, option). Frame -1 of the scene is the first reference.
def run(count=1):
    return [("run", None)] * count


# name, W, H, format, shift, luma table, chroma table, chroma enable, enable, scene, frames
CASES = [
    ("static noisy NV12", 64, 16, NV12, 2, "soft", "gentle", 1, 1, "static",
     run(3) + [("pass", None)] + run(1)),
    ("static noisy P010", 64, 16, P010, 3, "soft", "soft", 1, 1, "static", run(3)),
    ("moving edge", 128, 16, NV12, 1, "steep", "soft", 1, 1, "edge", run(3)),
    ("moving fence", 128, 16, P010, 0, "gentle", "steep", 1, 1, "fence", run(2)),
    ("table ends", 64, 16, P010, 4, "zero", "full", 1, 1, "static", run(2)),
    ("entries above 256", 64, 16, NV12, 5, "above", "mixed", 1, 1, "noise", run(2)),
    ("chroma enable clear", 64, 16, NV12, 6, "falling", "zero", 0, 1, "edge", run(2)),
    ("full width", 3840, 4, P010, 7, "soft", "mixed", 1, 1, "noise", run(2)),
    ("enable clear", 64, 16, NV12, 2, "soft", "soft", 1, 0, "edge", [("pass", None)] * 2),
    ("rows held back", 128, 16, NV12, 2, "soft", "gentle", 1, 1, "static", [("held", None)] * 2),
    ("flush", 64, 16, P010, 3, "steep", "soft", 1, 1, "edge",
     [("flush", 50)] + run(1) + [("flush_pass", 50)] + run(1) + [("flush", 10), ("flush", 30), ("flush", 75),
                                                                 ("flush", 95)] + run(1)),
    ("reference CRC", 64, 16, NV12, 1, "soft", "soft", 1, 1, "static",
     [("crc_y", None), ("crc_uv", None)] + run(1)),
    ("bus faults", 64, 16, NV12, 3, "soft", "gentle", 1, 1, "edge",
     [("slverr", 5), ("run", None), ("decerr", 0), ("run", None), ("withhold", 9), ("run", None),
      ("early_last", 3), ("run", None)]),
    ("flips", 64, 16, P010, 2, "soft", "soft", 1, 1, "static",
     [("single", flip) for flip in ((30, 0, 48), (31, 0, 62), (32, 0, 36), (32, 36, 72), (33, 0, 36),
                                    (33, 36, 72))]
     + sum([[("double", flip), ("run", None)] for flip in ((30, 0, 48), (31, 0, 62), (32, 36, 72), (33, 0, 36),
                                                          (33, 36, 72))], [])),
]


def hex_words(path, words):
    with open(path, "w") as handle:
        for word in words:
            handle.write(f"{int(word):x}\n")


def write_pairs(path, pairs):
    with open(path, "w") as handle:
        for low, high in pairs:
            handle.write(f"{(int(high) << 10) | int(low):05x}\n")


def write_memory(path, planes):
    """Reference rows as lines of address and 16-byte beat, byte 0 in [7:0]."""
    with open(path, "w") as handle:
        for base, stride, rows in planes:
            for index, row in enumerate(rows):
                address = base + index * stride
                for offset in range(0, len(row), tnr.BEAT_BYTES):
                    word = int.from_bytes(row[offset:offset + tnr.BEAT_BYTES], "little")
                    handle.write(f"{address + offset:010x} {word:032x}\n")


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else "build/vectors/tnr_unit"
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 41
    os.makedirs(out_dir, exist_ok=True)
    rng = np.random.default_rng(seed)
    print(f"tnr vectors, seed {seed}, {len(CASES)} cases into {out_dir}")
    for index, (name, width, height, fmt, shift, luma_name, chroma_name, chroma_enable, enable, kind,
                steps) in enumerate(CASES):
        cfg = {"enable": enable, "chroma_enable": chroma_enable, "shift": shift,
               "luma_table": TABLES[luma_name], "chroma_table": TABLES[chroma_name]}
        size = tnr.row_bytes(width, fmt)
        y_stride = size + 48
        uv_stride = size + 32
        base = os.path.join(out_dir, f"case{index}")
        hex_words(base + ".cfg", [width, height, fmt, y_stride, uv_stride, RESP_LIMIT, enable, chroma_enable, shift]
                  + cfg["luma_table"] + cfg["chroma_table"] + [len(steps)])

        # Frame -1 stands for the last frame written before the case
        done = scene(kind, -1, height, width, rng)
        done_buffer = 1
        summary = []
        for frame, (action, option) in enumerate(steps):
            luma, chroma = scene(kind, frame, height, width, rng)
            use_ref = action not in ("pass", "flush_pass")
            y_base = WINDOW + Y_OFFSETS[done_buffer]
            uv_base = WINDOW + UV_OFFSETS[done_buffer]
            y_rows, uv_rows, crc_y, crc_uv = tnr.reference(done[0], done[1], fmt)
            ref_fail = 0
            if action == "crc_y":
                crc_y ^= 0x0000_0100
                ref_fail = 1
            if action == "crc_uv":
                crc_uv ^= 0x8000_0000
                ref_fail = 1
            if use_ref:
                out = tnr.run(luma, chroma, cfg, fmt, (y_rows, uv_rows))
                write_memory(f"{base}_f{frame}.mem", [(y_base, y_stride, y_rows), (uv_base, uv_stride, uv_rows)])
                info = tnr.detail(luma, chroma, cfg, fmt, (y_rows, uv_rows))
                note = (f"motion up to {info['motion'].max()}, luma k {info['k_luma'].min()} to "
                        f"{info['k_luma'].max()}, chroma k {info['k_chroma'].min()} to {info['k_chroma'].max()}, "
                        f"{int((out[0] != luma).sum())} lumas changed")
            else:
                out = tnr.run(luma, chroma, cfg, fmt)
                note = "passed through"

            code = {"flush": FLUSH, "flush_pass": FLUSH, "single": SINGLE, "double": DOUBLE}.get(action, RUN)
            if action in BUS_KINDS:
                code = BUS_FAULT
            # Flips are drawn from a range of bits, so both halves of a FIFO entry are reached
            target, lowest, highest = option if code in (SINGLE, DOUBLE) else (0, 0, 1)
            flip = 0
            if code == SINGLE:
                flip = int(rng.integers(lowest, min(highest, CODEWORD[target])))
            elif code == DOUBLE:
                flip = int(rng.integers(lowest, min(highest, CODEWORD[target] - 1)))
            hex_words(f"{base}_f{frame}.txt", [code, int(use_ref), y_base, uv_base, crc_y, crc_uv, ref_fail, target,
                                               flip, int(action == "held"), BUS_KINDS.get(action, 0),
                                               option if code == BUS_FAULT else 0,
                                               option if code == FLUSH else 0])
            write_pairs(f"{base}_f{frame}.yin", luma.reshape(-1, 2))
            write_pairs(f"{base}_f{frame}.uvin", chroma.reshape(-1, 2))
            write_pairs(f"{base}_f{frame}.yout", out[0].reshape(-1, 2))
            write_pairs(f"{base}_f{frame}.uvout", out[1].reshape(-1, 2))

            # A frame that ends in a flush or a bus fault never becomes a reference
            if code in (RUN, SINGLE):
                done = out
                done_buffer ^= 1
            label = action if option is None else f"{action} {option}"
            if code in (SINGLE, DOUBLE):
                label = f"{action} target {target} bit {flip}"
            summary.append(f"  frame {frame} {label}: {note}")
        print(f"case {index} {name}: {width}x{height} {'P010' if fmt else 'NV12'}, shift {shift}, "
              f"{luma_name}/{chroma_name} tables, {len(steps)} frames")
        print("\n".join(summary))
    hex_words(os.path.join(out_dir, "cases.hex"), [len(CASES)])


if __name__ == "__main__":
    main()
