#!/usr/bin/env python3
# Noise filter in the whole-block model: reference rule, base sets and reads from memory

import numpy as np

import model_test
import klt_images  # noqa: I001
from klt_model import cfa, curves, dma, ingress, regs, tnr, top

WIDTH, HEIGHT = 64, 16
NV12, P010 = dma.FMT_NV12, dma.FMT_P010
Y_BASE, UV_BASE = 0x0010_0000, 0x0020_0000
Y_BASE2, UV_BASE2 = 0x0050_0000, 0x0060_0000
META_BASE = 0x0030_0000
STRIDE = 0x100
NOISE = 0.01

checker = model_test.Checker("tnr top")


def writes(width=WIDTH, height=HEIGHT, fmt=NV12, enable=True, alternate=True, table=None, chroma=True,
           bases=(Y_BASE, UV_BASE, Y_BASE2, UV_BASE2), strides=(STRIDE, STRIDE), strength=0, pattern=1):
    """Register writes of a small frame with the filter and its base sets."""
    out = curves.registers()
    out.update({0x100: height << 16 | width, 0x108: pattern, 0x600: bases[0], 0x608: bases[1], 0x610: strides[0],
                0x614: strides[1], 0x620: META_BASE, regs.DMA_CTRL: fmt})
    regs.alternate_writes(out, bases[2], bases[3], alternate)
    table = [32, 40, 64, 96, 160, 224] + [256] * 11 if table is None else table
    out.update(regs.tnr_writes(table, table, shift=2, enable=enable, chroma_enable=chroma))
    if strength:
        out.update(regs.tone_writes(width, height, strength=strength))
    return out


def frames(count, width=WIDTH, height=HEIGHT, seed=1):
    """Raw frames of a still ramp with fresh sensor noise in each."""
    rng = np.random.default_rng(seed)
    truth = cfa.mosaic(klt_images.quantize(klt_images.noisy_ramp(width, height, sigma=0.0)), cfa.RGGB)
    inverse = curves.companding_inverse(curves.SENSOR_DEC_KNEES)
    out = []
    for _ in range(count):
        noisy = np.clip(np.rint(truth + rng.normal(0.0, NOISE * klt_images.FULL_SCALE, truth.shape)), 0,
                        klt_images.FULL_SCALE).astype(np.int64)
        out.append(np.asarray(inverse(noisy << curves.LINEAR_SHIFT), dtype=np.int64))
    return out


def beats(images):
    return [beat for image in images for beat in ingress.beats_from_image(image)]


def used(results):
    return [result["ref_used"] for result in results]


def reasons(results):
    return [result["ref_reason"] for result in results]


def record_bits(result):
    fields = result["record_fields"]
    return fields["ref_used"], fields["ref_failed"]


def run(plan, **options):
    """Model run of (register writes, frame count) steps, each a commit before its frames."""
    segments, start = [], 0
    for step_writes, count in plan:
        size = step_writes[0x100]
        images = frames(count, size & 0xFFF, size >> 16, seed=1 + start)
        segments.append({"beats": beats(images), "regs": step_writes})
        start += count
    return top.run(segments, **options)


def bases_of(result):
    return result["y_base"], result["uv_base"]


# Register fields
print("registers")
cfg = regs.decode(regs.image())
checker.check(cfg["tnr"]["enable"] == 0 and cfg["tnr"]["luma_table"] == [256] * 17
              and cfg["tnr"]["chroma_table"] == [256] * 17, "reset: enable clear, tables of 256")
checker.check(cfg["dma"]["alternate"] == 0 and cfg["dma"]["y_base2"] == 0, "reset: no alternation, set 1 at 0")
table = [3 * n + 1 for n in range(17)]
image = regs.image(regs.tnr_writes(table, [511 - n for n in range(17)], shift=5, chroma_enable=False))
checker.check(image[0xA00] == 0x51 and image[0xA04] == 0x0004_0001 and image[0xA24] == 49
              and image[0xA28] == 0x01FE_01FF, "TNR_CTRL and the first table words")
cfg = regs.decode(image)
checker.check(cfg["tnr"] == {"enable": 1, "chroma_enable": 0, "shift": 5, "luma_table": table,
                             "chroma_table": [511 - n for n in range(17)]}, "tables and fields decode")
alternated = regs.alternate_writes({regs.DMA_CTRL: 3}, 0x12_3456_7890, 0xAB_CDEF_0010)
cfg = regs.decode(regs.image(alternated))["dma"]
checker.check(alternated[regs.DMA_CTRL] == 7 and cfg["alternate"] == 1 and cfg["format"] == 1
              and cfg["stats_enable"] == 1, "ALTERNATE beside format and STATS")
