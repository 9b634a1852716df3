#!/usr/bin/env python3
"""Fetch engine vectors: reference planes in memory and the streams they unpack to."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "gen"))

from klt_model import tnr  # noqa: E402
import vector_tests  # noqa: E402

NV12 = tnr.FMT_NV12
P010 = tnr.FMT_P010
BEAT = tnr.BEAT_BYTES

# name, format, W, H, Y base, UV base, Y stride, UV stride
CASES = [
    ("nv12_64", NV12, 64, 16, 0x00_1000_0FF0, 0x00_2000_0FC0, 0x90, 0x50),
    ("p010_64", P010, 64, 16, 0x12_3456_0FE0, 0x12_3457_0FF0, 0xB0, 0x100),
    ("nv12_128", NV12, 128, 16, 0xF0_0000_0F40, 0xF0_0001_0FB0, 0xA0, 0x1030),
    ("p010_128", P010, 128, 16, 0x40_0000_0F00, 0x40_0010_0E00, 0x1010, 0x120),
    ("nv12_3840", NV12, 3840, 16, 0x01_0000_0FD0, 0x01_0010_0F00, 0xF40, 0x1000),
    ("p010_3840", P010, 3840, 16, 0x02_0000_0010, 0x02_0100_0FF0, 0x1F00, 0x1E10),
    ("nv12_80", NV12, 80, 40, 0x7F_FFFF_0FB0, 0x7F_FFFE_0000, 0x60, 0x50),
    ("p010_1936", P010, 1936, 16, 0x03_0000_0C40, 0x03_0100_0A00, 0x1000, 0xF30),
]


def planes(rng, fmt, width, height, packed):
    """Row bytes of both planes: a frame packed by the model, or raw random bytes, which in P010 also
    set the six low bits of each word that the unpacking must ignore."""
    if packed:
        luma = rng.integers(0, 1024, (height, width))
        chroma = rng.integers(0, 1024, (height // 2, width // 2, 2))
        y_rows, uv_rows, _, _ = tnr.reference(luma, chroma, fmt)
        return y_rows, uv_rows
    size = tnr.row_bytes(width, fmt)
    y_rows = [rng.integers(0, 256, size, dtype=np.uint8).tobytes() for _ in range(height)]
    uv_rows = [rng.integers(0, 256, size, dtype=np.uint8).tobytes() for _ in range(height // 2)]
    return y_rows, uv_rows


def place(rng, rows, base, stride):
    """Memory beats of a plane, with random bytes in the padding after each row."""
    beats = {}
    for row, data in enumerate(rows):
        data = data + rng.integers(0, 256, stride - len(data), dtype=np.uint8).tobytes()
        for offset in range(0, stride, BEAT):
            beats[base + row * stride + offset] = data[offset:offset + BEAT]
    return beats


def stream(rows, fmt):
    """Reference beats of a plane as {sof, eol, lane 1, lane 0}."""
    words = []
    for row_index, row in enumerate(rows):
        samples = tnr.unpack(row, fmt).reshape(-1, 2)
        for pair_index, (lane0, lane1) in enumerate(samples):
            sof = row_index == 0 and pair_index == 0
            eol = pair_index == len(samples) - 1
            words.append(int(sof) << 21 | int(eol) << 20 | int(lane1) << 10 | int(lane0))
    return words


def write_words(path, words, digits):
    with open(path, "w") as handle:
        handle.write("".join(f"{word:0{digits}x}\n" for word in words))


def choose_tamper(rng, fmt, rows, base, stride):
    """A byte to change and its new value: in P010 a low bit of a low byte, which
    leaves the unpacked sample as it was and changes the CRC alone."""
    row = int(rng.integers(0, len(rows)))
    size = len(rows[row])
    if fmt == P010:
        offset = 2 * int(rng.integers(0, size // 2))
        flip = 1 << int(rng.integers(0, 6))
    else:
        offset = int(rng.integers(0, size))
        flip = 1 << int(rng.integers(0, 8))
    value = rows[row][offset] ^ flip
    changed = list(rows)
    changed[row] = rows[row][:offset] + bytes([value]) + rows[row][offset + 1:]
    return base + row * stride + offset, value, changed


def writer(index, seed):
    name, fmt, width, height, y_base, uv_base, y_stride, uv_stride = CASES[index]

    def write(directory):
        rng = np.random.default_rng([seed, index])
        size = tnr.row_bytes(width, fmt)
        y_rows, uv_rows = planes(rng, fmt, width, height, packed=index % 4 >= 2)
        y_beats = place(rng, y_rows, y_base, y_stride)
        uv_beats = place(rng, uv_rows, uv_base, uv_stride)
        overlap = set(y_beats) & set(uv_beats)
        if overlap:
            raise ValueError(f"planes overlap at {min(overlap):x}")
        crc_y = tnr.plane_crc(y_rows)
        crc_uv = tnr.plane_crc(uv_rows)

        # Check the unpacking against the model's own sample form
        luma, chroma = tnr.reference_samples(y_rows, uv_rows, fmt)
        y_words = stream(y_rows, fmt)
        uv_words = stream(uv_rows, fmt)
        assert [w & 0x3FF for w in y_words] == list(luma.reshape(-1)[0::2])
        assert [w & 0x3FF for w in uv_words] == list(chroma[..., 0].reshape(-1))

        # Change a byte of the luma plane in even cases, of the chroma plane in odd ones
        if index % 2 == 0:
            tamper_addr, tamper_value, changed = choose_tamper(rng, fmt, y_rows, y_base, y_stride)
            y_changed, uv_changed = changed, uv_rows
        else:
            tamper_addr, tamper_value, changed = choose_tamper(rng, fmt, uv_rows, uv_base, uv_stride)
            y_changed, uv_changed = y_rows, changed
        if tnr.plane_crc(y_changed) == crc_y and tnr.plane_crc(uv_changed) == crc_uv:
            raise ValueError("the changed byte leaves both CRCs as they were")

        y_bursts = tnr.bursts(y_base, y_stride, height, size)
        uv_bursts = tnr.bursts(uv_base, uv_stride, height // 2, size)
        memory = {**y_beats, **uv_beats}
        with open(os.path.join(directory, "mem.txt"), "w") as handle:
            for address in sorted(memory):
                handle.write(f"{address:010x} {memory[address][::-1].hex()}\n")
        write_words(os.path.join(directory, "y.hex"), y_words, 6)
        write_words(os.path.join(directory, "uv.hex"), uv_words, 6)
        write_words(os.path.join(directory, "y_changed.hex"), stream(y_changed, fmt), 6)
        write_words(os.path.join(directory, "uv_changed.hex"), stream(uv_changed, fmt), 6)
        cfg = [fmt, width, height, y_base, uv_base, y_stride, uv_stride, crc_y, crc_uv, tamper_addr,
               tamper_value, len(y_bursts), len(uv_bursts), len(memory)]
        write_words(os.path.join(directory, "cfg.hex"), cfg, 16)
        print(f"  {name}: {width}x{height}, {len(y_words)} luma and {len(uv_words)} chroma beats, "
              f"{len(y_bursts)} and {len(uv_bursts)} bursts in the model's split, CRC {crc_y:08x} {crc_uv:08x}, "
              f"byte {tamper_addr:010x} becomes {tamper_value:02x}")

    return write


def main():
    arguments = vector_tests.parser(__doc__, "vector folder, such as build/vectors/tnr_unit_fetch")
    arguments.add_argument("seed", nargs="?", type=int, default=41)
    options = arguments.parse_args()
    print(f"fetch vectors, seed {options.seed}, {len(CASES)} cases into {options.outdir}")
    tests = {f"case{index}": writer(index, options.seed) for index in range(len(CASES))}
    status = vector_tests.write_tests(tests, options.outdir, options.only)
    with open(os.path.join(options.outdir, "cases.hex"), "w") as handle:
        handle.write(f"{len(CASES):x}\n")
    return status


if __name__ == "__main__":
    sys.exit(main())
