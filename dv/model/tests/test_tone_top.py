#!/usr/bin/env python3
# Tone grid across frames, test sequences and lineage in the whole-block model

import os

import numpy as np

import model_test
import klt_tone_scenes  # noqa: I001
from klt_model import curves, dma, ingress, regs, tone, top

WIDTH, HEIGHT = 64, 16
FLT_ECC_DATA = 1 << 2

checker = model_test.Checker("tone top")


def writes(strength=256, zones=(4, 2), expect=None, expect2=None, pattern=1):
    """Register writes of a small configuration with a compressive tone curve."""
    out = curves.registers()
    out.update(
        {
            0x100: HEIGHT << 16 | WIDTH,
            0x108: pattern,
            0x600: 0x0010_0000,
            0x608: 0x0020_0000,
            0x610: 0x100,
            0x614: 0x100,
            0x620: 0x0030_0000,
        }
    )
    curve = [81920 + (10240 * j) // 2 for j in range(33)]
    ranges = [max(255 - 14 * n, 16) for n in range(17)]
    out.update(regs.tone_writes(WIDTH, HEIGHT, strength=strength, alpha=8, zones=zones, curve=curve, ranges=ranges,
                                expect2=expect2))
    if expect:
        out.update({0x630: expect[0], 0x634: expect[1]})
    return out


def named(frame):
    """Status bits of a valid grid built by frame."""
    return dma.ST_GRID | frame << 8


CASES = os.path.join(model_test.HERE, "..", "..", "tests", "cases")
window = np.load(os.path.join(CASES, "tone_window.npz"))["raw"].astype(np.int64)
static = np.load(os.path.join(CASES, "tone_static.npz"))["raw"].astype(np.int64)
checker.check(np.array_equal(window, klt_tone_scenes.raw("window", WIDTH, HEIGHT)), "committed window scene")

# Each frame is mapped with the grid of the frame before
print("grid carried across frames")
results = top.run_block(writes(), [window, static, window])
fields = [result["record_fields"] for result in results]
checker.check(fields[0]["status"] == 0, "frame 1: no grid, status 0")
checker.check(fields[1]["status"] == named(1) == 0x180, "frame 2: status 0x180, grid of frame 1")
checker.check(fields[2]["grid_valid"] == 1 and fields[2]["grid_frame"] == 2, "frame 3: grid of frame 2")
first, second, third = (result["planes"] for result in results)
checker.check(second["tone_grid"] is first["tone_built"] and third["tone_grid"] is second["tone_built"],
              "the grid in use is the one the frame before built")
cfg = regs.decode(regs.image(writes()))
expected, _, ls, _ = tone.run(third["shaded"], 0, cfg["tone"], second["tone_built"])
checker.check(np.array_equal(third["pixels"], expected) and ls.any(), "frame 3 mapped with its grid at full strength")
checker.check(np.array_equal(second["tone_built"]["gain"],
                             tone.build(second["tone_lq"], cfg["tone"], first["tone_built"])["gain"]),
              "the pass blends with the grid in use")
unmapped = top.run_block(writes(strength=0), [window, static, window])
checker.check(results[0]["crc_y"] == unmapped[0]["crc_y"], "frame 1 unchanged by the strength")
checker.check(results[2]["crc_y"] != unmapped[2]["crc_y"], "frame 3 changed by the strength")
plain = top.run_block(curves.registers() | {0x100: HEIGHT << 16 | WIDTH, 0x620: 0x0030_0000},
                      [window, static, window])
checker.check([r["crc_y"] for r in unmapped] == [r["crc_y"] for r in plain], "strength 0: the output before the unit")
checker.check(unmapped[2]["record_fields"]["grid_frame"] == 2, "strength 0 still builds and records grids")

# A malformed frame's pass is discarded
print("malformed frame")
clean = ingress.beats_from_image(window)
short = ingress.short_line(clean, 5, WIDTH)[: ingress.line_start(6, WIDTH)]
results = top.run([{"beats": clean + short + ingress.beats_from_image(static) + clean, "regs": writes()}])
grids = [(r["grid_valid"], r["grid_frame"]) for r in results]
checker.check(grids == [(0, 0), (1, 1), (1, 1), (1, 3)], f"grids of good, malformed, good, good: {grids}")

# Passes discarded by a flush or lost with a node error, as a fault run gives them
beats = clean * 5
results = top.run([{"beats": beats, "regs": writes()}], flushed={2}, grid_lost={4})
grids = [(r["grid_valid"], r["grid_frame"]) for r in results]
checker.check(grids == [(0, 0), (1, 1), (1, 1), (1, 3), (0, 0)], f"flush in frame 2, node error in frame 4: {grids}")
records = [dict(r["record_fields"]) for r in results]
for index, faults in ((1, 0), (3, FLT_ECC_DATA)):
    records[index].update(status=records[index]["status"] | dma.ST_ABORTED | dma.ST_RECOVERY, faults=faults)
checker.check(top.lineage(records, results) == [], "lineage agrees with the flushed and lost passes")

# A change of the zone grid takes effect at the grant that loads it
print("zone grid change")
segments = [{"beats": clean * 2, "regs": writes()}, {"beats": clean * 2, "regs": writes(zones=(2, 2))},
            {"beats": clean, "regs": writes(zones=(2, 2), strength=128)}]
results = top.run(segments)
grids = [(r["grid_valid"], r["grid_frame"]) for r in results]
checker.check(grids == [(0, 0), (1, 1), (0, 0), (1, 3), (1, 4)], f"grids around a zone change: {grids}")

# Test sequence of two frames with STRENGTH above 0
print("test sequence")
segments = [{"beats": clean, "regs": writes()}, {"test": True}, {"beats": clean * 2}]
results = top.run(segments)
checker.check([r["frame_count"] for r in results] == [1, 2, 3, 4, 5], "two test frames take counts 2 and 3")
checker.check([r["test"] for r in results] == [False, True, True, False, False], "test flags")
checker.check([r["test_second"] for r in results] == [False, False, True, False, False], "second test frame")
grids = [(r["grid_valid"], r["grid_frame"]) for r in results]
checker.check(grids == [(0, 0), (0, 0), (1, 2), (0, 0), (1, 4)], f"grids around the test sequence: {grids}")
first, second = results[1], results[2]
checker.check(np.array_equal(first["planes"]["raw"], second["planes"]["raw"]), "same pattern twice")
checker.check(first["crc_y"] != second["crc_y"], "second test frame mapped with the first one's grid")
status = [r["record_fields"]["status"] for r in results[1:3]]
checker.check(status == [dma.ST_TEST_FRAME | dma.ST_TEST_FAIL, dma.ST_TEST_FRAME | dma.ST_TEST_FAIL | named(2)],
              f"test records: {[hex(value) for value in status]}")
single = top.run([{"beats": clean, "regs": writes(strength=0)}, {"test": True}, {"beats": clean}])
checker.check(len(single) == 3 and not single[1]["grid_valid"] and not single[2]["grid_valid"],
              "strength 0: one test frame, no grid on either side")

# Expected CRCs: the first frame against EXPECT_*, the second against EXPECT_*2
right = (first["crc_y"], first["crc_uv"])
right2 = (second["crc_y"], second["crc_uv"], 0)
results = top.run([{"test": True, "regs": writes(expect=right, expect2=right2)}])
checker.check([r["test_failed"] for r in results] == [False, False], "both test frames pass")
results = top.run([{"test": True, "regs": writes(expect=right, expect2=(right2[0] ^ 1,) + right2[1:])}])
checker.check([r["test_failed"] for r in results] == [False, True], "second frame checked against EXPECT_Y2")
results = top.run([{"test": True, "regs": writes(expect=right2[:2], expect2=right2)}])
checker.check([r["test_failed"] for r in results] == [True, False], "first frame not checked against EXPECT_*2")

# Lineage of the records of a run without faults
print("lineage")
segments = [{"beats": clean + ingress.beats_from_image(static) + clean * 3, "regs": writes()}, {"test": True},
            {"beats": clean * 2}]
results = top.run(segments)
records = [dict(r["record_fields"]) for r in results]
checker.check(top.lineage(records, results) == [], "fault-free records have no violation")
grids = top.lineage_grids(records, results)
same = all(
    (grids[r["frame_count"]] is None) == (r["planes"]["tone_grid"] is None)
    and (grids[r["frame_count"]] is None or np.array_equal(grids[r["frame_count"]]["gain"],
                                                          r["planes"]["tone_grid"]["gain"]))
    for r in results
)
checker.check(same, "rebuilt grids equal the model's")


def edited(changes):
    """Records with some status words replaced, by index."""
    out = [dict(record) for record in records]
    for index, (status, faults) in changes.items():
        out[index]["status"] = status
        out[index]["faults"] = faults
    return out


# Frame 4 aborted: frame 5 may name frame 3 or 4, never 2
checker.check(top.lineage(edited({3: (dma.ST_ABORTED | dma.ST_RECOVERY | named(3), 0),
                                  4: (named(3), 0)}), results) == [], "aborted frame 4: frame 5 may name 3")
checker.check(top.lineage(edited({3: (dma.ST_ABORTED | dma.ST_BUS_ERROR | named(3), 0)}), results) == [],
              "frame 4 aborted after its pass: frame 5 may name 4")
checker.check(len(top.lineage(edited({4: (named(2), 0)}), results)) == 1, "frame 5 naming 2 past 3 and 4")
checker.check(len(top.lineage(edited({4: (0, 0)}), results)) == 1, "frame 5 without a grid")
checker.check(top.lineage(edited({3: (dma.ST_ABORTED | dma.ST_RECOVERY | named(3), 1 << 2), 4: (0, 0)}),
                          results) == [], "frame 5 without a grid after a node error in frame 4")
checker.check(len(top.lineage(edited({7: (named(5), 0)}), results)) == 1, "no grid across a test sequence")
checker.check(len(top.lineage(edited({5: (named(4), 0)}), results)) == 1, "first test frame has no grid")
checker.check(len(top.lineage(edited({1: (named(2), 0)}), results)) == 1, "no frame names itself")

# A record that names another frame's grid gives other planes
changed = edited({3: (dma.ST_ABORTED | dma.ST_RECOVERY | named(3), 0), 4: (named(3), 0)})
grids = top.lineage_grids(changed, results)
remapped = top.remap(results[4], grids[5], 3)
checker.check(remapped["record_fields"]["grid_frame"] == 3 and remapped["crc_y"] != results[4]["crc_y"],
              "frame 5 remapped with frame 3's grid")
checker.check(top.remap(results[4], results[4]["planes"]["tone_grid"], 4)["record"] == results[4]["record"],
              "remap with the model's own grid gives the same record")

checker.finish()
