#!/usr/bin/env python3
# Top-level HDR test vectors from the reference model

import functools
import multiprocessing
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

from klt_model import cfa, dma, hdr, ingress, regs, testframe, top  # noqa: E402
import gen_vectors  # noqa: E402
import klt_hdr_scenes as scenes  # noqa: E402
import vector_tests  # noqa: E402

LINE_IDLE = 8
STALL_CYCLES = 10000
PROGRESS_LIMIT = 4000
FLT_PROGRESS = 1 << 8
IDLE_FLAG = 1 << 31
IDLE_MAX = (1 << 31) - 1

# Merge settings: blend from 2,800 to 3,600 of the longer exposure, clip bound at 4,000
BLEND_LOW = 2800
BLEND_HIGH = 3600
SATURATION = 4000


def hdr_set(width, height, count, bayer=cfa.RGGB, p010=False, stats=None, test_pattern=None, **options):
    """Register writes of a frame geometry with the scenes' merge settings.

    options go to gen_vectors.register_set (full_range, gamma, bases).
    """
    entry = gen_vectors.register_set(width, height, bayer, p010=p010, stats=stats, **options)
    writes = regs.hdr_writes(count, black=[list(levels) for levels in scenes.BLACK],
                             ratio=scenes.ratio_registers(max(count, 2)), low=(BLEND_LOW, BLEND_LOW),
                             high=(BLEND_HIGH, BLEND_HIGH), saturation=(SATURATION, SATURATION))
    entry["regs"].update(writes)
    if test_pattern is not None:
        entry["regs"][0x108] = test_pattern
    return entry


def stalled(entry):
    entry["regs"][0x70C] = PROGRESS_LIMIT
    return entry


