#!/usr/bin/env python3
# Record attribution vectors

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "top"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))
sys.path.insert(0, HERE)

from klt_model import ecc  # noqa: E402
import campaign_vectors as campaign  # noqa: E402
import gen_vectors as top_vectors  # noqa: E402
import vector_tests  # noqa: E402

# Flip positions inside the data bits of every layout
DOUBLE_BIT = 20
SINGLE_BIT = 5

# Cycles after the last beat of the faulted frame at which a plane FIFO flip
# is armed, so that it lands a few rows into the frame, inside a burst and
# behind other words of its FIFO
ARM_DELAY = {11: 100, 12: 125}

# Cycles after the last beat of a frame by which its last pixel has left
# the pixel units (about 420 at 64x16, see the campaign's tail)
DRAIN = 1500

FIFO_TARGETS = {"y": 11, "uv": 12, "stats": 14}

# Order of the accepted single flips of the range test: pixel and DMA stores
# armed ahead of a frame, then the staging stores and the active tables
RANGE_SINGLE_ORDER = (3, 4, 5, 6, 7, 8, 11, 12, 13, 14, 0, 1, 2, 9, 10)
RANGE_DOUBLE_APPLIED = (3, 4, 5, 6, 7, 8, 11, 12, 13, 14)

# Corrections of the corrections test, frame counts from 1
CORRECTION_EVENTS = [
    {"store": "working", "next_grant": 2, "reads": 1},
    {"store": "y_fifo", "data_frame": 3, "pixel_frame": 4, "reads": 1},
    {"store": "uv_fifo", "data_frame": 3, "pixel_frame": 4, "reads": 1},
    {"store": "elastic", "pixel_frame": 4, "reads": 1},
    {"store": "green_row", "pixel_frame": 4, "reads": None},
    {"store": "zone_bank", "pixel_frame": 4, "reads": None},
    {"store": "chroma_row", "pixel_frame": 4, "reads": None},
    {"store": "stats_fifo", "data_frame": 5, "pixel_frame": 6, "reads": 1},
    {"store": "elastic", "pixel_frame": 6, "reads": 1},
    {"store": "gamma_active", "pixel_frame": 7, "reads": None},
]
CORRECTION_FRAMES = 8


def images(count):
    first, _ = campaign.campaign_sets()
    return [campaign.dark_corner(top_vectors.raw_frame(first, index % 4)[0]) for index in range(count)]


# Fault bit of a counter mismatch, and the sensor line of a counter upset
FLT_COUNTER = 9
UPSET_LINE = 6


def write_params(directory, params):
    params = dict(params, register_found=campaign.REGISTER_SCRUB_FOUND,
                  shading_found=campaign.SHADING_SCRUB_FOUND, gamma_found=campaign.GAMMA_SCRUB_FOUND)
    with open(os.path.join(directory, "record.txt"), "w") as out:
        for key, value in params.items():
            out.write(f"{key} {int(value)}\n")


def write_counts(directory, bounds):
    """corrections.txt: frame count, least and most corrections (-1 unbounded)."""
    with open(os.path.join(directory, "corrections.txt"), "w") as out:
        for frame in sorted(bounds):
            low, high = bounds[frame]
            out.write(f"{frame} {low} {-1 if high is None else high}\n")
            print(f"  frame {frame}: {low} to {'any' if high is None else high} corrections",
                  flush=True)


def apply_counts(overrides, bounds):
    # The exact count goes into the expected record; a bounded one is checked
    # by the testbench and copied from the record
    for frame, (low, high) in bounds.items():
        if low == high:
            overrides.setdefault(frame - 1, {})["corrected"] = low


def write_model_data(directory, result, cfg):
    """Plane bytes and block of an aborted frame, so the testbench can spot a flipped beat."""
    planes = result["planes"]
    y_rows, uv_rows = campaign.dma.plane_rows(planes["luma"], planes["chroma"], cfg["dma"]["format"])
    top_vectors.write_bytes(os.path.join(directory, "model_y.hex"), b"".join(y_rows))
    top_vectors.write_bytes(os.path.join(directory, "model_uv.hex"), b"".join(uv_rows))
    top_vectors.write_bytes(os.path.join(directory, "model_stats.hex"), bytes(planes["stats"]))


def fifo_double(directory, plane):
    target = FIFO_TARGETS[plane]
    store = ecc.TARGETS[target][0]
    first, _ = campaign.campaign_sets()
    raws = images(4)
    params = {"target": target, "flip_bit": DOUBLE_BIT, "fault_bit": 2, "drain": DRAIN,
              "arm_delay": ARM_DELAY.get(target, 0)}
    # The faulted frame writes its block elsewhere, so that any part of it
    # stands apart from the blocks of the other frames
    moved = dict(first, regs=dict(first["regs"]))
    moved["regs"][campaign.STATS_BASE_LO] = top_vectors.STATS_BASE + campaign.MOVED_STATS
    campaign.write_sets(directory, [first, moved])
    beats = campaign.write_frames(directory, raws)
    segments = [dict(campaign.segment_of(first), beats=beats[0]),
                dict(campaign.segment_of(moved), beats=beats[1]),
                dict(campaign.segment_of(first), beats=beats[2] + beats[3])]
    entries = [first, moved, first, first]
    results = campaign.top.run(segments)
    overrides = {1: ecc.dma_double(store)}
    if plane == "stats":
        overrides[1]["partial_stats"] = True
    write_model_data(directory, results[1], campaign.decode(entries[1]))
    # The flipped word may leave its FIFO before or after frame 2's tone pass completes
    campaign.write_results(directory, results, [campaign.decode(entry) for entry in entries], overrides,
                           lineage=True)
    write_params(directory, params)


