#!/usr/bin/env python3
"""Tone grid unit vectors from the reference model."""

import argparse
import math
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve()
sys.path.insert(0, str(HERE.parents[2] / "model"))

from klt_model import tone  # noqa: E402

MASK32 = 0xFFFFFFFF
FIRST_TARGET = 28
AREAS = 4


def quad_levels(quad_rows, quad_cols, seed, offset, gx, gy, noise):
    """The lq of every quad, from the hash that the testbench repeats."""
    k = np.arange(quad_rows, dtype=np.uint64)[:, None]
    m = np.arange(quad_cols, dtype=np.uint64)[None, :]
    x = (k * np.uint64(2654435761) + m * np.uint64(40503) + np.uint64(seed * 97)) & np.uint64(MASK32)
    x ^= x >> np.uint64(15)
    x = (x * np.uint64(2246822519)) & np.uint64(MASK32)
    x ^= x >> np.uint64(13)
    ramp = np.uint64(offset) + np.uint64(gx) * m + np.uint64(gy) * k + x % np.uint64(noise + 1)
    return (ramp % np.uint64(tone.LOG_MAX + 1)).astype(np.int64)


def reciprocal(area):
    shift = 15 + math.ceil(math.log2(area))
    return min(65535, round((1 << shift) / area)), shift


def make_cfg(width, height, cols, rows, zone_w, zone_h, alpha=8, boost=12288, cut=12288, curve="lift",
             fields=None):
    """Registers for a zone grid; fields, when given, are the zone counts as written."""
    quad_cols, quad_rows = width // 2, height // 2
    rest_w = quad_cols - (cols - 1) * zone_w
    rest_h = quad_rows - (rows - 1) * zone_h
    areas = [zone_w * zone_h, rest_w * zone_h, zone_w * rest_h, rest_w * rest_h]
    recips = [reciprocal(max(1, area)) for area in areas]
    if curve == "lift":
        nodes = [min(tone.LOG_MAX, 10240 * j + 24000 - 600 * j) for j in range(tone.CURVE_NODES)]
    elif curve == "flat":
        nodes = [163840] * tone.CURVE_NODES
    else:
        nodes = [min(tone.LOG_MAX, 10240 * j) for j in range(tone.CURVE_NODES)]
    return {
        "width": width,
        "height": height,
        "zone_w": zone_w,
        "zone_h": zone_h,
        "step_x": round(32768 / zone_w),
        "step_y": round(32768 / zone_h),
        "step_x_last": min(65535, round(65536 / max(1, zone_w + rest_w))),
        "step_y_last": min(65535, round(65536 / max(1, zone_h + rest_h))),
        "boost": boost,
        "cut": cut,
        "alpha": alpha,
        "recip_mantissa": [mantissa for mantissa, _ in recips],
        "recip_shift": [shift for _, shift in recips],
        "curve": nodes,
        "strength": 256,
        "range": [255] * tone.RANGE_ENTRIES,
        "zone_cols": cols if fields is None else fields[0],
        "zone_rows": rows if fields is None else fields[1],
    }


def zone_key(cfg):
    limits = tone.settings(cfg)
    return (cfg["width"], cfg["height"], limits["zone_cols"], limits["zone_rows"], cfg["zone_w"], cfg["zone_h"])


def last_built_row(lq, cfg):
    """The zone row of the frame's last quad row, which ends the pass."""
    quad_rows, quad_cols = lq.shape
    _, rows, _, zone_h, _, _ = tone.zone_grid(cfg, quad_rows, quad_cols)
    return int(tone.zone_index(quad_rows, zone_h, rows)[-1])


def built_grid(lq, cfg, grid):
    """The grid a pass builds, with the node rows it does not build taken from its last row."""
    built = tone.build(lq, cfg, grid)
    last = last_built_row(lq, cfg)
    for name in ("level", "gain"):
        built[name][last + 1 :] = built[name][last]
    return built


