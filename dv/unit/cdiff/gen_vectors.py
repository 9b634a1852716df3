#!/usr/bin/env python3
# Colour-difference unit vectors

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "..", "gen"))

from klt_model import cdiff, cfa, green  # noqa: E402
import klt_images  # noqa: E402

PIX_MAX = (1 << 14) - 1
LANE_BITS = 28
OUT_LANE_BITS = 42

DEFAULT = {"ratio": 0x180, "t1": 0x400, "t2": 0x2000, "de": 0x400}
GREEN_DEFAULT = {"ratio": 0x180, "t1": 0x200, "t2": 0x2000, "de": 0x400}

# Images of the zone-plate and fence frames
ZONES_AND_FENCES = (
    "zone_grey",
    "zone_colour",
    "fence_v3p5",
    "fence_v2p5",
    "fence_h3",
    "fence_d4",
    "edges",
)

# Threshold sets that steer the case selection
STEER = {
    "default": DEFAULT,
    "one_sided": {"ratio": 0x100, "t1": 0, "t2": 0xFFFFF, "de": 0},
    "two_sided": {"ratio": 0x100, "t1": 0, "t2": 0xFFFFF, "de": 0xFFFFF},
    "blend": {"ratio": 0x180, "t1": 0xFFFFF, "t2": 0xFFFFF, "de": 0},
    "low_ratio": {"ratio": 0x040, "t1": 0, "t2": 0xFFFFF, "de": 0x100},
    "tight": {"ratio": 0x300, "t1": 0x100, "t2": 0x800, "de": 0x80},
}


def mosaic_frame(truth, bayer):
    """Sample and reconstructed green of a 14-bit (H, W, 3) image."""
    raw = cfa.mosaic(truth, bayer)
    geom = {"width": raw.shape[1], "height": raw.shape[0], "bayer": bayer}
    return raw, green.run(raw, GREEN_DEFAULT, geom)


