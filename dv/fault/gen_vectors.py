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

from klt_model import cfa, dma, regs, top  # noqa: E402
import gen_vectors as top_vectors  # noqa: E402
import vector_tests  # noqa: E402

# Fault bits of the interface specification
FLT_ECC_DATA = 1 << 2
FLT_ECC_CONFIG = 1 << 3
FLT_ECC_STAGING = 1 << 4
FLT_COUNTER = 1 << 9

# The model has no ECC, so the corrections of a single upset follow the green
# line-buffer schedule. The tone unit's row of delay brings green input row 3,
# whose window (output row 0) is the first to read stored rows, into sensor
# line 8. The testbench flips the lowest slot read there, which holds row 0.
# Row 0 is read by the windows of output rows 0 to 3 before row 7 overwrites
# it, and the testbench counts these reads again.
SINGLE_UPSET_READS = 4

LOCK_OFFSET = 0x718


def frame(set_index, image, recovery=0, faults=0, corrected=0):
    """One input frame; recovery gives the fault bits that abort it."""
    return {"set": set_index, "image": image, "recovery": recovery, "faults": faults,
            "corrected": corrected}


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
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, (item, result) in enumerate(zip(test["frames"], results)):
            cfg = regs.decode(regs.image(sets[item["set"]]["regs"]))
            geom = cfg["geom"]
            fields = dict(result["record_fields"])
            fields.setdefault("crc_stats", 0)
            aborted = bool(item["recovery"])
            fields["faults"] |= item["faults"] | item["recovery"]
            fields["corrected"] = item["corrected"]
            if aborted:
                fields["status"] = (fields["status"] & ~0x7F) | dma.ST_ABORTED | dma.ST_RECOVERY
            top_vectors.write_expectation(directory, listing, slot, result, cfg, fields, aborted)
            state = "aborted by recovery" if aborted else "good"
            print(f"  frame {result['frame_count']}: {geom['width']}x{geom['height']} {state}, "
                  f"faults {fields['faults']:#x}, corrected {fields['corrected']}")


def main():
    args = vector_tests.parser("write the fault and recovery test vectors").parse_args()
    tests = {name: functools.partial(write_test, test=test) for name, test in scenarios().items()}
    return vector_tests.write_tests(tests, args.outdir, args.only)


if __name__ == "__main__":
    sys.exit(main())
