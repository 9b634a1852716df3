#!/usr/bin/env python3
# CRC-32 checks

import zlib

import numpy as np

import model_test
from klt_model import check, dma

SEED = 0xC2C3

checker = model_test.Checker("crc")
rng = np.random.default_rng(SEED)
print(f"seed 0x{SEED:04X}")

# Check value of the zlib CRC and the bitwise form
checker.check(check.crc32_bitwise(b"123456789") == 0xCBF43926, "bitwise CRC of '123456789'")
checker.check(zlib.crc32(b"123456789") == 0xCBF43926, "zlib CRC of '123456789'")

# Compare random buffers, including chained rows
print("comparing 200 random buffers")
for index in range(200):
    length = int(rng.integers(0, 300))
    data = rng.integers(0, 256, length, dtype=np.uint8).tobytes()
    checker.check(check.crc32_bitwise(data) == zlib.crc32(data), f"buffer {index} of {length} bytes")
rows = [rng.integers(0, 256, 64, dtype=np.uint8).tobytes() for _ in range(8)]
checker.check(dma.crc32(rows) == zlib.crc32(b"".join(rows)), "plane CRC over rows")
checker.check(check.crc32_bitwise(b"".join(rows)) == dma.crc32(rows), "bitwise plane CRC over rows")

# Check a record against planes read back from a memory image, both formats
for fmt in (dma.FMT_NV12, dma.FMT_P010):
    print(f"record check, format {fmt}")
    luma = rng.integers(0, 1024, (16, 64))
    chroma = rng.integers(0, 1024, (8, 32, 2))
    stride = 256
    cfg = {
        "format": fmt,
        "y_base": 0x10_0000,
        "uv_base": 0x20_0000,
        "y_stride": stride,
        "uv_stride": stride,
        "stats_base": 0,
        "meta_base": 0x30_0000,
        "stats_enable": 0,
    }
    out = dma.run(luma, chroma, cfg, frame_count=17, geom={"width": 64, "height": 16})
    memory = dma.apply({}, out["writes"])
    checker.check(out["record_address"] == 0x30_0000 + 32, "record slot of frame 17")
    checker.check(check.check_record(memory, cfg, out["record_address"]) == [], "clean memory matches record")
    fields = dma.parse_record(out["record"])
    checker.check(fields["width"] == 64 and fields["height"] == 16, "record geometry")
    checker.check(fields["frame_count"] == 17 and fields["status"] == 0, "record count and status")

    # A flipped byte in the last UV row must be caught
    row_bytes = 64 * (2 if fmt else 1)
    corrupt = dict(memory)
    address = cfg["uv_base"] + 7 * stride + row_bytes - 1
    corrupt[address] ^= 0x01
    problems = check.check_record(corrupt, cfg, out["record_address"])
    checker.check(len(problems) == 1 and "UV" in problems[0], "corrupted UV byte detected")

    # Padding bytes between row end and stride are outside the CRC
    padded = dict(memory)
    padded[cfg["y_base"] + row_bytes] = 0xAA
    checker.check(check.check_record(padded, cfg, out["record_address"]) == [], "padding ignored")

    # A missing byte and an aborted record are reported, never passed
    missing = dict(memory)
    del missing[cfg["y_base"] + 5 * stride]
    checker.check(len(check.check_record(missing, cfg, out["record_address"])) == 1, "missing byte reported")
    aborted = dma.apply(dict(memory), [(out["record_address"] + 4, bytes([dma.ST_ABORTED, 0, 0, 0]))])
    checker.check(len(check.check_record(aborted, cfg, out["record_address"])) == 1, "aborted record reported")

checker.finish()
