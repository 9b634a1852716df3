#!/usr/bin/env python3
# PWL curve checks

import numpy as np

import model_test
from klt_model import curves, pwl, regs

SEED = 0x9A1

checker = model_test.Checker("pwl")
rng = np.random.default_rng(SEED)
print(f"seed 0x{SEED:03X}")


def scalar_pwl(x, knee_x, knee_y, slope, frac, out_width):
    """Plain form of the evaluator for one value."""
    reached = [k for k in range(len(knee_x)) if x >= knee_x[k]]
    if not reached:
        return min(knee_y[0], (1 << out_width) - 1)
    segment = reached[-1]
    y = knee_y[segment] + (((x - knee_x[segment]) * slope[segment] + (1 << (frac - 1))) >> frac)
    return min(max(y, 0), (1 << out_width) - 1)


# Random curves against the plain form, both uses of the evaluator
for in_width, out_width, frac in ((12, 20, 8), (20, 14, 12)):
    print(f"random curves {in_width} to {out_width} bits")
    for trial in range(20):
        knee_x = np.sort(rng.integers(0, 1 << in_width, 16))
        knee_x[0] = 0 if trial % 2 else knee_x[0]
        if trial % 4 == 2:
            knee_x = rng.permutation(knee_x)
        knee_y = np.sort(rng.integers(0, 1 << out_width, 16))
        slope = rng.integers(0, 1 << 16, 16)
        xs = np.concatenate([rng.integers(0, 1 << in_width, 200), knee_x, knee_x - 1, [0, (1 << in_width) - 1]])
        xs = np.clip(xs, 0, (1 << in_width) - 1)
        got = pwl.evaluate(xs, knee_x, knee_y, slope, frac, out_width)
        want = [scalar_pwl(int(x), knee_x.tolist(), knee_y.tolist(), slope.tolist(), frac, out_width) for x in xs]
        checker.check(np.array_equal(got, want), f"curve {trial} of {in_width} to {out_width} bits")

# Reset curves: decompanding is the identity, compression divides by 64
cfg = regs.decode(regs.image())
codes = np.arange(4096)
decompanded = curves.decompand(codes, cfg["frontend"])
checker.check(np.array_equal(decompanded, codes), "reset decompanding is the identity")
linear = rng.integers(0, (1 << 20) - 1, 1000)
compressed = curves.compress(linear, cfg["tone"])
checker.check(np.array_equal(compressed, (linear * 64 + 2048) >> 12), "reset compression is x / 64 rounded")

# Sensor curve: strictly increasing, so every code survives the round trip
print("companding round trip")
inverse = curves.companding_inverse(curves.SENSOR_DEC_KNEES)
table = curves.decompand(codes, curves.SENSOR_DEC_KNEES)
checker.check(np.all(np.diff(table) > 0), "sensor curve strictly increasing")
checker.check(np.array_equal(inverse(table), codes), "code to linear to code")

# 14-bit values through compand, decompand and compress stay within half a step
values = np.arange(1 << 14)
back = curves.compress(curves.decompand(inverse(values << curves.LINEAR_SHIFT), curves.SENSOR_DEC_KNEES),
                       curves.SENSOR_CMP_KNEES)
in_range = (values << curves.LINEAR_SHIFT) <= table[-1]
error = np.abs(back - values)[in_range]
steps = np.diff(table)
worst_step = steps.max() / (1 << curves.LINEAR_SHIFT)
print(f"largest round-trip error {error.max()} codes, largest step {worst_step:.2f} codes")
checker.check(error.max() <= np.ceil(worst_step / 2) + 1, "round-trip error within half a step")

# Values past the last knee saturate at the top code
top = inverse(values[~in_range] << curves.LINEAR_SHIFT)
checker.check(np.all(top == 4095), "values past the curve give code 4095")
checker.check(np.all(error[:256] == 0), "exact below the first knee")

# Register form of the curves decodes back to the same knees
decoded = regs.decode(regs.image(curves.registers()))
for key in ("dec_x", "dec_y", "dec_slope"):
    checker.check(decoded["frontend"][key] == list(curves.SENSOR_DEC_KNEES[key]), f"register field {key}")
for key in ("cmp_x", "cmp_y", "cmp_slope"):
    checker.check(decoded["tone"][key] == list(curves.SENSOR_CMP_KNEES[key]), f"register field {key}")

checker.finish()
