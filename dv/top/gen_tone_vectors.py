#!/usr/bin/env python3
# Top-level tone mapping test vectors from the reference model

import functools
import math
import multiprocessing
import os
import struct
import sys
import tempfile

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

from klt_model import cfa, dma, ingress, regs, testframe, top  # noqa: E402
import gen_hdr_vectors  # noqa: E402
import gen_vectors  # noqa: E402
import klt_hdr_scenes as scenes  # noqa: E402
import klt_tone_scenes as tone_scenes  # noqa: E402
import vector_tests  # noqa: E402

CASES = os.path.join(HERE, "..", "tests", "cases")

FULL_STRENGTH = 256
IDLE_FLAG = 1 << 31
LINE_IDLE = 8
STAGGER_OFFSET = 2
FLT_TEST_FRAME = 1 << 11

# Send kinds of sends.txt
SEND_STREAM = 0
SEND_TEST = 1
SEND_RESTART = 2

# Target curve: 12 stops stay put, the rest of the range is squeezed to 60%
CURVE_PIVOT = 12.0
CURVE_SLOPE = 0.6
LOG_ONE = 16384
LOG_MAX = 327679
CURVE_STEP = 0.625

# Range kernel of 1.5 stops, in quarter stops
RANGE_SIGMA = 1.5
RANGE_ENTRIES = 17

# Log gain limits in 1/4,096 stop
BOOST = 10240
CUT = 8192

# Luma weights near BT.709, green counted twice
WEIGHTS = (54, 92, 19)

# Largest zone grid and the frame that holds it
FULL_WIDTH = 3840
FULL_HEIGHT = 2160
WIDE_HEIGHT = 144
MOST_ZONES = (32, 18)

# Plane and statistics CRCs of the release, which had no tone unit, by
# test and slot of gen_vectors.py and gen_hdr_vectors.py
RELEASE_CRCS = {
    "minimum_blanking": [
        (0xF1F5C878, 0x75CA8BA2, 0),
        (0x0F7719E6, 0xA6C44372, 0),
        (0x32BC361C, 0xDE2CFE66, 0),
        (0x445A25A7, 0x8D411A37, 0),
        (0xB7FC6D08, 0xEB22A181, 0),
        (0x4C48BC8C, 0x65E45746, 0),
    ],
    "stats_p010": [
        (0x9D214909, 0x1838F28B, 0x2EF5A253),
        (0x88907415, 0x6BFCB1FD, 0xD0995C6E),
        (0x5C775B8B, 0x416DE479, 0x8437B13C),
        (0x063D0E96, 0x053D8F46, 0x39A6783D),
    ],
    "back_to_back_commit": [
        (0xF1F5C878, 0x75CA8BA2, 0),
        (0x6CF7A16B, 0x28072A52, 0),
    ],
    "exposure_changes": [
        (0xB9EB8DE4, 0xFDA83D9B, 0),
        (0xB504080E, 0xF6FEC7F7, 0),
        (0x97F29C2E, 0x6AB85D6B, 0),
        (0x198586B8, 0x33D288D0, 0),
    ],
    "test_frame": [
        (0x5E712293, 0x2B1B0B0C, 0),
        (0x25827595, 0xA3098D91, 0),
        (0xC0BAD8B7, 0xD6884723, 0),
        (0x97F29C2E, 0x6AB85D6B, 0),
    ],
}


