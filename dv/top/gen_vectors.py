#!/usr/bin/env python3
# Top-level test vectors from the reference model

import functools
import os
import sys
import zlib

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))
sys.path.insert(0, os.path.join(HERE, "..", "tb"))

from klt_model import cfa, curves, dma, ingress, regs, top  # noqa: E402
import grid_lineage  # noqa: E402
import klt_images  # noqa: E402
import vector_tests  # noqa: E402

Y_BASE = 0x0010_0000
UV_BASE = 0x0020_0000
META_BASE = 0x0030_0000
STATS_BASE = 0x0040_0000
STRIDE_PAD = 32
STATS_BYTES = 4096

# Plane, statistics and record bases of full-size frames, 256 MB apart
FULL_RATE_BASES = (0x1000_0000, 0x2000_0000, 0x3000_0000, 0x3001_0000)

FLT_BUS_ERROR = 1 << 5
FLT_BUS_TIMEOUT = 1 << 6
RESP_LIMIT = 2000
FLT_PROGRESS = 1 << 8
PROGRESS_LIMIT = 4000
IMAGE_NAMES = ("zone_colour", "edges", "noise", "fence_v3p5", "zone_grey", "fence_d4")

# Statistics block expectation in expect.txt
STATS_NONE = 0
STATS_WRITTEN = 1

# Full-rate frames, drawn without oversampling to keep the generator quick
FULL_RATE_IMAGES = (klt_images.noisy_ramp, klt_images.colour_edges)

# Full-width frames: the cascade reaches 9 rows (front end 2, green 3,
# colour difference 3 and 1), so 32 rows leave untouched rows between the
# mirrored ones
WIDE_HEIGHT = 32
WIDE_SHORT_LINE = 10
SUSTAINED_FRAMES = 48

# Frame sizes of the commit-every-frame runs. The widths never grow, so the
# gap after a frame, taken from its own width, is the least blanking of
# either frame at the boundary.
COMMIT_SIZES = ((1008, 16),) * 4 + ((720, 16),) * 2 + ((656, 16),) * 2 + ((512, 16),) * 2 + ((512, 48),) * 2
COMMIT_STATS = (48, 1, 0x3000)


def register_set(width, height, bayer, p010=False, full_range=True, gamma=None, stats=None,
                 bases=(Y_BASE, UV_BASE, STATS_BASE, META_BASE), stride=None):
    """Register writes over reset and the gamma LUT of one configuration.

    stats is None for no statistics block, else (zone width, zone height,
    clip level). bases gives the Y, UV, statistics and record bases. stride
    sets both plane strides, which are otherwise the row bytes and a pad.
    """
    y_base, uv_base, stats_base, meta_base = bases
    row_bytes = 2 * width if p010 else width
    if stride is None:
        stride = row_bytes + STRIDE_PAD
    writes = curves.registers()
    writes.update(
        {
            0x100: width | height << 16,
            0x104: bayer,
            0x430: (1 if gamma is not None else 0) | (2 if full_range else 0),
            0x600: y_base,
            0x608: uv_base,
            0x610: stride,
            0x614: stride,
            0x620: meta_base,
            0x628: 1 if p010 else 0,
        }
    )
    if stats is not None:
        zone_w, zone_h, clip = stats
        writes.update({0x500: zone_w | zone_h << 8, 0x504: clip, 0x618: stats_base})
        writes[0x628] |= 2
    return {"regs": writes, "gamma": gamma}


def gamma_curve():
    """A square-root gamma LUT, far from the identity."""
    entries = np.arange(1024)
    return np.rint(4095 * np.sqrt(entries / 1023)).astype(np.int64)


def frame(set_index, image, malformation=None, bus_error=False, bus_timeout=False, stall=False,
          stats_error=False, start=False):
    """One input frame; stats_error puts SLVERR on the last statistics burst.

    start marks the first frame after a STOP and a new START, which the
    tone unit sees as a new run.
    """
    return {
        "set": set_index,
        "image": image,
        "malformation": malformation,
        "bus_error": bus_error,
        "bus_timeout": bus_timeout,
        "stall": stall,
        "stats_error": stats_error,
        "start": start,
    }


