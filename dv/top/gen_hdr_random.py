#!/usr/bin/env python3
# Random top-level HDR vectors

import functools
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

from klt_model import cfa, hdr, ingress, regs, top  # noqa: E402
import gen_hdr_vectors as hdr_vectors  # noqa: E402
import gen_vectors  # noqa: E402
import klt_hdr_scenes as scenes  # noqa: E402
import vector_tests  # noqa: E402

SEEDS = (16, 26, 73, 119, 130, 156, 193, 209)

FRAMES = (6, 10)
WIDTHS = (64, 256)
HEIGHTS = (16, 40)
RAW_MAX = 0xFFF
RATIO_ONE = 0x100
RATIO_MOST = 256 * RATIO_ONE
SLOPE_MAX = 0x1_FFFF
MALFORMED_CHANCE = 0.3
NEW_SET_CHANCE = 0.5

# Blanking from the interface specification
LINE_IDLE_LEAST = 3
FRAME_IDLE_BASE = 200
FRAME_IDLE_LINES = 9

# Keep the response latency of the list at or below LATENCY_MOST. Frames are
# spaced so that the statistics block of one is out before the DMA takes the
# descriptor of the frame after next.
LATENCY_MOST = 400
STATS_SPACING = 2 * LATENCY_MOST + 400

# Simulated cycles a test may take, so that each run stays within minutes
CYCLE_BUDGET = 110_000
COMMIT_CYCLES = 3000

SCENE_NAMES = scenes.SCENES[:4] + ("codes",)

HDR_KINDS = ("short", "long", "index", "change", "sof_order", "early_sof", "stagger", "offset_zero")
SINGLE_KINDS = ("short", "long", "index", "early_sof")
VERDICTS = {
    "short": ("line too short",),
    "long": ("line too long",),
    "index": ("exposure index",),
    "change": ("exposure change inside a line",),
    "sof_order": ("exposure SOF order", "beat before its exposure's SOF"),
    "early_sof": ("SOF inside frame",),
    "stagger": ("last exposure ahead of a longer one",),
    "offset_zero": ("last exposure ahead of a longer one",),
}
ATTEMPTS = 20


# ----------------------------------------------------------------------
# Register sets


def draw_ratios(rng):
    ratios = []
    for _ in range(2):
        pick = rng.random()
        if pick < 0.1:
            ratios.append(RATIO_ONE)
        elif pick < 0.2:
            ratios.append(RATIO_MOST)
        else:
            ratios.append(int(min(RATIO_MOST, round(RATIO_ONE * 2.0 ** rng.uniform(0.0, 8.0)))))
    if rng.random() < 0.8:
        ratios.sort()
    return ratios


