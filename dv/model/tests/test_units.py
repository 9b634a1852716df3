#!/usr/bin/env python3
# Unit models against per-pixel equations

import numpy as np

import model_test
from klt_model import cfa, color, frontend, regs, shading, tone

SEED = 0x71E5
HEIGHT, WIDTH = 18, 96

checker = model_test.Checker("units")
rng = np.random.default_rng(SEED)
print(f"seed 0x{SEED:04X}")


def mirror(index, size):
    if index < 0:
        return -index
    if index >= size:
        return 2 * (size - 1) - index
    return index


def knee_curve(x, xs, ys, slopes, frac, width):
    reached = [k for k in range(16) if x >= xs[k]]
    if not reached:
        return min(ys[0], (1 << width) - 1)
    segment = reached[-1]
    y = ys[segment] + (((x - xs[segment]) * slopes[segment] + (1 << (frac - 1))) >> frac)
    return min(max(y, 0), (1 << width) - 1)


# Front end with random knees, black levels and defects
print("front end")
cfg = regs.decode(regs.image())["frontend"]
cfg["dec_x"] = sorted(rng.integers(0, 4096, 16).tolist())
cfg["dec_y"] = sorted(rng.integers(0, 1 << 20, 16).tolist())
cfg["dec_slope"] = rng.integers(0, 1 << 16, 16).tolist()
cfg["black"] = rng.integers(0, 3000, 4).tolist()
cfg["dpc_enable"] = 1
cfg["dpc_threshold"] = 20000
raw = rng.integers(1500, 2200, (HEIGHT, WIDTH))
defects = rng.integers(0, raw.size, 30)
raw.reshape(-1)[defects] = rng.choice([0, 4095], 30)
got = frontend.run(raw, cfg)

level = [[0] * WIDTH for _ in range(HEIGHT)]
for y in range(HEIGHT):
    for x in range(WIDTH):
        decompanded = knee_curve(int(raw[y, x]), cfg["dec_x"], cfg["dec_y"], cfg["dec_slope"], 8, 20)
        level[y][x] = max(decompanded - cfg["black"][2 * (y % 2) + x % 2], 0)
expected = np.zeros((HEIGHT, WIDTH), dtype=np.int64)
corrected = 0
for y in range(HEIGHT):
    for x in range(WIDTH):
        centre = level[y][x]
        around = [
            level[mirror(y + j, HEIGHT)][mirror(x + i, WIDTH)]
            for j in (-2, 0, 2)
            for i in (-2, 0, 2)
            if i or j
        ]
        high, low = max(around), min(around)
        if centre > high and centre - high > cfg["dpc_threshold"]:
            centre = high
        elif centre < low and low - centre > cfg["dpc_threshold"]:
            centre = low
        corrected += centre != level[y][x]
        expected[y, x] = centre
print(f"  {corrected} samples replaced")
checker.check(corrected > 0, "defects were replaced")
checker.check(np.array_equal(got, expected), "front end pixel by pixel")

