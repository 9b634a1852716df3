#!/usr/bin/env python3
# Green unit test vectors

import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE))

from klt_model import cfa, green, recip, weights  # noqa: E402
import scenes  # noqa: E402

SEED = 7
CLAMP_SEED = 8
RESET_CFG = {"ratio": 0x180, "t1": 0x200, "t2": 0x2000, "de": 0x400}

# Lift the strength limit for the clamp windows, and make nothing textured in the blend frames
ONE_SIDED_CFG = {"ratio": 0x180, "t1": 0x200, "t2": 0xFFFFF, "de": 0x400}
BLEND_CFG = {"ratio": 0x180, "t1": 0xFFFFF, "t2": 0xFFFFF, "de": 0x400}

# Set the low four ratio bits, which the other textured frames leave at zero
FINE_RATIO_CFG = {"ratio": 0x14F, "t1": 0x40, "t2": 0x8000, "de": 0x100}

CLAMP_ROWS = (4, 11)
CLAMP_COLUMNS = range(3, 60, 8)
CLAMP_HEIGHT = 16
CLAMP_WIDTH = 64
ONE_SIDED_MAX = 24_000
BLEND_MAX = 70_000
DRAW_LIMIT = 200_000


def frame(rgb, bayer, cfg=None):
    cfg = dict(RESET_CFG if cfg is None else cfg)
    raw = cfa.mosaic(rgb, bayer).astype(np.int64)
    return raw, bayer, cfg


def directed_set(rng):
    frames = []
    builders = [
        lambda: scenes.stripes(16, 64, vertical=False),
        lambda: scenes.stripes(16, 64, vertical=True),
        lambda: scenes.stripes_with_step(16, 64, vertical=False),
        lambda: scenes.stripes_with_step(32, 64, vertical=True),
        lambda: scenes.flat(16, 64),
        lambda: scenes.noise(16, 64, rng),
    ]
    for build in builders:
        rgb = build()
        for bayer in range(4):
            frames.append(frame(rgb, bayer))

    # Fine ratio on a zone plate
    rgb = scenes.zone_plate(18, 64)
    for bayer in range(4):
        frames.append(frame(rgb, bayer, FINE_RATIO_CFG))
    return frames


def image_set(rng):
    frames = [
        frame(scenes.zone_plate(18, 96), cfa.RGGB),
        frame(scenes.fence(16, 96, vertical=True), cfa.GRBG),
        frame(scenes.fence(18, 64, vertical=False), cfa.GBRG),
        frame(scenes.color_edges(16, 64), cfa.BGGR),
        frame(scenes.ramp(18, 64), cfa.GRBG),
        frame(scenes.noise(16, 96, rng), cfa.RGGB),
        frame(scenes.smooth_noise(18, 96, rng), cfa.BGGR),
        frame(scenes.zone_plate(32, 128, rate=1.6), cfa.GBRG),
        # Widest line, so every line-buffer address is used
        frame(scenes.fence(16, 3840, vertical=True), cfa.BGGR),
        # Ratio below one, so both directions can pass
        frame(scenes.zone_plate(18, 64), cfa.RGGB, {"ratio": 0xC0, "t1": 0x40, "t2": 0x8000, "de": 0x100}),
        # Thresholds at their extremes
        frame(scenes.color_edges(16, 64), cfa.GRBG, {"ratio": 0x100, "t1": 0, "t2": 0xFFFFF, "de": 0}),
        frame(scenes.noise(16, 64, rng), cfa.BGGR, {"ratio": 0xFFF, "t1": 0xFFFFF, "t2": 0, "de": 0xFFFFF}),
    ]
    return frames


def unclamped_weight(numerator, denominator):
    """Weight of the reciprocal product without the limit at one."""
    mantissa, shift = recip.lookup(denominator)
    return (numerator * mantissa + np.left_shift(1, shift - 1)) >> shift


def blend_green(terms, weight):
    blend = 1024 * terms["base"] + weight * terms["diff"]
    return np.clip((blend + 2048) >> 12, 0, green.PIX_MAX)


def overshoot_denominators(limit):
    """Denominators whose weight for n = m rounds to above one."""
    denominator = np.arange(1, limit, dtype=np.int64)
    return denominator[unclamped_weight(denominator, denominator) > weights.WEIGHT_ONE]


def pick_denominators(candidates, count, upper, rng):
    """The five smallest, then draws spread over every power of two up to upper."""
    picks = list(candidates[:5])
    octaves = [
        candidates[(candidates >= 1 << k) & (candidates < min(2 << k, upper))]
        for k in range(10, upper.bit_length())
    ]
    octaves = [octave for octave in octaves if len(octave)]
    while len(picks) < count:
        octave = octaves[len(picks) % len(octaves)]
        picks.append(octave[rng.integers(len(octave))])
    return [int(value) for value in picks]


def exposes_clamp(patch, case, denominator, cfg):
    """True where the centre of a 7x7 patch has n = m = denominator in the case and a large difference."""
    terms = green.analyse(patch, cfg)
    centre = {key: value[3, 3] for key, value in terms.items()}
    if centre["case"] != case or centre["num"] != denominator or centre["den"] != denominator:
        return False
    if unclamped_weight(centre["num"], centre["den"]) <= weights.WEIGHT_ONE:
        return False

    # Keep the difference at 4096 or more, so one weight step moves the green by a code or more
    expected = blend_green(centre, weights.weight_fixed(centre["num"], centre["den"], True))
    if expected in (0, green.PIX_MAX) or abs(centre["diff"]) < 4096:
        return False
    return blend_green(centre, weights.WEIGHT_ONE + 1) != expected


