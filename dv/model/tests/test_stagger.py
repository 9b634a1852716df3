#!/usr/bin/env python3
# Staggered exposure checks, the HDR path of the block and the HDR test frame

import numpy as np

import model_test
from klt_model import dma, hdr, ingress, regs, testframe, top

SEED = 0x57A6
# Lines ahead at the store's limit, from the input specification's table
LIMITS = {64: (2046, 1022), 640: (202, 100), 1280: (100, 48), 1920: (66, 32), 2560: (48, 22), 3840: (32, 14)}

checker = model_test.Checker("stagger")
rng = np.random.default_rng(SEED)
print(f"seed 0x{SEED:04X}")


def exposures(count, width, height):
    return [rng.integers(0, 4096, (height, width)) for _ in range(count)]


def verdicts(beats, width, height, count):
    return [frame.malformed or ("incomplete" if frame.incomplete else "good")
            for frame in ingress.split(beats, width, height, count)]


def slot_delays(count, offset):
    """Delays of the exposures: the last exposure offset slots behind every longer one."""
    return [0] * (count - 1) + [offset]


def limit_height(count, width, offset):
    """Fewest even lines that reach the store's limit at this offset."""
    rows = ingress.POOL_WORDS[count] // (width // 2)
    return max(2 * rows + 4, offset + 4 + offset % 2)


# Check the offsets in the specification's table
print("offset limits")
for width, limits in LIMITS.items():
    for count, limit in zip((2, 3), limits):
        checker.check(ingress.most_lines_ahead(count, width) == limit,
                      f"W {width}, E {count}: formula gives {ingress.most_lines_ahead(count, width)}")
