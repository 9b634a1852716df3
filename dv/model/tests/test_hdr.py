#!/usr/bin/env python3
# HDR merge and register decode

import numpy as np

import model_test
from klt_model import hdr, regs

SEED = 0x4D52
HEIGHT, WIDTH = 8, 16

checker = model_test.Checker("hdr")
rng = np.random.default_rng(SEED)
print(f"seed 0x{SEED:04X}")


def pixel(raw, x, y, cfg):
    """Merged value of one pixel, step by step from the merge equations."""
    count = max(1, cfg["exposures"])
    if count == 1:
        return int(raw[0][y, x])
    phase = 2 * (y % 2) + (x % 2)
    corrected = [max(0, int(raw[e][y, x]) - cfg["black"][e][phase]) for e in range(count)]
    values = [corrected[0]]
    for e in range(1, count):
        values.append(min((1 << 20) - 1, (corrected[e] * cfg["ratio"][e - 1] + 128) >> 8))

    merged = values[0]
    for step in range(count - 1):
        level = 0
        for row in (y - y % 2, y - y % 2 + 1):
            for col in (x - x % 2, x - x % 2 + 1):
                black = cfg["black"][step][2 * (row % 2) + col % 2]
                level = max(level, int(raw[step][row, col]) - black)
        if level >= cfg["high"][step]:
            blend = 4096
        elif level <= cfg["low"][step]:
            blend = 0
        else:
            blend = min(4096, ((level - cfg["low"][step]) * cfg["slope"][step]) >> 4)
        product = (values[step + 1] - merged) * blend + 2048
        merged = merged + (product // 4096)
        if raw[step][y, x] >= cfg["saturation"][step]:
            merged = max(merged, values[step])
    return merged


def random_cfg(count):
    low = sorted(rng.integers(0, 4096, 2).tolist())
    high = [int(min(4095, bottom + rng.integers(1, 1500))) for bottom in low]
    writes = regs.hdr_writes(
        count,
        black=rng.integers(0, 300, (3, 4)).tolist(),
        ratio=rng.integers(0x100, 0x1_FFFF, 2).tolist(),
        low=low,
        high=high,
        saturation=rng.integers(3500, 4096, 2).tolist(),
    )
    return regs.decode(regs.image(writes))["hdr"]


def merge_matches(raw, cfg, name):
    got = hdr.merge(raw, cfg)
    expected = np.array([[pixel(raw, x, y, cfg) for x in range(WIDTH)] for y in range(HEIGHT)])
    checker.check(got.shape == (HEIGHT, WIDTH), f"{name}: shape {got.shape}")
    checker.check(np.array_equal(got, expected), f"{name}: {np.count_nonzero(got != expected)} pixels differ")
    checker.check(got.min() >= 0 and got.max() < 1 << 20, f"{name}: out of 20 bits")
    return got


# Check the register decode
print("register decode")
cfg = regs.decode(regs.image())
checker.check(cfg["hdr"]["exposures"] == 1, "reset exposure count")
checker.check(cfg["hdr"]["ratio"] == [0x100, 0x100], "reset ratios")
checker.check(cfg["hdr"]["low"] == [0x800, 0x800] and cfg["hdr"]["high"] == [0xC00, 0xC00], "reset thresholds")
checker.check(cfg["hdr"]["slope"] == [0x40, 0x40], "reset slopes")
checker.check(cfg["hdr"]["saturation"] == [0xFFF, 0xFFF], "reset saturation")
checker.check(cfg["hdr"]["black"] == [[0] * 4] * 3, "reset black levels")
checker.check(cfg["frontend"]["linear_input"] == 0, "linear input off at reset")
checker.check(len(regs.HDR_MASK) == 14, "14 HDR registers")
checker.check(all(regs.RESET.get(offset, 0) == value for offset, value in regs.HDR_RESET.items()), "HDR reset values")
checker.check(all(value & ~regs.HDR_MASK[offset] == 0 for offset, value in regs.HDR_RESET.items()), "reset inside masks")
for written, count in ((0, 1), (1, 1), (2, 2), (3, 3), (0xFFFF_FFFE, 2)):
    cfg = regs.decode(regs.image({regs.HDR_CTRL: written}))
    seen = (cfg["hdr"]["exposures"], cfg["ingress"]["exposures"], cfg["dma"]["exposures"])
    checker.check(seen == (count,) * 3, f"EXPOSURES 0x{written:X} decodes to {seen}")
    checker.check(cfg["frontend"]["linear_input"] == int(count > 1), f"linear input with EXPOSURES 0x{written:X}")
cfg = regs.decode(regs.image({offset: 0xFFFF_FFFF for offset in regs.HDR_MASK}))["hdr"]
checker.check(cfg["black"] == [[0xFFF] * 4] * 3, "black level fields are 12 bits")
checker.check(cfg["ratio"] == [0x1_FFFF] * 2 and cfg["slope"] == [0x1_FFFF] * 2, "ratio and slope are 17 bits")
checker.check(cfg["low"] == [0xFFF] * 2 and cfg["high"] == [0xFFF] * 2, "thresholds are 12 bits")
checker.check(cfg["saturation"] == [0xFFF] * 2, "saturation fields are 12 bits")
writes = regs.hdr_writes(3, black=[[1, 2, 3, 4], [5, 6, 7, 8], [9, 10, 11, 12]], low=(100, 200), high=(300, 400))
cfg = regs.decode(regs.image(writes))["hdr"]
checker.check(cfg["black"] == [[1, 2, 3, 4], [5, 6, 7, 8], [9, 10, 11, 12]], "black level phases")
checker.check(cfg["slope"] == [328, 328], f"host slope round(65536 / 200) is {cfg['slope']}")
checker.check(writes[0x824] == 3 | 4 << 16 and writes[0x830] == 9 | 10 << 16, "black level offsets")

# Pass one exposure through unchanged
print("one exposure")
raw = rng.integers(0, 4096, (HEIGHT, WIDTH))
cfg = regs.decode(regs.image())["hdr"]
checker.check(np.array_equal(hdr.merge([raw], cfg), raw), "E = 1 passes the samples through")
cfg = regs.decode(regs.image(regs.hdr_writes(0, black=[[100] * 4] * 3)))["hdr"]
checker.check(np.array_equal(hdr.merge([raw, raw], cfg), raw), "EXPOSURES 0 passes the samples through")

# Check hand-worked pixels
print("worked values")
cfg = regs.decode(regs.image(regs.hdr_writes(2, ratio=(0x1000, 0x100), low=(1000, 0), high=(2000, 0))))["hdr"]
flat = [np.full((HEIGHT, WIDTH), 500), np.full((HEIGHT, WIDTH), 40)]
checker.check(np.all(hdr.merge(flat, cfg) == 500), "level under low keeps the long exposure")
flat = [np.full((HEIGHT, WIDTH), 3000), np.full((HEIGHT, WIDTH), 150)]
checker.check(np.all(hdr.merge(flat, cfg) == 2400), "level over high takes the short exposure x 16")
flat = [np.full((HEIGHT, WIDTH), 1500), np.full((HEIGHT, WIDTH), 100)]
# w = (500 x 66) >> 4 = 2062, m = 1500 + ((100 x 2062 + 2048) >> 12) = 1550
checker.check(np.all(hdr.merge(flat, cfg) == 1550), f"mid-band blend gives {hdr.merge(flat, cfg)[0, 0]}")
flat = [np.full((HEIGHT, WIDTH), 1500), np.full((HEIGHT, WIDTH), 90)]
# w = 2062, m = 1500 + ((-60 x 2062 + 2048) >>> 12) = 1500 - 30
checker.check(np.all(hdr.merge(flat, cfg) == 1470), f"negative blend rounds down, {hdr.merge(flat, cfg)[0, 0]}")
cfg = regs.decode(regs.image(regs.hdr_writes(2, ratio=(0x1000, 0x100), low=(1000, 0), high=(2000, 0), saturation=(3000, 4095))))["hdr"]
flat = [np.full((HEIGHT, WIDTH), 3500), np.full((HEIGHT, WIDTH), 100)]
checker.check(np.all(hdr.merge(flat, cfg) == 3500), "clipped long sample bounds the result from below")
cfg = regs.decode(regs.image(regs.hdr_writes(2, ratio=(0x1_FFFF, 0x100))))["hdr"]
flat = [np.full((HEIGHT, WIDTH), 4095), np.full((HEIGHT, WIDTH), 4095)]
checker.check(np.all(hdr.merge(flat, cfg) == (1 << 20) - 1), "ratio product saturates at 2^20 - 1")

# Take the blend weight from the whole quad
print("quad level")
cfg = regs.decode(regs.image(regs.hdr_writes(2, ratio=(0x800, 0x100), low=(1000, 0), high=(1001, 0))))["hdr"]
long_exposure = np.full((HEIGHT, WIDTH), 200)
long_exposure[3, 5] = 1500
short_exposure = np.full((HEIGHT, WIDTH), 100)
got = hdr.merge([long_exposure, short_exposure], cfg)
checker.check(np.all(got[2:4, 4:6] == 800), "one bright pixel switches its whole quad")
checker.check(np.count_nonzero(got == 800) == 4, "and no other quad")

# Check random frames against the scalar equations
print("random frames")
for trial in range(12):
    count = 2 + trial % 2
    cfg = random_cfg(count)
    raw = [rng.integers(0, 4096, (HEIGHT, WIDTH)) for _ in range(count)]
    if trial % 4 == 3:
        raw = [np.where(rng.random((HEIGHT, WIDTH)) < 0.3, 4095, plane) for plane in raw]
    merge_matches(raw, cfg, f"trial {trial}, E = {count}")

# Check the output bounds with extreme settings
print("extremes")
for count in (2, 3):
    for ratio in (0, 0x100, 0x1_FFFF):
        writes = regs.hdr_writes(count, black=[[4095] * 4, [0] * 4, [2048] * 4], ratio=(ratio, ratio))
        writes.update({0x814: 0x1_FFFF, 0x81C: 0x1_FFFF, 0x810: 0x0FFF_0000, 0x818: 0x0FFF_0000})
        cfg = regs.decode(regs.image(writes))["hdr"]
        raw = [rng.choice([0, 1, 4094, 4095], (HEIGHT, WIDTH)) for _ in range(count)]
        merge_matches(raw, cfg, f"E = {count}, ratio 0x{ratio:X}")

checker.finish()