def smooth_green(raw, bayer):
    """Any smooth green plane: a 3x3 box average of the green sites."""
    sites = cfa.site_map(bayer, *raw.shape)
    is_green = (sites == cfa.CFA_GR) | (sites == cfa.CFA_GB)
    pad = cfa.pad_mirror(np.where(is_green, raw, 0), 1)
    count = cfa.pad_mirror(is_green.astype(np.int64), 1)
    height, width = raw.shape
    offsets = [(dy, dx) for dy in (-1, 0, 1) for dx in (-1, 0, 1)]
    total = sum(pad[1 + dy : 1 + dy + height, 1 + dx : 1 + dx + width] for dy, dx in offsets)
    weight = sum(count[1 + dy : 1 + dy + height, 1 + dx : 1 + dx + width] for dy, dx in offsets)
    return np.where(is_green, raw, total // weight)


def directed_images(width, height, rng):
    """Small structures that put every case of both passes in front of the unit."""
    rows, cols = np.indices((height, width))
    images = {}

    # Step edges in four directions with different colours on each side
    for name, mask in (
        ("step_v", cols >= width // 2 + 1),
        ("step_h", rows >= height // 2),
        ("step_d", rows + cols >= (width + height) // 2),
        ("step_a", cols - rows >= width // 3),
    ):
        image = np.where(mask[..., None], [0.8, 0.3, 0.1], [0.1, 0.5, 0.9])
        images[name] = klt_images.quantize(image)

    # Thin lines one and two pixels wide
    line = np.full((height, width, 3), 0.2)
    line[:, width // 3] = [0.9, 0.9, 0.2]
    line[height // 2 : height // 2 + 2, :] = [0.1, 0.8, 0.8]
    line[rows == cols] = [0.9, 0.1, 0.6]
    images["lines"] = klt_images.quantize(line)

    # Corners: one side uniform, the other busy
    corner = np.full((height, width, 3), 0.5)
    busy = (cols < width // 2) & ((rows + cols) % 3 == 0)
    corner[busy] = [0.95, 0.1, 0.1]
    corner[(rows < height // 2) & (cols >= width // 2) & (cols % 2 == 0)] = [0.1, 0.1, 0.95]
    images["corners"] = klt_images.quantize(corner)

    # Flat field, then uniform noise over the full range
    images["flat"] = np.full((height, width, 3), 4000, dtype=np.int64)
    images["uniform"] = rng.integers(0, PIX_MAX + 1, (height, width, 3))
    images["checker"] = klt_images.quantize(
        np.where(((rows // 2 + cols // 2) % 2 == 0)[..., None], [0.9, 0.9, 0.9], [0.05, 0.05, 0.05])
    )
    zone = klt_images.zone_plate(width, height, peak=0.4, colour=True)
    images["zone"] = klt_images.quantize(zone)
    images["fence_d"] = klt_images.quantize(klt_images.fence(width, height, 4.0, "d"))
    return images


def all_cases(raw, grn, bayer, cfg):
    geom = {"width": raw.shape[1], "height": raw.shape[0], "bayer": bayer}
    return np.stack(cdiff.cases(raw, grn, cfg, geom))


def boundary(raw, grn, bayer, cfg, field, low, high, planes):
    """A threshold that some strength of one pass meets exactly, by bisection, or None."""
    probe = dict(cfg)

    def cases_at(value):
        probe[field] = value
        return all_cases(raw, grn, bayer, probe)[planes]

    low_cases = cases_at(low)
    if np.array_equal(low_cases, cases_at(high)):
        return None
    while high - low > 1:
        middle = (low + high) // 2
        if np.array_equal(cases_at(middle), low_cases):
            low = middle
        else:
            high = middle
    return high


def build_sets(rng):
    """Frames of every set: (truth or None, raw, green, bayer, cfg)."""
    sets = {"directed": [], "frames": [], "random": [], "short": [], "wide": []}

    # Directed windows under every threshold set and phase
    for index, (steer, cfg) in enumerate(STEER.items()):
        for name, truth in directed_images(64, 16, rng).items():
            bayer = (index + len(name)) % 4
            raw, grn = mosaic_frame(truth, bayer)
            sets["directed"].append((name + "/" + steer, raw, grn, bayer, cfg))

    # Thresholds placed exactly on a strength, so each comparison meets equality
    limits = {"ratio": (0, 0xFFF), "t1": (0, 0x60000), "t2": (0, 0x20000), "de": (0, 0x10000)}
    for index, name in enumerate(("zone", "corners", "step_d", "lines")):
        truth = directed_images(64, 16, rng)[name]
        bayer = index % 4
        raw, grn = mosaic_frame(truth, bayer)
        for field, (low, high) in limits.items():
            for label, planes in (("pass1", slice(0, 1)), ("pass2", slice(1, 3))):
                base = {"ratio": 0x100, "t1": 0x100, "t2": 0x8000, "de": 0x200}
                value = boundary(raw, grn, bayer, base, field, low, high, planes)
                if value is None:
                    continue
                for offset in (0, -1):
                    cfg = dict(base)
                    cfg[field] = value + offset
                    title = f"{name}/{label} {field}={value + offset}"
                    sets["directed"].append((title, raw, grn, bayer, cfg))

    # Extremes: full-scale and zero samples against a smooth green
    for bayer in range(4):
        raw = rng.choice([0, PIX_MAX], size=(16, 64))
        sets["directed"].append(("extreme", raw, smooth_green(raw, bayer), bayer, DEFAULT))

    # Fences and zone plates at every phase and both widths and heights
    for width, height in ((64, 16), (96, 18), (64, 18), (96, 16)):
        images = klt_images.image_set(width, height)
        for bayer in range(4):
            for name in ZONES_AND_FENCES:
                raw, grn = mosaic_frame(images[name], bayer)
                sets["frames"].append((f"{name} {width}x{height}", raw, grn, bayer, DEFAULT))

    # Noise with random thresholds and sizes
    for index in range(12):
        width = int(rng.choice([64, 96, 128]))
        height = int(rng.choice([16, 18, 20]))
        bayer = index % 4
        truth = rng.integers(0, PIX_MAX + 1, (height, width, 3))
        raw, grn = mosaic_frame(truth, bayer)
        cfg = {
            "ratio": int(rng.integers(0x80, 0x400)),
            "t1": int(rng.integers(0, 0x8000)),
            "t2": int(rng.integers(0x100, 0x20000)),
            "de": int(rng.integers(0, 0x2000)),
        }
        sets["random"].append(("noise", raw, grn, bayer, cfg))

    # Short frames for the reset, flush and random-start runs
    for bayer in range(4):
        truth = klt_images.quantize(klt_images.zone_plate(64, 16, peak=0.35, colour=True))
        raw, grn = mosaic_frame(truth, bayer)
        sets["short"].append(("zone 64x16", raw, grn, bayer, DEFAULT))

    # Widest line, which fills every line-buffer word
    truth = klt_images.quantize(klt_images.zone_plate(3840, 16, peak=0.45, colour=True))
    raw, grn = mosaic_frame(truth, 1)
    sets["wide"].append(("zone 3840x16", raw, grn, 1, DEFAULT))
    return sets


def pack_pairs(lanes, bits):
    """Pairs of lane words as integers, left pixel in the low bits."""
    left, right = lanes[:, 0::2].ravel(), lanes[:, 1::2].ravel()
    return [int(low) | (int(high) << bits) for low, high in zip(left, right)]


def coverage(frames):
    """Hits of every case and class of both passes over a set."""
    hits = {}
    for _, raw, grn, bayer, cfg in frames:
        geom = {"width": raw.shape[1], "height": raw.shape[0], "bayer": bayer}
        pass1, pass2_red, pass2_blue = cdiff.cases(raw, grn, cfg, geom)
        sites = cfa.site_map(bayer, *raw.shape)
        for case in range(1, 6):
            for site, label in ((cfa.CFA_B, "R-G at B"), (cfa.CFA_R, "B-G at R")):
                key = (f"pass1 {label}", case)
                hits[key] = hits.get(key, 0) + int(np.sum((pass1 == case) & (sites == site)))
            for plane, cases in (("R-G", pass2_red), ("B-G", pass2_blue)):
                for site, label in ((cfa.CFA_GR, "Gr"), (cfa.CFA_GB, "Gb")):
                    key = (f"pass2 {plane} at {label}", case)
                    hits[key] = hits.get(key, 0) + int(np.sum((cases == case) & (sites == site)))
    return hits


def write_set(path, frames):
    with open(path, "w") as out:
        out.write(f"{len(frames):x}\n")
        for _, raw, grn, bayer, cfg in frames:
            height, width = raw.shape
            geom = {"width": width, "height": height, "bayer": bayer}
            rgb = cdiff.run(raw, grn, cfg, geom)
            assert rgb.min() >= 0 and rgb.max() <= PIX_MAX
            fields = [width, height, bayer, cfg["ratio"], cfg["t1"], cfg["t2"], cfg["de"]]
            out.write(" ".join(f"{value:x}" for value in fields) + "\n")
            lanes_in = raw | (grn << 14)
            lanes_out = rgb[..., 0] | (rgb[..., 1] << 14) | (rgb[..., 2] << 28)
            for word in pack_pairs(lanes_in, LANE_BITS):
                out.write(f"{word:014x}\n")
            for word in pack_pairs(lanes_out, OUT_LANE_BITS):
                out.write(f"{word:021x}\n")


def main():
    parser = argparse.ArgumentParser(description="write colour-difference unit vectors")
    parser.add_argument("outdir")
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()

    print(f"seed {args.seed}")
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.outdir, exist_ok=True)
    sets = build_sets(rng)
    for name, frames in sets.items():
        path = os.path.join(args.outdir, f"{name}.txt")
        write_set(path, frames)
        pairs = sum(raw.size // 2 for _, raw, _, _, _ in frames)
        print(f"{name}: {len(frames)} frames, {pairs} pairs, {path}")

    # Every case and class must be in the directed set
    hits = coverage(sets["directed"])
    missing = [key for key, count in hits.items() if count == 0]
    for (label, case), count in sorted(hits.items()):
        print(f"  {label:18s} case {case}: {count}")
    if missing:
        print(f"FAIL: directed set misses {missing}")
        return 1
    print("directed set covers every case and class")
    return 0


if __name__ == "__main__":
    sys.exit(main())