def scenarios():
    """Configurations and input frames of every top-level test, in send order."""
    tests = {}

    sizes = ((64, 16), (128, 32), (256, 16), (96, 24))
    for name, p010 in (("frames_nv12", False), ("frames_p010", True)):
        sets = [
            register_set(width, height, phase, p010=p010, full_range=phase % 2 == 0)
            for phase, (width, height) in enumerate(sizes)
        ]
        tests[name] = {"sets": sets, "frames": [frame(index, index) for index in range(len(sets))]}

    tests["back_to_back_commit"] = {
        "sets": [register_set(64, 16, cfa.RGGB), register_set(64, 16, cfa.GRBG)],
        "frames": [frame(0, 0), frame(1, 1)],
    }

    tests["minimum_blanking"] = {
        "sets": [register_set(64, 16, cfa.RGGB)],
        "frames": [frame(0, index) for index in range(6)],
    }

    # The frame after STOP and START is the first of a new tone run
    tests["requests_meet"] = {
        "sets": [register_set(64, 16, cfa.RGGB)],
        "frames": [frame(0, 0)] + [frame(0, index, start=index == 1) for index in range(1, 6)],
    }

    tests["reset_midframe"] = {
        "sets": [register_set(64, 16, cfa.GBRG)],
        "frames": [frame(0, 0)],
    }

    tests["short_line_sof"] = {
        "sets": [register_set(64, 16, cfa.RGGB)],
        "frames": [frame(0, 0, ("short", 5)), frame(0, 1)],
    }

    tests["slverr_last_burst"] = {
        "sets": [register_set(128, 16, cfa.BGGR)],
        "frames": [frame(0, 0, bus_error=True), frame(0, 1), frame(0, 2, bus_error=True), frame(0, 3)],
    }

    tests["staging_rewrite"] = {
        "sets": [
            register_set(256, 32, cfa.RGGB, full_range=True),
            register_set(256, 32, cfa.GRBG, full_range=False, gamma=gamma_curve()),
            register_set(256, 32, cfa.BGGR, p010=True, full_range=True),
        ],
        "frames": [frame(0, 0), frame(1, 1), frame(1, 2)],
    }

    tests["abort_early"] = {
        "sets": [register_set(64, 16, cfa.GRBG)],
        "frames": [frame(0, 0), frame(0, 1, ("short", 3)), frame(0, 2)],
    }

    tests["fault_latency"] = {
        "sets": [register_set(64, 16, cfa.RGGB)],
        "frames": [frame(0, 0, bus_error=True), frame(0, 1), frame(0, 2, ("long", 6)), frame(0, 3)],
    }
    timeout_set = register_set(64, 16, cfa.GBRG)
    timeout_set["regs"][0x62C] = RESP_LIMIT
    tests["bvalid_withheld"] = {
        "sets": [timeout_set],
        "frames": [frame(0, 0, bus_timeout=True), frame(0, 1)],
    }

    stall_set = register_set(64, 16, cfa.RGGB)
    stall_set["regs"][0x70C] = PROGRESS_LIMIT
    tests["midline_stall"] = {
        "sets": [stall_set],
        "frames": [frame(0, 0, stall=True), frame(0, 1), frame(0, 2)],
    }

    # Statistics: zones that cover part of the frame, all of it or none of it
    zoning = ((4, 1, 0x3000), (8, 2, 0x3FFF), (0, 4, 0), (5, 3, 0x2000))
    for name, p010 in (("stats_nv12", False), ("stats_p010", True)):
        sets = [
            register_set(width, height, phase, p010=p010, full_range=phase % 2 == 1, stats=zones)
            for phase, ((width, height), zones) in enumerate(zip(sizes, zoning))
        ]
        tests[name] = {"sets": sets, "frames": [frame(index, index) for index in range(len(sets))]}

    tests["stats_phase_change"] = {
        "sets": [
            register_set(64, 16, cfa.RGGB, stats=(4, 1, 0x3800)),
            register_set(64, 16, cfa.GRBG, stats=(4, 1, 0x3800)),
        ],
        "frames": [frame(0, 0), frame(1, 1)],
    }

    tests["stats_back_to_back"] = {
        "sets": [register_set(64, 16, cfa.GBRG, stats=(4, 1, 0x3000))],
        "frames": [frame(0, index) for index in range(6)],
    }

    # Long enough for a backlog at the grant to reach the buffer's size
    tests["sustained_minimum_blanking"] = {
        "sets": [register_set(64, 16, cfa.GBRG, stats=(4, 1, 0x3000))],
        "frames": [frame(0, index) for index in range(SUSTAINED_FRAMES)],
    }

    tests["stats_abort"] = {
        "sets": [register_set(64, 16, cfa.RGGB, p010=True, stats=(4, 1, 0x3000))],
        "frames": [frame(0, 0), frame(0, 1, ("short", 3)), frame(0, 2)],
    }

    tests["stats_slverr"] = {
        "sets": [register_set(128, 16, cfa.BGGR, stats=(8, 1, 0x3000))],
        "frames": [frame(0, 0, stats_error=True), frame(0, 1)],
    }

    # Full width, with enough rows for mirrored rows at the top and bottom
    # and untouched rows between them
    for name, p010 in (("wide_nv12", False), ("wide_p010", True)):
        tests[name] = {
            "sets": [
                register_set(3840, WIDE_HEIGHT, cfa.GRBG, p010=p010, full_range=True),
                register_set(3840, WIDE_HEIGHT, cfa.BGGR, p010=p010, full_range=False,
                             gamma=gamma_curve()),
            ],
            "frames": [frame(0, 0), frame(1, 1)],
        }

    tests["wide_short_line_commit"] = {
        "sets": [
            register_set(3840, WIDE_HEIGHT, cfa.RGGB),
            register_set(3840, WIDE_HEIGHT, cfa.RGGB, p010=True, full_range=False,
                         gamma=gamma_curve()),
        ],
        "frames": [frame(0, 0, ("short", WIDE_SHORT_LINE)), frame(1, 1), frame(1, 2)],
    }
    tests["commit_every_frame"] = commit_every_frame(gamma_changes=False)
    tests["commit_every_frame_gamma"] = commit_every_frame(gamma_changes=True)
    return tests