def draw_blend(rng):
    """Thresholds and slope of one step, with or without a blend band."""
    low = int(rng.integers(0, RAW_MAX + 1))
    if low < RAW_MAX and rng.random() < 0.7:
        high = int(rng.integers(low + 1, RAW_MAX + 1))
    else:
        high = low
    if rng.random() < 0.75:
        slope = (65536 + (high - low) // 2) // (high - low) if high > low else 0
    else:
        slope = int(rng.integers(0, SLOPE_MAX + 1))
    return low, high, min(slope, SLOPE_MAX)


def draw_saturation(rng):
    pick = rng.random()
    if pick < 0.25:
        return RAW_MAX
    if pick < 0.85:
        return int(rng.integers(3000, RAW_MAX + 1))
    return int(rng.integers(0, RAW_MAX + 1))


def draw_black(rng):
    levels = []
    for _ in range(regs.MAX_EXPOSURES):
        pick = rng.random()
        if pick < 0.7:
            levels.append([int(value) for value in rng.integers(40, 101, 4)])
        elif pick < 0.9:
            levels.append([int(value) for value in rng.integers(0, 401, 4)])
        else:
            levels.append([int(value) for value in rng.integers(0, RAW_MAX + 1, 4)])
    return levels


def draw_set(rng):
    width = 16 * int(rng.integers(WIDTHS[0] // 16, WIDTHS[1] // 16 + 1))
    height = 2 * int(rng.integers(HEIGHTS[0] // 2, HEIGHTS[1] // 2 + 1))
    count = int(rng.integers(1, 4))
    bayer = int(rng.integers(0, 4))
    stats = None
    if rng.random() < 0.5:
        stats = (int(rng.integers(1, width // 16 + 3)), int(rng.integers(1, height // 12 + 3)),
                 int(rng.integers(0x1000, 0x4000)))
    entry = gen_vectors.register_set(width, height, bayer, p010=bool(rng.random() < 0.5),
                                     full_range=bool(rng.random() < 0.5), stats=stats)
    blends = [draw_blend(rng) for _ in range(regs.HDR_STEPS)]

    # EXPOSURES at 0 counts as one exposure
    written_count = 0 if count == 1 and rng.random() < 0.3 else count
    entry["regs"].update(regs.hdr_writes(
        written_count, black=draw_black(rng), ratio=draw_ratios(rng),
        low=[blend[0] for blend in blends], high=[blend[1] for blend in blends],
        slope=[blend[2] for blend in blends], saturation=[draw_saturation(rng) for _ in range(2)]))
    return entry


def config_of(entry):
    return regs.decode(regs.image(entry["regs"]))


# ----------------------------------------------------------------------
# Exposures


def draw_exposures(rng, cfg):
    """E raw exposures of a scene, each shorter one scaled down by its ratio register."""
    geom, hdr_cfg = cfg["geom"], cfg["hdr"]
    width, height = geom["width"], geom["height"]
    count = cfg["ingress"]["exposures"]
    name = SCENE_NAMES[int(rng.integers(0, len(SCENE_NAMES)))]

    # Uniform codes with runs of 0 and full scale
    if name == "codes":
        codes = rng.integers(0, RAW_MAX + 1, (count, height, width))
        pick = rng.random((count, height, width))
        codes = np.where(pick < 0.1, 0, np.where(pick > 0.9, RAW_MAX, codes))
        return name, [np.asarray(image, dtype=np.int64) for image in codes]

    scene = scenes.radiance(name, width, height, seed=int(rng.integers(0, 1 << 16)))
    mosaic = cfa.mosaic(scene, geom["bayer"])
    phase = hdr.phases((height, width))
    gain = scenes.FULL_CODE * 2.0 ** rng.uniform(-2.0, 2.0)
    images = []
    for exposure in range(count):
        ratio = 1.0 if exposure == 0 else max(hdr_cfg["ratio"][exposure - 1], 1) / RATIO_ONE
        signal = mosaic * gain / ratio
        shot = rng.normal(0.0, 1.0, signal.shape) * np.sqrt(np.minimum(signal, 1e6) / 16.0)
        read = rng.normal(0.0, scenes.READ_NOISE, signal.shape)
        black = np.asarray(hdr_cfg["black"][exposure])[phase]
        code = np.rint(signal + shot + read + black)
        images.append(np.clip(code, 0, RAW_MAX).astype(np.int64))
    return name, images


def merge_coverage(images, cfg):
    """Pixels in the blend band and at saturation, summed over the merge steps."""
    hdr_cfg = cfg["hdr"]
    band = clipped = 0
    for step in range(len(images) - 1):
        level = hdr.quad_level(hdr.black_corrected(images[step], hdr_cfg["black"][step]))
        band += int(((level > hdr_cfg["low"][step]) & (level < hdr_cfg["high"][step])).sum())
        clipped += int((images[step] >= hdr_cfg["saturation"][step]).sum())
    return band, clipped


def draw_offsets(rng, count, width, height):
    """Line slots of each exposure: exposure 0 at 0, the last D0 behind, exposure 1 D1 ahead of the last."""
    if count == 1:
        return [0]
    limit = ingress.most_lines_ahead(count, width)
    pick = rng.random()
    if pick < 0.7:
        ahead = int(rng.integers(1, min(limit, height) + 1))
    elif pick < 0.9:
        ahead = int(rng.integers(min(limit, height), limit + 1))
    else:
        ahead = limit
    if count == 2:
        return [0, ahead]
    middle = int(rng.integers(1, ahead + 1))
    return [0, ahead - middle, ahead]


# ----------------------------------------------------------------------
# Malformations, each at a random place


def labels(lines):
    """(exposure, row) of each line in send order."""
    rows = {}
    out = []
    for line in lines:
        exposure = line[0].dest
        out.append((exposure, rows.get(exposure, 0)))
        rows[exposure] = rows.get(exposure, 0) + 1
    return out


def retagged(beats, dest):
    return [ingress.Beat(beat.pixel0, beat.pixel1, beat.keep, beat.sof, beat.last, dest) for beat in beats]


def damage_short(rng, lines, count):
    index = int(rng.integers(0, len(lines)))
    line = lines[index]
    tail = line[-1]
    lines[index] = line[:-1] + [ingress.Beat(tail.pixel0, 0, ingress.KEEP_LANE0, tail.sof, True, tail.dest)]
    return lines, f"line {index} one pixel short"


def damage_long(rng, lines, count):
    index = int(rng.integers(0, len(lines)))
    line = lines[index]
    tail = line[-1]
    extra = ingress.Beat(tail.pixel1, 0, ingress.KEEP_LANE0, False, True, tail.dest)
    lines[index] = line[:-1] + [ingress.Beat(tail.pixel0, tail.pixel1, tail.keep, tail.sof, False, tail.dest), extra]
    return lines, f"line {index} one pixel long"


def damage_index(rng, lines, count):
    index = int(rng.integers(1, len(lines)))
    start = int(rng.integers(0, len(lines[index])))
    dest = int(rng.integers(count, 4))
    lines[index] = lines[index][:start] + retagged(lines[index][start:], dest)
    return lines, f"line {index} carries index {dest} from beat {start}"


def damage_change(rng, lines, count):
    index = int(rng.integers(0, len(lines)))
    line = lines[index]
    start = int(rng.integers(1, len(line)))
    dest = int(rng.choice([other for other in range(count) if other != line[0].dest]))
    lines[index] = line[:start] + retagged(line[start:], dest)
    return lines, f"line {index} changes to index {dest} at beat {start}"


def damage_sof_order(rng, lines, count):
    tags = labels(lines)
    variants = ["second", "missing"] + (["swapped"] if count == 3 else [])
    variant = variants[int(rng.integers(0, len(variants)))]
    exposure = int(rng.integers(1, count))
    if variant == "second":
        row = int(rng.integers(1, sum(1 for tag in tags if tag[0] == exposure)))
        index = tags.index((exposure, row))
        lines[index][0].sof = True
        return lines, f"second SOF of exposure {exposure} on its row {row}"
    if variant == "missing":
        index = tags.index((exposure, 0))
        lines[index][0].sof = False
        return lines, f"exposure {exposure} without SOF"
    moved = lines.pop(tags.index((2, 0)))
    lines.insert(tags.index((1, 0)), moved)
    return lines, "exposure 2 SOF ahead of exposure 1"


def damage_stagger(rng, lines, count):
    """A longer exposure one line behind what line N of the last exposure needs."""
    tags = labels(lines)
    last = count - 1
    exposure = int(rng.integers(0, last))
    rows = sum(1 for tag in tags if tag[0] == last)

    # Take the first row of a quad, because both rows of a quad need the same lines
    row = int(rng.integers(0, rows)) & ~1
    needed = row + 1
    at = tags.index((last, row))
    late = [index for index in range(at) if tags[index][0] == exposure and tags[index][1] >= needed]
    order = [index for index in range(at + 1) if index not in late] + late + list(range(at + 1, len(lines)))
    return [lines[index] for index in order], (
        f"exposure {exposure} holds back rows {needed} and up past row {row} of the last")


def damage_early_sof(rng, lines, count):
    """Cut the frame before its end; the next send's SOF ends it."""
    total = sum(len(line) for line in lines)
    cut = int(rng.integers(1, total))
    kept = []
    for line in lines:
        if cut <= 0:
            break
        kept.append(line[:cut])
        cut -= len(line)
    return kept, f"cut after {sum(len(line) for line in kept)} of {total} beats"


DAMAGE = {
    "short": damage_short,
    "long": damage_long,
    "index": damage_index,
    "change": damage_change,
    "sof_order": damage_sof_order,
    "stagger": damage_stagger,
    "early_sof": damage_early_sof,
}


def copied(lines):
    return [[ingress.Beat(beat.pixel0, beat.pixel1, beat.keep, beat.sof, beat.last, beat.dest) for beat in line]
            for line in lines]


def verdict_of(lines, cfg, truncated):
    """The checker's verdicts on one send that starts while the checker waits for a frame."""
    geom = cfg["geom"]
    beats = [beat for line in lines for beat in line]
    if truncated:
        beats.append(ingress.Beat(0, 0, sof=True))
    frames = ingress.split(beats, geom["width"], geom["height"], cfg["ingress"]["exposures"])
    return [frame.malformed or "good" for frame in frames if not frame.incomplete]


# ----------------------------------------------------------------------
# Test draw


def line_idle(rng):
    pick = rng.random()
    if pick < 0.7:
        return int(rng.integers(LINE_IDLE_LEAST, 7))
    if pick < 0.95:
        return int(rng.integers(7, 41))
    return int(rng.integers(41, 301))


def inside_idles(rng, beats):
    """Idle runs before some beats of a line, beat position to cycles."""
    runs = {}
    if rng.random() < 0.3:
        for _ in range(int(rng.integers(1, 4))):
            length = int(rng.integers(1, 9)) if rng.random() < 0.8 else int(rng.integers(9, 65))
            runs[int(rng.integers(1, max(beats, 2)))] = length
    return runs


def frame_idle(width):
    return max(FRAME_IDLE_LINES * (width // 2 + 3) + FRAME_IDLE_BASE, STATS_SPACING)


def draw_frame(rng, entry, kind):
    """Lines of one sensor frame, with a malformation of the given kind or None."""
    cfg = config_of(entry)
    geom = cfg["geom"]
    count = cfg["ingress"]["exposures"]
    for _ in range(ATTEMPTS):
        scene, images = draw_exposures(rng, cfg)
        delays = draw_offsets(rng, count, geom["width"], geom["height"])
        note = ""
        if kind == "offset_zero":
            if count == 2 or rng.random() < 0.5:
                delays = [delays[-1]] * count
                note = "every exposure at offset 0"
            else:
                delays = [0, delays[-1], delays[-1]]
                note = "exposure 1 at offset 0"
        if count == 1:
            lines = ingress.line_beats(images[0])
        else:
            lines = ingress.staggered_lines(images, delays)
        lines = copied(lines)
        if kind in DAMAGE:
            lines, note = DAMAGE[kind](rng, lines, count)
        verdicts = verdict_of(lines, cfg, kind == "early_sof")
        wanted = VERDICTS[kind] if kind else ("good",)
        if len(verdicts) == 1 and verdicts[0] in wanted:
            offsets = [delays[-1] - delay for delay in delays[:-1]]
            return {"scene": scene, "lines": lines, "kind": kind, "note": note, "offsets": offsets,
                    "coverage": merge_coverage(images, cfg)}
    raise RuntimeError(f"no {kind or 'good'} frame drawn in {ATTEMPTS} attempts")


def timing(rng, frame, width, next_width, at_once):
    """Idle runs inside and after every line, and the frame gap."""
    frame["inside"] = [inside_idles(rng, len(line)) for line in frame["lines"]]
    frame["after"] = [line_idle(rng) for line in frame["lines"]]
    if at_once:
        frame["after"][-1] = 0
    else:
        frame["after"][-1] = frame_idle(max(width, next_width)) + int(rng.integers(0, 600))


def cycles_of(frame):
    beats = sum(len(line) for line in frame["lines"])
    return beats + sum(sum(runs.values()) for runs in frame["inside"]) + sum(frame["after"])


def draw_test(seed):
    rng = np.random.default_rng(seed)
    while True:
        test = draw_sequence(rng)
        cycles = sum(cycles_of(frame) for frame in test["sends"]) + COMMIT_CYCLES * len(test["sets"])
        if cycles <= CYCLE_BUDGET:
            test["cycles"] = cycles
            return test
        print(f"  drawn sequence of about {cycles} cycles is over the budget, drawn again")


def draw_sequence(rng):
    frames = int(rng.integers(FRAMES[0], FRAMES[1] + 1))
    sets, sends = [], []
    malformed_at = set()
    kinds = []

    # Malformed frames, never the last and never two in a row
    for index in range(frames - 1):
        if index - 1 not in malformed_at and rng.random() < MALFORMED_CHANCE:
            malformed_at.add(index)
    if not malformed_at:
        malformed_at.add(int(rng.integers(0, frames - 1)))

    for index in range(frames):
        truncated = bool(kinds) and kinds[-1] == "early_sof"
        keep = bool(sets) and (truncated or rng.random() >= NEW_SET_CHANCE)
        if not keep:
            sets.append(draw_set(rng))
        entry = sets[-1]
        count = config_of(entry)["ingress"]["exposures"]
        kind = None
        if index in malformed_at:
            choices = HDR_KINDS if count > 1 else SINGLE_KINDS
            kind = choices[int(rng.integers(0, len(choices)))]
        frame = draw_frame(rng, entry, kind)
        frame["set"] = len(sets) - 1
        sends.append(frame)
        kinds.append(kind)

    # Idle runs, with the frame gap sized for the wider of two neighbours
    for index, frame in enumerate(sends):
        width = config_of(sets[frame["set"]])["geom"]["width"]
        following = sends[index + 1]["set"] if index + 1 < len(sends) else frame["set"]
        next_width = config_of(sets[following])["geom"]["width"]
        at_once = frame["kind"] == "early_sof" and rng.random() < 0.5
        timing(rng, frame, width, next_width, at_once)
    return {"sets": sets, "sends": sends}


# ----------------------------------------------------------------------
# Writing


def write_stream(path, frame, mark):
    words = []
    index = 0
    for line, runs, after in zip(frame["lines"], frame["inside"], frame["after"]):
        for position, beat in enumerate(line):
            if position in runs:
                words.append(hdr_vectors.IDLE_FLAG | runs[position])
            words.append(hdr_vectors.word_of(beat, index == mark))
            index += 1
        if after:
            words.append(hdr_vectors.IDLE_FLAG | after)
    with open(path, "w") as out:
        out.write("".join(f"{word:08x}\n" for word in words))
    return index


def write_test(directory, seed):
    test = draw_test(seed)
    print(f"  seed {seed}: {len(test['sends'])} frames, {len(test['sets'])} register sets, "
          f"about {test['cycles']} cycles", flush=True)
    write_drawn(directory, test)


def write_drawn(directory, test):
    """Vector files of a drawn test: register sets, sends with their idle runs, and the model's results."""
    sets, sends = test["sets"], test["sends"]
    hdr_vectors.write_sets(directory, sets)

    # Streams and the frames each send completes, as the checker sees the set's run
    streams, counts = [], []
    run, run_set, counted = [], None, 0
    with open(os.path.join(directory, "sends.txt"), "w") as listing:
        for index, frame in enumerate(sends):
            cfg = config_of(sets[frame["set"]])
            geom = cfg["geom"]
            if frame["set"] != run_set:
                run, run_set, counted = [], frame["set"], 0
            beats = [beat for line in frame["lines"] for beat in line]
            start = len(run)
            run.extend(beats)
            checked = ingress.split(run, geom["width"], geom["height"], cfg["ingress"]["exposures"])
            checked = [item for item in checked if not item.incomplete]
            marks = [item.at - start for item in checked if item.malformed and item.at >= start]
            write_stream(os.path.join(directory, f"stream_{index}.hex"), frame, marks[0] if marks else -1)
            verdicts = [item.malformed or "good" for item in checked[counted:]]
            counted = len(checked)
            streams.append(beats)
            counts.append(len(verdicts))
            listing.write(f"{index} {frame['set']} {len(verdicts)} 0\n")
            offsets = "/".join(str(offset) for offset in frame["offsets"]) or "-"
            damage = f", {frame['kind']}: {frame['note']}" if frame["kind"] else ""
            print(f"  send {index}: set {frame['set']} {geom['width']}x{geom['height']} "
                  f"E {cfg['ingress']['exposures']} offset {offsets} {frame['scene']}, {len(beats)} beats, "
                  f"{frame['coverage'][0]} in the blend band, {frame['coverage'][1]} saturated"
                  f"{damage}, {' '.join(verdicts) or 'no frame yet'}", flush=True)

    segments = hdr_vectors.model_segments({"sends": sends, "sets": sets}, streams)
    results = top.run(segments)
    if len(results) != sum(counts):
        raise RuntimeError(f"model granted {len(results)} frames, the sends give {sum(counts)}")
    if len(results) != len(sends):
        raise RuntimeError(f"{len(sends)} sends give {len(results)} frames")

    # Every malformed frame is followed by a good one
    set_of = [frame["set"] for frame, count in zip(sends, counts) for _ in range(count)]
    for slot, result in enumerate(results[:-1]):
        if result["aborted"] and results[slot + 1]["aborted"]:
            raise RuntimeError(f"frames {slot} and {slot + 1} are both aborted")

    # Expected records, planes and statistics blocks
    faults = 0
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, result in enumerate(results):
            cfg = config_of(sets[set_of[slot]])
            fields = dict(result["record_fields"])
            fields.setdefault("crc_stats", 0)
            block = None
            if cfg["dma"]["stats_enable"] and not result["aborted"]:
                block = gen_vectors.statistics_block(result, cfg)
            faults |= fields["faults"]
            gen_vectors.write_expectation(directory, listing, slot, result, cfg, fields, result["aborted"], block)
            state = "aborted " + result["malformed"] if result["aborted"] else "good"
            print(f"  frame {result['frame_count']}: E {fields['exposures']} {state}")

    with open(os.path.join(directory, "params.txt"), "w") as out:
        out.write(f"faults {faults}\n")


def main():
    parser = vector_tests.parser("write the random top-level HDR vectors, one folder a seed")
    parser.add_argument("--seeds", type=int, nargs="+", default=SEEDS, help="draw these seeds instead")
    args = parser.parse_args()
    tests = {str(seed): functools.partial(write_test, seed=seed) for seed in args.seeds}
    return vector_tests.write_tests(tests, args.outdir, args.only)


if __name__ == "__main__":
    sys.exit(main())
