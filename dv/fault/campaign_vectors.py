#!/usr/bin/env python3
# Test frame and fault campaign vectors

import glob
import io
import os
import re
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "top"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))
sys.path.insert(0, os.path.join(HERE, "..", "tb"))

from klt_model import cfa, dma, ecc, regs, stats, testframe, top  # noqa: E402
import gen_vectors as top_vectors  # noqa: E402
import grid_lineage  # noqa: E402
import vector_tests  # noqa: E402

# Fault bits of the interface specification
FLT_ECC_DATA = 2
FLT_ECC_CONFIG = 3
FLT_ECC_STAGING = 4
FLT_COUNTER = 9

# Cycles from the completing cycle of an APB write of a working register or
# staging word to the scrubber's report, when the write is the only access to
# the scrubbed RAM (interface specification, "Scrub laps")
REGISTER_SCRUB_FOUND = 425
SHADING_SCRUB_FOUND = 274
GAMMA_SCRUB_FOUND = 257

# Statistics flag of expect.txt for a block that may be cut short or absent
STATS_PARTIAL = 2

# Register offsets
SHD_CTRL = 0x200
TEST_FRAME = 0x108
EXPECT_Y = 0x630
EXPECT_UV = 0x634
EXPECT_STATS = 0x638
COLOR_CTRL = 0x430
SHADING_WORD_0 = 0x4000
GAMMA_WORD_0 = 0x8000
STATS_BASE_LO = 0x618

# Campaign frames: 64x16 with long line blanking, so that every unit has
# finished its row before the next line arrives and an injection armed in
# the blanking lands in the first word of each unit's next row. The colour
# unit ends its row 171 cycles after the line's last beat, so the flip is
# armed 184 cycles into the 209-cycle blanking.
WIDTH = 64
HEIGHT = 16
LINE_BLANK = 209
ARM_DELAY = 184
DARK = 16
MOVED_STATS = 0x10_0000
LONG_HOLD = 120_000

# Documented pipeline timing with no stalls, in cycles from the sensor beat
# at s_axis (ingress, merge, front end, shading, tone, green, colour
# difference, colour)
INGRESS = 6
MERGE = 15
FRONTEND = 13
SHADING = 8
TONE = 49
GREEN = 15
CDIFF = 40
COLOR = 14
FIFO_HEAD = 3
SHADING_START = 41
STATS_HANDOVER = 73
STATS_READ = 2
STATS_MOVE_CHECK = 9
STATS_ZONES_X = 16
UNTIMED = 16

# Arrival of unit input row r, pair 0, after sensor line r + rows, pair pairs.
# The tone unit emits row r with the beats of row r + 1, each 49 cycles after
# the beat is taken on its input.
SHADING_IN = (2, 0, INGRESS + MERGE + FRONTEND)
TONE_IN = (2, 0, SHADING_IN[2] + SHADING)
GREEN_IN = (TONE_IN[0] + 1, 0, TONE_IN[2] + TONE)
CDIFF_IN = (GREEN_IN[0] + 3, 2, GREEN_IN[2] + GREEN)
COLOR_IN = (CDIFF_IN[0] + 4, 5, CDIFF_IN[2] + CDIFF)

NAMES = {
    0: "working register",
    1: "shading grid staging",
    2: "gamma LUT staging",
    3: "elastic buffer",
    4: "front-end line buffer",
    5: "green line buffer",
    6: "colour-difference pass-1 line buffer",
    7: "colour-difference pass-2 line buffer",
    8: "colour chroma row",
    9: "shading grid active copy",
    10: "gamma LUT active copy",
    11: "DMA Y plane FIFO",
    12: "DMA UV plane FIFO",
    13: "statistics zone bank",
    14: "DMA statistics FIFO",
    15: "DMA Y plane burst queue",
    16: "DMA UV plane burst queue",
    17: "DMA W order queue",
    18: "DMA response order queue",
    19: "statistics histogram bank",
    20: "DMA issued burst ledger",
    21: "statistics histogram RAM bank",
    22: "stagger store bank 0",
    23: "stagger store bank 1",
    24: "stagger store bank 2",
    25: "stagger store bank 3",
    26: "tone line buffer, RAM 0",
    27: "tone line buffer, RAM 1",
    28: "tone grid bank 0",
    29: "tone grid bank 1",
    30: "noise filter line buffer",
    31: "noise filter chroma row",
    32: "noise filter luma reference FIFO",
    33: "noise filter chroma reference FIFO",
}

QUEUE_TARGETS = (15, 16, 17, 18, 20)
HISTOGRAM = 19
HISTOGRAM_RAM = 21

# Targets whose flipped word the DMA reads out with the statistics block
READOUT_TARGETS = (13, 14, HISTOGRAM_RAM)

