#!/usr/bin/env python3
# Whole-block model checks

import numpy as np

import model_test
import klt_images  # noqa: I001
from klt_model import cfa, check, color, curves, dma, ingress, regs, top

WIDTH, HEIGHT = 64, 16

checker = model_test.Checker("top")


def writes(fmt=dma.FMT_NV12, bayer=cfa.RGGB, width=WIDTH, height=HEIGHT):
    """Register writes of a small test configuration."""
    out = curves.registers()
    out.update(
        {
            0x100: height << 16 | width,
            0x104: bayer,
            0x600: 0x0010_0000,
            0x608: 0x0020_0000,
            0x610: 0x100,
            0x614: 0x100,
            0x620: 0x0030_0000,
            0x628: fmt,
        }
    )
    return out


def sensor_frame(truth, bayer):
    inverse = curves.companding_inverse(curves.SENSOR_DEC_KNEES)
    return inverse(cfa.mosaic(truth, bayer) << curves.LINEAR_SHIFT)


truth = klt_images.image_set(WIDTH, HEIGHT)["zone_colour"]
frame = sensor_frame(truth, cfa.RGGB)
clean = ingress.beats_from_image(frame)

# One clean frame: record, planes and the CRC check of the memory image
print("clean frame")
for fmt in (dma.FMT_NV12, dma.FMT_P010):
    result = top.run_block(writes(fmt), [frame])
    checker.check(len(result) == 1, "one granted frame")
    first = result[0]
    fields = first["record_fields"]
    checker.check(fields["frame_count"] == 1 and fields["status"] == 0 and fields["faults"] == 0, "first record")
    checker.check(first["record_address"] == 0x30_0000 + 32, "record of frame 1 in slot 1")
    cfg = regs.decode(regs.image(writes(fmt)))
    memory = top.memory_image(result)
    checker.check(check.check_record(memory, cfg["dma"], first["record_address"]) == [], "record CRCs")
    luma = first["planes"]["luma"]
    row = bytes(memory[0x10_0000 + 0x100 * 3 + index] for index in range(WIDTH * (fmt + 1)))
    if fmt == dma.FMT_P010:
        expected = (luma[3] << 6).astype("<u2").tobytes()
    else:
        expected = np.minimum(255, (luma[3] + 2) >> 2).astype(np.uint8).tobytes()
    checker.check(row == expected, f"Y row 3 bytes in format {fmt}")
    checker.check(0x10_0000 + WIDTH * (fmt + 1) not in memory, "row padding not written")

# A grey scene gives neutral chroma and the BT.709 luma of its level
print("grey frame")
grey = np.full((HEIGHT, WIDTH, 3), 6000)
result = top.run_block(writes(), [sensor_frame(grey, cfa.RGGB)])
planes = result[0]["planes"]
level = planes["rgb"][0, 0, 0]
checker.check(np.all(planes["rgb"] == level), "demosaic of a flat frame is flat")
checker.check(np.all(planes["chroma"] == 512), "neutral chroma is 512")
matrix, offset = color.BT709[1]
checker.check(np.all(planes["luma"] == ((matrix[0].sum() * (level >> 2) + 32768) >> 16) + offset), "grey luma")

# A line one pixel short followed at once by SOF loses only that frame
print("short line, then SOF")
short = ingress.short_line(clean, 5, WIDTH)[: ingress.line_start(6, WIDTH)]
result = top.run_block(writes(), [frame, short, frame])
checker.check(len(result) == 3, "three granted frames")
checker.check([r["frame_count"] for r in result] == [1, 2, 3], "frame counts 1 to 3")
aborted = result[1]["record_fields"]
checker.check(result[1]["malformed"] == "line too short", "short line detected")
checker.check(aborted["status"] & 0x7F == dma.ST_ABORTED | dma.ST_MALFORMED and aborted["faults"] == 1 << 1, "aborted record")
checker.check(aborted["grid_valid"] == 1 and aborted["grid_frame"] == 1, "aborted frame mapped with frame 1's grid")
checker.check(result[2]["record_fields"]["grid_frame"] == 1, "malformed frame's pass discarded")
same = result[2]["crc_y"] == result[0]["crc_y"] and result[2]["crc_uv"] == result[0]["crc_uv"]
checker.check(same, "next frame intact")

