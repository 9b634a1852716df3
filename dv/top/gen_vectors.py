#!/usr/bin/env python3
# Top-level test vectors from the reference model

import argparse
import os
import shutil
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

from klt_model import cfa, curves, dma, ingress, regs, top  # noqa: E402
import klt_images  # noqa: E402

Y_BASE = 0x0010_0000
UV_BASE = 0x0020_0000
META_BASE = 0x0030_0000
STRIDE_PAD = 32

FLT_BUS_ERROR = 1 << 5
FLT_BUS_TIMEOUT = 1 << 6
RESP_LIMIT = 2000
FLT_PROGRESS = 1 << 8
PROGRESS_LIMIT = 4000
IMAGE_NAMES = ("zone_colour", "edges", "noise", "fence_v3p5", "zone_grey", "fence_d4")


def register_set(width, height, bayer, p010=False, full_range=True, gamma=None):
    """Register writes over reset and the gamma LUT of one configuration."""
    row_bytes = 2 * width if p010 else width
    writes = curves.registers()
    writes.update(
        {
            0x100: width | height << 16,
            0x104: bayer,
            0x430: (1 if gamma is not None else 0) | (2 if full_range else 0),
            0x600: Y_BASE,
            0x608: UV_BASE,
            0x610: row_bytes + STRIDE_PAD,
            0x614: row_bytes + STRIDE_PAD,
            0x620: META_BASE,
            0x628: 1 if p010 else 0,
        }
    )
    return {"regs": writes, "gamma": gamma}


def gamma_curve():
    """A square-root gamma LUT, far from the identity."""
    entries = np.arange(1024)
    return np.rint(4095 * np.sqrt(entries / 1023)).astype(np.int64)


def frame(set_index, image, malformation=None, bus_error=False, bus_timeout=False, stall=False):
    return {
        "set": set_index,
        "image": image,
        "malformation": malformation,
        "bus_error": bus_error,
        "bus_timeout": bus_timeout,
        "stall": stall,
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
    return tests


def raw_frame(set_entry, image_index):
    """12-bit companded mosaic of one image of the project's set."""
    geom = regs.decode(regs.image(set_entry["regs"]))["geom"]
    images = klt_images.image_set(geom["width"], geom["height"])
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


def write_test(directory, test):
    # Start from an empty folder so that no stale expectation survives a failure
    shutil.rmtree(directory, ignore_errors=True)
    os.makedirs(directory)
    sets = test["sets"]

    # Write every register that any set writes, so staging equals the model's image
    offsets = sorted(set().union(*(entry["regs"] for entry in sets)))
    for index, entry in enumerate(sets):
        image = regs.image(entry["regs"])
        with open(os.path.join(directory, f"regs_{index}.txt"), "w") as out:
            for offset in offsets:
                out.write(f"{offset:04x} {image.get(offset, 0):08x}\n")
            if entry["gamma"] is not None:
                for offset, value in sorted(regs.gamma_words(entry["gamma"]).items()):
                    out.write(f"{offset:04x} {value:08x}\n")

    # Input frames and model segments
    segments = []
    with open(os.path.join(directory, "frames.txt"), "w") as listing:
        for index, item in enumerate(test["frames"]):
            entry = sets[item["set"]]
            raw, geom = raw_frame(entry, item["image"])
            listing.write(f"{index} {geom['width']} {geom['height']}\n")
            with open(os.path.join(directory, f"frame_{index}.hex"), "w") as out:
                out.write("".join(f"{value:03x}\n" for value in raw.reshape(-1)))
            beats = beats_of(raw, geom, item["malformation"])
            if segments and segments[-1]["set"] == item["set"]:
                segments[-1]["beats"].extend(beats)
            else:
                segment = {"set": item["set"], "beats": beats, "regs": entry["regs"]}
                if entry["gamma"] is not None:
                    segment["gamma"] = entry["gamma"]
                segments.append(segment)

    results = top.run([{key: value for key, value in seg.items() if key != "set"} for seg in segments])
    if len(results) != len(test["frames"]):
        raise RuntimeError(f"model granted {len(results)} frames for {len(test['frames'])} sent")

    # Expected records and planes
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, (item, result) in enumerate(zip(test["frames"], results)):
            cfg = regs.decode(regs.image(sets[item["set"]]["regs"]))
            geom, dma_cfg = cfg["geom"], cfg["dma"]
            fields = dict(result["record_fields"])
            aborted = result["aborted"] or item["bus_error"] or item["stall"]
            if item["bus_error"]:
                fields["status"] = dma.ST_ABORTED | dma.ST_BUS_ERROR
                fields["faults"] |= FLT_BUS_ERROR
            if item["stall"]:
                # The progress timeout starts a recovery, which aborts the frame
                fields["status"] = dma.ST_ABORTED | dma.ST_RECOVERY
                fields["faults"] |= FLT_PROGRESS
            if item["bus_timeout"]:
                fields["faults"] |= FLT_BUS_TIMEOUT
            if aborted:
                fields["crc_y"] = 0
                fields["crc_uv"] = 0
            else:
                write_bytes(os.path.join(directory, f"y_{slot}.hex"), b"".join(result["y_rows"]))
                write_bytes(os.path.join(directory, f"uv_{slot}.hex"), b"".join(result["uv_rows"]))
            record = dma.record_bytes(
                fields["frame_count"],
                fields["status"],
                fields["crc_y"],
                fields["crc_uv"],
                fields["corrected"],
                fields["faults"],
                fields["width"],
                fields["height"],
            )
            write_bytes(os.path.join(directory, f"rec_{slot}.hex"), record)
            listing.write(
                f"{slot} {result['frame_count']:08x} {int(aborted)} {dma_cfg['format']} "
                f"{geom['width']} {geom['height']} {dma_cfg['y_base']:010x} {dma_cfg['y_stride']} "
                f"{dma_cfg['uv_base']:010x} {dma_cfg['uv_stride']} {result['record_address']:010x}\n"
            )
            state = "aborted" if aborted else "good"
            print(f"  frame {result['frame_count']}: {geom['width']}x{geom['height']} {state}")


def main():
    parser = argparse.ArgumentParser(description="write the top-level test vectors")
    parser.add_argument("outdir")
    parser.add_argument("--only", help="write one test's vectors")
    args = parser.parse_args()
    failed = []
    for name, test in scenarios().items():
        if args.only and name != args.only:
            continue
        print(f"vectors for {name}")
        try:
            write_test(os.path.join(args.outdir, name), test)
        except Exception as error:  # noqa: BLE001
            print(f"  FAIL {name}: {type(error).__name__}: {error}")
            failed.append(name)
    if failed:
        print(f"no expected data for {len(failed)} tests: {' '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