class Scenario:
    """Frame-level swap rule, as the grid module specification states it."""

    def __init__(self, path, cfg):
        self.out = open(path, "w")
        self.cfg = cfg
        self.key = zone_key(cfg)
        self.valid = False
        self.grid = None
        self.grid_frame = 0
        self.eligible = None
        self.use_bank = 0
        self.count = 0
        self.flips = {0: None, 1: None}
        self.armed = None
        self.start_seen = False
        self.sequence = False
        self.during = None
        self.drain = None
        self.write_config(cfg)

    def write_config(self, cfg):
        fields = [cfg[name] for name in (
            "width", "height", "zone_cols", "zone_rows", "zone_w", "zone_h", "step_x", "step_y",
            "step_x_last", "step_y_last", "boost", "cut", "alpha")]
        for area in range(AREAS):
            fields += [cfg["recip_mantissa"][area], cfg["recip_shift"][area]]
        fields += list(cfg["curve"])
        self.out.write("C " + " ".join(str(int(value)) for value in fields) + "\n")

    def configure(self, cfg):
        """Configuration that the next grant loads."""
        self.cfg = cfg
        self.write_config(cfg)

    def event(self, name):
        """An event between frames, after the end of the last one."""
        self.out.write(f"E {name}\n")
        if name == "start":
            self.start(in_flight=self.sequence)
            return
        self.sequence = name == "test_start"
        self.valid = False
        self.eligible = None

    def start(self, in_flight):
        self.start_seen = True
        if not in_flight:
            self.eligible = None

    def event_during(self, name, row):
        """An event at the start of quad row row of the next frame, or in its last build past the frame."""
        self.out.write(f"W {name} {row}\n")
        self.during = (name, row)

    def event_drain(self, name, cycles):
        """An event that many cycles after the pass of the next frame, before that frame ends."""
        if name != "start":
            raise ValueError("only a start is modelled in the drain window")
        self.out.write(f"D {name} {cycles}\n")
        self.drain = cycles

    def inject(self, bank, double, bit=5):
        self.out.write(f"I {FIRST_TARGET + bank} {int(double)} {bit}\n")
        self.armed = (bank, double)

    def grant(self, start=None):
        """A grant, with a start in its own cycle (0) or in the cycle after it (1)."""
        if start not in (None, 0, 1):
            raise ValueError("a start is modelled only in the grant cycle and the cycle after it")
        if start is not None:
            self.out.write(f"S {start}\n")

        # The frame granted with the start is not yet in flight
        if start == 0:
            if self.sequence:
                raise ValueError("a start at a grant inside a test sequence")
            self.start(in_flight=False)
        self.count += 1
        if self.start_seen:
            self.valid = False
            self.start_seen = False
        if self.eligible is not None:
            self.grid, frame, self.use_bank = self.eligible
            self.valid = True
            self.grid_frame = frame
            self.eligible = None
        key = zone_key(self.cfg)
        if key != self.key:
            self.valid = False
            self.key = key
        shown = self.grid_frame if self.valid else 0
        self.out.write(f"G {self.count} {int(self.valid)} {shown}\n")
        if start == 1:
            self.start(in_flight=True)

    def frame(self, seed, offset, gx, gy, noise, flush_row=-1, lead=40, gap=None, rows=None, cut=False):
        """One frame; cut says that a zone row comes before the previous one is built."""
        cfg = self.cfg
        quad_cols, quad_rows = cfg["width"] // 2, cfg["height"] // 2
        gap = quad_cols if gap is None else gap
        if cut:
            self.out.write("U\n")
        self.out.write(f"F {seed} {offset} {gx} {gy} {noise} {flush_row} {lead} {gap}\n")
        lq = quad_levels(quad_rows, quad_cols, seed, offset, gx, gy, noise)
        grid = self.grid if self.valid else None
        during, self.during = self.during, None
        drain, self.drain = self.drain, None
        spoiled = during is not None and during[0] != "start"
        if during is not None:
            if 0 <= flush_row <= during[1]:
                raise ValueError("an event at or after the flush of its frame")
            if spoiled and grid is not None:
                raise ValueError("a test edge during a frame mapped with a grid")

        # A double flip in the bank in use is found in this frame, which recovery ends
        flip = self.flips[self.use_bank] if self.valid else None
        broken = flip == "double"
        if drain is not None and (broken or flush_row >= 0 or cut):
            raise ValueError("a drain event in a frame whose pass is discarded")
        corrected = 2 if flip == "single" and flush_row < 0 else 0

        if not broken:
            self.lookups(lq, grid, flush_row, rows)
            built = built_grid(lq, cfg, grid)
        if not broken and not cut:
            words = tone.node_words(built)
            columns = built["level"].shape[1]
            for row in range(last_built_row(lq, cfg) + 1):
                for column in range(columns):
                    address = 32 * row + column
                    word = int(words[address])
                    gain = (word >> tone.LEVEL_W) & 0xFFFF
                    gain -= (gain & 0x8000) << 1
                    self.out.write(f"B {address} {word & ((1 << tone.LEVEL_W) - 1)} {gain}\n")
        self.out.write(f"X {corrected} {int(broken)}\n")
        self.out.write("N\n")

        next_bank = 1 - self.use_bank
        if self.armed is not None and self.armed[0] == next_bank and not broken and flush_row < 0:
            self.flips[next_bank] = "double" if self.armed[1] else "single"
            self.armed = None
        elif not broken and flush_row < 0:
            self.flips[next_bank] = None
        if broken:
            self.valid = False
            self.eligible = None
        elif flush_row >= 0 or spoiled or cut:
            self.eligible = None
        else:
            self.eligible = (built, self.count & 0xFFFFFF, next_bank)

        # Events inside the frame and its drain come while it is in flight
        if during is not None and during[0] == "start":
            self.start(in_flight=True)
        elif during is not None:
            self.sequence = during[0] == "test_start"
        if drain is not None:
            self.start(in_flight=True)

    def lookups(self, lq, grid, flush_row, rows):
        quad_rows, quad_cols = lq.shape
        node_rows, node_cols, weights = tone.spatial_weights(quad_rows, quad_cols, self.cfg)
        last = quad_rows if flush_row < 0 else flush_row
        chosen = range(last) if rows is None else [row for row in rows if row < last]
        for k in chosen:
            for m in range(quad_cols):
                fields = [k, m]
                for corner in range(4):
                    if grid is None:
                        fields += [0, 0]
                    else:
                        row, column = node_rows[corner, k, m], node_cols[corner, k, m]
                        fields += [int(grid["level"][row, column]), int(grid["gain"][row, column])]
                fields += [int(weights[corner, k, m]) for corner in range(4)]
                self.out.write("Q " + " ".join(str(value) for value in fields) + "\n")

    def close(self):
        self.out.close()


