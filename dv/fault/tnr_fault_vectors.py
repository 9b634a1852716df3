#!/usr/bin/env python3
# Noise filter fault vectors

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "top"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))
sys.path.insert(0, os.path.join(HERE, "..", "tb"))

from klt_model import cfa, curves, dma, regs, tnr, top  # noqa: E402
import campaign_vectors as campaign  # noqa: E402
import gen_vectors as top_vectors  # noqa: E402
import grid_lineage  # noqa: E402
import klt_images  # noqa: E402
import vector_tests  # noqa: E402

WIDTH = 64
HEIGHT = 16
Y_BASE2 = 0x0050_0000
UV_BASE2 = 0x0060_0000
RESP_LIMIT = 2000

# Read responses
SLVERR = 2
DECERR = 3

# Fault bits
FLT_ECC_DATA = 2
FLT_BUS_ERROR = 5
FLT_BUS_TIMEOUT = 6
FLT_PROGRESS = 8
FLT_REF_CRC = 12
FLT_READ_ORDER = 13

# A still scene with fresh sensor noise in every frame, and tables that
# average most where the two frames differ least
SCENE = "zone_grey"
NOISE = 0.01
NOISE_SEED = 0x7E4
LUMA_TABLE = [32, 40, 64, 96, 160, 224] + [256] * 11
CHROMA_TABLE = [48, 64, 96, 128, 192] + [256] * 12
SHIFT = 2

# Read bus of the targets, and the fast bus of the late write tests
READ_LATENCY = 300
FAST_LATENCY = 3
MIN_LINE_BLANK = 3

# Line blanking of most tests. The injection tests take the campaign's.
LINE_BLANK = 40

# Frame gap of the late write tests. It is shorter than the drain and the
# write answer, so frame 3's SOF waits at the buffer head before the error
# comes back. Frames of 64x16 fit in the elastic buffer whole.
LATE_FRAME_BLANK = 300

# Read order faults: the kind of each test, on the burst of luma reference row 5
ORDER_STRAY = 0
ORDER_EARLY = 1
ORDER_LATE = 2
ORDER_ROW = 5

# Injection targets and their codeword widths
TNR_ROWS = 30
TNR_CHROMA = 31
TNR_Y_FIFO = 32
TNR_UV_FIFO = 33
CODEWORDS = {TNR_ROWS: 48, TNR_CHROMA: 62, TNR_Y_FIFO: 72, TNR_UV_FIFO: 72}
NAMES = {
    TNR_ROWS: "noise filter line buffer",
    TNR_CHROMA: "noise filter chroma row",
    TNR_Y_FIFO: "noise filter luma reference FIFO",
    TNR_UV_FIFO: "noise filter chroma reference FIFO",
}

# Input row r, pair 0 of the noise filter arrives with sensor line r + 10,
# pair 0, after the colour unit's input transit and its own latency. An
# output beat leaves 14 cycles after the input beat one row below it.
TNR_IN = (campaign.COLOR_IN[0], 0, campaign.COLOR_IN[2] + campaign.COLOR_IN[1] + campaign.COLOR)
TNR_OUT = 14