checker.check(cfg["y_base2"] == 0x12_3456_7890 and cfg["uv_base2"] == 0xAB_CDEF_0010, "second set, high bytes")
checker.check(dma.write_set({"alternate": 1, "y_base": 1, "uv_base": 2, "y_base2": 3, "uv_base2": 4}, 7) == (3, 4)
              and dma.write_set({"alternate": 0, "y_base": 1, "uv_base": 2, "y_base2": 3, "uv_base2": 4}, 7)
              == (1, 2), "odd frame writes set 1 only under alternation")

# Record word 0x18
word = dma.geometry_word(64, 16, 1, ref_used=True, ref_failed=True)
checker.check(word == 0xD010_0040, f"word 0x18 with both reference bits, got {word:08x}")
fields = dma.parse_record(dma.record_bytes(5, 0, 1, 2, 0, 0, 64, 16, ref_used=True))
checker.check(fields["ref_used"] == 1 and fields["ref_failed"] == 0 and fields["exposures"] == 1
              and fields["height"] == 16, "parse_record splits word 0x18")
checker.check(dma.record_from_fields(fields) == dma.record_bytes(5, 0, 1, 2, 0, 0, 64, 16, ref_used=True),
              "record bytes from fields keep the reference bits")

# Filter off: alternation alone only moves the planes
print("filter off")
plain = run([(writes(enable=False, alternate=False), 4)])
alternating = run([(writes(enable=False), 4)])
no_alternation = run([(writes(alternate=False), 4)])
checker.check(used(plain) == [0] * 4 and used(no_alternation) == [0] * 4, "no reference without both bits")
checker.check([r["record"] for r in plain] == [r["record"] for r in alternating]
              == [r["record"] for r in no_alternation], "same records with enable or alternation alone")
checker.check([bases_of(r) for r in alternating] == [(Y_BASE2, UV_BASE2), (Y_BASE, UV_BASE)] * 2,
              "odd frames write set 1, even frames set 0")
checker.check(all(bases_of(r) == (Y_BASE, UV_BASE) for r in plain), "every frame writes set 0 without alternation")
checker.check(reasons(plain)[0] == "TNR_CTRL.ENABLE clear" and reasons(no_alternation)[1] == "DMA_CTRL.ALTERNATE clear",
              "the reasons name the bit")
checker.check(all(r["writes"][0][0] == Y_BASE for r in plain), "the first write is row 0 of the Y plane")

# Filtered frames: the reference is the previous frame as memory holds it
print("filtered frames")
for fmt in (NV12, P010):
    results = run([(writes(fmt=fmt), 4)])
    checker.check(used(results) == [0, 1, 1, 1], f"format {fmt}: reference from frame 2 on")
    checker.check(reasons(results)[0] == "no frame since the last start or recovery",
                  f"format {fmt}: first frame's reason")
    checker.check([record_bits(r) for r in results] == [(0, 0), (1, 0), (1, 0), (1, 0)],
                  f"format {fmt}: record bits 30 and 31")
    for previous, result in zip(results, results[1:]):
        count = result["frame_count"]
        checker.check(result["reference"][0] == previous["y_rows"] and result["reference"][1] == previous["uv_rows"],
                      f"format {fmt}, frame {count}: reads the rows that frame {count - 1} wrote")
        checker.check(tuple(result["reference"][2]) == (previous["crc_y"], previous["crc_uv"]),
                      f"format {fmt}, frame {count}: compares with frame {count - 1}'s record CRCs")
        settings = regs.decode(regs.image(writes(fmt=fmt)))["tnr"]
        luma, chroma = tnr.run(result["planes"]["luma"], result["planes"]["chroma"], settings, fmt,
                               (previous["y_rows"], previous["uv_rows"]))
        checker.check(result["y_rows"] == dma.plane_rows(luma, chroma, fmt)[0], f"format {fmt}, frame {count}: "
                      "the planes are the unit's output")
    unfiltered = run([(writes(fmt=fmt, enable=False), 4)])
    checker.check(all(a["crc_y"] != b["crc_y"] for a, b in zip(results[1:], unfiltered[1:])),
                  f"format {fmt}: filtering changes every frame after the first")
    checker.check(results[0]["record"] == unfiltered[0]["record"], f"format {fmt}: frame 1 passes through")

