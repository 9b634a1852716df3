#!/usr/bin/env python3
# Statistics block, record word 0x1C and test-frame status in the whole-block model

import numpy as np

import model_test
import klt_images  # noqa: I001
from klt_model import cfa, check, curves, dma, ingress, regs, stats, testframe, top

WIDTH, HEIGHT = 64, 16
STATS_BASE = 0x0040_0000

checker = model_test.Checker("records")


def writes(stats_on=False, pattern=0, expect=None, bayer=cfa.RGGB):
    """Register writes of a small configuration, with the statistics block on or off."""
    out = curves.registers()
    out.update(
        {
            0x100: HEIGHT << 16 | WIDTH,
            0x104: bayer,
            0x108: pattern,
            0x500: 3 << 8 | 5,
            0x504: 12000,
            0x600: 0x0010_0000,
            0x608: 0x0020_0000,
            0x610: 0x100,
            0x614: 0x100,
            0x618: STATS_BASE,
            0x620: 0x0030_0000,
            0x628: int(stats_on) << 1,
        }
    )
    if expect:
        out.update({0x630: expect[0], 0x634: expect[1], 0x638: expect[2]})
    return out


def sensor_frame(truth, bayer):
    inverse = curves.companding_inverse(curves.SENSOR_DEC_KNEES)
    return inverse(cfa.mosaic(truth, bayer) << curves.LINEAR_SHIFT)


truth = klt_images.image_set(WIDTH, HEIGHT)["zone_colour"]
frame = sensor_frame(truth, cfa.RGGB)
clean = ingress.beats_from_image(frame)

# Register decode of the new fields
print("register decode")
cfg = regs.decode(regs.image({0x108: 0x6, 0x630: 0x1234_5678, 0x634: 0x9ABC_DEF0, 0x638: 0xFFFF_FFFF}))
checker.check(cfg["ingress"]["test_pattern"] == 2, "TEST_FRAME is the pattern in [1:0]")
dma_cfg = cfg["dma"]
expected = (dma_cfg["expect_crc_y"], dma_cfg["expect_crc_uv"], dma_cfg["expect_crc_stats"])
checker.check(expected == (0x1234_5678, 0x9ABC_DEF0, 0xFFFF_FFFF), "expected CRCs decoded")
checker.check(regs.decode(regs.image())["stats"] == {"zone_w": 1, "zone_h": 1, "clip_level": 0x3FFF}, "stats reset")

# Statistics off: no block, status bit 4 clear, word 0x1C zero
print("statistics off")
result = top.run_block(writes(), [frame])[0]
fields = result["record_fields"]
checker.check(result["stats"] is None and result["crc_stats"] == 0, "no block without DMA_CTRL.STATS")
checker.check(fields["status"] == 0 and fields["crc_stats"] == 0, "status bit 4 and word 0x1C clear")
checker.check(all(address != STATS_BASE for address, _ in result["writes"]), "nothing written at STATS_BASE")
checker.check(result["record"][0x1C:0x20] == bytes(4), "record bytes 0x1C to 0x1F zero")

# Statistics on: block after the planes, CRC in word 0x1C
print("statistics on")
result = top.run_block(writes(stats_on=True), [frame])[0]
fields = result["record_fields"]
cfg = regs.decode(regs.image(writes(stats_on=True)))
block = stats.block(result["planes"]["rgb"], cfg["stats"])
checker.check(result["stats"] == block and len(block) == 4096, "block of the reconstructed RGB")
checker.check(result["crc_stats"] == stats.crc32(block) == fields["crc_stats"], "word 0x1C is the block CRC")
checker.check(fields["status"] == dma.ST_STATS, "status bit 4 alone")
addresses = [address for address, _ in result["writes"]]
checker.check(addresses[-2:] == [STATS_BASE, result["record_address"]], "block written after the planes, record last")
memory = top.memory_image([result])
checker.check(check.check_record(memory, cfg["dma"], result["record_address"]) == [], "record check with block")
corrupt = dict(memory)
corrupt[STATS_BASE + 3072] ^= 0x80
problems = check.check_record(corrupt, cfg["dma"], result["record_address"])
checker.check(len(problems) == 1 and "statistics" in problems[0], "corrupted bin caught")
planes_only = top.run_block(writes(), [frame])[0]
checker.check(planes_only["crc_y"] == result["crc_y"], "statistics leave the planes alone")