# Sensor line of the frame with the flip at which a queue flip is armed in
# flight, and line of the next frame at which a held bus is released
QUEUE_ARM_LINE = 12
RELEASE_LINE = 13

# Histogram frames: with the dark corner every pixel of the top-left block
# falls in bin 0, so the pair after the first updates the flipped bin again.
# With the first pair set to full scale, both of its pixels fall in a bin
# that no other pixel of the frame reaches, so the flipped bin is checked
# next when the histogram moves.
HISTOGRAM_IMAGE = 0
FULL_SCALE = 0xFFF
HISTOGRAM_LATENCY = 5
BLOCK_HISTOGRAM_WORD = 192
BINS_PER_WORD = 4


def other_gamma():
    entries = np.arange(1024)
    return np.rint(4095 * (entries / 1023) ** 0.7).astype(np.int64)


def lifted_grid():
    grid = np.empty((4, regs.SHD_GRID, regs.SHD_GRID), dtype=np.int64)
    axis = np.arange(regs.SHD_GRID) - regs.SHD_GRID // 2
    radius = axis[None, :] ** 2 + axis[:, None] ** 2
    for channel in range(4):
        grid[channel] = 0x1000 + (radius * (5 + channel)) // 4
    return grid


def campaign_sets():
    """Set A of every campaign test and set B that the staging targets commit."""
    first = top_vectors.register_set(WIDTH, HEIGHT, cfa.RGGB, gamma=top_vectors.gamma_curve(),
                                     stats=(8, 2, 0x3000))
    first["regs"][SHD_CTRL] = 1
    second = top_vectors.register_set(WIDTH, HEIGHT, cfa.RGGB, full_range=False, gamma=other_gamma(),
                                      stats=(8, 2, 0x3000))
    second["regs"][SHD_CTRL] = 1
    second["shading"] = lifted_grid()
    return first, second


def register_lines(entry):
    lines = dict(regs.image(entry["regs"]))
    if entry.get("gamma") is not None:
        lines.update(regs.gamma_words(entry["gamma"]))
    if entry.get("shading") is not None:
        lines.update(regs.shading_words(entry["shading"]))
    return lines


def write_sets(directory, sets):
    # Write every register of every set, so that staging equals the model's image
    register_offsets = sorted(set().union(*(regs.image(entry["regs"]) for entry in sets)))
    for index, entry in enumerate(sets):
        lines = register_lines(entry)
        with open(os.path.join(directory, f"regs_{index}.txt"), "w") as out:
            for offset in register_offsets:
                out.write(f"{offset:04x} {lines.get(offset, 0):08x}\n")
            for offset in sorted(set(lines) - set(register_offsets)):
                out.write(f"{offset:04x} {lines[offset]:08x}\n")


def segment_of(entry):
    segment = {"regs": entry["regs"]}
    for table in ("gamma", "shading"):
        if entry.get(table) is not None:
            segment[table] = entry[table]
    return segment


def dark_corner(raw):
    """A frame with a black top-left block, so that gamma entry 0 is read at pixel (0, 0)."""
    raw = raw.copy()
    raw[:DARK, :DARK] = 0
    return raw


def write_frames(directory, frames):
    """Input frames as the sensor plays them; returns the beats of each."""
    beats = []
    with open(os.path.join(directory, "frames.txt"), "w") as listing:
        for index, raw in enumerate(frames):
            height, width = raw.shape
            listing.write(f"{index} {width} {height}\n")
            with open(os.path.join(directory, f"frame_{index}.hex"), "w") as out:
                out.write("".join(f"{value:03x}\n" for value in raw.reshape(-1)))
            beats.append(top_vectors.beats_of(raw, {"width": width, "height": height}, None))
    return beats


def write_params(directory, params):
    with open(os.path.join(directory, "campaign.txt"), "w") as out:
        for key, value in params.items():
            out.write(f"{key} {int(value)}\n")


