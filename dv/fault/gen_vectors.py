#!/usr/bin/env python3
# Fault and recovery test vectors from the reference model

import functools
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "top"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

from klt_model import cfa, dma, ingress, regs, top  # noqa: E402
import gen_vectors as top_vectors  # noqa: E402
import vector_tests  # noqa: E402

# Fault bits of the interface specification
FLT_ECC_DATA = 1 << 2
FLT_ECC_CONFIG = 1 << 3
FLT_ECC_STAGING = 1 << 4
FLT_PROGRESS = 1 << 8
FLT_COUNTER = 1 << 9

# The model has no ECC, so the corrections of a single upset follow the green
# line-buffer schedule. The tone unit's row of delay brings green input row 3,
# whose window (output row 0) is the first to read stored rows, into sensor
# line 8. The testbench flips the lowest slot read there, which holds row 0.
# Row 0 is read by the windows of output rows 0 to 3 before row 7 overwrites
# it, and the testbench counts these reads again.
SINGLE_UPSET_READS = 4

LOCK_OFFSET = 0x718
PROGRESS_OFFSET = 0x70C

# Stream files keep the sensor model's line blanking
LINE_BLANK = 8
STREAM_IDLE = 1 << 31

# Malformations of the last line, by the code that the testbench prints: a
# last beat of lane 0 only with tlast, tlast missing on the last beat, and
# the last line left out
SHORT_LAST_BEAT = 1
NO_LAST_TLAST = 2
LINE_MISSING = 3

# Progress limits with the line blanking that leaves each a margin over the
# line period (W/2 + blanking): (width, limit, margin)
GAP_SWEEP = ((64, 200, 6), (160, 740, 10), (320, 600, 20), (640, 1000, 40))


