#!/usr/bin/env python3
# Noise filter model against worked values

import zlib

import numpy as np

import model_test
from klt_model import tnr

checker = model_test.Checker("tnr")
rng = np.random.default_rng(0x7E57)
NV12, P010 = tnr.FMT_NV12, tnr.FMT_P010


def config(luma_table, chroma_table=None, shift=0, chroma_enable=1):
    chroma_table = luma_table if chroma_table is None else chroma_table
    return {"enable": 1, "chroma_enable": chroma_enable, "shift": shift,
            "luma_table": list(luma_table), "chroma_table": list(chroma_table)}


def store(samples, fmt):
    """Samples as the next frame reads them back."""
    samples = np.asarray(samples)
    return tnr.unpack(tnr.pack(samples.reshape(-1), fmt), fmt).reshape(samples.shape)


# Packing and unpacking of both formats
print("packing")
every = np.arange(1024)
checker.check(np.array_equal(store(every, P010), every), "P010 keeps every 10-bit sample")
checker.check(tnr.pack([1, 0x3FF], P010) == bytes([0x40, 0x00, 0xC0, 0xFF]), "P010 words little endian in [15:6]")
checker.check(np.array_equal(tnr.unpack(bytes([0x7F, 0xA5, 0xFF, 0xFF]), P010), [0x295, 0x3FF]),
              "P010 unpack ignores bits [5:0]")
checker.check(tnr.pack([0, 1, 2, 5, 6, 1021, 1022, 1023], NV12) == bytes([0, 0, 1, 1, 2, 255, 255, 255]),
              "NV12 min(255, (v + 2) >> 2)")
checker.check(np.array_equal(tnr.unpack(bytes([0, 1, 128, 255]), NV12), [0, 4, 512, 1020]), "NV12 unpack 4b")
checker.check(np.array_equal(store(4 * np.arange(256), NV12), 4 * np.arange(256)), "NV12 keeps every 4b")
checker.check(tnr.row_bytes(64, NV12) == 64 and tnr.row_bytes(64, P010) == 128, "row sizes")

# Plane bytes and CRCs
print("reference planes")
luma = rng.integers(0, 1024, (4, 64))
chroma = rng.integers(0, 1024, (2, 32, 2))
for fmt in (NV12, P010):
    y_rows, uv_rows, crc_y, crc_uv = tnr.reference(luma, chroma, fmt)
    checker.check(len(y_rows) == 4 and len(uv_rows) == 2, f"format {fmt}: row counts")
    checker.check(all(len(row) == tnr.row_bytes(64, fmt) for row in y_rows + uv_rows), f"format {fmt}: row sizes")
    checker.check(crc_y == zlib.crc32(b"".join(y_rows)) and crc_uv == zlib.crc32(b"".join(uv_rows)),
                  f"format {fmt}: CRCs over the joined rows")
    checker.check(uv_rows[1][:len(tnr.pack([1], fmt))] == tnr.pack([chroma[1, 0, 0]], fmt),
                  f"format {fmt}: chroma row starts with Cb")
    ref_luma, ref_chroma = tnr.reference_samples(y_rows, uv_rows, fmt)
    checker.check(np.array_equal(ref_luma, store(luma, fmt)) and np.array_equal(ref_chroma, store(chroma, fmt)),
                  f"format {fmt}: reference samples read back")

# Bursts split at 16 beats, 4 KB and the row end
split = tnr.bursts(0x1F00, 0x500, 2, 0x300)
checker.check(split == [(0, 0x1F00, 16), (0, 0x2000, 16), (0, 0x2100, 16), (1, 0x2400, 16), (1, 0x2500, 16),
                        (1, 0x2600, 16)], f"bursts of two rows across 4 KB, got {split}")
split = tnr.bursts(0x0F80, 0x100, 1, 0xC0)
checker.check(split == [(0, 0x0F80, 8), (0, 0x1000, 4)], f"burst cut at 4 KB, got {split}")

