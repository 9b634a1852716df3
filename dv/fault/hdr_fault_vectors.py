#!/usr/bin/env python3
# HDR merge fault vectors

import io
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "top"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))
sys.path.insert(0, os.path.join(HERE, "..", "tb"))

from klt_model import cfa, dma, ingress, regs, top  # noqa: E402
import gen_vectors as top_vectors  # noqa: E402
import grid_lineage  # noqa: E402
import klt_hdr_scenes as scenes  # noqa: E402
import vector_tests  # noqa: E402

# Fault bits of the interface specification
FLT_ECC_DATA = 2
FLT_BUS_ERROR = 5
FLT_PROGRESS = 8
FLT_COUNTER = 9

# Injection targets and kinds
BANK_TARGETS = (22, 23, 24, 25)
COUNTER_TARGETS = range(4, 10)
KIND_COUNTER = 2
KIND_TIMEOUT = 3

# Stagger store geometry of the merge specification
STORE_WORDS = 16384
BANK_CODEWORD = 32
COUNTER_WIDTH = 12

# Frames of 64x16 with long line blanking, so that a line has left the
# ingress well before the next one starts and a flip armed in the blanking
# lands in the first word of the next line written into the bank
WIDTH = 64
HEIGHT = 16
LINE_BLANK = 160
ARM_DELAY = 60
IDLE_FLAG = 1 << 31

# Offsets of the last exposure behind exposure 0, and of exposure 1 with
# three exposures, in line slots
DELAYS = {1: [0], 2: [0, 2], 3: [0, 1, 3]}

# A late last exposure, which starts after line 4 of exposure 0
LATE_DELAYS = [0, 4]

# Merge settings: blend from 2,800 to 3,600 of the longer exposure, clip bound at 4,000
BLEND_LOW = 2800
BLEND_HIGH = 3600
SATURATION = 4000

# A beat reaches the merge unit six cycles after the port (ingress
# specification), and the stored word comes back from its RAM a cycle
# after the read
INGRESS = 6
STORE_READ = 1

# Word of the flip in each bank: exposure, row and column written, and the
# bits. Row 4 holds pool indices 64 to 95, so column 0 is word 64 of its
# bank. With two exposures, banks 2 and 3 take pool indices from 16,384 up,
# which 3840-wide rows reach from row 16, column 1024.
BANK_WORDS = {
    22: {"count": 2, "exposure": 0, "row": 4, "column": 0, "single_bit": 0, "double_bit": 0},
    23: {"count": 2, "exposure": 0, "row": 5, "column": 0, "single_bit": 7, "double_bit": 30},
    24: {"count": 3, "exposure": 1, "row": 4, "column": 0, "single_bit": 14, "double_bit": 12},
    25: {"count": 3, "exposure": 1, "row": 5, "column": 0, "single_bit": 23, "double_bit": 24},
}
WIDE_WORDS = {
    24: {"count": 2, "exposure": 0, "row": 16, "column": 1024, "single_bit": 9, "double_bit": 16},
    25: {"count": 2, "exposure": 0, "row": 17, "column": 1024, "single_bit": 20, "double_bit": 2},
}
WIDE_WIDTH = 3840
WIDE_HEIGHT = 18

# The last word of the frame, read by the last beats of lines 14 and 15 of
# the last exposure. The sensor pauses before the beat that writes it, and
# the flip is armed in that pause.
LAST_WORDS = {
    23: {"count": 2, "exposure": 0, "row": 15, "column": 31, "single_bit": 11, "double_bit": 19},
}
WORD_GAP = 120

# Counter upsets: the bit flipped in each copy, and the line of the stream
# after which the upset is armed, once every exposure has started
COUNTER_BITS = {4: 0, 5: 3, 6: 11, 7: 1, 8: 6, 9: 10}
COUNTER_ARM_LINE = 10

SCENE_ORDER = ("edges", "noise", "zone_plate", "fences", "pulsed_light")


def hdr_set(count, bayer=cfa.RGGB, stats=(8, 2, 0x3000), width=WIDTH, height=HEIGHT):
    """Register writes of a staggered frame with the scenes' merge settings."""
    entry = top_vectors.register_set(width, height, bayer, stats=stats)
    writes = regs.hdr_writes(count, black=[list(levels) for levels in scenes.BLACK],
                             ratio=scenes.ratio_registers(max(count, 2)), low=(BLEND_LOW, BLEND_LOW),
                             high=(BLEND_HIGH, BLEND_HIGH), saturation=(SATURATION, SATURATION))
    entry["regs"].update(writes)
    return entry