def least_blanking(width):
    """Least frame blanking of the interface specification."""
    return 10 * (width // 2 + 3) + 600


def frame(set_index, image, recovery=0, faults=0, corrected=0, malformation=0, grid_choice=False):
    """One input frame; recovery gives the fault bits that abort it.

    With grid_choice the record may also name the grid of the frame before.
    """
    return {"set": set_index, "image": image, "recovery": recovery, "faults": faults,
            "corrected": corrected, "malformation": malformation, "grid_choice": grid_choice}


def malformed_beats(beats, geom, malformation):
    """The beats of a frame with one of the malformations above."""
    width, height = geom["width"], geom["height"]
    if malformation == SHORT_LAST_BEAT:
        return ingress.short_line(beats, height - 1, width)
    if malformation == NO_LAST_TLAST:
        beats = list(beats)
        last = beats[-1]
        beats[-1] = ingress.Beat(last.pixel0, last.pixel1, last.keep, last.sof, False)
        return beats
    if malformation == LINE_MISSING:
        return ingress.truncate(beats, height - 1, width)
    raise ValueError(f"unknown malformation {malformation}")


def write_stream(path, beats):
    """Beat words with the line blanking after every line but the last one sent."""
    words = []
    for index, beat in enumerate(beats):
        words.append(beat.pixel0 | beat.pixel1 << 12 | int(beat.sof) << 24 | int(beat.last) << 25
                     | int(beat.keep == ingress.KEEP_LANE0) << 26 | beat.dest << 27)
        if beat.last and index != len(beats) - 1:
            words.append(STREAM_IDLE | LINE_BLANK)
    with open(path, "w") as out:
        out.write("".join(f"{word:08x}\n" for word in words))


def pair_scenario():
    """Malformed frames whose aborting detection meets the next frame's grant.

    Each case sends frame n with a malformation, frame n + 1 after the given
    blanking and frame n + 2 once frame n + 1 is recorded. A frame that lacks
    only its last tlast may finish its tone pass before the SOF that aborts
    it, so the next frame may be mapped with that frame's grid.
    """
    sizes = ((64, 16), (160, 24), (96, 16), (128, 20))
    sets = [top_vectors.register_set(width, height, cfa.RGGB, gamma=top_vectors.gamma_curve())
            for width, height in sizes]
    cases = [(SHORT_LAST_BEAT, 0, 0), (SHORT_LAST_BEAT, 1, 0),
             (NO_LAST_TLAST, 2, least_blanking(96)), (NO_LAST_TLAST, 3, least_blanking(128)),
             (LINE_MISSING, 0, LINE_BLANK), (LINE_MISSING, 2, 200), (LINE_MISSING, 1, least_blanking(160))]
    frames = [frame(0, 0)]
    params = {"cases": len(cases), "line_blank": LINE_BLANK}
    for number, (malformation, set_index, blanking) in enumerate(cases):
        params.update({f"kind_{number}": malformation, f"set_{number}": set_index,
                       f"blanking_{number}": blanking, f"first_{number}": len(frames),
                       f"least_{number}": least_blanking(sizes[set_index][0])})
        frames += [frame(set_index, 3 * number + 1, malformation=malformation),
                   frame(set_index, 3 * number + 2, grid_choice=malformation == NO_LAST_TLAST),
                   frame(set_index, 3 * number + 3)]
    return {"sets": sets, "frames": frames, "params": params}


def progress_set(width, limit):
    entry = top_vectors.register_set(width, 16, cfa.RGGB, gamma=top_vectors.gamma_curve())
    entry["regs"][PROGRESS_OFFSET] = limit
    return entry


def progress_scenarios():
    """Lines that come within the progress limit, and a stall past it."""
    tests = {}
    tests["progress_line_gap"] = {
        "sets": [progress_set(160, 740)],
        "frames": [frame(0, 0), frame(0, 1)],
        "params": {"clean": 2, "set_0": 0, "set_1": 0, "limit_0": 740, "line_blank_0": 640, "stall": 0},
    }

    # The last set also takes a mid-line stall just past its limit
    params = {"clean": len(GAP_SWEEP)}
    for index, (width, limit, margin) in enumerate(GAP_SWEEP):
        params.update({f"set_{index}": index, f"limit_{index}": limit,
                       f"line_blank_{index}": limit - margin - width // 2})
    last = len(GAP_SWEEP) - 1
    params.update({"stall": GAP_SWEEP[last][1] + 10, "stall_line": 6})
    tests["progress_gap_sweep"] = {
        "sets": [progress_set(width, limit) for width, limit, _ in GAP_SWEEP],
        "frames": [frame(index, index) for index in range(len(GAP_SWEEP))]
        + [frame(last, 0, recovery=FLT_PROGRESS), frame(last, 1)],
        "params": params,
    }
    return tests


def other_gamma():
    """A power-law gamma LUT unlike the square root of the first set."""
    entries = np.arange(1024)
    return np.rint(4095 * (entries / 1023) ** 0.7).astype(np.int64)


def shaded_grid():
    """A grid that lifts the corners against the centre, per channel."""
    grid = np.empty((4, regs.SHD_GRID, regs.SHD_GRID), dtype=np.int64)
    axis = np.arange(regs.SHD_GRID) - regs.SHD_GRID // 2
    radius = axis[None, :] ** 2 + axis[:, None] ** 2
    for channel in range(4):
        grid[channel] = 0x1000 + (radius * (6 + channel)) // 4
    return grid


def scenarios():
    """Configurations and input frames of every fault test, in send order."""
    tests = {}
    plain = top_vectors.register_set(64, 16, cfa.RGGB, gamma=top_vectors.gamma_curve())

    old = top_vectors.register_set(64, 16, cfa.RGGB, gamma=top_vectors.gamma_curve())
    new = top_vectors.register_set(64, 16, cfa.RGGB, full_range=False, gamma=other_gamma())
    new["shading"] = shaded_grid()
    tests["staging_ecc"] = {
        "sets": [old, new],
        "frames": [frame(0, 0), frame(0, 1), frame(0, 2), frame(1, 3)],
    }

    tests["linebuf_double"] = {
        "sets": [plain],
        "frames": [frame(0, 0), frame(0, 1, recovery=FLT_ECC_DATA), frame(0, 2), frame(0, 3)],
    }

    tests["shadow_double"] = {
        "sets": [plain],
        "frames": [frame(0, 0), frame(0, 1, recovery=FLT_ECC_CONFIG), frame(0, 2), frame(0, 3)],
    }

    tests["counter_upset"] = {
        "sets": [plain],
        "frames": [
            frame(0, 0),
            frame(0, 1, recovery=FLT_COUNTER),
            frame(0, 2),
            frame(0, 3),
            frame(0, 4, recovery=FLT_COUNTER),
            frame(0, 5),
            frame(0, 0),
        ],
    }

    locked = top_vectors.register_set(64, 16, cfa.GBRG, gamma=top_vectors.gamma_curve())
    locked["regs"][LOCK_OFFSET] = 1
    tests["locked_double"] = {
        "sets": [locked],
        "frames": [frame(0, 0), frame(0, 1, faults=FLT_ECC_STAGING), frame(0, 2), frame(0, 3)],
    }

    first = top_vectors.register_set(64, 16, cfa.RGGB)
    second = top_vectors.register_set(64, 16, cfa.GRBG, full_range=False,
                                      gamma=top_vectors.gamma_curve())
    tests["backup_double"] = {
        "sets": [first, second],
        "frames": [frame(0, 0), frame(1, 1), frame(1, 2)],
    }

    tests["linebuf_single"] = {
        "sets": [plain],
        "frames": [frame(0, 0), frame(0, 1, corrected=SINGLE_UPSET_READS), frame(0, 2)],
    }

    tests["pair_grant_at_detect"] = pair_scenario()
    tests.update(progress_scenarios())
    return tests


def register_lines(entry):
    """Register and table writes of one set, as the host makes them."""
    lines = dict(regs.image(entry["regs"]))
    if entry.get("gamma") is not None:
        lines.update(regs.gamma_words(entry["gamma"]))
    if entry.get("shading") is not None:
        lines.update(regs.shading_words(entry["shading"]))
    return lines


def write_test(directory, test):
    sets = test["sets"]

    # Write every register that any set writes, so staging equals the model's image
    register_offsets = sorted(set().union(*(regs.image(entry["regs"]) for entry in sets)))
    for index, entry in enumerate(sets):
        lines = register_lines(entry)
        with open(os.path.join(directory, f"regs_{index}.txt"), "w") as out:
            for offset in register_offsets:
                out.write(f"{offset:04x} {lines.get(offset, 0):08x}\n")
            for offset in sorted(set(lines) - set(register_offsets)):
                out.write(f"{offset:04x} {lines[offset]:08x}\n")

    # Input frames and model segments
    segments = []
    with open(os.path.join(directory, "frames.txt"), "w") as listing:
        for index, item in enumerate(test["frames"]):
            entry = sets[item["set"]]
            raw, geom = top_vectors.raw_frame(entry, item["image"])
            listing.write(f"{index} {geom['width']} {geom['height']}\n")
            with open(os.path.join(directory, f"frame_{index}.hex"), "w") as out:
                out.write("".join(f"{value:03x}\n" for value in raw.reshape(-1)))
            beats = top_vectors.beats_of(raw, geom, None)
            if item["malformation"]:
                beats = malformed_beats(beats, geom, item["malformation"])
                write_stream(os.path.join(directory, f"stream_{index}.hex"), beats)
            if segments and segments[-1]["set"] == item["set"]:
                segments[-1]["beats"].extend(beats)
            else:
                segment = {"set": item["set"], "beats": beats, "regs": entry["regs"]}
                for table in ("gamma", "shading"):
                    if entry.get(table) is not None:
                        segment[table] = entry[table]
                segments.append(segment)

    # Every recovery of these tests comes in mid-frame and discards that frame's tone pass
    flushed = {top.FIRST_FRAME_COUNT + index for index, item in enumerate(test["frames"]) if item["recovery"]}
    results = top.run([{key: value for key, value in seg.items() if key != "set"} for seg in segments],
                      flushed=flushed)
    if len(results) != len(test["frames"]):
        raise RuntimeError(f"model granted {len(results)} frames for {len(test['frames'])} sent")

    # Expected records and planes; the model has no ECC, so faults come from the test plan
    choices = []
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, (item, result) in enumerate(zip(test["frames"], results)):
            cfg = regs.decode(regs.image(sets[item["set"]]["regs"]))
            geom = cfg["geom"]
            fields = dict(result["record_fields"])
            fields.setdefault("crc_stats", 0)
            aborted = bool(item["recovery"]) or result["aborted"]
            fields["faults"] |= item["faults"] | item["recovery"]
            fields["corrected"] = item["corrected"]
            if item["recovery"]:
                fields["status"] = (fields["status"] & ~0x7F) | dma.ST_ABORTED | dma.ST_RECOVERY
            top_vectors.write_expectation(directory, listing, slot, result, cfg, fields, aborted)
            if item["grid_choice"]:
                grid = dma.grid_status(True, result["frame_count"] - 1)
                choices.append(f"{slot} 2 {fields['status'] & ~0x7F:08x} {grid:08x}\n")
            state = "aborted by recovery" if item["recovery"] else "aborted" if aborted else "good"
            print(f"  frame {result['frame_count']}: {geom['width']}x{geom['height']} {state}, "
                  f"faults {fields['faults']:#x}, corrected {fields['corrected']}")

    if choices:
        with open(os.path.join(directory, "grids.txt"), "w") as out:
            out.write("".join(choices))

    # Test parameters for the testbench
    if test.get("params"):
        with open(os.path.join(directory, "params.txt"), "w") as out:
            out.write("".join(f"{key} {int(value)}\n" for key, value in test["params"].items()))


def main():
    args = vector_tests.parser("write the fault and recovery test vectors").parse_args()
    tests = {name: functools.partial(write_test, test=test) for name, test in scenarios().items()}
    return vector_tests.write_tests(tests, args.outdir, args.only)


if __name__ == "__main__":
    sys.exit(main())