def small(folder):
    cfg = make_cfg(64, 16, 8, 2, 4, 4, alpha=6)
    run = Scenario(folder / "small.txt", cfg)
    for number in range(6):
        run.grant()
        run.frame(seed=number + 1, offset=20000 * number, gx=9000, gy=3000, noise=40000)
    run.close()
    print("small: 6 frames at 64x16 with 8 x 2 zones")


def limits(folder):
    cfg = make_cfg(64, 16, 8, 2, 4, 4, alpha=16, boost=16384, cut=16384, curve="flat")
    run = Scenario(folder / "limits.txt", cfg)
    for number in range(4):
        run.grant()
        run.frame(seed=number + 7, offset=0, gx=10000, gy=0, noise=2000)
    run.close()
    print("limits: gains at +-16384")


def remainder(folder):
    cfg = make_cfg(96, 40, 9, 3, 5, 6, alpha=9)
    run = Scenario(folder / "remainder.txt", cfg)
    for number in range(3):
        run.grant()
        run.frame(seed=number + 20, offset=5000, gx=6000, gy=9000, noise=60000)
    run.configure(make_cfg(96, 40, 6, 3, 7, 6, alpha=9))
    for number in range(3):
        run.grant()
        run.frame(seed=number + 30, offset=7000, gx=5000, gy=12000, noise=30000)
    run.close()
    print("remainder: 96x40 with remainders, then a zone-grid change")