def frame_idle(width):
    """Idle cycles after a frame: twice the minimum between frames."""
    return 2 * (9 * (width // 2 + 3) + 200)


def delays(count, offset):
    """The last exposure offset line slots behind every longer one."""
    return [0] * (count - 1) + [offset]


def send(set_index, scene, offset, damage=None, stall=None):
    """One sensor frame: a scene sent staggered at an offset, optionally damaged.

    damage takes and returns the list of lines (lists of beats). stall is
    (line, cycles): an idle run in the middle of that line of the stream.
    """
    return {"set": set_index, "scene": scene, "offset": offset, "damage": damage, "stall": stall}


def test_request(set_index):
    return {"set": set_index, "test": True}


# ----------------------------------------------------------------------
# Damage to a staggered frame's lines


def lines_of(lines, exposure):
    return [index for index, line in enumerate(lines) if line[0].dest == exposure]


def short_line_then_sof(lines):
    """A line of exposure 0 one pixel short, right before exposure 1's SOF."""
    first = lines_of(lines, 1)[0]
    line = lines[first - 1]
    tail = line[-1]
    lines[first - 1] = line[:-1] + [ingress.Beat(tail.pixel0, 0, ingress.KEEP_LANE0, False, True, tail.dest)]
    lines[first - 1].append("no idle")
    return lines


def retagged(beats, dest):
    return [ingress.Beat(beat.pixel0, beat.pixel1, beat.keep, beat.sof, beat.last, dest) for beat in beats]


def tdest_change(lines):
    """The second half of a line of exposure 0 carries exposure 1's index."""
    index = lines_of(lines, 0)[4]
    line = lines[index]
    lines[index] = line[: len(line) // 2] + retagged(line[len(line) // 2 :], 1)
    return lines


def tdest_at_least(count):
    def damage(lines):
        index = lines_of(lines, 0)[5]
        lines[index] = retagged(lines[index], count)
        return lines
    return damage


def sof_order(lines):
    """Exposure 2's first line moved ahead of exposure 1's."""
    first_one = lines_of(lines, 1)[0]
    first_two = lines_of(lines, 2)[0]
    moved = lines.pop(first_two)
    lines.insert(first_one, moved)
    return lines


def early_sof(lines):
    """The frame ends two lines before the last exposure's line H - 1."""
    return lines[:-2]


# ----------------------------------------------------------------------
# Tests


def scenarios():
    tests = {}

    # Bit-exact frames at an offset of one line, mid-range and the store's limit
    for count in (2, 3):
        for width in (64, 3840):
            limit = ingress.most_lines_ahead(count, width)
            mid = limit // 2
            sets, sends = [], []
            for index, offset in enumerate((1, mid, limit)):
                height = limit_height(count, width, offset)
                sets.append(hdr_set(width, height, count, bayer=index % 4))
                sends.append(send(index, scenes.SCENES[index + count - 2], offset))
            tests[f"e{count}_w{width}"] = {"sets": sets, "sends": sends}

    # One line past the limit and an offset of 0, each followed by a good frame
    for count in (2, 3):
        width = 3840
        limit = ingress.most_lines_ahead(count, width)
        height = limit_height(count, width, limit + 1)
        tests[f"past_limit_e{count}"] = {
            "sets": [hdr_set(width, height, count)],
            "sends": [send(0, "fences", limit + 1), send(0, "edges", 1)],
        }
        tests[f"offset_zero_e{count}"] = {
            "sets": [hdr_set(64, 16, count)],
            "sends": [send(0, "zone_plate", 1), send(0, "noise", 0), send(0, "edges", 2)],
        }

    # Index and order malformations
    tests["tdest_change"] = {
        "sets": [hdr_set(64, 16, 2)],
        "sends": [send(0, "edges", 2, damage=tdest_change), send(0, "noise", 2)],
    }
    for count in (2, 3):
        tests[f"tdest_range_e{count}"] = {
            "sets": [hdr_set(64, 16, count)],
            "sends": [send(0, "noise", 2, damage=tdest_at_least(count)), send(0, "fences", 2)],
        }
    tests["tdest_single"] = {
        "sets": [hdr_set(64, 16, 1)],
        "sends": [send(0, "zone_plate", 0, damage=tdest_at_least(1)), send(0, "edges", 0)],
    }
    tests["sof_order"] = {
        "sets": [hdr_set(64, 16, 3)],
        "sends": [send(0, "edges", 3, damage=sof_order), send(0, "pulsed_light", 3)],
    }
    for count in (2, 3):
        tests[f"early_sof_e{count}"] = {
            "sets": [hdr_set(64, 16, count)],
            "sends": [send(0, "fences", 2, damage=early_sof), send(0, "zone_plate", 2)],
        }

    # The requirements' corner cases in HDR mode
    tests["short_line_sof"] = {
        "sets": [hdr_set(64, 16, 2)],
        "sends": [send(0, "noise", 2, damage=short_line_then_sof), send(0, "pulsed_light", 2)],
    }
    tests["midline_stall"] = {
        "sets": [stalled(hdr_set(64, 16, 2))],
        "sends": [send(0, "zone_plate", 2, stall=(9, STALL_CYCLES)), send(0, "edges", 2), send(0, "noise", 2)],
    }

    # Exposure count changes by commits between frames
    tests["exposure_changes"] = {
        "sets": [hdr_set(64, 16, count, bayer=index) for index, count in enumerate((1, 2, 3, 1))],
        "sends": [send(index, scene, 2) for index, scene in enumerate(("edges", "pulsed_light", "noise", "fences"))],
    }

    # Test frames, their expected CRCs taken from the model
    tests["test_frame"] = {
        "sets": [hdr_set(64, 16, 2, test_pattern=testframe.RAMP),
                 hdr_set(64, 16, 3, bayer=cfa.GBRG, test_pattern=testframe.LFSR)],
        "sends": [test_request(0), send(0, "edges", 2), test_request(1), send(1, "noise", 2)],
        "expect_crcs": True,
    }
    return tests


def limit_height(count, width, offset):
    """Fewest even lines, at least 16, that take the stagger store to the edge at this offset.

    Within the limit the edge is met on the line at the offset; one line
    past it the overrun comes on line 2 floor(P / (W/2)).
    """
    if offset <= ingress.most_lines_ahead(count, width):
        needed = offset + 2
    else:
        needed = 2 * (ingress.POOL_WORDS[count] // (width // 2)) + 2
    return max(16, needed + needed % 2)


# ----------------------------------------------------------------------
# Writing


def scene_exposures(entry, scene):
    cfg = regs.decode(regs.image(entry["regs"]))
    geom = cfg["geom"]
    count = cfg["ingress"]["exposures"]
    return scenes.exposed(scene, geom["width"], geom["height"], max(count, 2), geom["bayer"])[:count], cfg


def stream_of(entry, item):
    """Lines of one send, each a list of beats with an optional trailing 'no idle'."""
    images, cfg = scene_exposures(entry, item["scene"])
    count = len(images)
    if count == 1:
        lines = ingress.line_beats(images[0])
    else:
        lines = ingress.staggered_lines(images, delays(count, item["offset"]))
    lines = [list(line) for line in lines]
    if item["damage"]:
        lines = item["damage"](lines)
    band, clipped = coverage(images, cfg)
    print(f"  {item['scene']}: {band} pixels in the blend band, {clipped} at saturation")
    return lines, cfg


def coverage(images, cfg):
    """Pixels of exposure 0 in the first blend band and pixels at or over the saturation level."""
    hdr_cfg = cfg["hdr"]
    if len(images) < 2:
        return 0, 0
    level = hdr.quad_level(hdr.black_corrected(images[0], hdr_cfg["black"][0]))
    band = int(((level > hdr_cfg["low"][0]) & (level < hdr_cfg["high"][0])).sum())
    clipped = int((images[0] >= hdr_cfg["saturation"][0]).sum())
    return band, clipped


def beats_only(lines):
    return [beat for line in lines for beat in line if isinstance(beat, ingress.Beat)]


def word_of(beat, marked):
    return ((beat.pixel0 & 0xFFF) | (beat.pixel1 & 0xFFF) << 12 | int(beat.sof) << 24 | int(beat.last) << 25
            | int(beat.keep == ingress.KEEP_LANE0) << 26 | (beat.dest & 0x3) << 27 | int(marked) << 29)


def write_stream(path, lines, width, mark=-1, stall=None):
    """Beat words with the idle runs after each line and after the frame."""
    words = []
    index = 0
    for number, line in enumerate(lines):
        beats = [beat for beat in line if isinstance(beat, ingress.Beat)]
        for position, beat in enumerate(beats):
            if stall and stall[0] == number and position == len(beats) // 2:
                words.append(IDLE_FLAG | stall[1])
            words.append(word_of(beat, index == mark))
            index += 1
        if "no idle" not in line:
            words.append(IDLE_FLAG | LINE_IDLE)
    words.append(IDLE_FLAG | frame_idle(width))
    with open(path, "w") as out:
        out.write("".join(f"{word:08x}\n" for word in words))
    return index


def write_sets(directory, sets):
    offsets = sorted(set().union(*(entry["regs"] for entry in sets)))
    for index, entry in enumerate(sets):
        image = regs.image(entry["regs"])
        with open(os.path.join(directory, f"regs_{index}.txt"), "w") as out:
            for offset in offsets:
                out.write(f"{offset:04x} {image.get(offset, 0):08x}\n")
            if entry.get("gamma") is not None:
                for offset, value in sorted(regs.gamma_words(entry["gamma"]).items()):
                    out.write(f"{offset:04x} {value:08x}\n")


def model_segments(test, streams):
    """Model segments: one a test frame, else the sends of one set run together."""
    segments = []
    for item, stream in zip(test["sends"], streams):
        entry = test["sets"][item["set"]]
        if item.get("test"):
            segments.append({"test": True, "beats": [], "regs": entry["regs"], "set": item["set"]})
        elif segments and segments[-1]["set"] == item["set"] and not segments[-1].get("test"):
            segments[-1]["beats"].extend(stream)
        else:
            segments.append({"beats": list(stream), "regs": entry["regs"], "set": item["set"]})
    return [{key: value for key, value in segment.items() if key != "set"} for segment in segments]


def expect_test_crcs(test):
    """Program each test-frame set's expected CRCs with the model's."""
    for item in test["sends"]:
        if item.get("test"):
            entry = test["sets"][item["set"]]
            result = top.run([{"test": True, "beats": [], "regs": entry["regs"]}])[0]
            entry["regs"][0x630] = result["crc_y"]
            entry["regs"][0x634] = result["crc_uv"]
            print(f"  set {item['set']}: test frame CRCs {result['crc_y']:08x} {result['crc_uv']:08x}")


def write_test(directory, test):
    if test.get("expect_crcs"):
        expect_test_crcs(test)
    write_sets(directory, test["sets"])

    # Streams and the frames that each send gives; a frame that ends early
    # is counted with the send whose SOF ends it
    streams, counts = [], []
    run, run_set, counted = [], None, 0
    with open(os.path.join(directory, "sends.txt"), "w") as listing:
        for index, item in enumerate(test["sends"]):
            entry = test["sets"][item["set"]]
            cfg = regs.decode(regs.image(entry["regs"]))
            if item.get("test"):
                streams.append([])
                counts.append(1)
                run, run_set, counted = [], None, 0
                listing.write(f"{index} {item['set']} 1 1\n")
                print(f"  send {index}: test frame, E {cfg['ingress']['exposures']}")
                continue
            if item["set"] != run_set:
                run, run_set, counted = [], item["set"], 0
            lines, cfg = stream_of(entry, item)
            beats = beats_only(lines)
            geom = cfg["geom"]
            start = len(run)
            run.extend(beats)
            frames = ingress.split(run, geom["width"], geom["height"], cfg["ingress"]["exposures"])
            frames = [frame for frame in frames if not frame.incomplete]
            marks = [frame.at - start for frame in frames if frame.malformed and frame.at >= start]
            sent = write_stream(os.path.join(directory, f"stream_{index}.hex"), lines, geom["width"],
                                marks[0] if marks else -1, item["stall"])
            verdicts = [frame.malformed or "good" for frame in frames[counted:]]
            counted = len(frames)
            streams.append(beats)
            counts.append(len(verdicts))
            listing.write(f"{index} {item['set']} {len(verdicts)} 0\n")
            print(f"  send {index}: {geom['width']}x{geom['height']} E {cfg['ingress']['exposures']} "
                  f"offset {item['offset']}, {sent} beats, {' '.join(verdicts) or 'no frame yet'}", flush=True)

    # A stall ends in a recovery in mid-frame, which discards that frame's tone pass
    stalls = _stall_flags(test, counts)
    flushed = {top.FIRST_FRAME_COUNT + slot for slot, stall in enumerate(stalls) if stall}
    results = top.run(model_segments(test, streams), flushed=flushed)
    if len(results) != sum(counts):
        raise RuntimeError(f"model granted {len(results)} frames, the sends give {sum(counts)}")

    # Expected records, planes and statistics blocks
    set_of = [item["set"] for item, count in zip(test["sends"], counts) for _ in range(count)]
    test_of = [bool(item.get("test")) for item, count in zip(test["sends"], counts) for _ in range(count)]
    faults = 0
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, result in enumerate(results):
            cfg = regs.decode(regs.image(test["sets"][set_of[slot]]["regs"]))
            fields = dict(result["record_fields"])
            fields.setdefault("crc_stats", 0)
            aborted = result["aborted"] or stalls[slot]
            if stalls[slot]:
                fields["status"] = (fields["status"] & ~0x7F) | dma.ST_ABORTED | dma.ST_RECOVERY
                fields["faults"] |= FLT_PROGRESS
                fields["crc_stats"] = 0
            block = None
            if cfg["dma"]["stats_enable"] and not aborted:
                block = gen_vectors.statistics_block(result, cfg)
            faults |= fields["faults"]
            gen_vectors.write_expectation(directory, listing, slot, result, cfg, fields, aborted, block)
            state = "aborted" if aborted else "good"
            kind = "test frame" if test_of[slot] else "frame"
            print(f"  {kind} {result['frame_count']}: E {fields['exposures']} {state} "
                  f"{result['malformed'] or ''}".rstrip())


    with open(os.path.join(directory, "params.txt"), "w") as out:
        out.write(f"faults {faults}\n")


def _stall_flags(test, counts):
    flags = []
    for item, count in zip(test["sends"], counts):
        flags.extend([bool(item.get("stall"))] + [False] * (count - 1))
    return flags


# ----------------------------------------------------------------------
# Full-rate runs

# Every exposure line gets its own 2,200-cycle slot of the 4400x2250 timing,
# and a frame lasts its lines plus 90 blank line slots for every exposure
FULL_WIDTH = 3840
FULL_HEIGHT = 2160
SLOT_CYCLES = 2200
BLANK_SLOTS = 90
FULL_RATE_SCENES = {2: ("zone_plate", "fences"), 3: ("edges", "noise")}
FULL_RATE_JOBS = 2
BEAT_DIGITS = 8


def full_rate_delays(count):
    """Line slots by which each exposure trails exposure 0: the last at the store's limit, a middle one half way."""
    limit = ingress.most_lines_ahead(count, FULL_WIDTH)
    return [0, limit] if count == 2 else [0, limit // 2, limit]


def full_rate_scenarios(height=FULL_HEIGHT):
    """Two frames a run, the second committed with limited range, gamma and other zones."""
    tests = {}
    for count, names in FULL_RATE_SCENES.items():
        common = {"p010": True, "bases": gen_vectors.FULL_RATE_BASES}
        sets = [
            hdr_set(FULL_WIDTH, height, count, full_range=True, stats=(240, 180, 0x3F00), **common),
            hdr_set(FULL_WIDTH, height, count, full_range=False, gamma=gen_vectors.gamma_curve(),
                    stats=(200, 150, 0x3000), **common),
        ]
        tests[f"full_rate_hdr_e{count}"] = {"sets": sets, "scenes": names, "delays": full_rate_delays(count)}
    return tests


def step_coverage(images, cfg):
    """Pixels in the blend band and at saturation, for every merge step."""
    hdr_cfg = cfg["hdr"]
    counts = []
    for step in range(len(images) - 1):
        level = hdr.quad_level(hdr.black_corrected(images[step], hdr_cfg["black"][step]))
        band = int(((level > hdr_cfg["low"][step]) & (level < hdr_cfg["high"][step])).sum())
        clipped = int((images[step] >= hdr_cfg["saturation"][step]).sum())
        counts.append((band, clipped))
    return counts


def slot_stream(images, delays):
    """Beat and idle words of one frame in slot timing, and the (exposure, line) order of its lines.

    Slot t holds line t - delays[e] of exposure e in its own sub-slot, exposures in index order.
    The words end with the frame's last beat; the testbench times the blanking.
    """
    height, width = images[0].shape
    lines = []
    for exposure, image in enumerate(images):
        pairs = image.reshape(height, width // 2, 2) & 0xFFF
        words = (pairs[..., 0] | pairs[..., 1] << 12 | exposure << 27).astype(np.uint32)
        words[:, -1] |= np.uint32(1 << 25)
        words[0, 0] |= np.uint32(1 << 24)
        lines.append(words)

    # Lay out the sub-slots, merging idle runs
    chunks, order, idle = [], [], 0
    for slot in range(height + max(delays)):
        for exposure, delay in enumerate(delays):
            row = slot - delay
            if not 0 <= row < height:
                idle += SLOT_CYCLES
                continue
            if idle:
                chunks.append(np.array([IDLE_FLAG | idle], dtype=np.uint32))
            chunks.append(lines[exposure][row])
            order.append((exposure, row))
            idle = SLOT_CYCLES - width // 2
    return np.concatenate(chunks), order


def write_words(path, words):
    """One hex word a line, formatted a block at a time."""
    digits = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)
    shifts = np.arange(4 * (BEAT_DIGITS - 1), -1, -4, dtype=np.uint32)
    with open(path, "wb") as out:
        for start in range(0, len(words), 1 << 20):
            block = words[start : start + (1 << 20)]
            text = np.empty((len(block), BEAT_DIGITS + 1), dtype=np.uint8)
            text[:, :BEAT_DIGITS] = digits[(block[:, None] >> shifts) & 0xF]
            text[:, BEAT_DIGITS] = ord("\n")
            out.write(text.tobytes())


def model_beats(images, order):
    """The model's beats of a frame in send order, made as the checker takes them."""
    for exposure, row in order:
        pairs = (images[exposure][row] & 0xFFF).reshape(-1, 2).tolist()
        last = len(pairs) - 1
        for column, (left, right) in enumerate(pairs):
            yield ingress.Beat(left, right, sof=row == 0 and column == 0, last=column == last, dest=exposure)


def full_rate_frame(directory, index, entry, scene, delays):
    """Write one frame's stream and return the model's record of it."""
    images, cfg = scene_exposures(entry, scene)
    geom = cfg["geom"]
    for step, (band, clipped) in enumerate(step_coverage(images, cfg)):
        print(f"  frame {index} {scene}, step {step}: {band} pixels in the blend band, {clipped} at saturation",
              flush=True)
        if band == 0 or clipped == 0:
            raise RuntimeError(f"{scene} leaves step {step} without a blend band or a clipped area")

    # Stream file, in the order that the stagger rules allow
    words, order = slot_stream(images, delays)
    if order != ingress.stagger_slots(geom["height"], delays):
        raise RuntimeError("the slot timing sends the lines out of the stagger order")
    write_words(os.path.join(directory, f"stream_{index}.hex"), words)
    beats = int((words >> 31 == 0).sum())
    print(f"  frame {index}: {len(words)} words, {beats} beats, delays {delays}", flush=True)

    # Model of the frame alone, with its own set committed
    segment = {"beats": model_beats(images, order), "regs": entry["regs"]}
    if entry.get("gamma") is not None:
        segment["gamma"] = entry["gamma"]
    results = top.run([segment], frame_count=top.FIRST_FRAME_COUNT + index)
    if len(results) != 1 or results[0]["aborted"]:
        verdicts = [result["malformed"] or "good" for result in results]
        raise RuntimeError(f"the model checker did not pass frame {index} whole: {verdicts}")
    result = results[0]
    print(f"  frame {index}: model done, CRCs {result['crc_y']:08x} {result['crc_uv']:08x}", flush=True)
    keys = ("frame_count", "record_address", "record_fields", "stats", "aborted")
    return {key: result[key] for key in keys}


def carry_tone_grid(results, sets):
    """Give each frame modelled alone the tone grid of the frame before it, as one run would.

    The grid changes no pixel at strength 0, so only the grid bits of the record differ.
    """
    previous = None
    for result, entry in zip(results, sets):
        cfg = regs.decode(regs.image(entry["regs"]))
        if cfg["tone"]["strength"] != 0:
            raise RuntimeError("frames modelled alone must leave tone mapping at strength 0")
        zones = top.zone_key(cfg)
        if previous is not None and previous[1] == zones:
            result["record_fields"]["status"] |= dma.grid_status(True, previous[0])
        previous = (result["frame_count"], zones)


def write_full_rate(directory, test):
    sets = test["sets"]
    write_sets(directory, sets)
    jobs = [(directory, index, entry, scene, test["delays"]) for index, (entry, scene)
            in enumerate(zip(sets, test["scenes"]))]
    with multiprocessing.Pool(min(FULL_RATE_JOBS, len(jobs))) as pool:
        results = pool.starmap(full_rate_frame, jobs)
    carry_tone_grid(results, sets)

    # Expected records and statistics blocks; the planes are checked by their CRCs
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, result in enumerate(results):
            cfg = regs.decode(regs.image(sets[slot]["regs"]))
            fields = dict(result["record_fields"])
            block = gen_vectors.statistics_block(result, cfg)
            gen_vectors.write_expectation(directory, listing, slot, result, cfg, fields, False, block,
                                          planes=False)
            print(f"  frame {result['frame_count']}: E {fields['exposures']} good, "
                  f"record CRCs {fields['crc_y']:08x} {fields['crc_uv']:08x} {fields['crc_stats']:08x}")

    count = len(test["delays"])
    height = regs.decode(regs.image(sets[0]["regs"]))["geom"]["height"]
    frame_cycles = (height + BLANK_SLOTS) * count * SLOT_CYCLES
    with open(os.path.join(directory, "params.txt"), "w") as out:
        out.write(f"faults 0\nexposures {count}\nframe_cycles {frame_cycles}\n")
    print(f"  {len(results)} frames of {frame_cycles} cycles")


def main():
    parser = vector_tests.parser("write the top-level HDR test vectors")
    parser.add_argument("--full-rate", action="store_true", help="write the full-rate runs instead")
    parser.add_argument("--height", type=int, default=FULL_HEIGHT, help="frame height of the full-rate runs")
    args = parser.parse_args()
    if args.full_rate:
        tests = {name: functools.partial(write_full_rate, test=test)
                 for name, test in full_rate_scenarios(args.height).items()}
    else:
        tests = {name: functools.partial(write_test, test=test) for name, test in scenarios().items()}
    return vector_tests.write_tests(tests, args.outdir, args.only)


if __name__ == "__main__":
    sys.exit(main())
