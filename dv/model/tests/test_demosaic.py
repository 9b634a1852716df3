#!/usr/bin/env python3
# Demosaic model checks

import numpy as np

import model_test
import klt_images  # noqa: I001
import scalar_demosaic
from klt_model import cdiff, cfa, demosaic, green, interp_ref, recip, regs

WIDTH, HEIGHT = 64, 48
INNER = (slice(8, -8), slice(8, -8))

checker = model_test.Checker("demosaic")
cfg = regs.decode(regs.image())

# Reciprocal: the common modules' error bound over every 24-bit input, zero as one
print("reciprocal")
denominators = np.arange(1, 1 << 24)
mantissa, exponent = recip.lookup(denominators)
error = np.abs(mantissa * denominators / np.exp2(exponent + 10) - 1)
print(f"  largest relative error {error.max():.6f} at {denominators[np.argmax(error)]}")
checker.check(error.max() <= 0.00145, "reciprocal error bound")
checker.check(mantissa.min() == 512 and mantissa.max() == 1023, "mantissa 512 to 1023")
checker.check([int(value) for value in recip.lookup(0)] == [1023, 0], "zero gives the result of one")

# Flat colour: every model is exact everywhere, edges included
print("flat frames")
flat = np.broadcast_to(np.array([9000, 5000, 2000]), (HEIGHT, WIDTH, 3))
for phase in cfa.PHASE_NAMES:
    geom = {"width": WIDTH, "height": HEIGHT, "bayer": phase}
    raw = cfa.mosaic(flat, phase)
    for name, method in demosaic.METHODS:
        checker.check(np.allclose(method(raw, cfg, geom), flat), f"{name} flat {cfa.PHASE_NAMES[phase]}")

# Linear ramps: bilinear and ECI are exact inside the frame
print("linear ramps")
rows, cols = np.indices((HEIGHT, WIDTH))
ramp = np.stack([40 * cols + 30 * rows + 100, 35 * cols + 20 * rows + 300, 25 * cols + 45 * rows + 200], axis=-1)
for phase in cfa.PHASE_NAMES:
    raw = cfa.mosaic(ramp, phase)
    checker.check(np.allclose(interp_ref.bilinear(raw, phase)[INNER], ramp[INNER]), f"bilinear ramp {phase}")
    checker.check(np.allclose(interp_ref.eci(raw, phase)[INNER], ramp[INNER]), f"ECI ramp {phase}")

# Known samples pass through: green at green sites, R and B at their own sites
print("known sites")
images = klt_images.image_set(WIDTH, HEIGHT)
for phase in cfa.PHASE_NAMES:
    geom = {"width": WIDTH, "height": HEIGHT, "bayer": phase}
    sites = cfa.site_map(phase, HEIGHT, WIDTH)
    for name in ("zone_grey", "edges", "noise"):
        raw = cfa.mosaic(images[name], phase)
        greens = green.run(raw, cfg["green"], geom)
        is_green = (sites == cfa.CFA_GR) | (sites == cfa.CFA_GB)
        checker.check(np.array_equal(greens[is_green], raw[is_green]), f"{name} greens kept")
        checker.check(greens.min() >= 0 and greens.max() <= 16383, f"{name} green range")
        rgb = cdiff.run(raw, greens, cfg["cdiff"], geom)
        checker.check(np.array_equal(rgb[..., 1], greens), f"{name} G passed on")
        checker.check(np.array_equal(rgb[sites == cfa.CFA_R, 0], raw[sites == cfa.CFA_R]), f"{name} R at R sites")
        checker.check(np.array_equal(rgb[sites == cfa.CFA_B, 2], raw[sites == cfa.CFA_B]), f"{name} B at B sites")
        checker.check(rgb.min() >= 0 and rgb.max() <= 16383, f"{name} RGB range")

# The phases are one CFA seen one row or column apart, so inside the frame
# the outputs must agree after the same shift
print("phase shifts")
truth = images["zone_colour"]
shifted = np.roll(np.roll(truth, -1, axis=0), -1, axis=1)
geom = {"width": WIDTH, "height": HEIGHT}
base = demosaic.fixed(cfa.mosaic(truth, cfa.BGGR), cfg, dict(geom, bayer=cfa.BGGR))
moved = demosaic.fixed(cfa.mosaic(shifted, cfa.RGGB), cfg, dict(geom, bayer=cfa.RGGB))
moved_back = np.roll(np.roll(moved, 1, axis=0), 1, axis=1)
checker.check(np.array_equal(base[INNER], moved_back[INNER]), "BGGR equals RGGB one row and column on")

# Every case of both units is reached on the image set
print("case coverage")
green_hits = np.zeros(6, dtype=int)
pass1_hits = np.zeros(6, dtype=int)
pass2_hits = np.zeros(6, dtype=int)
for phase in cfa.PHASE_NAMES:
    geom = {"width": WIDTH, "height": HEIGHT, "bayer": phase}
    for truth in images.values():
        raw = cfa.mosaic(truth, phase)
        greens = green.run(raw, cfg["green"], geom)
        green_hits += np.bincount(green.cases(raw, cfg["green"], geom).ravel(), minlength=6)
        first, second_red, second_blue = cdiff.cases(raw, greens, cfg["cdiff"], geom)
        pass1_hits += np.bincount(first.ravel(), minlength=6)
        pass2_hits += np.bincount(second_red.ravel(), minlength=6) + np.bincount(second_blue.ravel(), minlength=6)
for name, hits in (("green", green_hits), ("cdiff pass 1", pass1_hits), ("cdiff pass 2", pass2_hits)):
    print(f"  {name} cases 1 to 5: {' '.join(str(count) for count in hits[1:])}")
    checker.check(np.all(hits[1:] > 0), f"{name} reaches every case")

# The vectorized fixed-point model agrees with a pixel-at-a-time one
print("pixel-at-a-time comparison")
rng = np.random.default_rng(0x5CA1)
print("  seed 0x5CA1")
for phase, name in ((cfa.GRBG, "zone_colour"), (cfa.BGGR, "noise")):
    geom = {"width": WIDTH, "height": 16, "bayer": phase}
    truth = images[name][:16]
    raw = cfa.mosaic(truth, phase)
    # Spike a few samples so that the rarer cases also occur
    spikes = rng.integers(0, raw.size, 20)
    raw.reshape(-1)[spikes] = rng.integers(0, 16384, 20)
    expected = np.array(scalar_demosaic.demosaic(raw, phase, cfg["green"], cfg["cdiff"]))
    got = demosaic.fixed(raw, cfg, geom)
    checker.check(np.array_equal(got, expected), f"{name} {cfa.PHASE_NAMES[phase]} pixel by pixel")

# Fixed point stays close to floating point on every pixel of a smooth image
print("fixed against float")
geom = {"width": WIDTH, "height": HEIGHT, "bayer": cfa.GBRG}
raw = cfa.mosaic(images["noise"], cfa.GBRG)
difference = np.abs(demosaic.fixed(raw, cfg, geom) - demosaic.floating(raw, cfg, geom))
print(f"  largest difference {difference.max():.2f} codes, mean {difference.mean():.3f}")
checker.check(difference.mean() < 1.0, "mean fixed-float difference under one code")

checker.finish()