# Other malformations
print("long line, early SOF, truncated frame, stray beats")
long_frame = ingress.long_line(clean, 2, WIDTH)
result = top.run_block(writes(), [long_frame, frame])
checker.check(result[0]["malformed"] == "line too long" and not result[1]["aborted"], "long line")
early = clean[: ingress.line_start(HEIGHT - 1, WIDTH) + 3]
result = top.run_block(writes(), [early, frame])
checker.check(result[0]["malformed"] == "SOF inside frame" and not result[1]["aborted"], "SOF before line H ends")
stray = [ingress.Beat(1, 2, last=True) for _ in range(5)]
result = top.run_block(writes(), [stray, frame, stray, frame])
checker.check(len(result) == 2 and not any(r["aborted"] for r in result), "beats outside frames dropped")
checker.check(result[0]["crc_y"] == result[1]["crc_y"], "same frame, same CRC")

# Two lane-0-only beats make a line of W pixels that is still malformed
halves = ingress.short_line(clean, 4, WIDTH)
middle = ingress.line_start(4, WIDTH) + 3
halves[middle] = ingress.Beat(halves[middle].pixel0, 0, ingress.KEEP_LANE0)
halves.insert(middle + 1, ingress.Beat(7, 8))
result = top.run_block(writes(), [halves, frame])
checker.check(result[0]["malformed"] == "line too short" and not result[1]["aborted"], "lane-0-only beat in a line")

# Unfinished last frame: no record
result = top.run_block(writes(), [frame, clean[:40]])
checker.check(len(result) == 1, "unfinished frame gets no record")

# Record slots wrap after 16 frames
print("record slots")
result = top.run_block(writes(), [frame] * 17)
addresses = [r["record_address"] for r in result]
checker.check(addresses[15] == 0x30_0000 and addresses[16] == 0x30_0000 + 32, "slot wraps at count 16")

# Tables given as host words among the register writes equal tables given whole
print("tables")
entries = np.arange(1024)
curve = np.rint(4095 * (entries / 1023) ** (1 / 2.2)).astype(np.int64)
grid = 0x1000 + 40 * np.abs(np.arange(33)[None, :, None] - 16) + 30 * np.abs(np.arange(33)[None, None, :] - 16)
grid = np.repeat(grid, 4, axis=0) + np.arange(4)[:, None, None] * 64
table_writes = writes()
table_writes.update({0x430: 0x3, 0x200: 1})
whole = top.run_block(table_writes, [frame], shading_grid=grid, gamma_lut=curve)
word_writes = dict(table_writes)
word_writes.update(regs.gamma_words(curve))
word_writes.update(regs.shading_words(grid))
as_words = top.run_block(word_writes, [frame])
plain = top.run_block(writes(), [frame])
checker.check(whole[0]["crc_y"] == as_words[0]["crc_y"], "table words equal whole tables")
checker.check(whole[0]["crc_y"] != plain[0]["crc_y"], "gamma and shading change the output")
checker.check(regs.gamma_from_words(regs.gamma_words(curve)).tolist() == curve.tolist(), "gamma words round trip")
checker.check(np.array_equal(regs.shading_from_words(regs.shading_words(grid)), grid), "grid words round trip")

# Bayer change from RGGB to GRBG between frames
print("phase change")
segments = [
    {"beats": clean, "regs": writes(bayer=cfa.RGGB)},
    {"beats": ingress.beats_from_image(sensor_frame(truth, cfa.GRBG)), "regs": writes(bayer=cfa.GRBG)},
]
result = top.run(segments)
alone = top.run_block(writes(bayer=cfa.GRBG), [sensor_frame(truth, cfa.GRBG)])
checker.check(result[1]["crc_y"] == alone[0]["crc_y"] and result[1]["frame_count"] == 2, "GRBG frame after RGGB")
first_alone = top.run_block(writes(bayer=cfa.RGGB), [frame])
checker.check(result[0]["crc_y"] == first_alone[0]["crc_y"], "RGGB frame before the change")
checker.check(result[1]["crc_y"] != result[0]["crc_y"], "phase changes the output")

checker.finish()