# Mirroring about the edge pixel
print("motion")
d = np.zeros((4, 6), dtype=np.int64)
d[1, 1] = 1
m = tnr.motion(d)
checker.check(m[0, 0] == 4 and m[0, 1] == 2 and m[1, 0] == 2 and m[1, 1] == 1 and m[2, 2] == 1 and m[3, 3] == 0,
              "row -1 reads row 1 and column -1 reads column 1")
d = np.zeros((4, 6), dtype=np.int64)
d[2, 4] = 1
m = tnr.motion(d)
checker.check(m[3, 5] == 4 and m[3, 4] == 2 and m[2, 5] == 2 and m[1, 3] == 1 and m[0, 2] == 0,
              "row H reads row H - 2 and column W reads column W - 2")
d = np.zeros((4, 6), dtype=np.int64)
d[0, 0] = 7
m = tnr.motion(d)
checker.check(m[0, 0] == 7 and m[1, 1] == 7 and m[2, 2] == 0 and m.sum() == 28, "corner pixel is not reflected")
checker.check(tnr.motion(np.full((4, 6), 1023))[0, 0] == 9207, "largest motion 9,207")

# Chroma motion, the largest of a 2x2 block
m = np.array([[1, 2, 3, 4], [5, 0, 0, 9], [0, 0, 6, 6], [0, 8, 6, 7]])
checker.check(np.array_equal(tnr.chroma_motion(m), [[5, 9], [8, 7]]), "chroma motion is the 2x2 maximum")

# Weights: interpolation, shift, ends and clamp
print("weights")
ramp = [16 * i for i in range(17)]
checker.check(tnr.weight(40, 0, ramp) == 40, "ramp table gives k = x")
table = [0] * 17
table[3], table[4] = 100, 200
# x = 53: i = 3, f = 5, (100 x 11 + 200 x 5 + 8) >> 4 = 2108 >> 4
checker.check(tnr.weight(53, 0, table) == 131, "interpolation between entries 3 and 4")
checker.check(tnr.weight(53 << 3, 3, table) == 131 and tnr.weight((53 << 3) + 7, 3, table) == 131,
              "shift drops the low bits")
checker.check(tnr.weight(48, 0, table) == 100 and tnr.weight(64, 0, table) == 200, "exact entries")
# x = 24: i = 1, f = 8, (0 x 8 + 1 x 8 + 8) >> 4 rounds half up
checker.check(tnr.weight(24, 0, [0, 0, 1] + [0] * 14) == 1, "weight rounds half up")
checker.check(tnr.weight(9207, 0, ramp) == 255, "x limited to 255: (240 + 256 x 15 + 8) >> 4")
checker.check(tnr.weight(9207, 7, ramp) == 71, "9207 >> 7 = 71")
checker.check(np.all(tnr.weight(np.arange(9208), 0, [511] * 17) == 256), "entries of 511 taken as 256")
checker.check(tnr.weight(255, 0, [0] * 15 + [256, 300]) == 256, "entry 300 taken as 256 in the interpolation")
checker.check(tnr.weight(255, 0, [0] * 15 + [100, 300]) == (100 + 256 * 15 + 8) >> 4, "clamp before interpolation")

# Blend with an arithmetic shift
print("blend")
checker.check(tnr.blend(0, 1023, 1) == 1019, "k = 1 towards 0: (-1023 + 128) >> 8 = -4")
checker.check(tnr.blend(1023, 0, 1) == 4, "k = 1 towards 1023")
checker.check(tnr.blend(1, 0, 128) == 1 and tnr.blend(0, 1, 128) == 1, "ties round up")
checker.check(tnr.blend(700, 300, 64) == 400, "k = 64 gives a quarter")
cur = rng.integers(0, 1024, 10000)
ref = rng.integers(0, 1024, 10000)
k = rng.integers(0, 257, 10000)
out = tnr.blend(cur, ref, k)
checker.check(np.all(out >= np.minimum(cur, ref)) and np.all(out <= np.maximum(cur, ref)), "out between ref and cur")
checker.check(np.array_equal(tnr.blend(cur, ref, 256), cur), "k = 256 gives cur")
checker.check(np.array_equal(tnr.blend(cur, ref, 0), ref), "k = 0 gives ref")