def events(folder):
    cfg = make_cfg(64, 16, 8, 2, 4, 4, alpha=10)
    run = Scenario(folder / "events.txt", cfg)
    run.grant()
    run.frame(seed=41, offset=1000, gx=8000, gy=4000, noise=20000)
    run.grant()
    run.frame(seed=42, offset=3000, gx=7000, gy=5000, noise=20000, flush_row=5)
    run.grant()
    run.frame(seed=43, offset=3000, gx=7000, gy=5000, noise=20000, flush_row=8)
    run.grant()
    run.frame(seed=43, offset=3000, gx=7000, gy=5000, noise=20000)
    run.grant()
    run.frame(seed=44, offset=2000, gx=9000, gy=2000, noise=20000)
    run.event("start")
    run.grant()
    run.frame(seed=45, offset=2000, gx=9000, gy=2000, noise=20000)
    run.grant()
    run.frame(seed=46, offset=5000, gx=6000, gy=2000, noise=20000)
    run.event("test_start")
    run.grant()
    run.frame(seed=47, offset=0, gx=9000, gy=1000, noise=1000)
    run.grant()
    run.frame(seed=47, offset=0, gx=9000, gy=1000, noise=1000)
    run.event("test_end")
    run.grant()
    run.frame(seed=48, offset=8000, gx=3000, gy=3000, noise=20000)
    run.grant()
    run.frame(seed=49, offset=8000, gx=3000, gy=3000, noise=20000)
    run.close()
    print("events: flushes inside the frame and in the last build, start and a test sequence")


def flips(folder):
    for bank in (0, 1):
        for double in (False, True):
            name = f"flip_{'double' if double else 'single'}{bank}"
            cfg = make_cfg(64, 16, 8, 2, 4, 4, alpha=12)
            run = Scenario(folder / f"{name}.txt", cfg)
            armed = False
            for number in range(5):
                run.grant()
                if not armed and 1 - run.use_bank == bank and number > 0:
                    run.inject(bank, double, bit=3 if double else 60)
                    armed = True
                run.frame(seed=60 + number, offset=4000, gx=8000, gy=6000, noise=30000)
            run.close()
            print(f"{name}: flip in bank {bank}")


def clamp(folder):
    cfg = make_cfg(64, 16, 1, 1, 4, 4, alpha=11, fields=(0, 0))
    run = Scenario(folder / "clamp.txt", cfg)
    for number in range(3):
        run.grant()
        run.frame(seed=70 + number, offset=9000, gx=4000, gy=9000, noise=50000)
    run.configure(make_cfg(256, 144, 32, 18, 4, 4, alpha=7, fields=(40, 31)))
    for number in range(3):
        run.grant()
        run.frame(seed=80 + number, offset=3000, gx=2500, gy=4000, noise=40000)
    run.close()
    print("clamp: zone counts of 0 and above the limits")


def full(folder):
    cfg = make_cfg(3840, 2160, 32, 18, 60, 60, alpha=16)
    run = Scenario(folder / "full.txt", cfg)
    rows = sorted({0, 1, 29, 30, 31, 59, 60, 90, 91, 540, 1019, 1020, 1049, 1050, 1051, 1079})
    for number in range(2):
        run.grant()
        run.frame(seed=90 + number, offset=1000, gx=150, gy=300, noise=20000, lead=120, gap=16, rows=rows)
    run.close()
    print("full: 3840x2160 with 32 x 18 zones")


def start_during(folder):
    cfg = make_cfg(64, 16, 8, 2, 4, 4, alpha=10)
    run = Scenario(folder / "start_during.txt", cfg)
    run.grant()
    run.frame(seed=101, offset=2000, gx=8000, gy=4000, noise=20000)
    run.grant()
    run.frame(seed=102, offset=4000, gx=7000, gy=5000, noise=20000)

    # Start inside a frame mapped with a grid, and in its last build
    run.grant()
    run.event_during("start", 5)
    run.frame(seed=103, offset=6000, gx=6000, gy=6000, noise=20000)
    run.grant()
    run.event_during("start", 8)
    run.frame(seed=104, offset=3000, gx=9000, gy=2000, noise=20000)
    run.grant()
    run.frame(seed=105, offset=5000, gx=5000, gy=3000, noise=20000)

    # Start early in a frame that a flush then ends
    run.grant()
    run.event_during("start", 1)
    run.frame(seed=106, offset=5000, gx=5000, gy=3000, noise=20000, flush_row=4)
    run.grant()
    run.frame(seed=107, offset=5000, gx=5000, gy=3000, noise=20000)
    run.grant()
    run.frame(seed=108, offset=1000, gx=8000, gy=3000, noise=20000)

    # Start in the first frame of a test sequence, test edges inside frames
    run.event("test_start")
    run.grant()
    run.event_during("start", 2)
    run.frame(seed=109, offset=0, gx=9000, gy=1000, noise=1000)
    run.grant()
    run.frame(seed=109, offset=0, gx=9000, gy=1000, noise=1000)
    run.event("test_end")
    run.grant()
    run.event_during("test_end", 3)
    run.frame(seed=110, offset=8000, gx=3000, gy=3000, noise=20000)
    run.grant()
    run.event_during("test_start", 8)
    run.frame(seed=111, offset=8000, gx=3000, gy=3000, noise=20000)
    run.grant()
    run.frame(seed=112, offset=7000, gx=4000, gy=3000, noise=20000)
    run.grant()
    run.frame(seed=113, offset=7000, gx=4000, gy=3000, noise=20000)
    run.close()
    print("start_during: starts inside frames and their last builds, test edges inside frames")