# A table of 0 copies the reference, so every frame repeats the first one's planes
copies = run([(writes(table=[0] * 17), 4)])
checker.check(len({(r["crc_y"], r["crc_uv"]) for r in copies}) == 1, "table 0: every frame repeats frame 1")
copies = run([(writes(table=[0] * 17, chroma=False), 3)])
checker.check(copies[2]["crc_y"] == copies[0]["crc_y"] and copies[2]["crc_uv"] != copies[0]["crc_uv"],
              "table 0 with CHROMA clear: luma repeats, chroma follows the input")

# Each condition of the rule false on its own, with the frame after it filtered again
print("each condition alone")
on = writes()
KEY = "geometry, format, strides or bases changed"
cases = {
    "enable": (writes(enable=False), "TNR_CTRL.ENABLE clear", 1),
    "alternation": (writes(alternate=False), "DMA_CTRL.ALTERNATE clear", 0),
    "width": (writes(width=80), KEY, 0),
    "height": (writes(height=18), KEY, 0),
    "format": (writes(fmt=P010), KEY, 0),
    "luma stride": (writes(strides=(STRIDE + 16, STRIDE)), KEY, 0),
    "chroma stride": (writes(strides=(STRIDE, STRIDE + 16)), KEY, 0),
    "Y_BASE": (writes(bases=(Y_BASE + 0x1000, UV_BASE, Y_BASE2, UV_BASE2)), KEY, 0),
    "UV_BASE": (writes(bases=(Y_BASE, UV_BASE + 0x1000, Y_BASE2, UV_BASE2)), KEY, 0),
    "Y_BASE2": (writes(bases=(Y_BASE, UV_BASE, Y_BASE2 + 0x1000, UV_BASE2)), KEY, 0),
    "UV_BASE2": (writes(bases=(Y_BASE, UV_BASE, Y_BASE2, UV_BASE2 + 0x1000)), KEY, 0),
}

# Frame 4 takes the change and frame 5 the set back, which is a change of its own but for the enable
for name, (changed, reason, fifth) in cases.items():
    results = run([(on, 3), (changed, 1), (on, 2)])
    wanted = [0, 1, 1, 0, fifth, 1]
    checker.check(used(results) == wanted and reasons(results)[3] == reason,
                  f"{name}: frames {used(results)}, reason {reasons(results)[3]!r}")

# The rule does not look at other registers or at the previous frame's enable
others = dict(on)
others.update(regs.tnr_writes([128] * 17, [64] * 17, shift=4))
others[0x400] = 0x0F00
results = run([(on, 2), (others, 2)])
checker.check(used(results) == [0, 1, 1, 1], "tables, shift and colour matrix changed: reference kept")
results = run([(writes(enable=False), 2), (on, 2)])
checker.check(used(results) == [0, 0, 1, 1], "enable set alone with alternation on: reference at once")

# Frame n - 1 malformed, or aborted by a bus error
images = frames(5)
clean = [ingress.beats_from_image(image) for image in images]
short = ingress.short_line(clean[2], 5, WIDTH)[: ingress.line_start(6, WIDTH)]
results = top.run([{"beats": clean[0] + clean[1] + short + clean[3] + clean[4], "regs": on}])
checker.check(used(results) == [0, 1, 1, 0, 1] and results[2]["aborted"] and results[2]["record_fields"]["ref_used"],
              f"malformed frame 3 is granted with a reference and leaves frame 4 none: {used(results)}")
checker.check(reasons(results)[3] == "frame n - 1 did not end normally", "malformed: reason")
results = run([(on, 5)], aborted={3: top.FLT_BUS_ERROR})
fields = results[2]["record_fields"]
checker.check(fields["status"] & 0x7F == dma.ST_ABORTED | dma.ST_BUS_ERROR and fields["faults"] == top.FLT_BUS_ERROR
              and fields["ref_used"] == 1 and fields["ref_failed"] == 0, "read error: aborted and bus error")
checker.check(used(results) == [0, 1, 1, 0, 1] and results[2]["writes"] == [], "read error: next frame has none")
results = run([(on, 4)], aborted={2: (top.FLT_READ_ORDER, dma.ST_ABORTED | dma.ST_RECOVERY)}, restarted={3})
checker.check(used(results) == [0, 1, 0, 1] and results[1]["record_fields"]["status"] & 0x7F == 9,
              "recovery: the frame after it has no reference")
checker.check(reasons(results)[2] == "no frame since the last start or recovery", "recovery: reason")