def minimum_frame_blank(width):
    """Fewest clocks from the last beat of a frame to the first of the next."""
    return 10 * (width // 2 + 3) + 600


def target_curve():
    levels = []
    for j in range(33):
        stops = CURVE_PIVOT + CURVE_SLOPE * (CURVE_STEP * j - CURVE_PIVOT)
        levels.append(min(LOG_MAX, max(0, round(LOG_ONE * stops))))
    return levels


def range_weights():
    return [max(1, round(255 * math.exp(-0.5 * ((n / 4) / RANGE_SIGMA) ** 2))) for n in range(RANGE_ENTRIES)]


def tone_set(entry, strength=FULL_STRENGTH, alpha=16, zones=(4, 2), zone_size=None):
    """Add a tone setting for the entry's frame size to a register set."""
    geom = regs.decode(regs.image(entry["regs"]))["geom"]
    entry["regs"].update(regs.tone_writes(geom["width"], geom["height"], strength=strength, alpha=alpha,
                                          zones=zones, zone_size=zone_size, weights=WEIGHTS, boost=BOOST,
                                          cut=CUT, curve=target_curve(), ranges=range_weights()))
    return entry


def plain_set(width, height, bayer=cfa.RGGB, p010=False, stats=None, exposures=1, pattern=None, bases=None,
              **tone):
    """A frame geometry with the HDR scenes' merge settings and a tone setting."""
    options = {} if bases is None else {"bases": bases}
    entry = gen_hdr_vectors.hdr_set(width, height, exposures, bayer=bayer, p010=p010, stats=stats,
                                    test_pattern=pattern, **options)
    return tone_set(entry, **tone)


def zones_past_frame(entry, rows, zone_h):
    """Give a tone setting zone rows of zone_h quads that run past the frame's last quad row.

    The reciprocals of the inner and last-column areas follow the new
    height. Those of the last row are left, because no quad reaches it.
    """
    cfg = regs.decode(regs.image(entry["regs"]))
    tone, width = cfg["tone"], cfg["geom"]["width"]
    rest_w = width // 2 - (tone["zone_cols"] - 1) * tone["zone_w"]
    step_y = regs.tone_steps(zone_h, zone_h)[0]
    entry["regs"][regs.TONE_ZONE_Y] = rows | zone_h << 8 | step_y << 16
    for offset, area in zip(regs.TONE_RECIP[:2], (tone["zone_w"] * zone_h, rest_w * zone_h)):
        mantissa, shift = regs.tone_recip(area)
        entry["regs"][offset] = mantissa | shift << 16
    return entry


def zone_grid(cfg):
    """The fields whose change makes the grid not valid, clamped as the unit reads them."""
    tone, geom = cfg["tone"], cfg["geom"]
    return (geom["width"], geom["height"], min(32, max(1, tone["zone_cols"])), min(18, max(1, tone["zone_rows"])),
            tone["zone_w"], tone["zone_h"])


# ----------------------------------------------------------------------
# Scenes


def stream(set_index, source, name):
    """A sensor frame: source is "tone" (a tone case), "hdr" (an HDR case), "drawn" (a tone or HDR scene
    drawn to size) or "release" (an image of gen_vectors.py by its index)."""
    return {"kind": SEND_STREAM, "set": set_index, "source": source, "scene": name}


def test_request(set_index):
    return {"kind": SEND_TEST, "set": set_index}


def restart(set_index):
    return {"kind": SEND_RESTART, "set": set_index}


@functools.lru_cache(maxsize=16)
def case_arrays(file_name):
    path = os.path.join(CASES, file_name)
    if not os.path.exists(path):
        raise RuntimeError(f"the scene {file_name} is missing from the committed cases")
    with np.load(path) as data:
        return {key: np.asarray(data[key], dtype=np.int64) for key in data.files}


def tone_case(name, cfg):
    if cfg["geom"]["bayer"] != cfa.RGGB or cfg["ingress"]["exposures"] != 1:
        raise RuntimeError("the tone cases are RGGB frames of one exposure")
    return [case_arrays(f"tone_{name}.npz")["raw"]]


def hdr_case(name, cfg):
    count = cfg["ingress"]["exposures"]
    if cfg["geom"]["bayer"] != cfa.RGGB:
        raise RuntimeError("the HDR cases are RGGB")
    arrays = case_arrays(f"hdr_{name}_e{count}.npz")
    return [arrays[f"exposure{index}"] for index in range(count)]


def exposures_of(item, cfg):
    geom = cfg["geom"]
    if item["source"] == "release":
        images = [gen_vectors.raw_frame(item["entry"], item["scene"])[0]]
    elif item["source"] == "tone":
        images = tone_case(item["scene"], cfg)
    elif item["source"] == "hdr":
        images = hdr_case(item["scene"], cfg)
    elif item["scene"] in tone_scenes.SCENES:
        if cfg["ingress"]["exposures"] != 1:
            raise RuntimeError(f"the tone scene {item['scene']} has one exposure")
        images = [tone_scenes.raw(item["scene"], geom["width"], geom["height"], geom["bayer"])]
    else:
        count = cfg["ingress"]["exposures"]
        images = scenes.exposed(item["scene"], geom["width"], geom["height"], max(count, 2), geom["bayer"])[:count]
    for image in images:
        if image.shape != (geom["height"], geom["width"]):
            raise RuntimeError(f"scene {item['scene']} is {image.shape[1]}x{image.shape[0]}, the set wants "
                               f"{geom['width']}x{geom['height']}")
    return images


# ----------------------------------------------------------------------
# Streams


def single_words(image, line_idle, frame_idle):
    """Beat and idle words of a one-exposure frame, built a whole frame at a time."""
    height, width = image.shape
    pairs = (np.asarray(image, dtype=np.int64) & 0xFFF).reshape(height, width // 2, 2)
    words = (pairs[..., 0] | pairs[..., 1] << 12).astype(np.uint32)
    words[:, -1] |= np.uint32(1 << 25)
    words[0, 0] |= np.uint32(1 << 24)
    idle = np.full((height, 1), IDLE_FLAG | line_idle, dtype=np.uint32)
    idle[-1, 0] = IDLE_FLAG | frame_idle
    lines = np.concatenate([words, idle], axis=1).reshape(-1)
    if line_idle == 0:
        lines = lines[lines != IDLE_FLAG]
    return lines


def staggered_words(lines, line_idle, frame_idle):
    words = []
    for line in lines:
        for beat in line:
            words.append(beat.pixel0 & 0xFFF | (beat.pixel1 & 0xFFF) << 12 | int(beat.sof) << 24
                         | int(beat.last) << 25 | (beat.dest & 0x3) << 27)
        if line_idle:
            words.append(IDLE_FLAG | line_idle)
    words.append(IDLE_FLAG | frame_idle)
    return np.array(words, dtype=np.uint32)


def frame_stream(images, timing):
    """Stream words and the model's beats of one sensor frame."""
    width = images[0].shape[1]
    frame_idle = timing.get("frame_idle") or 2 * minimum_frame_blank(width)
    line_idle = timing.get("line_idle", LINE_IDLE)
    if len(images) == 1:
        return single_words(images[0], line_idle, frame_idle), ingress.beats_from_image(images[0])
    delays = gen_hdr_vectors.delays(len(images), STAGGER_OFFSET)
    lines = [list(line) for line in ingress.staggered_lines(images, delays)]
    beats = [beat for line in lines for beat in line]
    return staggered_words(lines, line_idle, frame_idle), beats


# ----------------------------------------------------------------------
# Expected results


def expect_test_crcs(test):
    """Program each requested set's EXPECT_* and EXPECT_*2 with the model's CRCs of the test frames."""
    for index in sorted({item["set"] for item in test["sends"] if item["kind"] == SEND_TEST}):
        entry = test["sets"][index]
        results = top.run([{"test": True, "beats": [], "regs": entry["regs"], **gamma_of(entry)}])
        names = ((0x630, 0x634, 0x638), regs.EXPECT2)
        for result, offsets in zip(results, names):
            crcs = (result["crc_y"], result["crc_uv"], result["crc_stats"] or 0)
            entry["regs"].update(dict(zip(offsets, crcs)))
            print(f"  set {index}: test frame {results.index(result)} CRCs "
                  f"{' '.join(f'{crc:08x}' for crc in crcs)}")
        for offset, flip in test.get("spoil", {}).get(index, {}).items():
            entry["regs"][offset] ^= flip
            print(f"  set {index}: register {offset:03x} spoiled to {entry['regs'][offset]:08x}")


def gamma_of(entry):
    return {} if entry.get("gamma") is None else {"gamma": entry["gamma"]}


def sequence_frames(cfg):
    """Frames of a test-frame sequence: two when tone mapping is on."""
    return 2 if cfg["ingress"]["test_pair"] else 1


def model_runs(test, beats_of_send):
    """Results of every granted frame in order; a restart starts a new model run, as START clears the grid."""
    runs, segments = [], []
    for item, beats in zip(test["sends"], beats_of_send):
        entry = test["sets"][item["set"]]
        if item["kind"] == SEND_RESTART:
            runs.append(segments)
            segments = []
        elif item["kind"] == SEND_TEST:
            segments.append({"test": True, "beats": [], "regs": entry["regs"], "set": item["set"], **gamma_of(entry)})
        elif segments and segments[-1]["set"] == item["set"] and not segments[-1].get("test"):
            segments[-1]["beats"].extend(beats)
        else:
            segments.append({"beats": list(beats), "regs": entry["regs"], "set": item["set"], **gamma_of(entry)})
    runs.append(segments)
    results, count = [], top.FIRST_FRAME_COUNT
    for segments in runs:
        if not segments:
            continue
        done = top.run([{key: value for key, value in seg.items() if key != "set"} for seg in segments],
                       frame_count=count)
        results.extend(done)
        count += len(done)
    return results


def grid_rule(test, kinds):
    """The grid each frame must be mapped with in a run without faults: the frame count that built it, or None.

    kinds holds (send, frame in the send) of every granted frame in order.
    """
    expected, previous, previous_zones = [], None, None
    count = top.FIRST_FRAME_COUNT
    for item, position in kinds:
        cfg = regs.decode(regs.image(test["sets"][item["set"]]["regs"]))
        zones = zone_grid(cfg)
        if item.get("after_restart") or zones != previous_zones:
            previous = None
        if item["kind"] == SEND_TEST and position == 0:
            previous = None
        expected.append(previous)
        previous = count
        if item["kind"] == SEND_TEST and position == sequence_frames(cfg) - 1:
            # The end of the sequence clears the grid and drops the second frame's pass
            previous = None
        previous_zones = zones
        count += 1
    return expected


def check_grid_bits(results, rule):
    for result, built_by in zip(results, rule):
        fields = result["record_fields"]
        status = fields["status"]
        seen = (status >> 7) & 1, status >> 8
        wanted = (0, 0) if built_by is None else (1, built_by & 0xFF_FFFF)
        if seen != wanted:
            raise RuntimeError(f"frame {result['frame_count']}: the model's record gives grid bits {seen}, "
                               f"the swap rule {wanted}")


def gain_note(result, cfg):
    """How far the frame's quad gains are from 1.0; a mapped frame at some strength must move some."""
    ls = np.asarray(result["planes"]["tone_ls"])
    moved = np.count_nonzero(ls)
    if cfg["tone"]["strength"] and result["record_fields"]["status"] & dma.ST_GRID and moved == 0:
        raise RuntimeError(f"frame {result['frame_count']} is mapped with every gain at 1.0")
    return (f"{100 * moved / ls.size:.0f}% of quads off gain 1.0, log gains {ls.min() / 4096:+.2f} to "
            f"{ls.max() / 4096:+.2f} stops")


def write_test(directory, test):
    sets = test["sets"]
    timing = test.get("timing", {})
    expect_test_crcs(test)
    gen_hdr_vectors.write_sets(directory, sets)

    # Streams, and the frames that each send gives
    beats_of_send, kinds, restarted = [], [], False
    with open(os.path.join(directory, "sends.txt"), "w") as listing:
        for index, item in enumerate(test["sends"]):
            entry = sets[item["set"]]
            cfg = regs.decode(regs.image(entry["regs"]))
            if item["kind"] == SEND_RESTART:
                restarted = True
                beats_of_send.append([])
                listing.write(f"{index} {item['set']} 0 {SEND_RESTART}\n")
                print(f"  send {index}: stop and start")
                continue
            item = dict(item, after_restart=restarted)
            restarted = False
            if item["kind"] == SEND_TEST:
                frames = sequence_frames(cfg)
                beats_of_send.append([])
                kinds.extend((item, position) for position in range(frames))
                listing.write(f"{index} {item['set']} {frames} {SEND_TEST}\n")
                print(f"  send {index}: test request, {frames} frames, E {cfg['ingress']['exposures']}")
                continue
            images = exposures_of(dict(item, entry=entry), cfg)
            words, beats = frame_stream(images, timing)
            gen_hdr_vectors.write_words(os.path.join(directory, f"stream_{index}.hex"), words)
            beats_of_send.append(beats)
            kinds.append((item, 0))
            listing.write(f"{index} {item['set']} 1 {SEND_STREAM}\n")
            geom = cfg["geom"]
            print(f"  send {index}: {item['scene']} {geom['width']}x{geom['height']} "
                  f"E {cfg['ingress']['exposures']}, {int((words >> 31 == 0).sum())} beats", flush=True)

    results = model_runs(test, beats_of_send)
    if len(results) != len(kinds):
        raise RuntimeError(f"the model granted {len(results)} frames, the sends give {len(kinds)}")
    check_grid_bits(results, grid_rule(test, kinds))

    # Expected records, planes and statistics blocks
    faults = 0
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, (result, (item, _)) in enumerate(zip(results, kinds)):
            cfg = regs.decode(regs.image(sets[item["set"]]["regs"]))
            fields = dict(result["record_fields"])
            fields.setdefault("crc_stats", 0)
            if result["aborted"]:
                raise RuntimeError(f"the model aborted frame {result['frame_count']}")
            block = gen_vectors.statistics_block(result, cfg) if cfg["dma"]["stats_enable"] else None
            if result.get("test_failed"):
                faults |= FLT_TEST_FRAME
            gen_vectors.write_expectation(directory, listing, slot, result, cfg, fields, False, block,
                                          planes=not test.get("light"))
            kind = "test frame" if item["kind"] == SEND_TEST else "frame"
            grid = f"grid of frame {fields['status'] >> 8}" if fields["status"] & dma.ST_GRID else "no grid"
            print(f"  {kind} {result['frame_count']}: {cfg['geom']['width']}x{cfg['geom']['height']} "
                  f"E {fields['exposures']}, {grid}, status {fields['status']:08x}, {gain_note(result, cfg)}")

    with open(os.path.join(directory, "params.txt"), "w") as out:
        out.write(f"faults {faults}\nlight {int(bool(test.get('light')))}\n")
    if "release" in test:
        compare_release(directory, test["release"])


# ----------------------------------------------------------------------
# Tests


def scenarios():
    tests = {}

    # One exposure at full strength: alpha 16 in NV12, then alpha 1 in P010 on a held scene
    tests["e1"] = {
        "sets": [plain_set(64, 16, alpha=16, stats=(4, 2, 0x3F00)),
                 plain_set(64, 16, p010=True, alpha=1, stats=(4, 2, 0x3F00))],
        "sends": [stream(0, "tone", "window"), stream(0, "tone", "static"), stream(0, "tone", "window"),
                  stream(1, "tone", "static"), stream(1, "tone", "static"), stream(1, "tone", "static")],
    }

    # Two exposures at alpha 8 in P010, then three at alpha 16 in NV12
    tests["hdr"] = {
        "sets": [plain_set(64, 16, exposures=2, p010=True, alpha=8),
                 plain_set(64, 16, exposures=3, alpha=16, stats=(8, 4, 0x3000))],
        "sends": [stream(0, "hdr", name) for name in ("edges", "fences", "zone_plate")]
                 + [stream(1, "hdr", name) for name in ("noise", "pulsed_light", "edges")],
    }

    # Smallest zones, zone grids changed by commits (the second in ZW alone), a last column narrower
    # and one wider than the others, and a stop and start
    tests["zones"] = {
        "sets": [plain_set(64, 16, zones=(8, 2), zone_size=(4, 4)),
                 plain_set(64, 16, zones=(5, 2), zone_size=(7, 4)),
                 plain_set(64, 16, zones=(5, 2), zone_size=(6, 4)),
                 plain_set(96, 24, exposures=2, bayer=cfa.GBRG, zones=(6, 2), zone_size=(7, 5))],
        "sends": [stream(0, "tone", "window"), stream(0, "tone", "static"),
                  stream(1, "tone", "window"), stream(1, "tone", "window"),
                  stream(2, "tone", "static"), stream(2, "tone", "window"),
                  stream(3, "drawn", "edges"), stream(3, "drawn", "zone_plate"), restart(3),
                  stream(3, "drawn", "fences"), stream(3, "drawn", "noise")],
    }

    # Back-to-back frames at the minimum frame blanking with no idle cycles between lines
    tests["minimum_blanking"] = {
        "sets": [plain_set(64, 16, alpha=8)],
        "sends": [stream(0, "tone", "window"), stream(0, "tone", "static"), stream(0, "release", 2),
                  stream(0, "tone", "window"), stream(0, "release", 0), stream(0, "tone", "static")],
        # The figure counts from the last beat's cycle to the next SOF's, so one cycle less is idle
        "timing": {"line_idle": 0, "frame_idle": minimum_frame_blank(64) - 1},
    }

    # The largest zone grid: two 3840-wide frames of 4-quad zone rows, then one full-size frame
    tests["most_zones"] = {
        "sets": [plain_set(FULL_WIDTH, WIDE_HEIGHT, zones=MOST_ZONES, zone_size=(60, 4),
                           bases=gen_vectors.FULL_RATE_BASES),
                 plain_set(FULL_WIDTH, FULL_HEIGHT, zones=MOST_ZONES, zone_size=(60, 60),
                           bases=gen_vectors.FULL_RATE_BASES)],
        "sends": [stream(0, "drawn", "window"), stream(0, "drawn", "static"), stream(1, "drawn", "window")],
        "timing": {"line_idle": 3},
        "light": True,
    }

    # Test-frame sequences with one and three exposures between live frames, the last with a spoiled EXPECT_UV2
    tests["test_sequence"] = {
        "sets": [plain_set(64, 16, pattern=testframe.RAMP, stats=(4, 2, 0x3F00)),
                 plain_set(64, 16, exposures=3, bayer=cfa.RGGB, pattern=testframe.LFSR, stats=(8, 2, 0x3800)),
                 plain_set(64, 16, exposures=3, bayer=cfa.RGGB, pattern=testframe.LFSR, stats=(8, 2, 0x3800))],
        "sends": [stream(0, "tone", "window"), stream(0, "tone", "static"), test_request(0),
                  stream(0, "tone", "window"), stream(0, "tone", "static"),
                  stream(1, "hdr", "edges"), test_request(1), stream(1, "hdr", "noise"), stream(1, "hdr", "fences"),
                  test_request(2), stream(2, "hdr", "zone_plate")],
        "spoil": {2: {regs.EXPECT2[1]: 1}},
    }

    # Zone rows past the frame's last quad row: one column of 18 rows of 241 quads, four columns of 10 rows
    # of 8 quads, and at 112x30 eight columns of 18 rows of 4 quads, at strength 0 and at 128
    for name, strength in (("zone_grid_larger", 0), ("zone_grid_larger_strength", 128)):
        tests[name] = {
            "sets": [zones_past_frame(plain_set(128, 28, strength=strength), 18, 241),
                     zones_past_frame(plain_set(128, 28, strength=strength, zones=(4, 1)), 10, 8),
                     zones_past_frame(plain_set(112, 30, strength=strength, zones=(8, 1)), 18, 4)],
            "sends": [stream(0, "drawn", "window"), stream(0, "drawn", "static"), stream(0, "drawn", "edges"),
                      stream(1, "drawn", "static"), stream(1, "drawn", "window"), stream(1, "drawn", "noise"),
                      stream(2, "drawn", "window"), stream(2, "drawn", "fences"), stream(2, "drawn", "static")],
        }

    # Strength 0 with every other tone field set: the release frames, bit for bit
    release = gen_vectors.scenarios()["minimum_blanking"]
    tests["strength_zero"] = {
        "sets": [tone_set(entry, strength=0) for entry in release["sets"]],
        "sends": [stream(item["set"], "release", item["image"]) for item in release["frames"]],
        "release": "minimum_blanking",
    }
    return tests


def record_words(directory, slot):
    with open(os.path.join(directory, f"rec_{slot}.hex")) as source:
        data = bytes(int(value, 16) for value in source.read().split())
    return struct.unpack("<8I", data)


def compare_release(directory, name):
    reference = RELEASE_CRCS[name]
    with open(os.path.join(directory, "expect.txt")) as listing:
        slots = [int(line.split()[0]) for line in listing if line.strip()]
    if len(slots) != len(reference):
        raise RuntimeError(f"{name}: {len(slots)} frames, the release gave {len(reference)}")
    for slot in slots:
        words = record_words(directory, slot)
        seen = (words[2], words[3], words[7])
        if seen != reference[slot]:
            raise RuntimeError(f"{name} slot {slot}: CRCs {' '.join(f'{crc:08x}' for crc in seen)}, release "
                               f"{' '.join(f'{crc:08x}' for crc in reference[slot])}")
        print(f"  {name} slot {slot}: CRCs equal the release, grid bits {words[1] >> 7 & 1} {words[1] >> 8}")


# ----------------------------------------------------------------------
# Strength 0 against the release


def reset_tone(entry):
    entry["regs"].update({offset: value for offset, value in regs.TONE_RESET.items()})
    return entry


def check_strength_zero():
    """Regenerate release tests with the tone registers at reset and at strength 0, and compare."""
    failed = 0
    sources = ((gen_vectors, ("minimum_blanking", "stats_p010", "back_to_back_commit")),
               (gen_hdr_vectors, ("exposure_changes", "test_frame")))
    with tempfile.TemporaryDirectory() as scratch:
        for module, names in sources:
            chosen = module.scenarios()
            for name in names:
                for variant, change in (("reset", reset_tone), ("strength 0", lambda e: tone_set(e, strength=0))):
                    print(f"{name}, tone registers at {variant}", flush=True)
                    test = {key: value for key, value in chosen[name].items()}
                    test["sets"] = [change({"regs": dict(s["regs"]), "gamma": s.get("gamma")}) for s in test["sets"]]
                    directory = os.path.join(scratch, f"{name}_{variant.replace(' ', '_')}")
                    os.makedirs(directory)
                    try:
                        module.write_test(directory, test)
                        compare_release(directory, name)
                    except Exception as error:  # noqa: BLE001
                        print(f"  FAIL {name} ({variant}): {type(error).__name__}: {error}")
                        failed += 1
    print(f"strength 0: {failed} failures")
    return 1 if failed else 0


# ----------------------------------------------------------------------
# Full-rate runs

# Every exposure line takes a 2,200-cycle slot of the 4400x2250 timing, as
# in the HDR full-rate runs, and the zones are 60 quads wide
FULL_RATE_ZONE_W = 60
FULL_RATE_SCENES = {1: ("window", "static"), **gen_hdr_vectors.FULL_RATE_SCENES}
FULL_RATE_JOBS = 3


def full_rate_zones(height):
    """32 x 18 zones of 60 x 60 quads at 2,160 lines, fewer rows of at least 4 quads in a shorter frame."""
    quad_rows = height // 2
    rows = min(MOST_ZONES[1], quad_rows // 4)
    return {"zones": (MOST_ZONES[0], rows), "zone_size": (FULL_RATE_ZONE_W, quad_rows // rows)}


def full_rate_scenarios(height=FULL_HEIGHT):
    """Two frames a run at full strength, the second with limited range, gamma and other statistics zones.

    Both sets hold the same tone setting, so the commit between the frames keeps the grid.
    """
    tests = {}
    zones = full_rate_zones(height)
    for count, names in FULL_RATE_SCENES.items():
        common = {"p010": True, "bases": gen_vectors.FULL_RATE_BASES}
        sets = [
            gen_hdr_vectors.hdr_set(FULL_WIDTH, height, count, full_range=True, stats=(240, 180, 0x3F00),
                                    **common),
            gen_hdr_vectors.hdr_set(FULL_WIDTH, height, count, full_range=False, gamma=gen_vectors.gamma_curve(),
                                    stats=(200, 150, 0x3000), **common),
        ]
        delays = [0] if count == 1 else gen_hdr_vectors.full_rate_delays(count)
        tests[f"full_rate_tone_e{count}"] = {"sets": [tone_set(entry, **zones) for entry in sets],
                                             "scenes": names, "delays": delays}
    return tests


def full_rate_images(entry, scene):
    cfg = regs.decode(regs.image(entry["regs"]))
    geom = cfg["geom"]
    if cfg["ingress"]["exposures"] == 1:
        return [tone_scenes.raw(scene, geom["width"], geom["height"], geom["bayer"])], cfg
    images, _ = gen_hdr_vectors.scene_exposures(entry, scene)
    for step, (band, clipped) in enumerate(gen_hdr_vectors.step_coverage(images, cfg)):
        print(f"  {scene}, step {step}: {band} pixels in the blend band, {clipped} at saturation", flush=True)
        if band == 0 or clipped == 0:
            raise RuntimeError(f"{scene} leaves step {step} without a blend band or a clipped area")
    return images, cfg


def full_rate_segment(directory, index, entry, scene, delays):
    """Write one frame's stream in slot timing and return its model segment."""
    images, cfg = full_rate_images(entry, scene)
    words, order = gen_hdr_vectors.slot_stream(images, delays)
    if order != ingress.stagger_slots(cfg["geom"]["height"], delays):
        raise RuntimeError("the slot timing sends the lines out of the stagger order")
    gen_hdr_vectors.write_words(os.path.join(directory, f"stream_{index}.hex"), words)
    print(f"  frame {index}: {scene}, {len(words)} words, {int((words >> 31 == 0).sum())} beats, "
          f"delays {delays}", flush=True)
    segment = {"beats": gen_hdr_vectors.model_beats(images, order), "regs": entry["regs"]}
    if entry.get("gamma") is not None:
        segment["gamma"] = entry["gamma"]
    return segment


def write_full_rate(directory, test):
    sets = test["sets"]
    gen_hdr_vectors.write_sets(directory, sets)
    segments = [full_rate_segment(directory, index, entry, scene, test["delays"])
                for index, (entry, scene) in enumerate(zip(sets, test["scenes"]))]

    # Model the frames in one run, so that the second is mapped with the first one's grid
    results = top.run(segments)
    if len(results) != len(sets) or any(result["aborted"] for result in results):
        raise RuntimeError(f"the model did not pass the {len(sets)} frames whole")
    check_grid_bits(results, [None] + [result["frame_count"] for result in results[:-1]])

    # Expected records and statistics blocks; the planes are checked by their CRCs
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, result in enumerate(results):
            cfg = regs.decode(regs.image(sets[slot]["regs"]))
            fields = dict(result["record_fields"])
            block = gen_vectors.statistics_block(result, cfg)
            gen_vectors.write_expectation(directory, listing, slot, result, cfg, fields, False, block,
                                          planes=False)
            grid = f"grid of frame {fields['status'] >> 8}" if fields["status"] & dma.ST_GRID else "no grid"
            print(f"  frame {result['frame_count']}: E {fields['exposures']}, {grid}, status "
                  f"{fields['status']:08x}, record CRCs {fields['crc_y']:08x} {fields['crc_uv']:08x} "
                  f"{fields['crc_stats']:08x}, {gain_note(result, cfg)}", flush=True)

    count = len(test["delays"])
    height = regs.decode(regs.image(sets[0]["regs"]))["geom"]["height"]
    frame_cycles = (height + gen_hdr_vectors.BLANK_SLOTS) * count * gen_hdr_vectors.SLOT_CYCLES
    with open(os.path.join(directory, "params.txt"), "w") as out:
        out.write(f"faults 0\nexposures {count}\nframe_cycles {frame_cycles}\n")
    print(f"  {len(results)} frames of {frame_cycles} cycles", flush=True)


def write_one_full_rate(name, test, outdir):
    return vector_tests.write_tests({name: functools.partial(write_full_rate, test=test)}, outdir)


def write_full_rate_tests(outdir, height, only=None):
    """The runs side by side, each modelled in its own process."""
    jobs = [(name, test, outdir) for name, test in full_rate_scenarios(height).items() if not only or name == only]
    if not jobs:
        print(f"no full-rate run is named {only}")
        return 1
    with multiprocessing.Pool(min(FULL_RATE_JOBS, len(jobs))) as pool:
        codes = pool.starmap(write_one_full_rate, jobs)
    return max(codes)


def main():
    parser = vector_tests.parser("write the top-level tone mapping test vectors")
    parser.add_argument("--strength-zero", action="store_true",
                        help="compare release tests regenerated at strength 0 with the release CRCs instead")
    parser.add_argument("--full-rate", action="store_true", help="write the full-rate runs instead")
    parser.add_argument("--height", type=int, default=FULL_HEIGHT, help="frame height of the full-rate runs")
    parser.add_argument("--skip", action="append", default=[], help="leave out this test's vectors")
    args = parser.parse_args()
    if args.strength_zero:
        return check_strength_zero()
    if args.full_rate:
        return write_full_rate_tests(args.outdir, args.height, args.only)
    tests = {name: functools.partial(write_test, test=test) for name, test in scenarios().items()
             if name not in args.skip}
    return vector_tests.write_tests(tests, args.outdir, args.only)


if __name__ == "__main__":
    sys.exit(main())