def commit_every_frame(gamma_changes):
    """One set a frame, each differing from the one before in one register.

    The register is FRAME_SIZE where the size changes and else one of a
    white-balance gain, the Bayer phase and COLOR_CTRL.FULL_RANGE in turn.
    With gamma_changes the gamma table is on and each set also changes one
    of its words.
    """
    widths = [width for width, _ in COMMIT_SIZES]
    if widths != sorted(widths, reverse=True):
        raise ValueError("the widths of a commit run must never grow")
    stride = max(widths) + STRIDE_PAD
    width, height = COMMIT_SIZES[0]
    gamma = gamma_curve() if gamma_changes else None
    sets = [register_set(width, height, cfa.RGGB, gamma=gamma, stats=COMMIT_STATS, stride=stride)]
    for index in range(1, len(COMMIT_SIZES)):
        writes = dict(sets[-1]["regs"])
        width, height = COMMIT_SIZES[index]
        if COMMIT_SIZES[index] != COMMIT_SIZES[index - 1]:
            writes[0x100] = width | height << 16
        elif index % 3 == 0:
            offset = 0x210 + 4 * (index % 4)
            writes[offset] = writes.get(offset, 0x1000) ^ 0x0300
        elif index % 3 == 1:
            writes[0x104] = (writes[0x104] + 1) % 4
        else:
            writes[0x430] ^= 2

        # Change one entry of the gamma table, which is one word of the table
        if gamma_changes:
            gamma = sets[-1]["gamma"].copy()
            entry = 300 + 61 * index
            gamma[entry] ^= 0x20
        sets.append({"regs": writes, "gamma": gamma})
    return {
        "sets": sets,
        "frames": [frame(index, index) for index in range(len(sets))],
        "changes": 2 if gamma_changes else 1,
    }


def full_rate_scenarios():
    """The two full-rate runs, outside the regular list."""
    tests = {}
    for name, p010 in (("full_rate_p010", True), ("full_rate_nv12", False)):
        tests[name] = {
            "sets": [
                register_set(3840, 2160, cfa.RGGB, p010=p010, full_range=True,
                             stats=(240, 180, 0x3F00), bases=FULL_RATE_BASES),
                register_set(3840, 2160, cfa.RGGB, p010=p010, full_range=False,
                             gamma=gamma_curve(), stats=(200, 150, 0x3000),
                             bases=FULL_RATE_BASES),
            ],
            "frames": [frame(0, 0), frame(1, 1)],
            "full_rate": True,
        }
    return tests


@functools.lru_cache(maxsize=4)
def image_set(width, height):
    return klt_images.image_set(width, height)


def raw_frame(set_entry, image_index, full_rate=False):
    """12-bit companded mosaic of one image of the project's set."""
    geom = regs.decode(regs.image(set_entry["regs"]))["geom"]
    if full_rate:
        draw = FULL_RATE_IMAGES[image_index % len(FULL_RATE_IMAGES)]
        truth = klt_images.quantize(draw(geom["width"], geom["height"]))
    else:
        images = image_set(geom["width"], geom["height"])
        truth = images[IMAGE_NAMES[image_index % len(IMAGE_NAMES)]]
    mosaic = cfa.mosaic(truth, geom["bayer"])
    inverse = curves.companding_inverse(curves.SENSOR_DEC_KNEES)
    return np.asarray(inverse(mosaic << curves.LINEAR_SHIFT), dtype=np.int64), geom


