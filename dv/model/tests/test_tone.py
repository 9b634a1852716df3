#!/usr/bin/env python3
# Tone model against worked values

import math

import numpy as np

import model_test
from klt_model import recip, regs, tone, tone_float

checker = model_test.Checker("tone")
rng = np.random.default_rng(0x7013)

# Tables from their formulas, no entry near a rounding tie
print("tables")
checker.check(tone.LOG[0] == 0 and tone.LOG[64] == 16384, "LOG ends")
checker.check(tone.LOG[25] == 7794 and tone.LOG[26] == 8059 and tone.LOG[43] == 12148, "LOG[25], LOG[26], LOG[43]")
checker.check(tone.EXP[0] == 32768 and tone.EXP[64] == 65536, "EXP ends")
checker.check(tone.EXP[4] == 34219 and tone.EXP[5] == 34591, "EXP[4], EXP[5]")
ties = [abs((16384 * math.log2(1 + i / 64)) % 1 - 0.5) for i in range(65)]
ties += [abs((32768 * 2 ** (i / 64)) % 1 - 0.5) for i in range(65)]
checker.check(min(ties) > 1e-3, "no table entry within 1/1000 of a tie")

# Scene of four uniform zones: 16x16 RGGB, 2x2 zones of 4x4 quads
WIDTH = HEIGHT = 16
QUADS = {
    (0, 0): (1000, 2000, 2200, 500),
    (0, 1): (40000, 80000, 80000, 20000),
    (1, 0): (10, 20, 22, 5),
    (1, 1): (5000, 10000, 10000, 2500),
}
frame = np.zeros((HEIGHT, WIDTH), dtype=np.int64)
for (zone_row, zone_col), (red, green_r, green_b, blue) in QUADS.items():
    rows = slice(8 * zone_row, 8 * zone_row + 8)
    cols = slice(8 * zone_col, 8 * zone_col + 8)
    frame[rows, cols][0::2, 0::2] = red
    frame[rows, cols][0::2, 1::2] = green_r
    frame[rows, cols][1::2, 0::2] = green_b
    frame[rows, cols][1::2, 1::2] = blue