for width in (640, 3840):
    for count in (2, 3):
        limit = ingress.most_lines_ahead(count, width)
        height = limit_height(count, width, limit + 1)
        images = exposures(count, width, height)
        for offset, expected in ((1, "good"), (limit // 2, "good"), (limit, "good"),
                                 (limit + 1, "stagger store overrun"), (0, "last exposure ahead of a longer one")):
            beats = ingress.staggered_beats(images, slot_delays(count, offset))
            seen = verdicts(beats, width, height, count)
            checker.check(seen == [expected], f"W {width}, E {count}, offset {offset}, H {height}: {seen}")

# Split a good staggered frame back into its exposures
print("split")
width, height = 64, 16
for count in (2, 3):
    images = exposures(count, width, height)
    frames = ingress.split(ingress.staggered_beats(images, [0, 1, 2][:count]), width, height, count)
    checker.check(len(frames) == 1 and frames[0].exposures is not None, f"E {count}: one staggered frame")
    checker.check(all(np.array_equal(a, b) for a, b in zip(frames[0].exposures, images)), f"E {count}: exposures kept")
    frames = ingress.split(ingress.staggered_beats(images, slot_delays(count, 3)), width, height, count)
    checker.check([frame.malformed for frame in frames] == [""], f"E {count}: exposures 1 and 2 in one slot")


def malformed_then_good(name, count, make, expected):
    """A broken frame, then a good one: the first is malformed and the second kept."""
    images = exposures(count, width, height)
    lines = ingress.staggered_lines(images, slot_delays(count, 2))
    broken = make([list(line) for line in lines])
    good = ingress.staggered_beats(images, slot_delays(count, 2))
    seen = verdicts([beat for line in broken for beat in line] + good, width, height, count)
    checker.check(seen == [expected, "good"], f"{name}: {seen}")


def second_sof(lines, exposure):
    """Set SOF on the third line of an exposure."""
    index = [number for number, line in enumerate(lines) if line[0].dest == exposure][2]
    first = lines[index][0]
    lines[index] = [ingress.Beat(first.pixel0, first.pixel1, sof=True, dest=exposure)] + lines[index][1:]
    return lines


def retag(line, dest, first=0):
    return line[:first] + [ingress.Beat(b.pixel0, b.pixel1, b.keep, b.sof, b.last, dest) for b in line[first:]]


# Each malformation aborts exactly one frame
print("malformations")
for count in (2, 3):
    last = count - 1
    malformed_then_good(f"E {count} index E", count,
                        lambda lines: lines[:5] + [retag(lines[5], count)] + lines[6:], "exposure index")
    malformed_then_good(f"E {count} index change mid-line", count,
                        lambda lines: lines[:5] + [retag(lines[5], (lines[5][0].dest + 1) % count, 7)] + lines[6:],
                        "exposure change inside a line")
    malformed_then_good(f"E {count} early exposure 0 SOF", count,
                        lambda lines: lines[:-3], "SOF inside frame")
    malformed_then_good(f"E {count} short line then exposure SOF", count,
                        lambda lines: [lines[0][:-1] + [ingress.Beat(lines[0][-1].pixel0, 0, ingress.KEEP_LANE0,
                                                                      False, True, 0)]] + lines[1:],
                        "line too short")
    malformed_then_good(f"E {count} second SOF of the last exposure", count,
                        lambda lines: second_sof(lines, count - 1), "exposure SOF order")
malformed_then_good("E 3 exposure 2 SOF before exposure 1", 3,
                    lambda lines: [lines[0]] + [line for line in lines[1:] if line[0].dest == 2][:1]
                    + [line for line in lines[1:] if line[0].dest != 2], "exposure SOF order")

# Exposure 1 of a frame is dropped while the checker waits for exposure 0
images = exposures(2, width, height)
stream = ingress.staggered_beats(images, slot_delays(2, 2))
tail = [beat for beat in stream if beat.dest == 1]
seen = verdicts(tail + stream, width, height, 2)
checker.check(seen == ["good"], f"exposure 1 before any exposure 0 SOF is dropped: {seen}")

# One exposure: any index but 0 is malformed, and no SOF but exposure 0's starts a frame
image = rng.integers(0, 4096, (height, width))
plain = ingress.beats_from_image(image)
stray = retag(plain[40:50], 1)
checker.check(verdicts(stray + plain, width, height, 1) == ["good"], "E 1: a tdest 1 SOF-less run is dropped")
bad = plain[:40] + retag(plain[40:41], 1) + plain[41:]
checker.check(verdicts(bad + plain, width, height, 1) == ["exposure index", "good"], "E 1: tdest 1 is malformed")
other_sof = retag(plain, 2)
checker.check(verdicts(other_sof + plain, width, height, 1) == ["good"], "E 1: a tdest 2 frame is dropped")

# Merge before the front end, and the exposure count in the record
print("block")
for count in (1, 2, 3):
    writes = regs.hdr_writes(count, black=[[16, 17, 18, 19]] * 3, ratio=(0x1000, 0x4000), low=(1500, 2000),
                             high=(3000, 3500), saturation=(4000, 4000))
    writes.update({0x100: width | height << 16, 0x620: 0x3000})
    images = exposures(count, width, height)
    beats = ingress.staggered_beats(images, slot_delays(count, 2)) if count > 1 else ingress.beats_from_image(images[0])
    results = top.run([{"beats": beats + beats, "regs": writes}])
    cfg = regs.decode(regs.image(writes))
    checker.check(len(results) == 2 and not any(result["aborted"] for result in results), f"E {count}: two frames")
    merged = hdr.merge(images, cfg["hdr"])
    checker.check(np.array_equal(results[0]["planes"]["merged"], merged), f"E {count}: merged frame")
    checker.check(results[0]["record_fields"]["exposures"] == count, f"E {count}: record word 0x18 [29:28]")
    word = int(np.frombuffer(results[0]["record"][0x18:0x1C], dtype="<u4")[0])
    checker.check(word == dma.geometry_word(width, height, count), f"E {count}: record word 0x{word:08x}")
    if count > 1:
        expected = top.pipeline(images, cfg, regs.shading_reset(), regs.gamma_reset())
        checker.check(np.array_equal(results[0]["planes"]["linear"], expected["linear"]), f"E {count}: linear input")
        checker.check(cfg["frontend"]["linear_input"] == 1, f"E {count}: linear input set")
    broken = beats[:100] + beats[200:] + beats
    results = top.run([{"beats": broken, "regs": writes}])
    checker.check([result["aborted"] for result in results] == [True, False], f"E {count}: abort then good")
    checker.check(results[0]["record_fields"]["exposures"] == count, f"E {count}: aborted record exposure count")

# Staggered test frames pass the stagger rules at every width
print("test frame")
for width in LIMITS:
    for count in (2, 3):
        images = testframe.exposures(testframe.LFSR, width, 20, 0, count)
        beats = ingress.staggered_beats(images, testframe.delays(count))
        seen = verdicts(beats, width, 20, count)
        checker.check(seen == ["good"], f"test frame W {width}, E {count}: {seen}")
images = testframe.exposures(testframe.RAMP, 64, 16, 0, 3)
checker.check(images[2][5, 2] == images[0][5, 0] and images[1][3, 0] == images[0][3, 63], "exposures shift right")
writes = regs.hdr_writes(2, ratio=(0x800, 0x100))
writes.update({0x108: testframe.CHECKER})
result = top.run([{"test": True, "beats": [], "regs": writes}])[0]
cfg = regs.decode(regs.image(writes))
merged = hdr.merge(testframe.exposures(testframe.CHECKER, 64, 16, 0, 2), cfg["hdr"])
checker.check(np.array_equal(result["planes"]["merged"], merged), "test frame goes through the merge")
checker.check(result["record_fields"]["exposures"] == 2 and result["test"], "test frame record")

checker.finish()