# N1: alternation and the enable switched on in one commit, at an even and at an odd frame
print("switch-on in one commit")
off = writes(enable=False, alternate=False)
for first, parity in ((4, "even"), (3, "odd")):
    results = run([(off, first - 1), (on, 3)])
    count = results[first - 1]["frame_count"]
    checker.check(count == first and used(results) == [0] * first + [1, 1],
                  f"{parity} frame {count}: no reference, then filtered: {used(results)}")
    checker.check(reasons(results)[first - 1] == "frame n - 1 granted without alternation", f"{parity}: reason")
    checker.check(bases_of(results[first - 1]) == ((Y_BASE, UV_BASE) if first % 2 == 0 else (Y_BASE2, UV_BASE2)),
                  f"{parity}: the switch-on frame writes its parity's set")
    checker.check(results[first]["reference"][0] == results[first - 1]["y_rows"], f"{parity}: next frame reads it")

# Alternation in both sets: a byte changed in the set a frame does not read leaves it alone
print("reads by set")
results = run([(on, 6)], pokes=[(1, Y_BASE + 5, 0x11), (2, Y_BASE + STRIDE + 3, 0x22), (5, Y_BASE2 + 7, 0x33)])
checker.check([record_bits(r) for r in results] == [(0, 0), (1, 0), (1, 1), (0, 0), (1, 0), (1, 1)],
              f"set 0 changed after frame 1 and 2, set 1 after frame 5: {[record_bits(r) for r in results]}")
checker.check(results[2]["reference"][0][1][3] == 0x22 and results[5]["reference"][0][0][7] == 0x33,
              "the changed bytes are read in the odd frame from set 0 and in the even frame from set 1")

# A byte changed between frames
print("changed byte")
for fmt in (NV12, P010):
    base = writes(fmt=fmt, table=[0] * 17)
    row, column = 6, 9
    plane_bytes = tnr.row_bytes(WIDTH, fmt)
    address = Y_BASE2 + row * STRIDE + column * (plane_bytes // WIDTH) + (plane_bytes // WIDTH) - 1
    clean = run([(base, 5)])
    poked = run([(base, 5)], pokes=[(3, address, 0x5A)])
    checker.check(all(a["record"] == b["record"] for a, b in zip(clean[:3], poked[:3])), f"format {fmt}: frames 1-3")
    fourth = poked[3]["record_fields"]
    checker.check(fourth["ref_used"] == 1 and fourth["ref_failed"] == 1 and fourth["faults"] == top.FLT_REF_CRC
                  and fourth["status"] & 0x7F == 0, f"format {fmt}: frame 4 reference failed, REF_CRC, not aborted")
    expected = bytearray(b"".join(clean[2]["y_rows"]))
    expected[row * plane_bytes + column * (plane_bytes // WIDTH) + (plane_bytes // WIDTH) - 1] = 0x5A
    if fmt == P010:
        expected = bytearray(tnr.pack(tnr.unpack(bytes(expected), fmt), fmt))
    checker.check(b"".join(poked[3]["y_rows"]) == bytes(expected), f"format {fmt}: table 0 copies the changed byte")
    checker.check(poked[3]["crc_y"] != clean[3]["crc_y"] and poked[3]["crc_uv"] == clean[3]["crc_uv"],
                  f"format {fmt}: only the luma plane changes")
    checker.check(used(poked) == [0, 1, 1, 1, 0] and reasons(poked)[4] == "frame n - 1's reference failed",
                  f"format {fmt}: frame 5 has no reference")

# Known-answer test sequence: the second frame against the first, live frames on their own
print("test sequence")
paired = writes(strength=256)
segments = [{"beats": beats(frames(2)), "regs": paired}, {"test": True, "beats": []},
            {"beats": beats(frames(2, seed=3))}]
results = top.run(segments)
checker.check([r["test"] for r in results] == [False, False, True, True, False, False], "two test frames")
checker.check(used(results) == [0, 1, 0, 1, 0, 1], f"second test frame and second live frame filtered: "
              f"{used(results)}")
checker.check(reasons(results)[2] == reasons(results)[4] == "a test frame on one side only", "test: reasons")
checker.check(results[3]["reference"][0] == results[2]["y_rows"], "the second test frame reads the first")
alone = top.run([{"test": True, "beats": [], "regs": paired}])
checker.check([r["crc_y"] for r in alone] == [r["crc_y"] for r in results[2:4]]
              and used(alone) == [0, 1], "the sequence alone gives the same CRCs")
single = top.run([{"beats": beats(frames(2)), "regs": writes()}, {"test": True, "beats": []},
                  {"beats": beats(frames(2, seed=3))}])
checker.check([r["test"] for r in single] == [False, False, True, True, False, False]
              and used(single) == [0, 1, 0, 1, 0, 1],
              f"at strength 0 the filter with alternation still asks for a pair: {used(single)}")

checker.finish()