def write_results(directory, results, configs, overrides=None, lineage=False):
    """expect.txt and the expected planes, blocks and records, one per result.

    An override with partial_stats keeps the model's block of an aborted frame
    and marks it in expect.txt as a prefix that may be written. An override's
    status replaces bits [6:0] and keeps the model's tone grid bits. With
    lineage set, grids.txt gives the tone grids that the swap rule allows
    each record to name.
    """
    overrides = overrides or {}
    records = []
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, (result, cfg) in enumerate(zip(results, configs)):
            fields = dict(result["record_fields"])
            fields.setdefault("crc_stats", 0)
            change = overrides.get(slot, {})
            aborted = bool(change.get("aborted", False))
            partial = bool(change.get("partial_stats", False))
            grid_bits = fields["status"] & ~0x7F
            fields.update({key: value for key, value in change.items()
                           if key not in ("aborted", "partial_stats")})
            fields["status"] |= grid_bits
            block = None
            if cfg["dma"]["stats_enable"] and (partial or not aborted):
                block = top_vectors.statistics_block(result, cfg)
            if aborted:
                fields["crc_stats"] = 0
            line = io.StringIO()
            top_vectors.write_expectation(directory, line, slot, result, cfg, fields, aborted, block)
            columns = line.getvalue().split()
            if partial and block is not None:
                columns[11] = str(STATS_PARTIAL)
            listing.write(" ".join(columns) + "\n")
            records.append(fields)
            kind = "test frame" if result.get("test") else "sensor frame"
            state = "aborted" if aborted else "good"
            if partial and block is not None:
                state += ", statistics block may be cut short"
            print(f"  frame {result['frame_count']}: {kind}, {state}, status {fields['status']:#x}, "
                  f"faults {fields['faults']:#x}", flush=True)
    if lineage:
        grid_lineage.write(directory, results, records)


def decode(entry):
    return regs.decode(regs.image(entry["regs"]))


# ----------------------------------------------------------------------
# Known-answer test frame

def kat_set(width, height, bayer, pattern, p010=False, stats=None, wrong=None):
    """A set whose EXPECT registers hold the model's CRCs of its test frame.

    wrong names an EXPECT register that is given a value one bit off.
    """
    entry = top_vectors.register_set(width, height, bayer, p010=p010, stats=stats)
    entry["regs"][TEST_FRAME] = pattern
    result = top.run([dict(segment_of(entry), test=True)])[0]
    entry["regs"][EXPECT_Y] = result["crc_y"]
    entry["regs"][EXPECT_UV] = result["crc_uv"]
    entry["regs"][EXPECT_STATS] = result["crc_stats"] if stats is not None else 0
    if wrong is not None:
        entry["regs"][wrong] ^= 1
    return entry


def kat_test(directory, entry, layout, params=None):
    """layout lists the frames in grant order: "test" or a sensor frame index.

    Sensor frames named with a minus sign are sent but dropped for a test frame.
    "start" stands for a STOP and a new START, after which the tone unit
    starts without a grid.
    """
    write_sets(directory, [entry])
    geom = decode(entry)["geom"]
    sensor = sorted({abs(item) for item in layout if item not in ("test", "start")})
    raws = [top_vectors.raw_frame(entry, index)[0] for index in range(max(sensor) + 1)]
    beats = write_frames(directory, raws)

    runs = [[]]
    for item in layout:
        if item == "start":
            runs.append([])
            continue
        segment = {} if runs[-1] else segment_of(entry)
        if item == "test":
            segment["test"] = True
        elif item < 0:
            continue
        else:
            segment["beats"] = list(beats[item])
        runs[-1].append(segment)
    results = []
    for segments in runs:
        results += top.run(segments, frame_count=top.FIRST_FRAME_COUNT + len(results))
    configs = [decode(entry)] * len(results)
    for result in results:
        if result.get("test"):
            print(f"  test frame {result['frame_count']}: pattern {entry['regs'][TEST_FRAME]}, "
                  f"{geom['width']}x{geom['height']} phase {geom['bayer']}, CRC {result['crc_y']:08x} "
                  f"{result['crc_uv']:08x} statistics {result['crc_stats']:08x}, "
                  f"{'fails' if result['test_failed'] else 'passes'} its check")
    write_results(directory, results, configs)
    write_params(directory, dict(params or {}, width=geom["width"], height=geom["height"]))