def draw_window(build, case, denominator, cfg, rng):
    for _ in range(DRAW_LIMIT):
        patch = build(denominator, rng)
        if patch is None:
            continue
        if case == 2:
            patch = patch.T
        if exposes_clamp(patch, case, denominator, cfg):
            return patch
    raise RuntimeError(f"no case {case} window found for a denominator of {denominator}")


def place_cross(raw, patch, row, column):
    raw[row, column - 3 : column + 4] = patch[3, :]
    raw[row - 3 : row + 4, column] = patch[:, 3]


def clamp_targets(bayer):
    sites = cfa.site_map(bayer, CLAMP_HEIGHT, CLAMP_WIDTH)
    targets = []
    for row in CLAMP_ROWS:
        for column in CLAMP_COLUMNS:
            # Step off green sites
            if sites[row, column] in (cfa.CFA_GR, cfa.CFA_GB):
                column += 1
            targets.append((row, column))
    return targets


def clamp_set(rng):
    """Windows with numerator equal to a denominator whose rounded weight is 1025, in cases 1, 2 and 5."""
    per_row = len(CLAMP_COLUMNS)
    one_sided = overshoot_denominators(ONE_SIDED_MAX)
    blended = overshoot_denominators(BLEND_MAX)
    picks = {
        1: pick_denominators(one_sided, 4 * per_row, ONE_SIDED_MAX, rng),
        2: pick_denominators(one_sided, 4 * per_row, ONE_SIDED_MAX, rng),
        5: pick_denominators(blended, 8 * per_row, BLEND_MAX, rng),
    }
    layouts = [
        (ONE_SIDED_CFG, scenes.one_sided_cross, (1, 2)),
        (BLEND_CFG, scenes.blend_cross, (5, 5)),
    ]
    frames = []
    windows = []
    for bayer in range(4):
        for cfg, build, row_cases in layouts:
            raw = scenes.noise(CLAMP_HEIGHT, CLAMP_WIDTH, rng)[:, :, 1]
            frame_windows = []
            for index, (row, column) in enumerate(clamp_targets(bayer)):
                case = row_cases[index // per_row]
                denominator = picks[case].pop(0)
                patch = draw_window(build, case, denominator, cfg, rng)
                place_cross(raw, patch, row, column)
                frame_windows.append((row, column, case, denominator))
            frames.append((raw, bayer, dict(cfg)))
            windows.append(frame_windows)
    return frames, windows


def check_clamp_windows(frames, windows):
    """Recheck every window in its whole frame against the model; return the count per case."""
    counts = {1: 0, 2: 0, 5: 0}
    for (raw, bayer, cfg), frame_windows in zip(frames, windows):
        height, width = raw.shape
        terms = green.analyse(raw, cfg)
        expected = green.run(raw, cfg, {"width": width, "height": height, "bayer": bayer})
        for row, column, case, denominator in frame_windows:
            centre = {key: value[row, column] for key, value in terms.items()}
            where = f"phase {bayer} row {row} column {column}"
            if centre["case"] != case or centre["num"] != denominator or centre["den"] != denominator:
                raise RuntimeError(f"{where}: case {centre['case']} n {centre['num']} m {centre['den']}")
            weight = weights.weight_fixed(centre["num"], centre["den"], True)
            if blend_green(centre, weight) != expected[row, column]:
                raise RuntimeError(f"{where}: blend differs from the model")
            if blend_green(centre, weights.WEIGHT_ONE + 1) == expected[row, column]:
                raise RuntimeError(f"{where}: a weight of 1025 gives the same green")
            counts[case] += 1
    return counts


def write_set(path, frames):
    totals = np.zeros(6, dtype=np.int64)
    with open(path, "w") as out:
        out.write(f"{len(frames)}\n")
        for raw, bayer, cfg in frames:
            height, width = raw.shape
            geom = {"width": width, "height": height, "bayer": bayer}
            expected = green.run(raw, cfg, geom)
            totals += np.bincount(green.cases(raw, cfg, geom).ravel(), minlength=6)
            out.write(f"{width} {height} {bayer} {cfg['ratio']} {cfg['t1']} {cfg['t2']} {cfg['de']}\n")
            for plane in (raw, expected):
                for row in plane:
                    out.write(" ".join(f"{int(value):04x}" for value in row) + "\n")
    print(f"{path.name}: {len(frames)} frames, cases 1 to 5: {' '.join(str(n) for n in totals[1:])}")
    return totals


def main():
    if len(sys.argv) != 2:
        print("usage: gen_vectors.py OUTPUT_DIR")
        return 2
    out_dir = Path(sys.argv[1])
    out_dir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)
    directed = write_set(out_dir / "directed.hex", directed_set(rng))
    write_set(out_dir / "frames.hex", image_set(rng))
    missing = [str(index) for index in range(1, 6) if directed[index] == 0]
    if missing:
        print(f"directed set misses case {', '.join(missing)}")
        return 1

    # Check every clamp window in its frame before writing
    frames, windows = clamp_set(np.random.default_rng(CLAMP_SEED))
    counts = check_clamp_windows(frames, windows)
    print(
        f"clamp windows with n = m and a weight of 1025 before the clamp: "
        f"case 1 {counts[1]}, case 2 {counts[2]}, case 5 {counts[5]}"
    )
    clamp = write_set(out_dir / "clamp.hex", frames)
    missing = [str(index) for index in range(1, 6) if clamp[index] == 0]
    if missing:
        print(f"clamp set misses case {', '.join(missing)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