# Whole frames at both ends of the table
print("frames")
HEIGHT, WIDTH = 8, 16
luma = rng.integers(0, 1024, (HEIGHT, WIDTH))
chroma = rng.integers(0, 1024, (HEIGHT // 2, WIDTH // 2, 2))
previous = tnr.reference(rng.integers(0, 1024, (HEIGHT, WIDTH)), rng.integers(0, 1024, (HEIGHT // 2, WIDTH // 2, 2)),
                         P010)
ref_luma, ref_chroma = tnr.reference_samples(previous[0], previous[1], P010)
for fmt in (NV12, P010):
    plain = tnr.run(luma, chroma, config([0] * 17), fmt)
    checker.check(np.array_equal(plain[0], luma) and np.array_equal(plain[1], chroma),
                  f"format {fmt}: pass-through equals the input")
out = tnr.run(luma, chroma, config([256] * 17), P010, previous[:2])
checker.check(np.array_equal(out[0], luma) and np.array_equal(out[1], chroma), "table of 256 gives cur")
out = tnr.run(luma, chroma, config([400] * 17, [511] * 17), P010, previous[:2])
checker.check(np.array_equal(out[0], luma) and np.array_equal(out[1], chroma), "tables above 256 give cur")
out = tnr.run(luma, chroma, config([0] * 17), P010, previous[:2])
checker.check(np.array_equal(out[0], ref_luma) and np.array_equal(out[1], ref_chroma), "table of 0 gives ref")
out = tnr.run(luma, chroma, config([0] * 17, chroma_enable=0), P010, previous[:2])
checker.check(np.array_equal(out[0], ref_luma) and np.array_equal(out[1], chroma), "chroma enable clear keeps cur")
still = tnr.reference(luma, chroma, P010)
out = tnr.run(luma, chroma, config([0] * 17), P010, still[:2])
checker.check(np.array_equal(out[0], luma) and np.array_equal(out[1], chroma), "P010 static frame exact at k = 0")


# Pixel-at-a-time form of the equations
def mirror(index, size):
    return 1 if index < 0 else size - 2 if index >= size else index


def slow_weight(m, shift, table):
    x = min(m >> shift, 255)
    low, high = min(table[x >> 4], 256), min(table[(x >> 4) + 1], 256)
    return (low * (16 - (x & 15)) + high * (x & 15) + 8) >> 4


def slow_filter(luma, chroma, ref_luma, ref_chroma, cfg):
    height, width = luma.shape
    d = [[abs(int(luma[y, x]) - int(ref_luma[y, x])) for x in range(width)] for y in range(height)]
    m = [[sum(d[mirror(y + dy, height)][mirror(x + dx, width)] for dy in (-1, 0, 1) for dx in (-1, 0, 1))
          for x in range(width)] for y in range(height)]
    out_luma = np.zeros_like(luma)
    out_chroma = np.zeros_like(chroma)
    for y in range(height):
        for x in range(width):
            k = slow_weight(m[y][x], cfg["shift"], cfg["luma_table"])
            out_luma[y, x] = int(ref_luma[y, x]) + ((k * (int(luma[y, x]) - int(ref_luma[y, x])) + 128) >> 8)
    for r in range(height // 2):
        for c in range(width // 2):
            mc = max(m[2 * r][2 * c], m[2 * r][2 * c + 1], m[2 * r + 1][2 * c], m[2 * r + 1][2 * c + 1])
            k = slow_weight(mc, cfg["shift"], cfg["chroma_table"]) if cfg["chroma_enable"] else 256
            for lane in range(2):
                cur, ref = int(chroma[r, c, lane]), int(ref_chroma[r, c, lane])
                out_chroma[r, c, lane] = ref + ((k * (cur - ref) + 128) >> 8)
    return out_luma, out_chroma


print("random frames against the pixel loop")
for trial in range(24):
    height, width = [(4, 16), (6, 8), (2, 4), (10, 12)][trial % 4]
    fmt = trial % 2
    tables = [sorted(rng.integers(0, 300, 17)) for _ in range(2)]
    cfg = config(tables[0], tables[1], shift=trial % 8, chroma_enable=int(trial % 3 != 0))
    base = rng.integers(0, 1024, (height, width))
    luma = np.clip(base + rng.integers(-40, 41, (height, width)), 0, 1023)
    chroma = rng.integers(0, 1024, (height // 2, width // 2, 2))
    previous = tnr.reference(base, np.clip(chroma + rng.integers(-20, 21, chroma.shape), 0, 1023), fmt)
    ref_luma, ref_chroma = tnr.reference_samples(previous[0], previous[1], fmt)
    fast = tnr.run(luma, chroma, cfg, fmt, previous[:2])
    slow = slow_filter(luma, chroma, ref_luma, ref_chroma, cfg)
    checker.check(np.array_equal(fast[0], slow[0]) and np.array_equal(fast[1], slow[1]),
                  f"trial {trial}: {height}x{width} format {fmt} shift {cfg['shift']}")

# Dead zone of the NV12 reference at k = 32
print("NV12 dead zone")


def settle(scene, byte, k):
    """Stored byte of a flat area once it stops moving, and the frames it took."""
    for frame in range(300):
        out = tnr.blend(scene, 4 * byte, k)
        following = tnr.pack([out], NV12)[0]
        if following == byte:
            return byte, frame
        byte = following
    return byte, None


# ceil(512 / 32) - 1 = 15: a reference 15 steps above the scene stays
checker.check(settle(400, 415 // 4 + 1, 32)[0] == 104, "416 over 400 at k = 32 stays")
checker.check(tnr.blend(400, 416, 32) == 414 and tnr.pack([414], NV12)[0] == 104, "416: out 414 packs to 104")
# From below the round-half-up moves the level while out moves by 2 steps
level, frames = settle(400, 0, 32)
checker.check(frames is not None and 4 * level == 392, f"from 0 it stops at 392, got {4 * level}")
level, frames = settle(400, 255, 32)
checker.check(frames is not None and 4 * level == 420, f"from 1020 it stops at 420, got {4 * level}")
checker.check(settle(400, 0, 256)[0] == 100 and settle(400, 0, 256)[1] == 1, "k = 256 reaches the scene in a frame")

# Noisy flat area: NV12 settles about one code above the mean, P010 does not
means = {}
for fmt in (NV12, P010):
    noise = np.random.default_rng(5)
    planes = tnr.reference(np.full((8, 64), 400), np.full((4, 32, 2), 512), fmt)
    cfg = config([32] * 17)
    for frame in range(80):
        luma = np.clip(np.rint(noise.normal(400, 6, (8, 64))), 0, 1023).astype(np.int64)
        out = tnr.run(luma, np.full((4, 32, 2), 512), cfg, fmt, planes[:2])
        planes = tnr.reference(out[0], out[1], fmt)
    means[fmt] = tnr.reference_samples(planes[0], planes[1], fmt)[0].mean()
print(f"stored mean over a scene of 400: NV12 {means[NV12]:.2f}, P010 {means[P010]:.2f}")
checker.check(401 <= means[NV12] <= 408, "NV12 settles about one 8-bit code above the mean")
checker.check(abs(means[P010] - 400) < 1.5, "P010 settles at the mean")

checker.finish()
