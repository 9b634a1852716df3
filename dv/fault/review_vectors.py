#!/usr/bin/env python3
# Third design review test vectors

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "top"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))
sys.path.insert(0, os.path.join(HERE, "..", "tb"))

from klt_model import cfa, dma, regs, testframe, top  # noqa: E402
import gen_vectors as top_vectors  # noqa: E402
import grid_lineage  # noqa: E402
import vector_tests  # noqa: E402

# Fault bits of the interface specification
FLT_ECC_DATA = 1 << 2
FLT_BUS_ERROR = 1 << 5
FLT_COUNTER = 1 << 9

# Register offsets
TEST_FRAME = 0x108
EXPECT_Y = 0x630
EXPECT_UV = 0x634
EXPECT_STATS = 0x638

# Release points of the held SLVERR and the counter upset, in cycles from
# the address of the last Y burst of a clean frame
SLVERR_OFFSETS = (-32, -20, -16, -14, -12, -10, -8, -6, -4, 0)
UPSET_OFFSETS = (-14, -12, -10, -8)
ERROR_ROW = 12

# The sensor SOF follows the test frame's last beat by this many cycles
WIDE = 1024
SOF_GAP = 50

# Both flips of the injection rewrite land in one frame, one read each
REARM_CORRECTED = 2


def decode(entry):
    return regs.decode(regs.image(entry["regs"]))


def segment_of(entry):
    segment = {"regs": entry["regs"]}
    if entry.get("gamma") is not None:
        segment["gamma"] = entry["gamma"]
    return segment


def with_test(entry, pattern):
    """entry with TEST_FRAME set and EXPECT registers holding the model's CRCs."""
    entry = dict(entry, regs=dict(entry["regs"]))
    entry["regs"][TEST_FRAME] = pattern
    result = top.run([dict(segment_of(entry), test=True)])[0]
    entry["regs"][EXPECT_Y] = result["crc_y"]
    entry["regs"][EXPECT_UV] = result["crc_uv"]
    entry["regs"][EXPECT_STATS] = result["crc_stats"] if decode(entry)["dma"]["stats_enable"] else 0
    return entry


def write_sets(directory, sets):
    # Every set writes every register any set touches, so staging equals the model's image
    offsets = sorted(set().union(*(regs.image(entry["regs"]) for entry in sets)))
    for index, entry in enumerate(sets):
        image = regs.image(entry["regs"])
        with open(os.path.join(directory, f"regs_{index}.txt"), "w") as out:
            for offset in offsets:
                out.write(f"{offset:04x} {image.get(offset, 0):08x}\n")
            if entry.get("gamma") is not None:
                for offset, value in sorted(regs.gamma_words(entry["gamma"]).items()):
                    out.write(f"{offset:04x} {value:08x}\n")


def write_frames(directory, entry, count):
    """Sensor frames of one set; returns the beats of each."""
    beats = []
    with open(os.path.join(directory, "frames.txt"), "w") as listing:
        for index in range(count):
            raw, geom = top_vectors.raw_frame(entry, index)
            listing.write(f"{index} {geom['width']} {geom['height']}\n")
            with open(os.path.join(directory, f"frame_{index}.hex"), "w") as out:
                out.write("".join(f"{value:03x}\n" for value in raw.reshape(-1)))
            beats.append(top_vectors.beats_of(raw, geom, None))
    return beats


