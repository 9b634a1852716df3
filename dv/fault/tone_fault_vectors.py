#!/usr/bin/env python3
# Tone mapping fault vectors

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "top"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

from klt_model import cfa, dma, regs, testframe, top  # noqa: E402
import campaign_vectors as campaign  # noqa: E402
import gen_tone_vectors as tone_vectors  # noqa: E402
import gen_vectors as top_vectors  # noqa: E402
import vector_tests  # noqa: E402

WIDTH = 64
HEIGHT = 16

# Fault bits
FLT_MALFORMED = 1
FLT_ECC_DATA = 2
FLT_BUS_ERROR = 5
FLT_PROGRESS = 8

# Injection targets
GREEN_LINE_BUFFER = 5
CHROMA_ROW = 8
TONE_ROW0 = 26
TONE_ROW1 = 27
GRID_BANK0 = 28
GRID_BANK1 = 29
TONE_CODEWORD = 64

# Minimum blanking of the interface specification at 64 pixels
MIN_LINE_BLANK = 3
MIN_FRAME_BLANK = 10 * (WIDTH // 2 + 3) + 600

# Line blanking of tests that arm nothing inside a line
SHORT_LINE_BLANK = 16

# Write responses: fast, the 300 cycles of the other tests, and late enough
# that the next frame's SOF arrives before the error comes back
FAST_RESPONSE = 1
SLOW_RESPONSE = 300
LATE_RESPONSE = 1000

# Documented transit from the sensor beat to the tone unit's input: row r
# arrives with sensor line r + 2
TONE_IN = (2, 0, campaign.INGRESS + campaign.MERGE + campaign.FRONTEND + campaign.SHADING)

# Stage L of the tone pixel path at which line-buffer RAM 1 is accessed,
# counted from the input beat (pipeline table of the tone specification)
TONE_ROW1_STAGE = 34

# One cycle of RAM read before the decoder
RAM_READ = 1

# Tone setting of every test: 4 x 2 zones of 8 x 4 quads, half blend, a
# curve that lifts the shadows and pulls the highlights towards 12 stops,
# and range weights that fall off over about one stop
ZONES = (4, 2)
STRENGTH = 256
ALPHA = 8
LIMIT = 8192
PIVOT_STOPS = 12
SLOPE = 0.6
RANGE_SIGMA = 4.0


def tone_curve():
    levels = np.arange(33) * 10240
    pivot = PIVOT_STOPS * 16384
    return [int(min(max(round(SLOPE * level + (1 - SLOPE) * pivot), 0), 327679)) for level in levels]


def range_weights():
    return [max(1, int(round(255 * np.exp(-0.5 * (n / RANGE_SIGMA) ** 2)))) for n in range(17)]


def tone_set(stats=True, pattern=None, width=WIDTH, height=HEIGHT, strength=STRENGTH, zones=ZONES):
    entry = top_vectors.register_set(width, height, cfa.GRBG, gamma=top_vectors.gamma_curve(),
                                     stats=(8, 2, 0x3000) if stats else None)
    entry["regs"].update(regs.tone_writes(width, height, strength=strength, alpha=ALPHA, zones=zones,
                                          boost=LIMIT, cut=LIMIT, curve=tone_curve(), ranges=range_weights()))
    if pattern is not None:
        entry["regs"][campaign.TEST_FRAME] = pattern
    return entry


def images(entry, count):
    return [top_vectors.raw_frame(entry, index)[0] for index in range(count)]


# ----------------------------------------------------------------------
# Lineage paths
#
# A record names the grid that mapped its frame. Where the swap rule allows
# more than one grid, each choice is a path, and every path holds the
# expectations of every frame under it. The testbench follows the paths
# that agree with the records seen so far.

class Slot:
    """What the test does to one granted frame."""

    def __init__(self, aborted=False, status=0, faults=0, corrected=0, grid=None, own_pass=None):
        self.aborted = aborted
        self.status = status
        self.faults = faults
        self.corrected = corrected
        self.grid = grid
        self.own_pass = own_pass


def aborted_slot(status_bit, fault_bit, **rest):
    return Slot(aborted=True, status=dma.ST_ABORTED | status_bit, faults=1 << fault_bit, **rest)


def record_of(result, slot, valid, named):
    status = dma.ST_ABORTED | slot.status if slot.aborted else result["record_fields"]["status"]
    status = (status & 0x7F) | dma.grid_status(valid, named)
    faults = slot.faults if slot.aborted else result["record_fields"]["faults"] | slot.faults
    return {"frame_count": result["frame_count"], "status": status, "faults": faults}


def choices(results, slots, records, index):
    """Grids that a record may name: none, or any earlier frame since the start.

    A slot's grid of "none" or "valid" narrows the rule where the test knows
    more than the records show. The rule takes every ECC_DATA recovery as a
    possible node error, while a recovery from a store outside the grid
    keeps the grid in use. It also takes the pass of every aborted frame as
    one that may have completed, while the test knows that a flush in the
    middle of a frame discards its pass ("discarded") and that a bus error
    on the last burst comes after the pass has ended ("completed").
    """
    options = []
    if slots[index].grid != "valid":
        options.append((0, 0))
    if slots[index].grid != "none":
        options += [(1, results[n]["frame_count"] & dma.GRID_FRAME_MASK) for n in range(index)]
    if index > 0:
        before = results[index - 1]["frame_count"] & dma.GRID_FRAME_MASK
        if slots[index - 1].own_pass == "discarded":
            options = [option for option in options if option != (1, before)]
        elif slots[index - 1].own_pass == "completed":
            options = [option for option in options if option == (1, before)]
    kept = []
    for valid, named in options:
        trial = records + [record_of(results[index], slots[index], valid, named)]
        if not top.lineage(trial, results[:index + 1]):
            kept.append((valid, named))
    return kept


def lineages(results, slots):
    """Every list of (valid, named) per frame that the model's lineage rule allows."""
    paths = [[]]
    for index in range(len(results)):
        grown = []
        for path in paths:
            records = [record_of(results[n], slots[n], *path[n]) for n in range(index)]
            grown += [path + [choice] for choice in choices(results, slots, records, index)]
        if not grown:
            raise ValueError(f"the lineage rule allows no grid for frame {results[index]['frame_count']}")
        paths = grown
    return paths


def expectations(results, slots, path):
    """Result, record fields and configuration of every frame under one path."""
    records = [record_of(result, slot, *choice) for result, slot, choice in zip(results, slots, path)]
    grids = top.lineage_grids(records, results)
    frames = []
    for result, slot, (valid, named), record in zip(results, slots, path, records):
        cfg = result["context"]["cfg"]
        if slot.aborted or result["aborted"]:
            fields = dict(result["record_fields"])
            fields.update({"status": record["status"], "faults": record["faults"], "corrected": 0,
                           "crc_stats": 0})
            frames.append((result, fields, cfg, True))
            continue
        mapped = top.remap(result, grids[result["frame_count"]], named)
        fields = dict(mapped["record_fields"])
        fields["corrected"] = slot.corrected
        fields["faults"] |= slot.faults
        frames.append((mapped, fields, cfg, False))
    return frames


def write_path(directory, frames):
    """expect.txt and the expected files of one path."""
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, (result, fields, cfg, aborted) in enumerate(frames):
            block = None
            if cfg["dma"]["stats_enable"] and not aborted:
                block = top_vectors.statistics_block(result, cfg)
            top_vectors.write_expectation(directory, listing, slot, result, cfg, dict(fields), aborted, block)


def write_paths(directory, groups):
    """Write every path of every landing variant.

    groups is a list of (landing, starts, slots), one for each place where an
    armed flip can land (landing 0 where it cannot vary). starts holds the
    model results of the frames of each start, so that the lineage rule sees
    one start at a time, and slots what the test does to every frame.
    """
    lines = []
    first = True
    for landing, starts, slots in groups:
        per_start = []
        offset = 0
        for results in starts:
            options = lineages(results, slots[offset:offset + len(results)])
            per_start.append(options)
            offset += len(results)
        combined = [[]]
        for options in per_start:
            combined = [path + option for path in combined for option in options]
        results = [result for start in starts for result in start]
        for path in combined:
            index = len(lines)
            frames = expectations_by_start(starts, slots, path)
            write_path(os.path.join(directory, f"path_{index}"), frames)
            if first:
                write_path(directory, frames)
                first = False
            columns = [str(index), str(landing)]
            for (result, fields, cfg, aborted), (valid, named) in zip(frames, path):
                block = cfg["dma"]["stats_enable"] and not aborted
                columns += [str(int(aborted)), str(int(block)), str(valid), f"{named:x}"]
            lines.append(" ".join(columns))
            names = ", ".join(f"{result['frame_count']}:{named if valid else '-'}"
                              for result, (valid, named) in zip(results, path))
            print(f"  path {index} (landing {landing}): grids by frame {names}", flush=True)
    with open(os.path.join(directory, "paths.txt"), "w") as out:
        out.write("\n".join(lines) + "\n")


def expectations_by_start(starts, slots, path):
    frames = []
    offset = 0
    for results in starts:
        count = len(results)
        frames += expectations(results, slots[offset:offset + count], path[offset:offset + count])
        offset += count
    return frames


def write_params(directory, params):
    with open(os.path.join(directory, "tone_fault.txt"), "w") as out:
        for key, value in params.items():
            out.write(f"{key} {int(value)}\n")


def geometry(raw):
    return {"width": raw.shape[1], "height": raw.shape[0]}


def stream(entry, raws, first_count=1):
    beats = [beat for raw in raws for beat in top_vectors.beats_of(raw, geometry(raw), None)]
    return top.run([dict(campaign.segment_of(entry), beats=beats)], frame_count=first_count)


# ----------------------------------------------------------------------
# Scenarios

def slverr_test(directory, uv, latency):
    """SLVERR on the last burst of a plane of frame 2, then six frames, at minimum blanking.

    A late response comes back after frame 3 has been granted, so the fault
    is also in frame 3's fault flags.
    """
    entry = tone_set(stats=False)
    campaign.write_sets(directory, [entry])
    raws = images(entry, 8)
    campaign.write_frames(directory, raws)
    results = stream(entry, raws)
    slots = [Slot() for _ in results]
    slots[1] = aborted_slot(dma.ST_BUS_ERROR, FLT_BUS_ERROR, own_pass="completed")
    late = latency == LATE_RESPONSE
    if late:
        slots[2].faults = 1 << FLT_BUS_ERROR
    write_paths(directory, [(0, [results], slots)])
    write_params(directory, {"frames": len(raws), "error_slot": 1, "uv": int(uv), "latency": latency,
                             "late": int(late),
                             "line_blank": MIN_LINE_BLANK, "frame_blank": MIN_FRAME_BLANK,
                             "faults": 1 << FLT_BUS_ERROR})


# Arming delays after the last sensor beat of a frame. The green flip is
# read while the tone unit still builds its last zone row, and the chroma
# row flip, armed later, after the pass has ended.
GREEN_ARM_DELAY = 0
CHROMA_ARM_DELAY = 250


def downstream_test(directory):
    """Double flips read in the last rows of frames 2 (green line buffer) and 4 (chroma row)."""
    entry = tone_set()
    campaign.write_sets(directory, [entry])
    raws = images(entry, 6)
    campaign.write_frames(directory, raws)
    results = stream(entry, raws)
    slots = [Slot() for _ in results]
    for slot in (1, 3):
        slots[slot] = aborted_slot(dma.ST_RECOVERY, FLT_ECC_DATA)
        slots[slot + 1].grid = "valid"
    write_paths(directory, [(0, [results], slots)])
    write_params(directory, {"frames": len(raws), "first_slot": 1, "first_target": GREEN_LINE_BUFFER,
                             "first_delay": GREEN_ARM_DELAY, "second_slot": 3, "second_target": CHROMA_ROW,
                             "second_delay": CHROMA_ARM_DELAY, "arm_line": HEIGHT,
                             "line_blank": campaign.LINE_BLANK, "faults": 1 << FLT_ECC_DATA})


# Control test: a malformed frame, a recovery in mid-pass, STOP and START
MALFORMED_SLOT = 1
MALFORMED_LINE = 10
TIMEOUT_SLOT = 3
TIMEOUT_LINE = 8
STOP_AFTER = 5
CONTROL_FRAMES = 7


def control_test(directory):
    entry = tone_set()
    campaign.write_sets(directory, [entry])
    raws = images(entry, CONTROL_FRAMES)
    campaign.write_frames(directory, raws)
    geom = {"width": WIDTH, "height": HEIGHT}
    beats = []
    for index, raw in enumerate(raws[:STOP_AFTER]):
        malformation = ("short", MALFORMED_LINE) if index == MALFORMED_SLOT else None
        beats += top_vectors.beats_of(raw, geom, malformation)
    before = top.run([dict(campaign.segment_of(entry), beats=beats)])
    after = stream(entry, raws[STOP_AFTER:], first_count=STOP_AFTER + 1)
    slots = [Slot() for _ in before + after]
    slots[MALFORMED_SLOT] = aborted_slot(dma.ST_MALFORMED, FLT_MALFORMED)
    slots[TIMEOUT_SLOT] = aborted_slot(dma.ST_RECOVERY, FLT_PROGRESS, own_pass="discarded")
    if not before[MALFORMED_SLOT]["malformed"]:
        raise ValueError("the model finds frame 2 well formed")
    write_paths(directory, [(0, [before, after], slots)])
    write_params(directory, {"frames": CONTROL_FRAMES, "malformed_slot": MALFORMED_SLOT,
                             "malformed_line": MALFORMED_LINE, "timeout_slot": TIMEOUT_SLOT,
                             "timeout_line": TIMEOUT_LINE, "stop_after": STOP_AFTER,
                             "line_blank": SHORT_LINE_BLANK,
                             "faults": (1 << FLT_MALFORMED) | (1 << FLT_PROGRESS)})


def kat_test(directory, width=WIDTH, height=HEIGHT, strength=STRENGTH, start_line=None, start_after_last=None):
    """The test-frame sequence with tone mapping on at start-up, then two sensor frames.

    With start_line, START is written again while the generator sends that
    line of the first test frame. With start_after_last, it is written that
    many cycles after the end of the first test frame's last line, while the
    frame drains.
    """
    entry = tone_set(pattern=testframe.RAMP, width=width, height=height, strength=strength)
    pair = top.run([dict(campaign.segment_of(entry), test=True)])
    if len(pair) != 2:
        raise ValueError(f"the model sends {len(pair)} test frames with STRENGTH above 0")
    entry["regs"][campaign.EXPECT_Y] = pair[0]["crc_y"]
    entry["regs"][campaign.EXPECT_UV] = pair[0]["crc_uv"]
    entry["regs"][campaign.EXPECT_STATS] = pair[0]["crc_stats"]
    entry["regs"].update(dict(zip(regs.EXPECT2, (pair[1]["crc_y"], pair[1]["crc_uv"], pair[1]["crc_stats"]))))
    campaign.write_sets(directory, [entry])
    raws = images(entry, 2)
    campaign.write_frames(directory, raws)
    beats = [beat for raw in raws for beat in top_vectors.beats_of(raw, geometry(raw), None)]
    results = top.run([dict(campaign.segment_of(entry), test=True), {"beats": beats}])
    for result in results[:2]:
        print(f"  test frame {result['frame_count']}: CRC {result['crc_y']:08x} {result['crc_uv']:08x} "
              f"statistics {result['crc_stats']:08x}, {'fails' if result['test_failed'] else 'passes'}",
              flush=True)
    if results[1]["crc_y"] == top.remap(results[1], None)["crc_y"]:
        raise ValueError("the second test frame is the same with and without its grid")
    write_paths(directory, [(0, [results], [Slot() for _ in results])])
    params = {"frames": len(results), "test_frames": 2}
    if start_line is not None:
        params["start_delay"] = start_line * (width // 2 + TEST_LINE_IDLE)
        print(f"  START {params['start_delay']} cycles into the first test frame, in line {start_line}")
    if start_after_last is not None:
        params["start_delay"] = height * (width // 2 + TEST_LINE_IDLE) - TEST_LINE_IDLE + start_after_last
        print(f"  START {params['start_delay']} cycles into the first test frame, {start_after_last} after "
              f"its last line", flush=True)
    write_params(directory, params)


# START written while a live frame is sent, by groups of frames with a START
# between the groups that drops the eligible pass. Each group gives the line
# of every frame in which START is written, or None. The frame after each of
# them is mapped with its grid.
START_SIZE = (112, 30)
START_STRENGTH = 64
START_GROUPS = ((4, 12, None), (1, None), (29, 20, None), (0, None))

# Wait after a record before START, so that the frame's pass has surely ended
SETTLE_CYCLES = 1000

# Test frame lines: one beat a cycle, 16 idle cycles after each line
TEST_LINE_IDLE = 16
START_TEST_SIZE = (96, 20)
START_TEST_STRENGTH = 128
START_TEST_LINE = 6


def show_grid_effect(after, what):
    """Refuse a frame whose output does not depend on its grid, and print both CRCs."""
    mapped, plain = after["crc_y"], top.remap(after, None)["crc_y"]
    if mapped == plain:
        raise ValueError(f"frame {after['frame_count']} is the same with and without its grid")
    print(f"  {what}, frame {after['frame_count']} mapped with its grid: Y CRC {mapped:08x}, {plain:08x} without",
          flush=True)


def start_live_test(directory):
    """Groups of frames with START written in some of their lines, and START between the groups."""
    width, height = START_SIZE
    entry = tone_set(width=width, height=height, strength=START_STRENGTH)
    campaign.write_sets(directory, [entry])
    raws = images(entry, sum(len(group) for group in START_GROUPS))
    campaign.write_frames(directory, raws)
    starts, params, first = [], {}, 0
    for group in START_GROUPS:
        results = stream(entry, raws[first:first + len(group)], first_count=first + 1)
        starts.append(results)
        params[f"start_before_{first}"] = 1
        for offset, line in enumerate(group):
            if line is None:
                continue
            params[f"start_line_{first + offset}"] = line
            show_grid_effect(results[offset + 1], f"START in line {line} of frame {first + offset + 1}")
        first += len(group)
    results = [result for start in starts for result in start]
    write_paths(directory, [(0, starts, [Slot() for _ in results])])
    params.update({"frames": len(raws), "line_blank": SHORT_LINE_BLANK, "settle": SETTLE_CYCLES, "faults": 0})
    write_params(directory, params)


# START written while a live frame drains, a set number of cycles after its
# last beat, by groups of frames. Between the groups START is written with
# no frame in flight, at once when FRAME_ACTIVE reads 0 and 1,000 cycles
# later, and the first frame of the next group is mapped with gain 1.0.
DRAIN_SIZE = (112, 28)
DRAIN_STRENGTH = 247
DRAIN_FRAME_BLANK = 3000
DRAIN_GROUPS = ((0, 100, 215, 235, 397, 476, 589, 780, None), (300, None), (None, None))
DRAIN_IDLE_WAITS = (0, 1000)

# Frame end seen at this timing, in cycles after the last beat; the
# testbench checks every START against FRAME_ACTIVE and FRAME_COUNT
DRAIN_END = 811


def start_drain_live_test(directory):
    """START after the last beat of a frame until its end, and START with nothing in flight."""
    width, height = DRAIN_SIZE
    entry = tone_set(width=width, height=height, strength=DRAIN_STRENGTH, zones=(1, 1))
    campaign.write_sets(directory, [entry])
    raws = images(entry, sum(len(group) for group in DRAIN_GROUPS))
    campaign.write_frames(directory, raws)
    starts, params, first = [], {}, 0
    for number, group in enumerate(DRAIN_GROUPS):
        results = stream(entry, raws[first:first + len(group)], first_count=first + 1)
        starts.append(results)

        # Check that the grid dropped by an idle START would change the next frame
        if number > 0:
            kept = top.remap(results[0], starts[-2][-1]["planes"]["tone_built"], first)["crc_y"]
            plain = results[0]["crc_y"]
            if kept == plain:
                raise ValueError(f"frame {first + 1} is the same with and without the grid of frame {first}")
            print(f"  START {DRAIN_IDLE_WAITS[number - 1]} cycles after the end of frame {first}, frame {first + 1} "
                  f"mapped with gain 1.0: Y CRC {plain:08x}, {kept:08x} with the grid of frame {first}", flush=True)
            params[f"start_idle_{first - 1}"] = DRAIN_IDLE_WAITS[number - 1]
        for offset, delay in enumerate(group):
            if delay is None:
                continue
            if delay >= DRAIN_END:
                raise ValueError(f"START {delay} cycles after the last beat comes after the frame's end")
            params[f"start_delay_{first + offset}"] = delay
            show_grid_effect(results[offset + 1],
                             f"START {delay} cycles after the last beat of frame {first + offset + 1}")
        first += len(group)
    results = [result for start in starts for result in start]
    write_paths(directory, [(0, starts, [Slot() for _ in results])])
    params.update({"frames": len(raws), "height": height, "line_blank": SHORT_LINE_BLANK,
                   "frame_blank": DRAIN_FRAME_BLANK, "faults": 0})
    write_params(directory, params)


# START in the drain of the first frame of a test pair
DRAIN_TEST_SIZE = (80, 24)
DRAIN_TEST_STRENGTH = 192
DRAIN_TEST_AFTER_LAST = 190


# One zone column and 18 zone rows of 241 quads, so that every zone row past
# the first gets no quad
ZONE_GRID_SIZE = (128, 28)
ZONE_GRID_ROWS = (18, 241)
ZONE_GRID_STRENGTH = 128
ZONE_GRID_FRAMES = 4


def zone_grid_test(directory):
    """Frames at strength 128 with zone rows past the frame, with CORR_COUNT read at the end."""
    width, height = ZONE_GRID_SIZE
    entry = tone_set(stats=False, width=width, height=height, strength=ZONE_GRID_STRENGTH, zones=(1, 1))
    tone_vectors.zones_past_frame(entry, *ZONE_GRID_ROWS)
    campaign.write_sets(directory, [entry])
    raws = images(entry, ZONE_GRID_FRAMES)
    campaign.write_frames(directory, raws)
    results = stream(entry, raws)
    write_paths(directory, [(0, [results], [Slot() for _ in results])])
    write_params(directory, {"frames": len(raws), "line_blank": SHORT_LINE_BLANK, "corrections": 0, "faults": 0})


# ----------------------------------------------------------------------
# Injection into the tone stores

INJECT_FRAMES = 6
INJECT_ARM_LINE = 4
SINGLE_SLOT = 1
DOUBLE_SLOT = 3
BANK_FRAMES = 8


def line_buffer_timing(target):
    """Reference beat and read window of a flip armed in the blanking before sensor line 4.

    RAM 0 takes the next even row, tone row 2 (sensor line 4), read at the
    input beat of row 3 (line 5). RAM 1 takes the next odd row, tone row 3
    (line 5), read L stages after the beat of row 4 (line 6).
    """
    if target == TONE_ROW0:
        line, transit = TONE_IN[0] + 3, TONE_IN[2]
    else:
        line, transit = TONE_IN[0] + 4, TONE_IN[2] + TONE_ROW1_STAGE
    return {"ref_line": line, "ref_pair": 0, "transit_min": transit, "transit_max": transit + RAM_READ}


def inject_line_buffer(directory, target):
    """A single flip in frame 2 and a double flip in frame 4 of a tone line-buffer RAM."""
    entry = tone_set()
    campaign.write_sets(directory, [entry])
    raws = images(entry, INJECT_FRAMES)
    campaign.write_frames(directory, raws)
    results = stream(entry, raws)
    slots = [Slot() for _ in results]
    slots[SINGLE_SLOT] = Slot(corrected=1)
    slots[DOUBLE_SLOT] = aborted_slot(dma.ST_RECOVERY, FLT_ECC_DATA, own_pass="discarded")
    slots[DOUBLE_SLOT + 1].grid = "valid"
    write_paths(directory, [(0, [results], slots)])
    params = {"target": target, "frames": INJECT_FRAMES, "single_slot": SINGLE_SLOT,
              "double_slot": DOUBLE_SLOT, "corrections": 1, "arm_line": INJECT_ARM_LINE,
              "arm_delay": campaign.ARM_DELAY, "line_blank": campaign.LINE_BLANK, "bank": 0,
              "codeword": TONE_CODEWORD}
    params.update(line_buffer_timing(target))
    write_params(directory, params)


def inject_grid_bank(directory, target):
    """A single and then a double flip in node 0 of a grid bank.

    The single flip is armed before frame 2 and lands in the pass of frame 2
    or 3, whichever writes that bank, and every pass after it writes the
    other bank. The node is read twice in the next frame. The double flip,
    armed after that frame, lands two passes later, aborts the frame that
    reads it and leaves no valid grid for the frame after it. Which frame
    that is depends on the landing, so the frames write no statistics
    block, whose expectation the testbench cannot change.
    """
    entry = tone_set(stats=False)
    campaign.write_sets(directory, [entry])
    raws = images(entry, BANK_FRAMES)
    campaign.write_frames(directory, raws)
    results = stream(entry, raws)
    groups = []
    for single in (2, 3):
        double = single + 2
        slots = [Slot() for _ in results]
        slots[single] = Slot(corrected=2)
        slots[double] = aborted_slot(dma.ST_RECOVERY, FLT_ECC_DATA)
        slots[double + 1] = Slot(grid="none")
        groups.append((100 * single + double, [results], slots))
    write_paths(directory, groups)
    write_params(directory, {"target": target, "frames": BANK_FRAMES, "corrections": 2, "bank": 1,
                             "line_blank": SHORT_LINE_BLANK, "codeword": TONE_CODEWORD,
                             "transit_min": 0, "transit_max": campaign.INGRESS + campaign.UNTIMED})


def inject_scenarios():
    tests = {}
    for target in (TONE_ROW0, TONE_ROW1):
        tests[f"inject_{target}"] = lambda d, t=target: inject_line_buffer(d, t)
    for target in (GRID_BANK0, GRID_BANK1):
        tests[f"inject_{target}"] = lambda d, t=target: inject_grid_bank(d, t)
    return tests


def scenarios():
    return {
        "slverr_y_fast": lambda d: slverr_test(d, False, FAST_RESPONSE),
        "slverr_uv_slow": lambda d: slverr_test(d, True, SLOW_RESPONSE),
        "slverr_uv_late": lambda d: slverr_test(d, True, LATE_RESPONSE),
        "downstream": downstream_test,
        "control": control_test,
        "kat": kat_test,
        "start_live": start_live_test,
        "start_test": lambda d: kat_test(d, *START_TEST_SIZE, START_TEST_STRENGTH, START_TEST_LINE),
        "zone_grid_larger": zone_grid_test,
        "start_drain_live": start_drain_live_test,
        "start_drain_test": lambda d: kat_test(d, *DRAIN_TEST_SIZE, DRAIN_TEST_STRENGTH,
                                               start_after_last=DRAIN_TEST_AFTER_LAST),
    }


def main():
    args = vector_tests.parser("write the tone mapping fault vectors").parse_args()
    return vector_tests.write_tests(scenarios(), args.outdir, args.only)


if __name__ == "__main__":
    sys.exit(main())