# Shading with a random grid, cells smaller than the frame needs and white balance
print("shading")
cfg = dict(regs.decode(regs.image())["shading"])
cfg.update({"enable": 1, "cell_w": 3, "cell_h": 2, "step_x": round(65536 / 3), "step_y": 32768})
cfg["wb_gain"] = rng.integers(0x0800, 0x3000, 4).tolist()
cfg["cmp_x"] = [0] + sorted(rng.integers(1, 1 << 20, 15).tolist())
cfg["cmp_y"] = sorted(rng.integers(0, 1 << 14, 16).tolist())
cfg["cmp_slope"] = rng.integers(0, 1 << 12, 16).tolist()
grid = rng.integers(0x0800, 0x7FFF, (4, 33, 33))
for bayer in (cfa.GRBG, cfa.BGGR):
    geom = {"width": WIDTH, "height": HEIGHT, "bayer": bayer}
    linear = rng.integers(0, 1 << 20, (HEIGHT, WIDTH))
    got = shading.run(linear, cfg, geom, grid)
    expected = np.zeros_like(got)
    for y in range(HEIGHT):
        gy = min(y // cfg["cell_h"], 31)
        fy = min((y - gy * cfg["cell_h"]) * cfg["step_y"], 65535)
        for x in range(WIDTH):
            gx = min(x // cfg["cell_w"], 31)
            fx = min((x - gx * cfg["cell_w"]) * cfg["step_x"], 65535)
            c = cfa.cfa_at(bayer, y, x)
            rows = []
            for column in (gx, gx + 1):
                top, bottom = int(grid[c, gy, column]), int(grid[c, gy + 1, column])
                rows.append(top + (((bottom - top) * fy + 32768) >> 16))
            gain = rows[0] + (((rows[1] - rows[0]) * fx + 32768) >> 16)
            total = min((gain * cfg["wb_gain"][c] + 2048) >> 12, 65535)
            scaled = min((int(linear[y, x]) * total + 2048) >> 12, (1 << 20) - 1)
            expected[y, x] = scaled
    checker.check(np.array_equal(got, expected), f"shading {cfa.PHASE_NAMES[bayer]} pixel by pixel")

    # Compress through the tone unit at unit gain
    tone_cfg = {key: cfg[key] for key in ("cmp_x", "cmp_y", "cmp_slope")}
    compressed = tone.apply(got, np.zeros((HEIGHT // 2, WIDTH // 2), dtype=np.int64), tone_cfg)
    curve = np.vectorize(lambda v: knee_curve(int(v), cfg["cmp_x"], cfg["cmp_y"], cfg["cmp_slope"], 12, 14))
    checker.check(np.array_equal(compressed, curve(expected)), f"compression {cfa.PHASE_NAMES[bayer]} at unit gain")

# Colour with a signed matrix, offsets and a random gamma curve, both ranges
print("colour")
lut = np.sort(rng.integers(0, 4096, 1024))
rgb = rng.integers(0, 1 << 14, (HEIGHT, WIDTH, 3))
rgb[0, :4] = [[16383, 16383, 16383], [16368, 16370, 16379], [0, 0, 0], [8, 15, 16]]
matrix = [value & 0xFFFF for value in (0x1800, -0x0600, -0x0200, -0x0300, 0x1400, -0x0100, 0, -0x0800, 0x1800)]
offsets = [200, -300 & 0x7FFF, 0]
luma_rows = {1: [3481, 11709, 1182], 0: [2981, 10027, 1012]}
chroma_rows = {1: ([-1876, -6310, 8186], [8186, -7435, -751]), 0: ([-1643, -5527, 7170], [7170, -6513, -657])}
for full_range in (0, 1):
    for gamma_enable in (0, 1):
        cfg = {"ccm": matrix, "offset": offsets, "gamma_enable": gamma_enable, "full_range": full_range}
        luma, chroma = color.run(rgb, cfg, lut)
        per_pixel = np.zeros((HEIGHT, WIDTH, 3), dtype=np.int64)
        for y in range(HEIGHT):
            for x in range(WIDTH):
                coded = []
                for out in range(3):
                    acc = sum(regs.signed(matrix[3 * out + k], 16) * int(rgb[y, x, k]) for k in range(3))
                    value = min(max(((acc + 2048) >> 12) + regs.signed(offsets[out], 15), 0), 16383)
                    if gamma_enable:
                        index, fraction = value >> 4, value & 15
                        upper = lut[min(index + 1, 1023)]
                        value = (int(lut[index]) * (16 - fraction) + int(upper) * fraction + 8) >> 4
                    else:
                        value >>= 2
                    coded.append(value)
                cb_row, cr_row = chroma_rows[full_range]
                y_value = ((np.dot(luma_rows[full_range], coded) + 32768) >> 16) + 64 * (1 - full_range)
                cb = ((np.dot(cb_row, coded) + 32768) >> 16) + 512
                cr = ((np.dot(cr_row, coded) + 32768) >> 16) + 512
                per_pixel[y, x] = [min(max(v, 0), 1023) for v in (y_value, cb, cr)]
        expected_chroma = np.zeros((HEIGHT // 2, WIDTH // 2, 2), dtype=np.int64)
        for y in range(HEIGHT // 2):
            for x in range(WIDTH // 2):
                block = per_pixel[2 * y : 2 * y + 2, 2 * x : 2 * x + 2, 1:]
                expected_chroma[y, x] = (block.sum(axis=(0, 1)) + 2) >> 2
        label = f"range {full_range} gamma {gamma_enable}"
        checker.check(np.array_equal(luma, per_pixel[..., 0]), f"luma {label}")
        checker.check(np.array_equal(chroma, expected_chroma), f"chroma {label}")

checker.finish()
