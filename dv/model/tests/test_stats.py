#!/usr/bin/env python3
# Statistics block against a per-pixel loop

import numpy as np

import model_test
from klt_model import check, stats

SEED = 0x57A7
PIX_MAX = (1 << 14) - 1

checker = model_test.Checker("stats")
rng = np.random.default_rng(SEED)
print(f"seed 0x{SEED:04X}")


def scalar_block(rgb, zone_w, zone_h, clip):
    """The block written out pixel by pixel from the interface rules."""
    height, width, _ = rgb.shape
    records = [[0, 0, 0, 0] for _ in range(192)]
    bins = [0] * 256
    for y in range(height):
        for x in range(width):
            r, g, b = (int(value) for value in rgb[y, x])
            if zone_w and zone_h and x // zone_w < 16 and y // zone_h < 12:
                record = records[(y // zone_h) * 16 + x // zone_w]
                record[0] += r
                record[1] += g
                record[2] += b
                record[3] += int(r >= clip or g >= clip or b >= clip)
            bins[(54 * r + 183 * g + 19 * b) >> 14] += 1
    out = bytearray()
    for record in records:
        for value in record:
            out += (value % (1 << 32)).to_bytes(4, "little")
    for count in bins:
        out += (count % (1 << 32)).to_bytes(4, "little")
    return bytes(out)


def compare(rgb, zone_w, zone_h, clip, label):
    cfg = {"zone_w": zone_w, "zone_h": zone_h, "clip_level": clip}
    got = stats.block(rgb, cfg)
    checker.check(len(got) == stats.BLOCK_BYTES, f"{label}: block of 4,096 bytes")
    checker.check(got == scalar_block(rgb, zone_w, zone_h, clip), f"{label}: block equals the per-pixel loop")
    return got


# Random frames with odd, zero and oversized zones
print("zone sizes")
shapes = [(16, 64), (18, 38), (7, 11), (5, 3), (40, 96)]
zone_sizes = [(3, 5), (7, 1), (1, 1), (5, 3), (0, 4), (4, 0), (0, 0), (255, 255), (2, 2), (13, 9), (1, 255)]
for height, width in shapes:
    rgb = rng.integers(0, PIX_MAX + 1, (height, width, 3))
    for zone_w, zone_h in zone_sizes:
        clip = int(rng.integers(0, PIX_MAX + 1))
        compare(rgb, zone_w, zone_h, clip, f"{width}x{height} zone {zone_w}x{zone_h}")

# Zones of size 0 hold nothing, but every pixel still counts in a bin
rgb = rng.integers(0, PIX_MAX + 1, (16, 64, 3))
for zone_w, zone_h in ((0, 3), (3, 0), (0, 0)):
    data = stats.block(rgb, {"zone_w": zone_w, "zone_h": zone_h, "clip_level": 0})
    checker.check(not any(data[: stats.HISTOGRAM_OFFSET]), f"zone {zone_w}x{zone_h}: every record zero")
    bins = np.frombuffer(data[stats.HISTOGRAM_OFFSET :], dtype="<u4")
    checker.check(int(bins.sum()) == 16 * 64, f"zone {zone_w}x{zone_h}: every pixel in a bin")

# A frame smaller than the grid leaves the outer zones empty
print("frame smaller than the grid")
rgb = rng.integers(0, PIX_MAX + 1, (6, 10, 3))
data = compare(rgb, 1, 1, PIX_MAX, "10x6 zone 1x1")
records = np.frombuffer(data[: stats.HISTOGRAM_OFFSET], dtype="<u4").reshape(12, 16, 4)
checker.check(np.array_equal(records[:6, :10, 0], rgb[:, :, 0]), "zone 1x1 record holds its own pixel")
checker.check(not records[6:].any() and not records[:, 10:].any(), "zones outside the frame are zero")

# Clip levels 0, 1, an inner value and the maximum, with channels around the level
print("clip levels")
for clip in (0, 1, 2, 0x1000, PIX_MAX - 1, PIX_MAX):
    levels = np.clip(np.array([clip - 1, clip, clip + 1]), 0, PIX_MAX)
    rgb = rng.choice(levels, (16, 64, 3))
    data = compare(rgb, 4, 2, clip, f"clip {clip}")
    counts = np.frombuffer(data[: stats.HISTOGRAM_OFFSET], dtype="<u4").reshape(192, 4)[:, 3]
    inside = rgb[:24, :64]
    expected = int(np.any(inside >= clip, axis=2).sum())
    checker.check(int(counts.sum()) == expected, f"clip {clip}: {expected} clipped pixels")
    if clip == 0:
        checker.check(int(counts.sum()) == 16 * 64, "clip 0 clips every pixel")

# Luma bins at the corners of the range
print("bins")
corners = np.array([[[0, 0, 0], [PIX_MAX, PIX_MAX, PIX_MAX], [PIX_MAX, 0, 0], [0, PIX_MAX, 0], [0, 0, PIX_MAX]]])
bins = stats.luma_bin(corners)[0].tolist()
checker.check(bins == [0, 255, 53, 182, 18], f"corner bins {bins}")
alternate = np.zeros((2, 8, 3), dtype=np.int64)
alternate[:, 0::2] = [1000, 1000, 1000]
alternate[:, 1::2] = [9000, 9000, 9000]
compare(alternate, 1, 1, PIX_MAX, "two alternating bins")

# Readout words and the CRC
print("readout words and CRC")
rgb = rng.integers(0, PIX_MAX + 1, (16, 64, 3))
data = stats.block(rgb, {"zone_w": 3, "zone_h": 5, "clip_level": 9000})
words = stats.words(data)
checker.check(len(words) == 256, "256 readout words")
records = np.frombuffer(data[: stats.HISTOGRAM_OFFSET], dtype="<u4").reshape(192, 4)
bins = np.frombuffer(data[stats.HISTOGRAM_OFFSET :], dtype="<u4")
word_ok = all(
    words[zone] == sum(int(records[zone, lane]) << (32 * lane) for lane in range(4)) for zone in range(192)
)
checker.check(word_ok, "record word: R, G, B, clipped from bit 0")
bin_ok = all(words[192 + k] == sum(int(bins[4 * k + lane]) << (32 * lane) for lane in range(4)) for k in range(64))
checker.check(bin_ok, "bin word 192 + k holds bin 4k in bits [31:0]")
checker.check(stats.crc32(data) == check.crc32_bitwise(data), "block CRC equals the bitwise CRC")

checker.finish()