# A malformed frame writes no block, whatever DMA_CTRL.STATS says
print("aborted frame")
short = ingress.short_line(clean, 5, WIDTH)[: ingress.line_start(6, WIDTH)]
results = top.run_block(writes(stats_on=True), [short, frame])
aborted = results[0]
fields = aborted["record_fields"]
checker.check(aborted["stats"] is None and fields["crc_stats"] == 0, "aborted frame: no block, word 0x1C zero")
checker.check(not fields["status"] & dma.ST_STATS, "aborted frame: status bit 4 clear")
checker.check(results[1]["record_fields"]["status"] == dma.ST_STATS, "next frame writes its block")

# Test frames: pattern, own frame count, status bits 5 and 6
print("test frames")
for pattern in range(4):
    segments = [{"beats": clean, "regs": writes(pattern=pattern, bayer=cfa.GRBG)}, {"test": True}, {"beats": clean}]
    results = top.run(segments)
    test = results[1]
    raw = testframe.pattern(pattern, WIDTH, HEIGHT, cfa.GRBG)
    checker.check([r["frame_count"] for r in results] == [1, 2, 3], f"pattern {pattern}: test frame takes count 2")
    checker.check(np.array_equal(test["planes"]["raw"], raw), f"pattern {pattern}: committed geometry and phase")
    checker.check(test["test"] and not results[0]["test"] and not results[2]["test"], f"pattern {pattern}: flags")
    status = test["record_fields"]["status"]
    checker.check(status == dma.ST_TEST_FRAME | dma.ST_TEST_FAIL, f"pattern {pattern}: zero expected CRCs fail")
    checker.check(test["test_failed"] and test["record_fields"]["faults"] == 0, f"pattern {pattern}: no fault flag")
    checker.check(results[2]["record_fields"]["status"] == 0, f"pattern {pattern}: sensor frame after it")

# Expected CRCs of the planes pass with statistics off, whatever EXPECT_STATS holds
good = top.run([{"test": True, "regs": writes(pattern=2)}])[0]
right = (good["crc_y"], good["crc_uv"], 0xDEAD_BEEF)
result = top.run([{"test": True, "regs": writes(pattern=2, expect=right)}])[0]
checker.check(result["record_fields"]["status"] == dma.ST_TEST_FRAME, "matching planes pass, stats not compared")
checker.check(not result["test_failed"], "no TEST_FRAME fault")
wrong = (good["crc_y"] ^ 1, good["crc_uv"], 0)
result = top.run([{"test": True, "regs": writes(pattern=2, expect=wrong)}])[0]
checker.check(result["record_fields"]["status"] & dma.ST_TEST_FAIL, "one Y bit off fails")

# With statistics on, EXPECT_STATS is compared as well
on = top.run([{"test": True, "regs": writes(stats_on=True, pattern=1)}])[0]
right = (on["crc_y"], on["crc_uv"], on["crc_stats"])
result = top.run([{"test": True, "regs": writes(stats_on=True, pattern=1, expect=right)}])[0]
checker.check(result["record_fields"]["status"] == dma.ST_TEST_FRAME | dma.ST_STATS, "all three CRCs match")
wrong = (on["crc_y"], on["crc_uv"], on["crc_stats"] ^ 0x100)
result = top.run([{"test": True, "regs": writes(stats_on=True, pattern=1, expect=wrong)}])[0]
status = result["record_fields"]["status"]
checker.check(status == dma.ST_TEST_FRAME | dma.ST_STATS | dma.ST_TEST_FAIL, "statistics CRC off fails")
checker.check(result["record_fields"]["crc_stats"] == on["crc_stats"], "record holds the computed block CRC")

# A test segment carries no beats
try:
    top.run([{"test": True, "beats": clean}])
    checker.check(False, "beats in a test segment refused")
except ValueError:
    checker.check(True, "beats in a test segment refused")

checker.finish()