def beats_of(raw, geom, malformation):
    beats = ingress.beats_from_image(raw)
    if malformation is None:
        return beats
    kind, line = malformation
    if kind == "short":
        # The next SOF follows at once
        beats = ingress.short_line(beats, line, geom["width"])
        return ingress.truncate(beats, line + 1, geom["width"])
    if kind == "long":
        return ingress.long_line(beats, line, geom["width"])
    raise ValueError(f"unknown malformation {kind}")


def write_bytes(path, data):
    with open(path, "w") as out:
        out.write("".join(f"{byte:02x}\n" for byte in data))


def record_bytes(fields):
    """The 32 record bytes of a set of record fields."""
    words = [
        fields["frame_count"],
        fields["status"],
        fields["crc_y"],
        fields["crc_uv"],
        fields["corrected"],
        fields["faults"],
        dma.geometry_word(fields["width"], fields["height"], fields.get("exposures", 1)),
        fields["crc_stats"],
    ]
    return np.array([word & 0xFFFF_FFFF for word in words], dtype="<u4").tobytes()


def statistics_block(result, cfg):
    """The model's statistics block of a completed frame with DMA_CTRL.STATS set."""
    block = result.get("stats")
    if block is None:
        raise RuntimeError(f"the model wrote no statistics block for frame {result['frame_count']}")
    block = bytes(block)
    if len(block) != STATS_BYTES:
        raise RuntimeError(f"the model's statistics block has {len(block)} bytes")
    crc = zlib.crc32(block)
    if result["record_fields"].get("crc_stats") != crc:
        raise RuntimeError(f"the model's record word 0x1C does not match its block (frame "
                           f"{result['frame_count']})")
    return block


def write_expectation(directory, listing, slot, result, cfg, fields, aborted, block=None,
                      planes=True):
    """Expected planes, statistics block and record of one granted frame.

    fields are the record fields as the frame must show them; block is the
    statistics block that the frame must write, or None. With planes False
    only the record's CRCs are checked, so the plane bytes are not written.
    """
    geom, dma_cfg = cfg["geom"], cfg["dma"]
    if aborted:
        fields["crc_y"] = 0
        fields["crc_uv"] = 0
    elif planes:
        write_bytes(os.path.join(directory, f"y_{slot}.hex"), b"".join(result["y_rows"]))
        write_bytes(os.path.join(directory, f"uv_{slot}.hex"), b"".join(result["uv_rows"]))
    if block is not None:
        write_bytes(os.path.join(directory, f"stats_{slot}.hex"), block)
    write_bytes(os.path.join(directory, f"rec_{slot}.hex"), record_bytes(fields))
    stats_flag = STATS_NONE if block is None else STATS_WRITTEN
    listing.write(
        f"{slot} {result['frame_count']:08x} {int(aborted)} {dma_cfg['format']} "
        f"{geom['width']} {geom['height']} {dma_cfg['y_base']:010x} {dma_cfg['y_stride']} "
        f"{dma_cfg['uv_base']:010x} {dma_cfg['uv_stride']} {result['record_address']:010x} "
        f"{stats_flag} {dma_cfg['stats_base']:010x}\n"
    )


def register_lines(entry, offsets):
    """(offset, value) of the register words and gamma words of one set."""
    image = regs.image(entry["regs"])
    lines = [(offset, image.get(offset, 0)) for offset in offsets]
    if entry["gamma"] is not None:
        lines += sorted(regs.gamma_words(entry["gamma"]).items())
    return lines