def kat_scenarios():
    tests = {}
    tests["kat_startup"] = lambda d: kat_test(
        d, kat_set(64, 16, cfa.RGGB, testframe.RAMP, stats=(4, 1, 0x3000)), ["test", 0, 1])
    tests["kat_wrong_expect"] = lambda d: kat_test(
        d, kat_set(64, 16, cfa.GRBG, testframe.LFSR, wrong=EXPECT_Y), ["test", 0, 1])
    # Sensor frame 1 is replaced by the test frame requested during frame 0
    tests["kat_streaming"] = lambda d: kat_test(
        d, kat_set(64, 16, cfa.RGGB, testframe.CHECKER), [0, "test", -1, 2, 3],
        {"dropped": 64 * 16 // 2})
    tests["kat_bars"] = lambda d: kat_test(
        d, kat_set(64, 16, cfa.RGGB, testframe.BARS), [0, "test"])
    tests["kat_ramp"] = lambda d: kat_test(
        d, kat_set(128, 16, cfa.GRBG, testframe.RAMP, p010=True), [0, "test"])
    tests["kat_lfsr"] = lambda d: kat_test(
        d, kat_set(64, 32, cfa.GBRG, testframe.LFSR, stats=(4, 2, 0x3800)), [0, "test"])
    tests["kat_checker"] = lambda d: kat_test(
        d, kat_set(96, 16, cfa.BGGR, testframe.CHECKER, p010=True, stats=(6, 1, 0x2000)),
        [0, "test"])
    tests["kat_request_rules"] = lambda d: kat_test(
        d, kat_set(64, 16, cfa.GBRG, testframe.BARS), [0, "start", 1])
    return tests


# ----------------------------------------------------------------------
# Fault campaign

def stats_tail():
    """Cycles from the frame's last sensor beat to its last pair at the statistics unit.

    Two generated front-end rows, the tone unit's replay of the last row,
    three green and four colour-difference rows follow the last sensor beat.
    The tone unit emits its last two rows back to back, and the green unit
    takes the replayed row W/2 + 2 cycles after the row before it.
    """
    return (INGRESS + MERGE + (WIDTH // 2 + 1) + FRONTEND + WIDTH // 2 + SHADING
            + (WIDTH // 2 + 2) + TONE + 3 * (WIDTH // 2 + 2) + GREEN + 4 * (WIDTH // 2 + 2) + CDIFF)


def timing(target):
    """Arm line, reference beat and the documented read window of a target.

    The reference is a sensor beat of frame 1 (line, pair) from which the
    faulted word is read after transit_min to transit_max cycles, by the unit
    figures above. Stages that no document times get UNTIMED cycles.
    """
    if target == 3:
        # The first beat of line 4 is the flipped word, decoded at the head
        return {"arm_line": 4, "ref_line": 4, "ref_pair": 0, "transit_min": FIFO_HEAD,
                "transit_max": INGRESS}
    if target == 4:
        # Row 4 word 0 is read when row 5 is taken
        return {"arm_line": 4, "ref_line": 5, "ref_pair": 0, "transit_min": INGRESS + MERGE,
                "transit_max": INGRESS + MERGE + FRONTEND}
    if target == 5:
        # Green row 2 is written while line 5 arrives and read with row 3 (line 6)
        return {"arm_line": 5, "ref_line": 6, "ref_pair": 0, "transit_min": GREEN_IN[2],
                "transit_max": GREEN_IN[2] + GREEN}
    if target == 6:
        # Colour-difference row 2 is taken during line 8 and read with row 3 (line 9)
        start = CDIFF_IN[2] + CDIFF_IN[1]
        return {"arm_line": 8, "ref_line": 9, "ref_pair": 0, "transit_min": start,
                "transit_max": start + CDIFF}
    if target == 7:
        # Pass-1 row 2 is produced during line 11 and read with pass-1 row 3 (line 12)
        start = CDIFF_IN[2] + CDIFF_IN[1]
        return {"arm_line": 11, "ref_line": 12, "ref_pair": 0, "transit_min": start,
                "transit_max": start + CDIFF}
    if target == 8:
        # Colour row 2 (even) is taken during line 12 and read with row 3 (line 13)
        start = COLOR_IN[2] + COLOR_IN[1]
        return {"arm_line": 12, "ref_line": 13, "ref_pair": 0, "transit_min": start,
                "transit_max": start + COLOR}
    if target == 9:
        # The engines read grid rows 0 and 1 while the SOF waits at the shading input
        return {"arm_line": -1, "ref_line": SHADING_IN[0], "ref_pair": 0,
                "transit_min": SHADING_IN[2], "transit_max": SHADING_IN[2] + SHADING_START + SHADING}
    if target == 10:
        # Pixel (0, 0) is black, so gamma word 0 is read by the first pair
        start = COLOR_IN[2] + COLOR_IN[1]
        return {"arm_line": -1, "ref_line": COLOR_IN[0], "ref_pair": 0, "transit_min": start,
                "transit_max": start + COLOR}
    if target in (11, 12):
        # Word 0 of colour row 2 (Y) or 3 (UV) holds pairs 0 to 7
        start = COLOR_IN[2] + COLOR_IN[1] + 7 + COLOR + FIFO_HEAD
        arm_line = 12 if target == 11 else 13
        return {"arm_line": arm_line, "ref_line": arm_line, "ref_pair": 0, "transit_min": start,
                "transit_max": start + UNTIMED}
    # Targets 13 and 14 are read when the DMA reads the bank out, after the
    # last pixel has left colour difference and the histogram has moved. The
    # bank is complete 73 cycles after the last pair when the histogram RAM
    # is free, and a word comes back two cycles after its read.
    tail = stats_tail() + STATS_HANDOVER + STATS_READ
    if target == 13:
        # The first record written after the arming is zone row 1, word 16
        return {"arm_line": 12, "ref_line": HEIGHT - 1, "ref_pair": WIDTH // 2 - 1,
                "transit_min": tail + STATS_ZONES_X, "transit_max": tail + STATS_ZONES_X + 4 * UNTIMED}
    if target == 14:
        # Block word 0 is the first word that enters the FIFO
        return {"arm_line": 4, "ref_line": HEIGHT - 1, "ref_pair": WIDTH // 2 - 1,
                "transit_min": tail + FIFO_HEAD, "transit_max": tail + FIFO_HEAD + 4 * UNTIMED}
    if target == HISTOGRAM_RAM:
        # The histogram of the frame moves into the bank at its end, bins 0
        # and 1 first, and they are read out in the first histogram word of
        # the block
        return {"arm_line": 11, "hist_word": BLOCK_HISTOGRAM_WORD}
    raise ValueError(f"no timing for target {target}")


def staging_word(target):
    return {0: COLOR_CTRL, 1: SHADING_WORD_0, 2: GAMMA_WORD_0}[target]


def scrub_found(target):
    """Cycles after an APB write by which the target's scrubber finds the word."""
    return {0: REGISTER_SCRUB_FOUND, 1: SHADING_SCRUB_FOUND, 2: GAMMA_SCRUB_FOUND}[target]


def fault_bit(target):
    if target <= 2:
        return FLT_ECC_STAGING
    if target in (9, 10):
        return FLT_ECC_CONFIG
    return FLT_ECC_DATA


def campaign_test(directory, target, double, hold=0):
    first, second = campaign_sets()
    params = {"target": target, "double": int(double), "flip_bit": 0, "fault_bit": fault_bit(target),
              "line_blank": LINE_BLANK, "arm_delay": ARM_DELAY}
    if hold:
        params["hold"] = hold
    images = [dark_corner(top_vectors.raw_frame(first, index)[0]) for index in range(4)]

    if target <= 2:
        # Set A, then set B staged with one word rewritten after the arming
        write_sets(directory, [first, second])
        raws = images[:3] if double else images[:2]
        beats = write_frames(directory, raws)
        if double:
            segments = [dict(segment_of(first), beats=beats[0] + beats[1]),
                        dict(segment_of(second), beats=beats[2])]
            entries = [first, first, second]
        else:
            segments = [dict(segment_of(first), beats=beats[0]),
                        dict(segment_of(second), beats=beats[1])]
            entries = [first, second]
        params.update({"word": staging_word(target), "transit_min": 1,
                       "transit_max": scrub_found(target)})
        results = top.run(segments)
        write_results(directory, results, [decode(entry) for entry in entries])
        write_params(directory, params)
        return

    frames = 4 if double or hold else 3
    params.update(timing(target))
    if target in READOUT_TARGETS:
        # Frame 1 writes its block elsewhere, so that any part of it written
        # after its abort stands apart from the blocks of the other frames
        moved = dict(first, regs=dict(first["regs"]))
        moved["regs"][STATS_BASE_LO] = top_vectors.STATS_BASE + MOVED_STATS
        write_sets(directory, [first, moved])
        beats = write_frames(directory, images[:frames])
        segments = [dict(segment_of(first), beats=beats[0]), dict(segment_of(moved), beats=beats[1]),
                    dict(segment_of(first), beats=[beat for frame in beats[2:] for beat in frame])]
        entries = [first, moved] + [first] * (frames - 2)
        params.update(moved_params(first, moved))
    else:
        write_sets(directory, [first])
        beats = write_frames(directory, images[:frames])
        segments = [dict(segment_of(first), beats=[beat for frame in beats for beat in frame])]
        entries = [first] * frames

    # A double flip in a pixel store ends in a recovery in mid-frame, which
    # discards the tone pass of frame 2. A readout error comes near the end of
    # the pass, so either outcome is allowed there.
    readout = target in READOUT_TARGETS
    flushed = {top.FIRST_FRAME_COUNT + 1} if double and not readout else ()
    results = top.run(segments, flushed=flushed)
    overrides = {}
    if double:
        overrides[1] = {"aborted": True, "status": dma.ST_ABORTED | dma.ST_RECOVERY,
                        "faults": 1 << fault_bit(target)}
        # A readout error ends the block early and keeps the bursts issued before it
        if readout:
            overrides[1]["partial_stats"] = True
    write_results(directory, results, [decode(entry) for entry in entries], overrides,
                  lineage=double and readout)
    write_params(directory, params)


def moved_sets():
    """Set A, and set A with the statistics base moved for the frame with the flip."""
    first, _ = campaign_sets()
    moved = dict(first, regs=dict(first["regs"]))
    moved["regs"][STATS_BASE_LO] = top_vectors.STATS_BASE + MOVED_STATS
    return first, moved


def moved_params(first, moved):
    return {"moved_stats": 1, "stats_base_lo": first["regs"][STATS_BASE_LO],
            "moved_stats_lo": moved["regs"][STATS_BASE_LO]}


def queue_test(directory, target, double, held):
    """A queue flip in frame 2 in flight, or with frames 2 and 3 held in the DMA.

    Frame 2 writes its block at a base of its own. Held, the bus is held from
    the grant of frame 2 to line RELEASE_LINE of frame 3, and the flip is
    armed once frame 3 is granted. A burst queue flip then lands in the first
    burst of frame 3, an order queue flip in the first burst issued after the
    release, which is one of frame 2.
    """
    first, moved = moved_sets()
    frames = (5 if double else 4) if held else (4 if double else 3)
    write_sets(directory, [first, moved])
    beats = write_frames(directory, [dark_corner(top_vectors.raw_frame(first, index)[0])
                                     for index in range(frames)])
    segments = [dict(segment_of(first), beats=beats[0]), dict(segment_of(moved), beats=beats[1]),
                dict(segment_of(first), beats=[beat for frame in beats[2:] for beat in frame])]
    entries = [first, moved] + [first] * (frames - 2)
    results = top.run(segments)

    overrides = {}
    if double:
        held_frames = {2: False, 3: False} if held else {2: False}
        for frame, fields in ecc.queue_double(held_frames).items():
            overrides[frame - 1] = dict(fields, corrected=0)
        overrides[1]["partial_stats"] = True
    else:
        owner = 3 if held and target in (15, 16) else 2
        overrides[owner - 1] = {"corrected": 1}
    params = {"target": target, "double": int(double), "held": int(held), "flip_bit": 0,
              "fault_bit": FLT_ECC_DATA, "line_blank": LINE_BLANK, "arm_delay": ARM_DELAY,
              "arm_line": QUEUE_ARM_LINE, "release_line": RELEASE_LINE, "frames": frames,
              "raises": int(double)}
    params.update({"color_rows": COLOR_IN[0], "close_transit": COLOR_IN[2] + COLOR_IN[1] + COLOR})
    if target in (15, 16):
        # The flipped burst closes once the last pair of its colour row has
        # left the colour unit: row 2 (Y) or 3 (UV) of frame 2 in flight, row
        # 0 or 1 of frame 3 when held
        row = (0 if held else 2) + (1 if target == 16 else 0)
        params.update({"close_sof": 3 if held else 2, "close_line": COLOR_IN[0] + row,
                       "close_pair": WIDTH // 2 - 1})
    params.update(moved_params(first, moved))
    print(f"  target {target} ({NAMES[target]}), {'double' if double else 'single'} flip, "
          f"{'frames 2 and 3 held in the DMA' if held else 'frame 2 in flight'}", flush=True)
    write_results(directory, results, [decode(entry) for entry in entries], overrides, lineage=double)
    write_params(directory, params)


def histogram_frame(first, found_at):
    raw = top_vectors.raw_frame(first, HISTOGRAM_IMAGE)[0]
    if found_at == "update":
        return dark_corner(raw)
    raw = raw.copy()
    raw[0, :2] = FULL_SCALE
    return raw


def histogram_test(directory, double, found_at):
    """A bin flip in frame 2, found at the next update of the bin or at the move."""
    first, moved = moved_sets()
    images = [dark_corner(top_vectors.raw_frame(first, index)[0]) for index in range(4)]
    images[1] = histogram_frame(first, found_at)
    write_sets(directory, [first, moved])
    beats = write_frames(directory, images)
    segments = [dict(segment_of(first), beats=beats[0]), dict(segment_of(moved), beats=beats[1]),
                dict(segment_of(first), beats=beats[2] + beats[3])]
    entries = [first, moved, first, first]

    # Found at an update, the recovery comes in mid-frame and discards the
    # tone pass of frame 2. Found at the move, it comes near the end of the pass.
    flushed = {top.FIRST_FRAME_COUNT + 1} if found_at == "update" else ()
    results = top.run(segments, flushed=flushed)

    # The flip goes into the bin of the frame's first pixel
    bins = stats.luma_bin(results[1]["planes"]["rgb"])
    flipped = int(bins[0, 0])
    counts = np.bincount(bins.reshape(-1), minlength=256)
    hits = np.flatnonzero(bins.reshape(-1) == flipped)
    if found_at == "update":
        if len(hits) < 3 or hits[2] // 2 != 1:
            raise ValueError(f"bin {flipped} is not updated again by the second pair")
    elif int(bins[0, 1]) != flipped or counts[flipped] != 2:
        raise ValueError(f"the first pair falls in bins {bins[0, 0]} and {bins[0, 1]}, "
                         f"with {counts[flipped]} pixels in bin {flipped}")
    print(f"  bin {flipped} holds {counts[flipped]} pixels of frame 2, pixels {hits[:4].tolist()} "
          f"first; the flip is found at the {found_at}", flush=True)

    fields = ecc.histogram_flip(found_at)
    partial = fields.pop("partial_stats")
    overrides = {1: dict(fields, corrected=0, partial_stats=partial)}
    params = {"target": HISTOGRAM, "double": int(double), "flip_bit": 0, "fault_bit": FLT_ECC_DATA,
              "line_blank": LINE_BLANK, "arm_delay": ARM_DELAY, "raises": 1,
              "move": int(found_at == "move"), "hist_bin": flipped}
    params.update(moved_params(first, moved))
    if found_at == "update":
        # The second pair of colour row 0 updates the bin again
        params.update({"ref_line": COLOR_IN[0], "ref_pair": 0,
                       "transit_min": COLOR_IN[2] + COLOR_IN[1] + 1,
                       "transit_max": COLOR_IN[2] + COLOR_IN[1] + 1 + HISTOGRAM_LATENCY})
    else:
        # The move checks bins 4k to 4k + 3 and raises the fault 9 + k cycles
        # after the frame's last pair reaches the statistics unit
        check = stats_tail() + STATS_MOVE_CHECK + flipped // BINS_PER_WORD
        params.update({"ref_line": HEIGHT - 1, "ref_pair": WIDTH // 2 - 1, "transit_min": check,
                       "transit_max": check})
    write_results(directory, results, [decode(entry) for entry in entries], overrides,
                  lineage=found_at == "move")
    write_params(directory, params)


def campaign_scenarios():
    tests = {}
    for target in list(range(15)) + [HISTOGRAM_RAM]:
        for double in (False, True):
            name = f"inject_{target:02d}_{'double' if double else 'single'}"
            tests[name] = lambda d, t=target, x=double: campaign_test(d, t, x)
    # A corrected flip watched well past the 100,000 cycles that the safety
    # monitor allows a detection
    tests["inject_05_single_long"] = lambda d: campaign_test(d, 5, False, hold=LONG_HOLD)
    for target in QUEUE_TARGETS:
        for double in (False, True):
            for held in (False, True):
                name = f"inject_{target:02d}_{'double' if double else 'single'}{'_held' if held else ''}"
                tests[name] = lambda d, t=target, x=double, y=held: queue_test(d, t, x, y)
    for found_at in ("update", "move"):
        for double in (False, True):
            name = f"inject_19_{'double' if double else 'single'}_{found_at}"
            tests[name] = lambda d, x=double, f=found_at: histogram_test(d, x, f)
    return tests


def tone_scenarios():
    """Targets 26 to 29, one test each with a single and a double flip.

    Their records name the tone grid that mapped each frame, so they run in
    the tone fault testbench, which follows the lineage of the records.
    """
    import tone_fault_vectors

    return tone_fault_vectors.inject_scenarios()


def tnr_scenarios():
    """Targets 30 to 33, a test each for a single and a double flip.

    They run in the noise filter fault testbench, which follows the read
    port and the reference bits of the records.
    """
    import tnr_fault_vectors

    return tnr_fault_vectors.inject_scenarios()


# ----------------------------------------------------------------------
# Frame counter upsets at a grant

# Each round starts from a reset and takes upsets at the grants that move the
# count from 1 to 2, 3 to 4 and 7 to 8. A calibration run of four frames
# comes first, in which the testbench times the grant from the ports. The
# register block passes an INJ_CTRL write to the safety manager in the cycle
# after it completes, so a write that completes one cycle before a grant
# meets that grant's advance, and one that completes in the grant cycle
# follows it.
UPSET_COUNTS = (2, 4, 8)
MEETS_GRANT = -1
AT_GRANT = 0
CALIBRATION_FRAMES = 4
SOF_IDLE = 100
TONE_STRENGTH = 128


def counter_round(target, bits, offset, counts=UPSET_COUNTS):
    return [(count, target, bit, offset) for count, bit in zip(counts, bits)]


def counter_grant_test(directory, rounds, strength=0):
    """Counter upsets written to complete at a grant, each aborting the granted frame.

    rounds lists per round the upsets (count, target, bit, offset), where
    offset is the write's completing cycle less the grant cycle. A round ends
    with the frame after its last upset.
    """
    entry, _ = campaign_sets()
    entry = dict(entry, regs=dict(entry["regs"]))
    if strength:
        entry["regs"].update(regs.tone_writes(WIDTH, HEIGHT, strength=strength))
    write_sets(directory, [entry])
    longest = max(max(count for count, _, _, _ in upsets) + 1 for upsets in rounds)
    beats = write_frames(directory, [dark_corner(top_vectors.raw_frame(entry, index)[0])
                                     for index in range(max(longest, CALIBRATION_FRAMES))])

    results = []
    overrides = {}
    params = {"rounds": len(rounds), "calibration": CALIBRATION_FRAMES, "sof_idle": SOF_IDLE,
              "blanking": 10 * (WIDTH // 2 + 3) + 600}
    runs = [(CALIBRATION_FRAMES, [])] + [(max(count for count, _, _, _ in upsets) + 1, upsets)
                                         for upsets in rounds]
    for number, (frames, upsets) in enumerate(runs):
        counts = {count for count, _, _, _ in upsets}
        segment = dict(segment_of(entry), beats=[beat for frame in beats[:frames] for beat in frame])
        run = top.run([segment], flushed=counts)
        first = sum(len(done) for done in results)
        for count in counts:
            overrides[first + count - 1] = {"aborted": True, "status": dma.ST_ABORTED | dma.ST_RECOVERY,
                                            "faults": 1 << FLT_COUNTER}
        results.append(run)
        if number:
            params.update({f"frames_{number - 1}": frames, f"upsets_{number - 1}": len(upsets)})
            for index, (count, target, bit, offset) in enumerate(upsets):
                params.update({f"count_{number - 1}_{index}": count, f"target_{number - 1}_{index}": target,
                               f"bit_{number - 1}_{index}": bit, f"offset_{number - 1}_{index}": offset})
                print(f"  round {number - 1}: copy {'AB'[target]} bit {bit} at the grant of frame {count}, "
                      f"write offset {offset}", flush=True)

    # The upset aborts its frame as the frame starts, so no pass of it can
    # complete and the model's grids hold exactly
    flat = [result for run in results for result in run]
    write_results(directory, flat, [decode(entry)] * len(flat), overrides)
    write_params(directory, params)


def counter_scenarios():
    tests = {}
    # Every bit on every count, then a short round of writes that complete in
    # the grant cycle; the scoreboard holds 64 frames
    rounds = [counter_round(target, bits, MEETS_GRANT) for target in (1, 0)
              for bits in ((0, 1, 3), (1, 3, 0), (3, 0, 1))]
    rounds.append(counter_round(1, (0,), AT_GRANT, (2,)) + counter_round(0, (1,), AT_GRANT, (4,)))
    tests["counter_upset_at_grant"] = lambda d: counter_grant_test(d, rounds)
    tone_rounds = [counter_round(0, (0, 3, 5), MEETS_GRANT), counter_round(0, (1, 0, 3), AT_GRANT)]
    tests["counter_a_at_grant_tone"] = lambda d: counter_grant_test(d, tone_rounds, TONE_STRENGTH)
    return tests


# ----------------------------------------------------------------------
# Latency table from the test logs

LATENCY_LINE = re.compile(
    r"latency: target (\d+) .*?pair (-?\d+) cycles after the reference, read after (\d+) to (\d+) "
    r"cycles, so (-?\d+) to (-?\d+) cycles from the read")


def raises_fault(name):
    return "_double" in name or name.startswith("campaign_inject_19_")


def summary(log_directory):
    rows = []
    for path in sorted(glob.glob(os.path.join(log_directory, "campaign_inject_*.log"))):
        name = os.path.basename(path)[:-4]
        if not raises_fault(name):
            continue
        with open(path) as log:
            text = log.read()
        match = LATENCY_LINE.search(text)
        if match is None:
            print(f"{name}: no latency line")
            rows.append((name, None))
            continue
        target, measured, low, high, late, early = (int(value) for value in match.groups())
        print(f"{name}: target {target:2d} {NAMES[target]:38s} {measured:4d} cycles after the reference, "
              f"{late:4d} to {early:4d} from the read")
        rows.append((name, (target, measured, late, early)))
    measured = [row[1] for row in rows if row[1] is not None]
    if not measured:
        print("no latency measured")
        return 1
    late = max(measured, key=lambda row: row[2])
    early = max(measured, key=lambda row: row[3])
    print(f"worst against the latest documented read: target {late[0]} ({NAMES[late[0]]}), "
          f"{late[2]} cycles (limit 16)")
    print(f"worst against the earliest documented read: target {early[0]} ({NAMES[early[0]]}), "
          f"{early[3]} cycles")
    missing = [row[0] for row in rows if row[1] is None]
    return 1 if missing else 0


def main():
    parser = vector_tests.parser(
        "write the test frame and fault campaign vectors", "vector folder, or the log folder with --summary"
    )
    parser.add_argument("--summary", action="store_true", help="print the latency table of a run")
    args = parser.parse_args()
    if args.summary:
        return summary(args.outdir)
    tests = dict(kat_scenarios(), **campaign_scenarios(), **counter_scenarios(), **tone_scenarios(),
                 **tnr_scenarios())
    return vector_tests.write_tests(tests, args.outdir, args.only)


if __name__ == "__main__":
    sys.exit(main())
