#!/usr/bin/env python3
"""Merge unit vectors: staggered beat streams and merged pairs from the reference model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from klt_model import hdr, ingress  # noqa: E402

RAW_MAX = 0xFFF
MAX_EXPOSURES = 3
STEPS = 2


def pack(fields):
    """Pack (value, width) pairs MSB first, as a SystemVerilog packed struct."""
    value = 0
    for field, width in fields:
        value = (value << width) | (int(field) & ((1 << width) - 1))
    return value


def pack_array(values, width):
    """Packed array [N-1:0][width-1:0]: element N-1 is the most significant."""
    return [(v, width) for v in reversed(list(values))]


def settings(count, black, ratio, low, high, saturation, slope=None):
    """The "hdr" dict of the register decode; the slope defaults to what the host writes."""
    if slope is None:
        slope = [(65536 + (top - bottom) // 2) // (top - bottom) if top > bottom else 0
                 for bottom, top in zip(low, high)]
    return {
        "exposures": count,
        "black": black,
        "ratio": list(ratio),
        "low": list(low),
        "high": list(high),
        "slope": [min(value, 0x1_FFFF) for value in slope],
        "saturation": list(saturation),
    }


def packed_cfg(width, height, cfg):
    fields = [(width, 12), (height, 12), (0, 2), (cfg["exposures"], 2)]
    for exposure in reversed(range(MAX_EXPOSURES)):
        fields += pack_array(cfg["black"][exposure], 12)
    fields += pack_array(cfg["ratio"], 17)
    fields += pack_array(cfg["low"], 12)
    fields += pack_array(cfg["high"], 12)
    fields += pack_array(cfg["slope"], 17)
    fields += pack_array(cfg["saturation"], 12)
    return pack(fields)


def scene(rng, kind, width, height):
    """Scene radiance in units of exposure 0 codes, up to far above its full scale."""
    rows, cols = np.indices((height, width))
    if kind == "ramp":
        # Horizontal sweep from dark to 300 times full scale, with row texture
        position = cols / max(1, width - 1)
        radiance = 20.0 * np.power(60_000.0, position) * (1.0 + 0.05 * np.sin(rows * 0.7))
    elif kind == "band":
        # Around the blend thresholds of exposure 0
        radiance = 1800.0 + 2200.0 * ((cols + 3 * rows) % 97) / 96.0
    elif kind == "blocks":
        levels = np.array([50.0, 2500.0, 3600.0, 4200.0, 30_000.0, 400_000.0])
        radiance = levels[((cols // 6) + (rows // 4)) % len(levels)]
    else:
        radiance = np.exp(rng.uniform(np.log(10.0), np.log(2_000_000.0), (height, width)))
    return radiance


def exposures_of(rng, radiance, count, cfg, noise):
    """Raw samples of each exposure: radiance over its ratio, plus black level and noise, clipped."""
    height, width = radiance.shape
    rows, cols = np.indices((height, width))
    phase = 2 * (rows & 1) + (cols & 1)
    images = []
    for exposure in range(count):
        gain = 1.0 if exposure == 0 else 256.0 / cfg["ratio"][exposure - 1]
        black = np.asarray(cfg["black"][exposure])[phase]
        value = radiance * gain + black + rng.normal(0.0, noise, (height, width))
        images.append(np.clip(np.rint(value), 0, RAW_MAX).astype(np.int64))
    return images


def random_exposures(rng, count, width, height):
    return [rng.integers(0, RAW_MAX + 1, (height, width)).astype(np.int64) for _ in range(count)]


def write_case(out_dir, index, name, images, cfg, delays):
    height, width = images[0].shape
    count = cfg["exposures"]
    merged = hdr.merge(images, cfg)
    order = ingress.stagger_slots(height, delays)
    beats = 0
    with open(os.path.join(out_dir, f"case{index}.in"), "w") as handle:
        for exposure, row in order:
            line = images[exposure][row]
            for pair in range(width // 2):
                sof = row == 0 and pair == 0
                eol = pair == width // 2 - 1
                word = pack([(sof, 1), (eol, 1), (exposure, 2), (line[2 * pair + 1], 12), (line[2 * pair], 12)])
                handle.write(f"{word:07x}\n")
                beats += 1
    with open(os.path.join(out_dir, f"case{index}.out"), "w") as handle:
        for pair in merged.reshape(-1, 2):
            handle.write(f"{(int(pair[1]) << 20) | int(pair[0]):010x}\n")
    with open(os.path.join(out_dir, f"case{index}.cfg"), "w") as handle:
        handle.write(f"{packed_cfg(width, height, cfg):x}\n")
    with open(os.path.join(out_dir, f"case{index}.size"), "w") as handle:
        handle.write(f"{beats:x}\n{merged.size // 2:x}\n")

    # Say what the frame exercises
    notes = []
    if count > 1:
        corrected = [hdr.black_corrected(image, cfg["black"][e]) for e, image in enumerate(images)]
        for step in range(count - 1):
            level = hdr.quad_level(corrected[step])
            weight = hdr.weight(level, cfg["low"][step], cfg["high"][step], cfg["slope"][step])
            band = int(np.count_nonzero((weight > 0) & (weight < hdr.WEIGHT_ONE)))
            clipped = int(np.count_nonzero(images[step] >= cfg["saturation"][step]))
            notes.append(f"step {step}: {band} in the blend band, {clipped} at saturation")
    print(f"case {index} {name}: {width}x{height}, E {count}, delays {delays}, {beats} beats; " + "; ".join(notes))


def default_black():
    return [[64, 60, 70, 66], [40, 44, 48, 52], [30, 31, 32, 33]]


def small_cases(rng):
    """64-pixel frames: every exposure count, offsets of one line and more, corner settings."""
    black = default_black()
    two = settings(2, black, (0x1000, 0x100), (2000, 0), (3500, 0), (3900, 0xFFF))
    three = settings(3, black, (0x800, 0x1_0000), (1800, 2200), (3300, 3700), (4000, 3950))
    steep = settings(2, black, (0x1_0000, 0x100), (100, 0), (4000, 0), (3000, 0xFFF), slope=(0x1_FFFF, 0))
    inverted = settings(3, [[4095] * 4, [0] * 4, [200] * 4], (0x1_FFFF, 0x1_FFFF), (3000, 10), (1000, 5), (0, 0))
    one = settings(1, black, (0x100, 0x100), (0x800, 0x800), (0xC00, 0xC00), (0xFFF, 0xFFF))
    cases = []
    width, height = 64, 16
    cases.append(("E1 random", random_exposures(rng, 1, width, height), one, [0]))
    for kind in ("ramp", "band", "blocks", "random"):
        radiance = scene(rng, kind, width, height)
        cases.append((f"E2 {kind}, offset 1", exposures_of(rng, radiance, 2, two, 8.0), two, [0, 1]))
        cases.append((f"E3 {kind}, offsets 2 and 1", exposures_of(rng, radiance, 3, three, 8.0), three, [0, 1, 2]))
    cases.append(("E2 random, offset 6", random_exposures(rng, 2, width, height), two, [0, 6]))
    cases.append(("E3 random, offset 5", random_exposures(rng, 3, width, height), three, [0, 2, 5]))
    cases.append(("E2 steep slope", random_exposures(rng, 2, width, height), steep, [0, 3]))
    cases.append(("E3 inverted thresholds", random_exposures(rng, 3, width, height), inverted, [0, 1, 4]))
    cases.append(("E3 all behind by 10", random_exposures(rng, 3, width, 20), three, [0, 0, 10]))
    cases.append(("E1 ramp", [scene(rng, "band", width, height).astype(np.int64) & RAW_MAX], one, [0]))
    return cases


def wide_cases(rng, count):
    """3840-pixel frames at the store limit, which wrap each pool."""
    width = 3840
    black = default_black()
    if count == 1:
        cfg = settings(1, black, (0x100, 0x100), (0x800, 0x800), (0xC00, 0xC00), (0xFFF, 0xFFF))
        return [("E1 wide random", random_exposures(rng, 1, width, 6), cfg, [0])]
    limit = ingress.most_lines_ahead(count, width)
    rows = ingress.POOL_WORDS[count] // (width // 2)
    height = max(2 * rows + 4, limit + 4)
    if count == 2:
        cfg = settings(2, black, (0x1000, 0x100), (2000, 0), (3500, 0), (3900, 0xFFF))
        delays = [0, limit]
    else:
        cfg = settings(3, black, (0x800, 0x1_0000), (1800, 2200), (3300, 3700), (4000, 3950))
        delays = [0, limit // 2, limit]
    radiance = scene(rng, "ramp", width, height)
    return [(f"E{count} wide at the store limit", exposures_of(rng, radiance, count, cfg, 8.0), cfg, delays)]


def main():
    out_root = sys.argv[1] if len(sys.argv) > 1 else "build/vectors/hdr"
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 7
    rng = np.random.default_rng(seed)
    sets = {"small": small_cases(rng)}
    for count in (1, 2, 3):
        sets[f"wide{count}"] = wide_cases(rng, count)
    for name, cases in sets.items():
        out_dir = os.path.join(out_root, name)
        os.makedirs(out_dir, exist_ok=True)
        print(f"merge vectors {name}, seed {seed}, {len(cases)} cases into {out_dir}")
        for index, (label, images, cfg, delays) in enumerate(cases):
            write_case(out_dir, index, label, images, cfg, delays)
        with open(os.path.join(out_dir, "cases.hex"), "w") as handle:
            handle.write(f"{len(cases):x}\n")


if __name__ == "__main__":
    main()