def write_test(directory, test):
    sets = test["sets"]
    full_rate = test.get("full_rate", False)

    # Write every register that any set writes, so staging equals the model's image
    offsets = sorted(set().union(*(entry["regs"] for entry in sets)))
    for index, entry in enumerate(sets):
        with open(os.path.join(directory, f"regs_{index}.txt"), "w") as out:
            out.write("".join(f"{offset:04x} {value:08x}\n" for offset, value in register_lines(entry, offsets)))

    # Words that differ from the set before, for a host that commits every frame
    if "changes" in test:
        for index in range(1, len(sets)):
            before = set(register_lines(sets[index - 1], offsets))
            changed = [line for line in register_lines(sets[index], offsets) if line not in before]
            if len(changed) != test["changes"]:
                raise RuntimeError(f"set {index} changes {len(changed)} words, not {test['changes']}")
            with open(os.path.join(directory, f"changes_{index}.txt"), "w") as out:
                out.write("".join(f"{offset:04x} {value:08x}\n" for offset, value in changed))

    # Input frames and model segments, a list of them for each START
    runs = []
    with open(os.path.join(directory, "frames.txt"), "w") as listing:
        for index, item in enumerate(test["frames"]):
            entry = sets[item["set"]]
            raw, geom = raw_frame(entry, item["image"], full_rate)
            listing.write(f"{index} {geom['width']} {geom['height']}\n")
            with open(os.path.join(directory, f"frame_{index}.hex"), "w") as out:
                out.write("\n".join(f"{value:03x}" for value in raw.reshape(-1).tolist()) + "\n")
            beats = beats_of(raw, geom, item["malformation"])
            if item["start"] or not runs:
                runs.append([])
            segments = runs[-1]
            if segments and segments[-1]["set"] == item["set"]:
                segments[-1]["beats"].extend(beats)
            else:
                segment = {"set": item["set"], "beats": beats, "regs": entry["regs"]}
                if entry["gamma"] is not None:
                    segment["gamma"] = entry["gamma"]
                segments.append(segment)
            print(f"  input frame {index}: {geom['width']}x{geom['height']}", flush=True)

    # A stall ends in a recovery in mid-frame, which discards that frame's tone pass
    flushed = {top.FIRST_FRAME_COUNT + index for index, item in enumerate(test["frames"]) if item["stall"]}
    results = []
    run_starts = []
    for segments in runs:
        run_starts.append(len(results))
        results += top.run([{key: value for key, value in seg.items() if key != "set"} for seg in segments],
                           frame_count=top.FIRST_FRAME_COUNT + len(results), flushed=flushed)
    if len(results) != len(test["frames"]):
        raise RuntimeError(f"model granted {len(results)} frames for {len(test['frames'])} sent")

    # Expected records, planes and statistics blocks
    records = []
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, (item, result) in enumerate(zip(test["frames"], results)):
            cfg = regs.decode(regs.image(sets[item["set"]]["regs"]))
            fields = dict(result["record_fields"])
            fields.setdefault("crc_stats", 0)
            aborted = result["aborted"] or item["bus_error"] or item["stall"] or item["stats_error"]
            block = None
            if cfg["dma"]["stats_enable"] and not result["aborted"]:
                block = statistics_block(result, cfg)
            if item["bus_error"] or item["stats_error"]:
                fields["status"] = (fields["status"] & ~0x7F) | dma.ST_ABORTED | dma.ST_BUS_ERROR
                fields["faults"] |= FLT_BUS_ERROR
            if item["stall"]:
                # The progress timeout starts a recovery, which aborts the frame
                fields["status"] = (fields["status"] & ~0x7F) | dma.ST_ABORTED | dma.ST_RECOVERY
                fields["faults"] |= FLT_PROGRESS
            if item["bus_timeout"]:
                fields["faults"] |= FLT_BUS_TIMEOUT
            if aborted:
                fields["crc_stats"] = 0
            if aborted and not item["stats_error"]:
                # Only an error on the block's own last burst leaves it whole
                block = None
            write_expectation(directory, listing, slot, result, cfg, fields, aborted, block,
                              planes=not full_rate)
            records.append(fields)
            state = "aborted" if aborted else "good"
            stats_note = "" if block is None else f", statistics CRC {zlib.crc32(block):08x}"
            print(f"  frame {result['frame_count']}: {cfg['geom']['width']}x{cfg['geom']['height']} "
                  f"{state}{stats_note}")

    # A bus error near a frame's end may come before or after its tone pass completes
    if any(item["bus_error"] or item["stats_error"] for item in test["frames"]):
        for index, first in enumerate(run_starts):
            last = run_starts[index + 1] if index + 1 < len(run_starts) else len(results)
            grid_lineage.write(directory, results[first:last], records[first:last], first_slot=first,
                               append=index > 0)


def main():
    parser = vector_tests.parser("write the top-level test vectors")
    parser.add_argument("--full-rate", action="store_true", help="write the full-rate runs instead")
    args = parser.parse_args()
    chosen = full_rate_scenarios() if args.full_rate else scenarios()
    tests = {name: functools.partial(write_test, test=test) for name, test in chosen.items()}
    return vector_tests.write_tests(tests, args.outdir, args.only)


if __name__ == "__main__":
    sys.exit(main())