def min_frame_blank(latency):
    """Gap between frames with the filter on: the sensor rule plus the filter's row and the read latency."""
    return 10 * (WIDTH // 2 + 3) + 600 + WIDTH // 2 + 16 + latency


FRAME_BLANK = min_frame_blank(READ_LATENCY)


def tnr_set(p010=False):
    entry = top_vectors.register_set(WIDTH, HEIGHT, cfa.RGGB, p010=p010, gamma=top_vectors.gamma_curve())
    entry["regs"].update(regs.tnr_writes(LUMA_TABLE, CHROMA_TABLE, shift=SHIFT))
    regs.alternate_writes(entry["regs"], Y_BASE2, UV_BASE2)
    entry["regs"][0x62C] = RESP_LIMIT
    return entry


def decode(entry):
    return regs.decode(regs.image(entry["regs"]))


def noisy_frames(entry, count, seed=NOISE_SEED):
    """Raw frames of one still scene, each with its own sensor noise."""
    geom = decode(entry)["geom"]
    truth = top_vectors.image_set(geom["width"], geom["height"])[SCENE]
    mosaic = cfa.mosaic(truth, geom["bayer"])
    inverse = curves.companding_inverse(curves.SENSOR_DEC_KNEES)
    rng = np.random.default_rng(seed)
    frames = []
    for _ in range(count):
        noisy = np.rint(mosaic + rng.normal(0.0, NOISE * klt_images.FULL_SCALE, mosaic.shape))
        noisy = np.clip(noisy, 0, klt_images.FULL_SCALE).astype(np.int64)
        frames.append(np.asarray(inverse(noisy << curves.LINEAR_SHIFT), dtype=np.int64))
    return frames


def beats_of(raws):
    geom = {"width": WIDTH, "height": HEIGHT}
    return [beat for raw in raws for beat in top_vectors.beats_of(raw, geom, None)]


def model(entry, raws, **faults):
    """Model results of one run, and the results of the same run without faults for the tone lineage."""
    segments = [dict(campaign.segment_of(entry), beats=beats_of(raws))]
    results = top.run(segments, **faults)
    clean = top.run(segments)
    check_filtered(results)
    return results, clean


def check_filtered(results):
    """Every frame with a reference must differ from its input, or the test filters nothing."""
    for result in results:
        if result["aborted"] or not result["ref_used"]:
            continue
        planes = result["planes"]
        changed = int(np.count_nonzero(planes["tnr_luma"] != planes["luma"]))
        if changed == 0:
            raise ValueError(f"frame {result['frame_count']} is filtered but equals its input")
        print(f"  frame {result['frame_count']}: filtered, {changed} of {WIDTH * HEIGHT} luma samples moved",
              flush=True)


# ----------------------------------------------------------------------
# Expected files

def write_bytes(path, data):
    with open(path, "w") as out:
        out.write("".join(f"{byte:02x}\n" for byte in data))


def fields_of(result, changes=None):
    fields = dict(result["record_fields"])
    fields.setdefault("crc_stats", 0)
    fields.update(changes or {})
    return fields


def write_expected(directory, results, records, report=True):
    """expect.txt, the planes of every completed frame and every record."""
    os.makedirs(directory, exist_ok=True)
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, (result, fields) in enumerate(zip(results, records)):
            cfg = result["context"]["cfg"]
            geom, dma_cfg = cfg["geom"], cfg["dma"]
            aborted = bool(fields["status"] & dma.ST_ABORTED)
            if not aborted:
                write_bytes(os.path.join(directory, f"y_{slot}.hex"), b"".join(result["y_rows"]))
                write_bytes(os.path.join(directory, f"uv_{slot}.hex"), b"".join(result["uv_rows"]))
            write_bytes(os.path.join(directory, f"rec_{slot}.hex"), dma.record_from_fields(fields))
            y_base, uv_base = dma.write_set(dma_cfg, result["frame_count"])
            listing.write(
                f"{slot} {result['frame_count']:08x} {int(aborted)} {dma_cfg['format']} {geom['width']} "
                f"{geom['height']} {y_base:010x} {dma_cfg['y_stride']} {uv_base:010x} {dma_cfg['uv_stride']} "
                f"{result['record_address']:010x} 0 {dma_cfg['stats_base']:010x}\n"
            )
            if not report:
                continue
            state = "aborted" if aborted else "good"
            reference = "reference failed" if fields.get("ref_failed") else \
                "reference used" if fields.get("ref_used") else "no reference"
            print(f"  frame {result['frame_count']}: {state}, {reference}, status {fields['status'] & 0x7F:#x}, "
                  f"faults {fields['faults']:#x}, corrected {fields['corrected']}", flush=True)


def write_grids(directory, runs):
    """grids.txt: the tone grids that the swap rule allows each record, over every path.

    runs holds (first slot, clean results, [records of each path]) for each
    start. The tone pass does not depend on the noise filter, so the clean
    results serve every path.
    """
    with open(os.path.join(directory, "grids.txt"), "w") as out:
        for first, clean, paths in runs:
            allowed = [set() for _ in clean]
            for records in paths:
                for index, values in enumerate(grid_lineage.choices(clean, records)):
                    allowed[index].update(values)
            for index, values in enumerate(allowed):
                out.write(f"{first + index} {len(values)} {' '.join(f'{value:08x}' for value in sorted(values))}\n")


def write_paths(directory, paths):
    """One expectation folder a path, and paths.txt with each path's aborted flags."""
    with open(os.path.join(directory, "paths.txt"), "w") as out:
        for index, (results, records) in enumerate(paths):
            if len(paths) > 1:
                print(f"  path {index}:", flush=True)
            write_expected(os.path.join(directory, f"path_{index}"), results, records)
            flags = " ".join(str(int(bool(fields["status"] & dma.ST_ABORTED))) for fields in records)
            out.write(f"{index} {flags}\n")
    write_expected(directory, *paths[0], report=False)


def write_params(directory, params):
    with open(os.path.join(directory, "tnr_fault.txt"), "w") as out:
        for key, value in params.items():
            out.write(f"{key} {int(value)}\n")


def common_params(entry, frames, **rest):
    cfg = decode(entry)
    params = {"frames": frames, "resp_limit": RESP_LIMIT, "read_latency": READ_LATENCY,
              "line_blank": LINE_BLANK, "frame_blank": FRAME_BLANK,
              "reads": len(reference_bursts(cfg, 0)) + len(reference_bursts(cfg, 1))}
    params.update(rest)
    return params


def reference_bursts(cfg, uv):
    """Bursts of one reference plane of an even frame, which reads set 1."""
    dma_cfg = cfg["dma"]
    size = tnr.row_bytes(cfg["geom"]["width"], dma_cfg["format"])
    base = dma_cfg["uv_base2"] if uv else dma_cfg["y_base2"]
    stride = dma_cfg["uv_stride"] if uv else dma_cfg["y_stride"]
    rows = cfg["geom"]["height"] // 2 if uv else cfg["geom"]["height"]
    return tnr.bursts(base, stride, rows, size)


def single_path(directory, entry, raws, changes=None, **faults):
    """Expected files of a run whose outcome the test fixes; changes patch record fields by slot."""
    results, clean = model(entry, raws, **faults)
    records = [fields_of(result, (changes or {}).get(slot)) for slot, result in enumerate(results)]
    write_paths(directory, [(results, records)])
    write_grids(directory, [(0, clean, [records])])
    return results


# ----------------------------------------------------------------------
# Scenarios

def read_error_test(directory, kind, uv, last, p010=False):
    """SLVERR or DECERR on the first or last reference burst of a plane of frame 2."""
    entry = tnr_set(p010)
    campaign.write_sets(directory, [entry])
    raws = noisy_frames(entry, 5)
    campaign.write_frames(directory, raws)
    single_path(directory, entry, raws, aborted={2: 1 << FLT_BUS_ERROR})
    bursts = reference_bursts(decode(entry), uv)
    _, address, beats = bursts[-1] if last else bursts[0]
    print(f"  {'DECERR' if kind == DECERR else 'SLVERR'} on the burst at {address:#x} of {beats} beats, "
          f"{'last' if last else 'first'} of {len(bursts)} of the {'UV' if uv else 'Y'} reference", flush=True)
    write_params(directory, common_params(entry, len(raws), error_address=address, resp=kind,
                                          faults=1 << FLT_BUS_ERROR))


def late_write_test(directory, uv, latency):
    """SLVERR on the last write burst of a plane of frame 2 after frame 3, filtered against it, has started.

    Path 0: the error is known at frame 3's grant, which then reads nothing
    and passes through. Path 1: frame 3 was granted with its reference and
    waits for the row that is never counted, so the error aborts it too.
    """
    entry = tnr_set()
    campaign.write_sets(directory, [entry])
    raws = noisy_frames(entry, 5)
    campaign.write_frames(directory, raws)
    bus_error = 1 << FLT_BUS_ERROR
    known, clean = model(entry, raws, aborted={2: bus_error})
    waiting, _ = model(entry, raws, aborted={2: bus_error, 3: bus_error})
    known_records = [fields_of(result) for result in known]
    waiting_records = [fields_of(result) for result in waiting]
    waiting_records[2]["ref_used"] = 1
    if known[2]["ref_used"] or not waiting[4]["ref_used"] or waiting[3]["ref_used"]:
        raise ValueError("the model's reference decisions do not follow the two paths")
    write_paths(directory, [(known, known_records), (waiting, waiting_records)])
    write_grids(directory, [(0, clean, [known_records, waiting_records])])
    cfg = decode(entry)
    rows = HEIGHT // 2 if uv else HEIGHT
    stride = cfg["dma"]["uv_stride"] if uv else cfg["dma"]["y_stride"]
    base = cfg["dma"]["uv_base"] if uv else cfg["dma"]["y_base"]
    address = base + (rows - 1) * stride + tnr.row_bytes(WIDTH, cfg["dma"]["format"]) - 1
    write_params(directory, common_params(entry, len(raws), error_address=address, write_latency=latency,
                                          read_latency=latency, line_blank=MIN_LINE_BLANK,
                                          frame_blank=LATE_FRAME_BLANK, slow=int(latency >= READ_LATENCY), faults=bus_error))


def read_order_test(directory, kind):
    """RLAST early or late on one burst of frame 2, or a stray beat after its reads."""
    entry = tnr_set()
    campaign.write_sets(directory, [entry])
    raws = noisy_frames(entry, 5)
    campaign.write_frames(directory, raws)
    single_path(directory, entry, raws, aborted={2: 1 << FLT_READ_ORDER}, restarted={3})
    _, address, _ = reference_bursts(decode(entry), 0)[ORDER_ROW]
    write_params(directory, common_params(entry, len(raws), kind=kind, order_address=address,
                                          faults=1 << FLT_READ_ORDER))


def reset_reads_test(directory):
    """A reset while frame 2 has reads outstanding, then a new start.

    Frame 1 before the reset has the input of frame 1 after it, so one
    expectation serves both records of count 1.
    """
    entry = tnr_set()
    campaign.write_sets(directory, [entry])
    raws = noisy_frames(entry, 3)
    campaign.write_frames(directory, raws)
    single_path(directory, entry, raws)
    write_params(directory, common_params(entry, len(raws), faults=0, outstanding=4))


def recovery_reads_test(directory):
    """A forced progress timeout while frame 2 has reads outstanding."""
    entry = tnr_set()
    campaign.write_sets(directory, [entry])
    raws = noisy_frames(entry, 5)
    campaign.write_frames(directory, raws)
    single_path(directory, entry, raws, aborted={2: 1 << FLT_PROGRESS}, restarted={3})
    write_params(directory, common_params(entry, len(raws), faults=1 << FLT_PROGRESS, outstanding=4))


def overdue_test(directory, held_address):
    """The first reference burst of frame 2 withheld past RESP_LIMIT.

    With held_address the memory also holds ARREADY low from the cycle after
    that burst is taken, so the next address waits over the time-out and
    the quiet wait. It is taken and answered afterwards.
    """
    entry = tnr_set()
    campaign.write_sets(directory, [entry])
    raws = noisy_frames(entry, 5)
    campaign.write_frames(directory, raws)
    single_path(directory, entry, raws, aborted={2: 1 << FLT_BUS_TIMEOUT})
    _, address, _ = reference_bursts(decode(entry), 0)[0]
    write_params(directory, common_params(entry, len(raws), hang_address=address, held=int(held_address),
                                          faults=1 << FLT_BUS_TIMEOUT))


# Byte of frame 1's plane that another master changes before frame 2 reads it
POKE_ROW = 6
POKE_COLUMN = 9
POKE_FLIP = 0x40


def ref_crc_test(directory, uv):
    entry = tnr_set()
    campaign.write_sets(directory, [entry])
    raws = noisy_frames(entry, 5)
    campaign.write_frames(directory, raws)
    first, _ = model(entry, raws[:1])
    cfg = decode(entry)
    rows = first[0]["uv_rows"] if uv else first[0]["y_rows"]
    base, stride = (first[0]["uv_base"], cfg["dma"]["uv_stride"]) if uv else (first[0]["y_base"], cfg["dma"]["y_stride"])
    address = base + POKE_ROW * stride + POKE_COLUMN
    old = rows[POKE_ROW][POKE_COLUMN]
    new = old ^ POKE_FLIP
    results = single_path(directory, entry, raws, pokes=[(1, address, new)])
    if not results[1]["ref_failed"] or results[2]["ref_used"] or not results[3]["ref_used"]:
        raise ValueError("the model does not fail frame 2's reference and restart after it")
    print(f"  byte at {address:#x} changed from {old:#04x} to {new:#04x} after frame 1", flush=True)
    write_params(directory, common_params(entry, len(raws), poke_address=address, poke_old=old, poke_new=new,
                                          faults=1 << FLT_REF_CRC))


def first_cycle_test(directory):
    """A stray beat shown through the reset, taken in the first cycle after it, then filtered frames."""
    entry = tnr_set()
    campaign.write_sets(directory, [entry])
    raws = noisy_frames(entry, 3)
    campaign.write_frames(directory, raws)
    single_path(directory, entry, raws)
    write_params(directory, common_params(entry, len(raws), faults=0))


# Write error at the start of a filtered frame: warm-up frames, then one step
# for each release cycle from the cycle before the grant on, each step a
# frame n - 1 with a held SLVERR on its last Y row burst and a frame n
# filtered against it, then clean frames. The first release comes a cycle
# before the grant because the port may take a cycle to pass the response
# on, and the grant cycle must then still be covered.
ABORT_WARM_FRAMES = 5
ABORT_STEPS = 13
ABORT_FIRST_RELEASE = -1
ABORT_TAIL_FRAMES = 2
ABORT_RESP_LIMIT = 6000
ABORT_MARGIN = 300


def abort_at_start_test(directory):
    """Path 0: every frame n granted after the error, clean without a reference. Path 1: every frame n aborted.

    The testbench takes the path of each step from the record of its frame
    n, and the two paths differ only in frame n and in the reference bit of
    the next step's frame n - 1.
    """
    entry = tnr_set()
    entry["regs"][0x62C] = ABORT_RESP_LIMIT
    campaign.write_sets(directory, [entry])
    count = ABORT_WARM_FRAMES + 2 * ABORT_STEPS + ABORT_TAIL_FRAMES
    raws = noisy_frames(entry, count)
    campaign.write_frames(directory, raws)
    bus_error = 1 << FLT_BUS_ERROR
    errored = [ABORT_WARM_FRAMES + 2 * step for step in range(ABORT_STEPS)]
    first = top.FIRST_FRAME_COUNT
    known, clean = model(entry, raws, aborted={first + slot: bus_error for slot in errored})
    waiting, _ = model(entry, raws, aborted={first + slot + later: bus_error for slot in errored for later in (0, 1)})
    known_records = [fields_of(result) for result in known]
    waiting_records = [fields_of(result) for result in waiting]
    for slot in errored:
        waiting_records[slot + 1]["ref_used"] = 1
        if known[slot + 1]["ref_used"] or not known[slot + 2]["ref_used"] or waiting[slot + 2]["ref_used"]:
            raise ValueError(f"the model's reference decisions after slot {slot} do not follow the two paths")
    write_paths(directory, [(known, known_records), (waiting, waiting_records)])
    write_grids(directory, [(0, clean, [known_records, waiting_records])])

    # Every frame n - 1 has an even count, so all of them write set 0
    cfg = decode(entry)
    y_base, _ = dma.write_set(cfg["dma"], first + errored[0])
    address = y_base + (HEIGHT - 1) * cfg["dma"]["y_stride"] + tnr.row_bytes(WIDTH, cfg["dma"]["format"]) - 1
    print(f"  SLVERR held on the burst at {address:#x} in frames {', '.join(str(first + slot) for slot in errored)}",
          flush=True)
    write_params(directory, common_params(entry, count, resp_limit=ABORT_RESP_LIMIT, line_blank=MIN_LINE_BLANK,
                                          frame_blank=FRAME_BLANK + ABORT_MARGIN, warm=ABORT_WARM_FRAMES,
                                          steps=ABORT_STEPS, first_release=ABORT_FIRST_RELEASE, error_address=address,
                                          faults=bus_error))


# ----------------------------------------------------------------------
# Injection into the noise filter's stores

INJECT_FRAMES = 4
INJECT_LINE = 13


def injection_timing(target):
    """Arm line, reference beat and documented read window of a flip in frame 2.

    A flip armed in the blanking before sensor line 13 lands in input row 3:
    word 0 of the line buffer, read from the RAM while input row 4 arrives,
    or word 0 of the chroma row, written with output row 2 and read with
    output row 3, which leaves while input row 4 arrives. A reference FIFO
    flip is armed before frame 2 and lands in the first beat of the plane,
    which the filter, waiting for reference data at the frame's start,
    checks within a few cycles of the beat's arrival; the testbench times
    that case from the R beat, and the window here is only printed.
    """
    transit = {"transit_min": TNR_IN[2], "transit_max": TNR_IN[2] + TNR_OUT}
    if target in (TNR_ROWS, TNR_CHROMA):
        return dict(transit, arm_line=INJECT_LINE, ref_line=TNR_IN[0] + 4, ref_pair=TNR_IN[1])
    row = 0 if target == TNR_Y_FIFO else 1
    return dict(transit, arm_line=-1, ref_line=TNR_IN[0] + row, ref_pair=TNR_IN[1])


def fifo_address(entry, target):
    """Address of the burst whose first beat takes a reference FIFO flip."""
    _, address, _ = reference_bursts(decode(entry), target == TNR_UV_FIFO)[0]
    return address


def corrections(target):
    """Reads of the flipped word: a line-buffer word of row 3 is read for output rows 3 and 4."""
    return 2 if target == TNR_ROWS else 1


def inject_test(directory, target, double):
    entry = tnr_set()
    campaign.write_sets(directory, [entry])
    raws = noisy_frames(entry, INJECT_FRAMES)
    campaign.write_frames(directory, raws)
    if double:
        single_path(directory, entry, raws, aborted={2: 1 << FLT_ECC_DATA}, restarted={3})
    else:
        single_path(directory, entry, raws, changes={1: {"corrected": corrections(target)}})
    print(f"  target {target} ({NAMES[target]}), {'double' if double else 'single'} flip in frame 2",
          flush=True)
    params = common_params(entry, len(raws), target=target, double=int(double), codeword=CODEWORDS[target],
                           corrections=0 if double else corrections(target), line_blank=campaign.LINE_BLANK,
                           arm_delay=campaign.ARM_DELAY, flip_bit=0,
                           faults=(1 << FLT_ECC_DATA) if double else 0)
    params.update(injection_timing(target))
    if target in (TNR_Y_FIFO, TNR_UV_FIFO):
        params["fifo_address"] = fifo_address(entry, target)
    write_params(directory, params)


def inject_scenarios():
    tests = {}
    for target in CODEWORDS:
        for double in (False, True):
            name = f"inject_{target}_{'double' if double else 'single'}"
            tests[name] = lambda d, t=target, x=double: inject_test(d, t, x)
    return tests


def scenarios():
    tests = {}
    for kind, name in ((SLVERR, "slverr"), (DECERR, "decerr")):
        for last in (False, True):
            for uv in (False, True):
                test = f"{name}_{'last' if last else 'first'}_{'uv' if uv else 'y'}"
                tests[test] = lambda d, k=kind, u=uv, x=last: read_error_test(d, k, u, x, p010=k == DECERR)
    for uv in (False, True):
        for latency, speed in ((FAST_LATENCY, "fast"), (READ_LATENCY, "slow")):
            tests[f"late_write_{'uv' if uv else 'y'}_{speed}"] = lambda d, u=uv, x=latency: late_write_test(d, u, x)
    tests["rlast_early"] = lambda d: read_order_test(d, ORDER_EARLY)
    tests["rlast_late"] = lambda d: read_order_test(d, ORDER_LATE)
    tests["stray_beat"] = lambda d: read_order_test(d, ORDER_STRAY)
    tests["reset_reads"] = reset_reads_test
    tests["recovery_reads"] = recovery_reads_test
    tests["overdue"] = lambda d: overdue_test(d, False)
    tests["forgotten_address"] = lambda d: overdue_test(d, True)
    tests["ref_crc_y"] = lambda d: ref_crc_test(d, False)
    tests["ref_crc_uv"] = lambda d: ref_crc_test(d, True)
    tests["first_cycle"] = first_cycle_test
    tests["abort_at_start"] = abort_at_start_test
    return tests


def main():
    args = vector_tests.parser("write the noise filter fault vectors").parse_args()
    return vector_tests.write_tests(scenarios(), args.outdir, args.only)


if __name__ == "__main__":
    sys.exit(main())