def corrections(directory):
    first, _ = campaign.campaign_sets()
    campaign.write_sets(directory, [first])
    beats = campaign.write_frames(directory, images(CORRECTION_FRAMES))
    results = campaign.top.run([dict(campaign.segment_of(first),
                                     beats=[beat for frame in beats for beat in frame])])
    bounds = ecc.record_counts(CORRECTION_EVENTS, range(1, CORRECTION_FRAMES + 1))
    write_counts(directory, bounds)
    overrides = {}
    apply_counts(overrides, bounds)
    campaign.write_results(directory, results, [campaign.decode(first)] * len(results), overrides)
    write_params(directory, {"single_bit": SINGLE_BIT, "drain": DRAIN, "frames": CORRECTION_FRAMES})


def inject_range(directory):
    first, _ = campaign.campaign_sets()
    campaign.write_sets(directory, [first])

    # One clean frame after the refused writes, one per accepted single
    # flip, and two for each applied double flip
    count = 1 + len(RANGE_SINGLE_ORDER) + 2 * len(RANGE_DOUBLE_APPLIED)
    beats = campaign.write_frames(directory, images(count))
    results = campaign.top.run([dict(campaign.segment_of(first),
                                     beats=[beat for frame in beats for beat in frame])])
    events = []
    for index, target in enumerate(RANGE_SINGLE_ORDER):
        frame = 2 + index
        store = ecc.TARGETS[target][0]
        reads = 1 if store in ("working", "table_staging", "elastic", "y_fifo", "uv_fifo",
                               "stats_fifo") else None
        if store in ("working", "table_staging"):
            events.append({"store": store, "next_grant": frame, "reads": reads})
        elif store in ecc.DMA_STORES:
            events.append({"store": store, "data_frame": frame, "reads": reads})
        else:
            events.append({"store": store, "pixel_frame": frame, "reads": reads})
    bounds = ecc.record_counts(events, range(1, count + 1))
    write_counts(directory, bounds)
    overrides = {}
    apply_counts(overrides, bounds)
    first_double = 2 + len(RANGE_SINGLE_ORDER)
    for index, target in enumerate(RANGE_DOUBLE_APPLIED):
        slot = first_double + 2 * index - 1
        overrides[slot] = {"aborted": True, "status": campaign.dma.ST_ABORTED | campaign.dma.ST_RECOVERY,
                           "faults": 1 << campaign.fault_bit(target), "corrected": 0}
        # A bank or readout error may end the block early
        if target in (13, 14):
            overrides[slot]["partial_stats"] = True
    # DMA and readout errors come near the end of a frame's tone pass
    campaign.write_results(directory, results, [campaign.decode(first)] * len(results), overrides,
                           lineage=True)

    # Targets with their codeword widths and highest accepted bits
    with open(os.path.join(directory, "targets.txt"), "w") as out:
        for target in range(15):
            out.write(f"{target} {ecc.TARGETS[target][1]} {ecc.highest_bit(target, False)} "
                      f"{ecc.highest_bit(target, True)} {campaign.fault_bit(target)}\n")
    with open(os.path.join(directory, "order.txt"), "w") as out:
        out.write(" ".join(str(target) for target in RANGE_SINGLE_ORDER) + "\n")
        out.write(" ".join(str(target) for target in RANGE_DOUBLE_APPLIED) + "\n")
    write_params(directory, {"drain": DRAIN, "singles": len(RANGE_SINGLE_ORDER),
                                      "doubles": len(RANGE_DOUBLE_APPLIED)})


def counter_range(directory):
    """Refused counter upsets, then the highest BIT of each counter copy.

    Frame 1 runs after the refused writes. Each counter is upset in the
    frame after (2, 4, 6, 8), which the recovery aborts, and the next frame
    runs clean.
    """
    first, _ = campaign.campaign_sets()
    campaign.write_sets(directory, [first])
    count = 1 + 2 * len(ecc.COUNTER_WIDTHS)
    beats = campaign.write_frames(directory, images(count))

    # Each upset comes in mid-frame, and its recovery discards that frame's tone pass
    flushed = {campaign.top.FIRST_FRAME_COUNT + 1 + 2 * target for target in ecc.COUNTER_WIDTHS}
    results = campaign.top.run([dict(campaign.segment_of(first),
                                     beats=[beat for frame in beats for beat in frame])], flushed=flushed)
    overrides = {}
    for target in sorted(ecc.COUNTER_WIDTHS):
        overrides[1 + 2 * target] = {"aborted": True,
                                     "status": campaign.dma.ST_ABORTED | campaign.dma.ST_RECOVERY,
                                     "faults": 1 << FLT_COUNTER, "corrected": 0}
        print(f"  counter {target}: {ecc.COUNTER_WIDTHS[target]} bits, highest BIT "
              f"{ecc.highest_counter_bit(target)}, upset in frame {2 + 2 * target}", flush=True)
    campaign.write_results(directory, results, [campaign.decode(first)] * len(results), overrides)
    write_params(directory, {"frame_counter_bits": ecc.COUNTER_WIDTHS[0],
                             "line_counter_bits": ecc.COUNTER_WIDTHS[2], "upset_line": UPSET_LINE})


def scenarios():
    tests = {f"fifo_double_{plane}": (lambda d, p=plane: fifo_double(d, p)) for plane in FIFO_TARGETS}
    tests["corrections"] = corrections
    tests["inject_range"] = inject_range
    tests["counter_range"] = counter_range
    return tests


def main():
    args = vector_tests.parser("write the record attribution vectors", "vector folder").parse_args()
    return vector_tests.write_tests(scenarios(), args.outdir, args.only)


if __name__ == "__main__":
    sys.exit(main())