def write_results(directory, results, configs, overrides, lineage=False):
    """expect.txt with the planes, blocks and records; overrides change one slot's record.

    An override's status keeps the model's tone grid bits [31:7]. With
    lineage set, grids.txt gives the tone grids that the swap rule allows
    each record to name.
    """
    records = []
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, (result, cfg) in enumerate(zip(results, configs)):
            fields = dict(result["record_fields"])
            fields.setdefault("crc_stats", 0)
            change = dict(overrides.get(slot, {}))
            aborted = bool(change.pop("aborted", False))
            if "status" in change:
                change["status"] |= fields["status"] & ~0x7F
            fields.update(change)
            block = None
            if cfg["dma"]["stats_enable"] and not aborted:
                block = top_vectors.statistics_block(result, cfg)
            if aborted:
                fields["crc_stats"] = 0
            top_vectors.write_expectation(directory, listing, slot, result, cfg, fields, aborted, block)
            records.append(fields)
            kind = "test frame" if result.get("test") else "sensor frame"
            state = "aborted" if aborted else "good"
            print(f"  frame {result['frame_count']}: {kind}, {state}, status {fields['status']:#x}, "
                  f"faults {fields['faults']:#x}", flush=True)
    if lineage:
        grid_lineage.write(directory, results, records)


def write_params(directory, entry, params):
    cfg = decode(entry)
    values = {
        "width": cfg["geom"]["width"],
        "height": cfg["geom"]["height"],
        "y_base": cfg["dma"]["y_base"],
        "y_stride": cfg["dma"]["y_stride"],
        "uv_base": cfg["dma"]["uv_base"],
        "uv_stride": cfg["dma"]["uv_stride"],
        "stats_base": cfg["dma"]["stats_base"],
    }
    values.update(params)
    with open(os.path.join(directory, "review.txt"), "w") as out:
        for key, value in values.items():
            out.write(f"{key} {int(value)}\n")


def abort_sweep(directory, entry, offsets, status, faults, params=None):
    """Frame 0 clean, then for each offset one aborted frame and three clean ones."""
    write_sets(directory, [entry])
    count = 1 + 4 * len(offsets)
    beats = write_frames(directory, entry, count)
    results = top.run([dict(segment_of(entry), beats=[beat for frame in beats for beat in frame])])
    aborted = [1 + 4 * index for index in range(len(offsets))]
    overrides = {}
    for slot in aborted:
        overrides[slot] = {"aborted": True, "status": status,
                           "faults": results[slot]["record_fields"]["faults"] | faults}
    # Each abort comes near the end of its frame's tone pass, before or after it completes
    write_results(directory, results, [decode(entry)] * count, overrides, lineage=True)
    values = dict(params or {}, frames=count, offsets=len(offsets), error_row=ERROR_ROW)
    for index, offset in enumerate(offsets):
        values[f"offset_{index}"] = offset
    write_params(directory, entry, values)


# ----------------------------------------------------------------------
# Statistics banks around an abort

def stats_abort_slverr(directory):
    entry = top_vectors.register_set(64, 16, cfa.RGGB, stats=(1, 1, 0x3000))
    abort_sweep(directory, entry, SLVERR_OFFSETS, dma.ST_ABORTED | dma.ST_BUS_ERROR, FLT_BUS_ERROR)


def stats_abort_upset(directory):
    entry = top_vectors.register_set(64, 16, cfa.GRBG, stats=(1, 1, 0x3000))
    abort_sweep(directory, entry, UPSET_OFFSETS, dma.ST_ABORTED | dma.ST_RECOVERY, FLT_COUNTER)


def stats_readout_flush(directory):
    entry = top_vectors.register_set(64, 16, cfa.BGGR, p010=True, stats=(4, 1, 0x3000))
    write_sets(directory, [entry])
    beats = write_frames(directory, entry, 4)
    results = top.run([dict(segment_of(entry), beats=[beat for frame in beats for beat in frame])])
    overrides = {1: {"aborted": True, "status": dma.ST_ABORTED | dma.ST_BUS_ERROR,
                     "faults": FLT_BUS_ERROR}}
    write_results(directory, results, [decode(entry)] * 4, overrides, lineage=True)
    write_params(directory, entry, {"frames": 4, "error_row": 0})


# ----------------------------------------------------------------------
# Test frame