writes = regs.tone_writes(WIDTH, HEIGHT, strength=192, alpha=16, zones=(2, 2),
                          curve=[40960 + (10240 * j * 3) // 4 for j in range(33)],
                          ranges=[255 - 15 * n for n in range(17)])
cfg = regs.decode(regs.image(writes))["tone"]
checker.check(cfg["recip_mantissa"] == [32768] * 4 and cfg["recip_shift"] == [19] * 4, "area 16: M 32768, P 19")
checker.check((cfg["step_x"], cfg["step_x_last"]) == (8192, 8192), "steps of 4-quad zones")

# Quad luma and log of the zone (0, 0) quad
print("quad log")
y8 = tone.luma(frame, 0, cfg)
checker.check(y8[0, 0] == 64 * 1000 + 64 * (2000 + 2200) + 64 * 500 == 364800, "Y8 of (1000, 2000, 2200, 500)")
# X = 365056, leading one e = 18, N = X << 12
# i = (X >> 12) mod 64 = 89 - 64 = 25, t = (X << 2) mod 16384 = 2048
# fl = 7794 + ((8059 - 7794) x 2048 + 8192) >> 14 = 7794 + 33 = 7827
# lq = 10 x 16384 + 7827 = 171667
lq = tone.quad_log(y8)
checker.check(lq[0, 0] == 171667, f"lq of the low quad is 171667, got {lq[0, 0]}")
# Y8 = 3648, X = 3904, e = 11, i = 58, t = 0, fl = LOG[58] = 15249, lq = 3 x 16384 + 15249
checker.check(lq[4, 0] == 64401, "lq of the dark quad is 64401")
# Y8 = 14080000, X = 14080256, e = 23, i = 43, t = 6944, fl = 12148 + (220 x 6944 + 8192) >> 14 = 12241
checker.check(lq[0, 4] == 15 * 16384 + 12241 == 258001, "lq of the bright quad is 258001")
checker.check(lq[4, 4] == 208852, "lq of the mid quad is 208852")
checker.check(tone.quad_log(np.array([0]))[0] == 0, "Y8 0 gives lq 0")
checker.check(tone.quad_log(np.array([(1 << 31) - 257]))[0] == tone.LOG_MAX, "lq limited to 327679")

# Zone means and nodes with alpha 16 and no grid in use
print("grid build")
grid = tone.build(lq, cfg, None)
# Low zone: S = 16 x 171667 = 2746672, Lz = (S x 32768 + 2^18) >> 19 = 171667
# j = ((171667 >> 11) x 205) >> 10 = (83 x 205) >> 10 = 16
# f = ((171667 - 163840) x 3277) >> 11 = 12523
# T = 163840 + ((171520 - 163840) x 12523 + 8192) >> 14 = 169710
# raw = (169710 - 171667 + 2) >> 2 = -489, g = 0 + ((-489 x 16 + 8) >> 4) = -489
checker.check(grid["level"][0, 0] == 171667 and grid["gain"][0, 0] == -489, "low node (171667, -489)")
# Bright zone: j = 25, f = 3201, T = 232960 + (7680 x 3201 + 8192) >> 14 = 234460, raw = -5885
checker.check(grid["level"][0, 1] == 258001 and grid["gain"][0, 1] == -5885, "bright node (258001, -5885)")
# Dark zone: j = 6, f = 4737, T = 89260, raw = (89260 - 64401 + 2) >> 2 = 6215
checker.check(grid["level"][1, 0] == 64401 and grid["gain"][1, 0] == 6215, "dark node (64401, 6215)")
checker.check(grid["level"][1, 1] == 208852 and grid["gain"][1, 1] == -2813, "mid node (208852, -2813)")

# Temporal blend: alpha 4 over gp = -3000 gives -3000 + ((2511 x 4 + 8) >> 4) = -3000 + 628
slow = dict(cfg, alpha=4)
previous = {"level": grid["level"], "gain": np.full((2, 2), -3000)}
checker.check(tone.build(lq, slow, previous)["gain"][0, 0] == -2372, "alpha 4 blend gives -2372")
checker.check(tone.build(lq, dict(cfg, alpha=31), None)["gain"][0, 0] == -489, "alpha above 16 counts as 16")
checker.check(tone.build(lq, dict(cfg, boost=300, cut=400), None)["gain"].tolist() == [[-400, -400], [300, -400]],
              "raw gain limited to -cut and boost")

# Node words at address 32 row + column
words = tone.node_words(grid)
checker.check(words[0] == 171667 | (-489 & 0xFFFF) << 19, "node word 0")
checker.check(words[33] == 208852 | (-2813 & 0xFFFF) << 19 and words[2] == 0, "node word 33, unused 2")
checker.check(int(words.max()) < 1 << 35, "node bits [55:35] zero")

# Gain of quad (3, 4), beside the corner of the four nodes
print("quad gain")
# Cx = (4, 12), p = 9: c0 = 0, c1 = 1, last interval, Fx = min(4095, (5 x 8192) >> 4) = 2560
# Cy = (4, 12), p = 7: r0 = 0, r1 = 1, Fy = (3 x 8192) >> 4 = 1536
# ws = (1535 x 2559, 2560 x 2559, 1535 x 1536, 2560 x 1536) >> 8
rows, cols, weights = tone.spatial_weights(8, 8, cfg)
checker.check(weights[:, 3, 4].tolist() == [15344, 25590, 9210, 15360], "spatial weights of quad (3, 4)")
checker.check(rows[:, 3, 4].tolist() == [0, 0, 1, 1] and cols[:, 3, 4].tolist() == [0, 1, 0, 1], "nodes of quad (3, 4)")
checker.check(weights[:, 0, 0].tolist() == [65504, 0, 0, 0], "corner quad takes the corner node alone")
# lq = 258001 against the nodes:
# d = 86334, n = 21: wr = 15 x 16 = 240, w = (15344 x 240) >> 12 = 899
# d = 0, n = 0: wr = 255 x 16 = 4080, w = (25590 x 4080) >> 12 = 25490
# d = 193600, n = 47: wr = 240, w = (9210 x 240) >> 12 = 539
# d = 49149, n = 11: wr = (90 x 4096 - 15 x 4093) >> 8 = 1200, w = (15360 x 1200) >> 12 = 4500
distance = np.array([86334, 0, 193600, 49149])
checker.check(tone.range_weight(distance, cfg["range"]).tolist() == [240, 4080, 240, 1200], "range weights")
# den = 31428, num = -899 x 489 - 25490 x 5885 + 539 x 6215 - 4500 x 2813 = -159756876
# 31428 has its leading one at s = 14, mantissa 982, q = round(2^19 / 982.5) = 534
# dn = 31428 << 1 = 62856, c = 2^26 - 62856 x 534 = 33543760, Y = (534 x c + 2^18) >> 19 = 34165
# lg = (num x 34165 + 2^29) >> 30 = -5083, exact -5083.27
q, s = recip.lookup(np.array([31428]))
checker.check((int(q[0]), int(s[0])) == (534, 14), "reciprocal of 31428")
checker.check(tone.normalize(np.array([-159756876]), np.array([31428]))[0] == -5083, "lg = -5083")
lg = tone.log_gains(lq, cfg, grid)
checker.check(lg[3, 4] == -5083, f"lg of quad (3, 4), got {lg[3, 4]}")
# ls = (-5083 x 192 + 128) >> 8 = -3812
ls = tone.gains(lq, cfg, grid)
checker.check(ls[3, 4] == -3812, "ls at strength 192")
checker.check(np.array_equal(tone.gains(lq, dict(cfg, strength=300), grid), lg), "strength above 256 counts as 256")
checker.check(not tone.gains(lq, cfg, None).any() and not tone.gains(lq, dict(cfg, strength=0), grid).any(),
              "no grid or strength 0: ls 0")

# Linear gain: n = -1, f = 284, i = 4, t = 28, h = 34219 + (372 x 28 + 32) >> 6 = 34382
# G = ((34382 << 3) + 64) >> 7 = 2149
print("gain multiply")
checker.check(tone.linear_gain(np.array([-3812]))[0] == 2149, "G of ls -3812 is 2149")
checker.check(tone.linear_gain(np.array([-16384, 0, 16384])).tolist() == [256, 4096, 65536], "G at -4, 0 and 4 stops")
identity = {"cmp_x": [0] + [0xFFFFF] * 15, "cmp_y": [0] + [0x3FFF] * 15, "cmp_slope": [4096] * 16}
out = tone.apply(frame, ls, identity)
# v' = (v x 2149 + 2048) >> 12: 40000 -> 20986, 80000 -> 41973, 20000 -> 10493, then limited to 14 bits
checker.check(out[6:8, 8:10].tolist() == [[16383, 16383], [16383, 10493]], "quad (3, 4) through an identity curve")
wide = tone.apply(frame, ls, dict(identity, cmp_slope=[64] * 16))
checker.check(wide[6:8, 8:10].tolist() == [[328, 656], [656, 164]], "quad (3, 4) through slope 1/64")
checker.check(tone.apply(np.full((2, 2), (1 << 20) - 1), np.array([[100]]), identity).max() == 16383,
              "gain above 1 clips at 2^20 - 1")

# A whole pass equals its parts
frame14, lq_run, ls_run, built = tone.run(frame, 0, cfg, grid)
checker.check(np.array_equal(lq_run, lq) and np.array_equal(ls_run, ls), "run gives lq and ls")
checker.check(np.array_equal(built["gain"], tone.build(lq, cfg, grid)["gain"]), "run builds with the grid in use")
checker.check(np.array_equal(tone.run(frame, 0, cfg, None)[0], tone.apply(frame, np.zeros((8, 8), int), cfg)),
              "no grid: unit gain")


# Per-quad loop of the specification on random frames, zone sizes and phases
def scalar_gains(lq_plane, cfg, grid):
    quad_rows, quad_cols = lq_plane.shape
    columns, zone_rows = min(max(cfg["zone_cols"], 1), 32), min(max(cfg["zone_rows"], 1), 18)
    zone_w, zone_h = cfg["zone_w"], cfg["zone_h"]
    rest_w, rest_h = quad_cols - (columns - 1) * zone_w, quad_rows - (zone_rows - 1) * zone_h

    def axis(index, zones, size, rest, step, step_last):
        centre = [2 * c * size + size for c in range(zones - 1)] + [2 * (zones - 1) * size + rest]
        p = 2 * index + 1
        if p < centre[0]:
            return 0, 0, 0
        if p >= centre[-1]:
            return zones - 1, zones - 1, 0
        c0 = max(c for c in range(zones) if centre[c] <= p)
        s = step_last if c0 == zones - 2 else step
        return c0, c0 + 1, min(4095, ((p - centre[c0]) * s) >> 4)

    out = np.zeros_like(lq_plane)
    for k in range(quad_rows):
        r0, r1, fy = axis(k, zone_rows, zone_h, rest_h, cfg["step_y"], cfg["step_y_last"])
        for m in range(quad_cols):
            c0, c1, fx = axis(m, columns, zone_w, rest_w, cfg["step_x"], cfg["step_x_last"])
            num = den = 0
            for u, (row, ay) in enumerate(((r0, 4095 - fy), (r1, fy))):
                for v, (col, ax) in enumerate(((c0, 4095 - fx), (c1, fx))):
                    level, gain = int(grid["level"][row, col]), int(grid["gain"][row, col])
                    d = abs(int(lq_plane[k, m]) - level)
                    n = d >> 12
                    table = cfg["range"]
                    if n >= 16:
                        wr = table[16] * 16
                    else:
                        wr = (table[n] * 4096 + (table[n + 1] - table[n]) * (d % 4096)) >> 8
                    w = (((ax * ay) >> 8) * wr) >> 12
                    num += w * gain
                    den += w
            q, s = (int(value[0]) for value in recip.lookup(np.array([den])))
            dn = den >> (s - 15) if s >= 15 else den << (15 - s)
            y = min(65535, (q * ((1 << 26) - dn * q) + (1 << 18)) >> 19)
            lg = max(-16384, min(16384, (num * y + (1 << (s + 15))) >> (s + 16)))
            out[k, m] = (lg * min(cfg["strength"], 256) + 128) >> 8
    return out


print("random frames against a per-quad loop")
for case, (width, height, zones, bayer) in enumerate(((64, 32, (3, 2), 1), (80, 48, (4, 3), 2), (48, 16, (1, 1), 3))):
    quad_w, quad_h = width // 2 // zones[0], height // 2 // zones[1]
    ranges = sorted(rng.integers(1, 256, 17).tolist(), reverse=True)
    curve = sorted(rng.integers(0, 1 << 19, 33).tolist())
    writes = regs.tone_writes(width, height, strength=int(rng.integers(1, 300)), alpha=int(rng.integers(1, 17)),
                              zones=zones, zone_size=(quad_w - 1, quad_h), curve=curve, ranges=ranges,
                              weights=tuple(int(x) for x in rng.integers(20, 120, 3)))
    cfg = regs.decode(regs.image(writes))["tone"]
    exposure = 2.0 ** rng.uniform(-2, 19, (height // 4, width // 4))
    scene = np.repeat(np.repeat(exposure, 4, axis=0), 4, axis=1) * rng.uniform(0.7, 1.0, (height, width))
    frame = np.minimum(np.rint(scene), (1 << 20) - 1).astype(np.int64)
    grid = tone.build(tone.quad_log(tone.luma(frame[::-1], bayer, cfg)), cfg, None)
    _, lq, ls, _ = tone.run(frame, bayer, cfg, grid)
    checker.check(np.array_equal(ls, scalar_gains(lq, cfg, grid)), f"case {case}: ls per quad")
    checker.check(np.any(ls != 0), f"case {case}: some gain is not 1.0")

# Register decode: reset values, field widths and the derived settings
print("registers")
reset = regs.decode(regs.image())
checker.check(reset["tone"]["strength"] == 0 and reset["tone"]["alpha"] == 16, "TONE_CTRL reset 0x0010_0000")
checker.check(reset["tone"]["curve"] == [10240 * j for j in range(33)], "identity target curve at reset")
checker.check(reset["tone"]["range"] == [255] * 17 and reset["ingress"]["test_pair"] == 0, "flat range, single test")
ones = regs.decode(regs.image({offset: 0xFFFF_FFFF for offset in range(0x900, 0x9CC, 4)}))
fields = ones["tone"]
widths = {"strength": 511, "alpha": 31, "zone_cols": 63, "zone_rows": 31, "zone_w": 255, "boost": 0x7FFF,
          "cut": 0x7FFF, "step_x_last": 0xFFFF, "step_y": 0xFFFF}
checker.check(all(fields[key] == value for key, value in widths.items()), "field widths of all-ones writes")
checker.check(fields["recip_shift"] == [63] * 4 and fields["curve"] == [(1 << 19) - 1] * 33, "shifts and curve")
checker.check(ones["ingress"]["test_pair"] == 1, "test_pair when STRENGTH is not 0")
checker.check([ones["dma"][f"expect2_crc_{plane}"] for plane in ("y", "uv", "stats")] == [0xFFFF_FFFF] * 3,
              "EXPECT_Y2, EXPECT_UV2, EXPECT_STATS2")
checker.check(regs.tone_recip(100) == (round(2 ** 22 / 100), 22), "area 100: P = 15 + 7")
checker.check(regs.tone_steps(60, 75) == (546, 485), "steps of 60 and 60 + 75 quads")
checker.check(all(1 << 15 <= regs.tone_recip(area)[0] < 1 << 16 for area in range(1, 5000)), "M fits 16 bits")

# The floating-point model agrees with the worked quad
print("floating-point model")
lq_float = tone_float.quad_log(y8)
checker.check(abs(lq_float[0, 0] * 16384 - 171667) < 1, "float lq of the low quad")
fcfg = regs.decode(regs.image(regs.tone_writes(WIDTH, HEIGHT, strength=192, alpha=16, zones=(2, 2),
                                               curve=[40960 + (10240 * j * 3) // 4 for j in range(33)],
                                               ranges=[255 - 15 * n for n in range(17)])))["tone"]
float_grid = tone_float.build(lq_float, fcfg, None)
checker.check(abs(float_grid["gain"][0, 0] * 4096 + 489) < 1, "float gain of the low node")
float_lg = tone_float.log_gains(lq_float, fcfg, float_grid)
checker.check(abs(float_lg[3, 4] * 4096 + 5083) < 4, f"float lg of quad (3, 4): {float_lg[3, 4] * 4096:.2f}")

# Zone rows past the frame: 4 x 10 zones of 16 x 8 quads over 64 x 14 quads, so that zone rows 2 to 9
# get no quad and the quads of rows 12 and 13 interpolate towards node row 2
print("zone rows past the frame")
past = dict(regs.decode(regs.image(regs.tone_writes(128, 28, zones=(4, 1))))["tone"], zone_rows=10, zone_h=8,
            step_y=4096)
past_lq = rng.integers(100000, 250000, size=(14, 64))
past_grid = tone.build(past_lq, past, None)
node_rows = tone.spatial_weights(14, 64, past)[0]
checker.check(tone.last_built_row(14, past) == 1 and node_rows.max() == 2, "node row 2 is looked up, row 1 built last")
copied = {key: value.copy() for key, value in past_grid.items()}
for key in copied:
    copied[key][2:] = copied[key][1]
checker.check(np.array_equal(tone.log_gains(past_lq, past, past_grid), tone.log_gains(past_lq, past, copied)),
              "rows below the last one built are read as copies of it")
checker.check(past_grid["level"][2, 0] != past_grid["level"][1, 0], "the pass's own row 2 differs from row 1")

checker.finish()