def decode(entry):
    return regs.decode(regs.image(entry["regs"]))


def write_sets(directory, sets):
    offsets = sorted(set().union(*(entry["regs"] for entry in sets)))
    for index, entry in enumerate(sets):
        image = regs.image(entry["regs"])
        with open(os.path.join(directory, f"regs_{index}.txt"), "w") as out:
            for offset in offsets:
                out.write(f"{offset:04x} {image.get(offset, 0):08x}\n")


def write_params(directory, params):
    with open(os.path.join(directory, "hdr_fault.txt"), "w") as out:
        for key, value in params.items():
            out.write(f"{key} {int(value)}\n")


# ----------------------------------------------------------------------
# Streams


def frame_idle(width):
    """Idle cycles after a frame: twice the specification's minimum."""
    return 2 * (9 * (width // 2 + 3) + 200)


def exposures_of(entry, scene):
    cfg = decode(entry)
    geom = cfg["geom"]
    count = cfg["ingress"]["exposures"]
    images = scenes.exposed(scene, geom["width"], geom["height"], max(count, 2), geom["bayer"])
    return images[:count]


def frame_lines(entry, scene, delays):
    """Lines of one staggered frame in send order, and the (exposure, row) of each."""
    images = exposures_of(entry, scene)
    if len(images) == 1:
        lines = ingress.line_beats(images[0])
        order = [(0, row) for row in range(len(lines))]
    else:
        lines = ingress.staggered_lines(images, delays)
        order = ingress.stagger_slots(len(images[0]), delays)
    return [list(line) for line in lines], order


def word_of(beat, marked):
    return ((beat.pixel0 & 0xFFF) | (beat.pixel1 & 0xFFF) << 12 | int(beat.sof) << 24 | int(beat.last) << 25
            | int(beat.keep == ingress.KEEP_LANE0) << 26 | (beat.dest & 0x3) << 27 | int(marked) << 29)


def write_stream(path, lines, width, mark=None, gap=None):
    """Beat words of one frame with idle runs.

    mark is the (line, beat) marked, and gap the (line, beat) before which
    the sensor pauses for WORD_GAP cycles, if any.
    """
    words = []
    for number, line in enumerate(lines):
        for position, beat in enumerate(line):
            if (number, position) == gap:
                words.append(IDLE_FLAG | WORD_GAP)
            words.append(word_of(beat, (number, position) == mark))
        words.append(IDLE_FLAG | LINE_BLANK)
    words.append(IDLE_FLAG | frame_idle(width))
    with open(path, "w") as out:
        out.write("".join(f"{word:08x}\n" for word in words))


def write_streams(directory, entry, frames, marks=None, gaps=None):
    """One stream file per frame; returns the beats of each.

    frames lists (scene, delays); marks and gaps map a frame index to the
    (stream line, beat) that is marked or that follows a pause.
    """
    marks = marks or {}
    gaps = gaps or {}
    width = decode(entry)["geom"]["width"]
    beats = []
    for index, (scene, delays) in enumerate(frames):
        lines, _ = frame_lines(entry, scene, delays)
        write_stream(os.path.join(directory, f"stream_{index}.hex"), lines, width, marks.get(index),
                     gaps.get(index))
        beats.append([beat for line in lines for beat in line])
        print(f"  stream {index}: {scene}, offsets {delays}, {len(lines)} lines, {len(beats[-1])} beats",
              flush=True)
    return beats


# ----------------------------------------------------------------------
# Expected records


def aborted_fields(status, fault_bit):
    """Record fields of a frame aborted by a fault of its own.

    The model runs every frame to its end, so the fields of an aborted HDR
    frame come from the interface specification: aborted and the cause in
    the status, the fault in the flags, no corrections and no statistics.
    The geometry word keeps the frame's exposure count.
    """
    return {"aborted": True, "status": dma.ST_ABORTED | status, "faults": 1 << fault_bit, "corrected": 0}


def write_results(directory, results, cfg, overrides=None, lineage=False):
    """expect.txt and the expected planes, blocks and records, one per result.

    With lineage set, grids.txt gives the tone grids that the swap rule
    allows each record to name.
    """
    overrides = overrides or {}
    records = []
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, result in enumerate(results):
            fields = dict(result["record_fields"])
            fields.setdefault("crc_stats", 0)
            change = dict(overrides.get(slot, {}))
            aborted = bool(change.pop("aborted", False)) or result["aborted"]
            if "status" in change:
                change["status"] |= fields["status"] & ~0x7F
            fields.update(change)
            block = None
            if cfg["dma"]["stats_enable"] and not aborted:
                block = top_vectors.statistics_block(result, cfg)
            if aborted:
                fields["crc_stats"] = 0
            line = io.StringIO()
            top_vectors.write_expectation(directory, line, slot, result, cfg, fields, aborted, block)
            listing.write(line.getvalue())
            records.append(fields)
            state = "aborted" if aborted else "good"
            print(f"  frame {result['frame_count']}: E {fields['exposures']}, {state}, status "
                  f"{fields['status']:#x}, faults {fields['faults']:#x}, corrected {fields['corrected']}",
                  flush=True)
    if lineage:
        grid_lineage.write(directory, results, records)


def run_model(entry, beats, flushed=()):
    """Model results of one run; flushed lists the frame counts whose tone pass a recovery discards."""
    results = top.run([{"regs": entry["regs"], "beats": [beat for frame in beats for beat in frame]}],
                      flushed=flushed)
    if len(results) != len(beats):
        raise RuntimeError(f"the model granted {len(results)} frames for {len(beats)} streams")
    for result in results:
        if result["aborted"]:
            raise RuntimeError(f"the model rejects frame {result['frame_count']}: {result['malformed']}")
    return results


def scene_frames(count, frames, delays=None):
    return [(SCENE_ORDER[index % len(SCENE_ORDER)], delays or DELAYS[count]) for index in range(frames)]


# ----------------------------------------------------------------------
# Stagger store banks


def bank_of(count, exposure, row, column, width):
    """Bank and address of a stored word, by the merge specification's pools."""
    index = (row // 2) * (width // 2) + column
    if count == 2:
        pool = index % (2 * STORE_WORDS)
        return (row & 1) + 2 * (pool // STORE_WORDS), pool % STORE_WORDS
    return (row & 1) + 2 * exposure, index % STORE_WORDS


def bank_test(directory, target, double, wide=False, last=False):
    """A flip in one word of a longer exposure, read twice by the last exposure.

    The flip goes into the second of four frames, or with wide frames into
    the first of two.
    """
    word = (WIDE_WORDS if wide else LAST_WORDS if last else BANK_WORDS)[target]
    count, exposure, row, column = word["count"], word["exposure"], word["row"], word["column"]
    width, height = (WIDE_WIDTH, WIDE_HEIGHT) if wide else (WIDTH, HEIGHT)
    bank, address = bank_of(count, exposure, row, column, width)
    if bank != target - BANK_TARGETS[0]:
        raise ValueError(f"exposure {exposure} row {row} lands in bank {bank}, not in target {target}'s")
    entry = hdr_set(count, width=width, height=height)
    cfg = decode(entry)
    flipped, frames = (0, 2) if wide else (1, 4)
    _, order = frame_lines(entry, SCENE_ORDER[flipped], DELAYS[count])

    # Arm in the blanking before the line that writes the word. The
    # reference is the beat of the last exposure that reads the word first.
    arm_line = order.index((exposure, row))
    first_reader = order.index((count - 1, 2 * (row // 2)))
    second_reader = order.index((count - 1, 2 * (row // 2) + 1))
    print(f"  target {target}: E {count}, {width}x{height}, exposure {exposure} row {row} column {column} is "
          f"word {address} of bank {bank}, written by stream line {arm_line}, read by lines {first_reader} "
          f"and {second_reader}", flush=True)

    # Pause in front of a word inside a line, and arm in the pause
    arm_delay = ARM_DELAY
    gaps = {}
    if column:
        gaps[flipped] = (arm_line, column)
        arm_delay = LINE_BLANK + column + WORD_GAP // 2

    write_sets(directory, [entry])
    beats = write_streams(directory, entry, scene_frames(count, frames), {flipped: (first_reader, column)},
                          gaps)
    results = run_model(entry, beats, {top.FIRST_FRAME_COUNT + flipped} if double else ())
    if double:
        overrides = {flipped: aborted_fields(dma.ST_RECOVERY, FLT_ECC_DATA)}
    else:
        # Corrected at each of its two reads, in the frame in flight
        overrides = {flipped: {"corrected": 2}}
    write_results(directory, results, cfg, overrides)
    flip_bit = word["double_bit" if double else "single_bit"]
    write_params(directory, {
        "target": target, "double": int(double), "flip_bit": flip_bit, "exposures": count,
        "flipped": flipped, "arm_line": arm_line, "arm_delay": arm_delay, "frames": frames,
        "fault_bit": FLT_ECC_DATA, "corrections": 0 if double else 2, "transit_min": INGRESS,
        "transit_max": INGRESS + STORE_READ, "codeword": BANK_CODEWORD})


# ----------------------------------------------------------------------
# Exposure line counter upsets


def counter_test(directory, target, count):
    """An upset of one exposure line counter copy in the middle of frame 2."""
    exposure = (target - 4) % 3
    entry = hdr_set(count)
    cfg = decode(entry)
    copy = "A" if target < 7 else "B"
    present = "in the frame" if exposure < count else "beyond the frame's exposures"
    print(f"  target {target}: copy {copy} of exposure {exposure}'s line counter ({present}), bit "
          f"{COUNTER_BITS[target]}, E {count}", flush=True)
    write_sets(directory, [entry])
    beats = write_streams(directory, entry, scene_frames(count, 4))
    results = run_model(entry, beats, {top.FIRST_FRAME_COUNT + 1})
    write_results(directory, results, cfg, {1: aborted_fields(dma.ST_RECOVERY, FLT_COUNTER)})
    write_params(directory, {
        "target": target, "flip_bit": COUNTER_BITS[target], "exposures": count,
        "arm_line": COUNTER_ARM_LINE, "arm_delay": ARM_DELAY, "frames": 4, "fault_bit": FLT_COUNTER,
        "counter_width": COUNTER_WIDTH})


# ----------------------------------------------------------------------
# Start, recovery and reset in mid-stagger


def start_test(directory, count):
    """START after the SOF of exposure 0 and before that of the last exposure.

    With two exposures START comes in the blanking after line 1 of exposure
    0. With three it comes in the middle of line 1 of exposure 1, so that
    beats of a started exposure without SOF follow it at once.
    """
    entry = hdr_set(count)
    cfg = decode(entry)
    write_sets(directory, [entry])
    delays = LATE_DELAYS if count == 2 else DELAYS[count]
    frames = scene_frames(count, 3, delays)
    beats = write_streams(directory, entry, frames)
    _, order = frame_lines(entry, frames[0][0], delays)
    if count == 2:
        start_line, start_delay = 2, 1
    else:
        start_line, start_delay = order.index((1, 1)), LINE_BLANK + WIDTH // 4
    started = [exposure for exposure in range(count) if order.index((exposure, 0)) < start_line]
    results = run_model(entry, beats[1:])
    write_results(directory, results, cfg)
    print(f"  START {start_delay} cycles after stream line {start_line} of stream 0, with exposures {started} "
          f"started and the last one starting at line {order.index((count - 1, 0))}")
    write_params(directory, {"exposures": count, "start_line": start_line, "start_delay": start_delay,
                             "started": len(started), "frames": 3, "recorded": 2})


def recovery_test(directory, count):
    """A recovery in frame 2 before the last exposure has started.

    With two exposures a forced timeout acts once exposure 0 alone has
    started. With three an upset of copy A of exposure 1's counter acts
    once exposures 0 and 1 have started.
    """
    entry = hdr_set(count)
    cfg = decode(entry)
    write_sets(directory, [entry])
    delays = LATE_DELAYS if count == 2 else DELAYS[count]
    frames = scene_frames(count, 4, delays)
    beats = write_streams(directory, entry, frames)
    _, order = frame_lines(entry, frames[1][0], delays)
    last_sof = order.index((count - 1, 0))
    arm_line = last_sof - 2
    if count == 2:
        kind, target, flip_bit, fault_bit = KIND_TIMEOUT, 0, 0, FLT_PROGRESS
    else:
        kind, target, flip_bit, fault_bit = KIND_COUNTER, 5, 2, FLT_COUNTER
    started = [exposure for exposure in range(count) if order.index((exposure, 0)) < arm_line]
    results = run_model(entry, beats, {top.FIRST_FRAME_COUNT + 1})
    write_results(directory, results, cfg, {1: aborted_fields(dma.ST_RECOVERY, fault_bit)})
    print(f"  kind {kind} target {target} after stream line {arm_line} of stream 1, with exposures {started} "
          f"started and the last one starting at line {last_sof}")
    write_params(directory, {"exposures": count, "kind": kind, "target": target, "flip_bit": flip_bit,
                             "arm_line": arm_line, "arm_delay": ARM_DELAY, "started": len(started),
                             "frames": 4, "fault_bit": fault_bit})


def reset_test(directory):
    """Reset in frame 2 with every exposure in flight, then frames 1 and 2 again.

    The frame count starts again at 1 after reset, so the frames sent after
    it repeat the first two scenes and meet the same expectations.
    """
    entry = hdr_set(3)
    cfg = decode(entry)
    write_sets(directory, [entry])
    frames = scene_frames(3, 2)
    beats = write_streams(directory, entry, frames)
    _, order = frame_lines(entry, frames[1][0], DELAYS[3])
    results = run_model(entry, beats)
    write_results(directory, results, cfg)
    reset_line = order.index((2, 2))
    print(f"  reset at stream line {reset_line} of stream 1, inside line 2 of exposure 2")
    write_params(directory, {"exposures": 3, "reset_line": reset_line, "line_blank": LINE_BLANK, "frames": 2})


def slverr_test(directory):
    """SLVERR on the last burst of the Y plane of frame 1 and of the UV plane of frame 3."""
    entry = hdr_set(2, bayer=cfa.BGGR, stats=None)
    cfg = decode(entry)
    write_sets(directory, [entry])
    beats = write_streams(directory, entry, scene_frames(2, 4))
    results = run_model(entry, beats)
    bus_error = aborted_fields(dma.ST_BUS_ERROR, FLT_BUS_ERROR)
    write_results(directory, results, cfg, {0: bus_error, 2: bus_error}, lineage=True)
    write_params(directory, {"exposures": 2, "frames": 4, "fault_bit": FLT_BUS_ERROR})


def scenarios():
    tests = {}
    for target in BANK_TARGETS:
        for double in (False, True):
            name = f"bank_{target}_{'double' if double else 'single'}"
            tests[name] = lambda d, t=target, x=double: bank_test(d, t, x)
    tests["bank_24_double_e2"] = lambda d: bank_test(d, 24, True, wide=True)
    tests["bank_25_single_e2"] = lambda d: bank_test(d, 25, False, wide=True)
    for double in (False, True):
        name = f"bank_23_{'double' if double else 'single'}_last_word"
        tests[name] = lambda d, x=double: bank_test(d, 23, x, last=True)
    for target in COUNTER_TARGETS:
        tests[f"counter_{target:02d}"] = lambda d, t=target: counter_test(d, t, 3)

    # Fewer exposures: a counter beyond the frame's count stays 0, and an
    # upset copy differs from it as in any other frame
    for target, count in ((6, 2), (9, 2), (4, 1), (8, 1)):
        tests[f"counter_{target:02d}_e{count}"] = lambda d, t=target, c=count: counter_test(d, t, c)
    tests["start_mid_stagger"] = lambda d: start_test(d, 2)
    tests["start_mid_stagger_e3"] = lambda d: start_test(d, 3)
    tests["recovery_mid_stagger"] = lambda d: recovery_test(d, 2)
    tests["recovery_mid_stagger_e3"] = lambda d: recovery_test(d, 3)
    tests["reset_mid_stagger"] = reset_test
    tests["slverr_last_burst"] = slverr_test
    return tests


def main():
    parser = vector_tests.parser("write the HDR merge fault vectors")
    args = parser.parse_args()
    return vector_tests.write_tests(scenarios(), args.outdir, args.only)


if __name__ == "__main__":
    sys.exit(main())