def test_first_commit(directory):
    first = with_test(top_vectors.register_set(128, 32, cfa.GBRG), testframe.RAMP)
    second = with_test(top_vectors.register_set(128, 32, cfa.GBRG), testframe.LFSR)
    write_sets(directory, [first, second])
    beats = write_frames(directory, second, 1)
    results = top.run([dict(segment_of(first), test=True), dict(segment_of(second), test=True),
                       {"beats": beats[0]}])
    write_results(directory, results, [decode(first), decode(second), decode(second)], {})
    write_params(directory, first, {})


def test_commit_hold(directory):
    first = with_test(top_vectors.register_set(64, 16, cfa.RGGB), testframe.CHECKER)
    second = top_vectors.register_set(128, 16, cfa.RGGB)
    write_sets(directory, [first, second])
    beats = write_frames(directory, second, 1)
    results = top.run([dict(segment_of(first), test=True), dict(segment_of(second), beats=beats[0])])
    write_results(directory, results, [decode(first), decode(second)], {})
    write_params(directory, first, {})


def test_wide_resume(directory):
    entry = with_test(top_vectors.register_set(WIDE, 16, cfa.GRBG), testframe.RAMP)
    write_sets(directory, [entry])
    beats = write_frames(directory, entry, 4)
    # Frame 1 arrives before the test frame has ended in the pipeline and is dropped
    results = top.run([dict(segment_of(entry), beats=beats[0]), {"test": True},
                       {"beats": beats[2] + beats[3]}])
    write_results(directory, results, [decode(entry)] * 4, {})
    write_params(directory, entry, {"sof_gap": SOF_GAP, "dropped": len(beats[1])})


def test_fault_pair(directory):
    entry = with_test(top_vectors.register_set(64, 16, cfa.RGGB), testframe.BARS)
    write_sets(directory, [entry])
    beats = write_frames(directory, entry, 2)
    results = top.run([dict(segment_of(entry), test=True), {"beats": beats[0] + beats[1]}])
    status = dma.ST_ABORTED | dma.ST_RECOVERY | dma.ST_TEST_FRAME | dma.ST_TEST_FAIL
    overrides = {0: {"aborted": True, "status": status, "faults": FLT_ECC_DATA}}
    write_results(directory, results, [decode(entry)] * 3, overrides)
    write_params(directory, entry, {"fault_bit": 2})


# ----------------------------------------------------------------------
# Injection and random start

def inject_rearm(directory):
    entry = top_vectors.register_set(64, 16, cfa.GBRG)
    write_sets(directory, [entry])
    beats = write_frames(directory, entry, 3)
    results = top.run([dict(segment_of(entry), beats=[beat for frame in beats for beat in frame])])
    write_results(directory, results, [decode(entry)] * 3, {1: {"corrected": REARM_CORRECTED}})
    write_params(directory, entry, {"corrected": REARM_CORRECTED, "arm_line": 4})


def stats_random_start(directory):
    entry = top_vectors.register_set(64, 16, cfa.RGGB, stats=(4, 1, 0x3000))
    write_sets(directory, [entry])
    beats = write_frames(directory, entry, 2)
    results = top.run([dict(segment_of(entry), beats=beats[0] + beats[1])])
    write_results(directory, results, [decode(entry)] * 2, {})
    write_params(directory, entry, {})


TESTS = {
    "stats_abort_slverr": stats_abort_slverr,
    "stats_abort_upset": stats_abort_upset,
    "stats_readout_flush": stats_readout_flush,
    "test_first_commit": test_first_commit,
    "test_commit_hold": test_commit_hold,
    "test_wide_resume": test_wide_resume,
    "test_fault_pair": test_fault_pair,
    "inject_rearm": inject_rearm,
    "stats_random_start": stats_random_start,
}


def main():
    args = vector_tests.parser("write the third review's test vectors").parse_args()
    return vector_tests.write_tests(TESTS, args.outdir, args.only)


if __name__ == "__main__":
    sys.exit(main())