def start_in_flight(folder):
    cfg = make_cfg(64, 16, 8, 2, 4, 4, alpha=10)
    run = Scenario(folder / "start_in_flight.txt", cfg)
    seeds = iter(range(160, 200))

    def frame(**options):
        seed = next(seeds)
        run.frame(seed=seed, offset=1000 * (seed % 7), gx=8000, gy=3000, noise=20000, **options)

    for _ in range(2):
        run.grant()
        frame()

    # Start after the pass is complete, while the frame drains
    run.grant()
    run.event_drain("start", 0)
    frame()
    run.grant()
    run.event_drain("start", 12)
    frame()

    # Start after the frame has ended
    run.grant()
    frame()
    run.event("start")
    run.grant()
    frame()
    run.grant()
    frame()

    # Start in the cycle of a grant, then in the cycle after one
    run.grant(start=0)
    frame()
    run.grant()
    frame()
    run.grant(start=1)
    frame()
    run.grant()
    frame()

    # Start in the cycle after a grant whose frame is then flushed
    run.grant(start=1)
    frame(flush_row=4)
    run.grant()
    frame()
    run.grant()
    frame()

    # Start between the two frames of a test sequence, and in the drain of the first
    run.event("test_start")
    run.grant()
    frame()
    run.event("start")
    run.grant()
    frame()
    run.event("test_end")
    run.grant()
    frame()
    run.event("test_start")
    run.grant()
    run.event_drain("start", 5)
    frame()
    run.grant()
    frame()
    run.event("test_end")
    run.grant()
    frame()

    # Start while the pass is built, inside the frame and in its last build
    run.grant()
    run.event_during("start", 5)
    frame()
    run.grant()
    run.event_during("start", 8)
    frame()
    run.grant()
    frame()
    run.close()
    print("start_in_flight: starts in the drain, after the end, at a grant and between test frames")


def below(folder):
    cfg = make_cfg(64, 32, 8, 18, 4, 4, alpha=9)
    run = Scenario(folder / "below.txt", cfg)
    for number in range(4):
        run.grant()
        run.frame(seed=120 + number, offset=6000, gx=7000, gy=9000, noise=30000)
    run.configure(make_cfg(128, 28, 1, 18, 64, 241, alpha=12))
    for number in range(3):
        run.grant()
        run.frame(seed=130 + number, offset=3000, gx=5000, gy=8000, noise=30000)

    # A last zone row of one quad row comes before the row above is built
    run.configure(make_cfg(64, 18, 8, 18, 4, 4, alpha=12))
    for number in range(3):
        run.grant()
        run.frame(seed=140 + number, offset=3000, gx=5000, gy=8000, noise=30000, gap=0, cut=True)
    run.configure(make_cfg(64, 16, 8, 2, 4, 4, alpha=12))
    for number in range(2):
        run.grant()
        run.frame(seed=150 + number, offset=3000, gx=5000, gy=8000, noise=30000)
    run.close()
    print("below: zone grids whose last zone rows get no quad or come before the row above is built")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder")
    args = parser.parse_args()
    folder = pathlib.Path(args.folder)
    folder.mkdir(parents=True, exist_ok=True)
    small(folder)
    limits(folder)
    remainder(folder)
    events(folder)
    flips(folder)
    clamp(folder)
    full(folder)
    start_during(folder)
    start_in_flight(folder)
    below(folder)


if __name__ == "__main__":
    main()
