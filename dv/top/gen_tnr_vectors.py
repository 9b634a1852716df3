#!/usr/bin/env python3
# Top-level noise filter test vectors from the reference model

import functools
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))
sys.path.insert(0, os.path.join(HERE, "..", "gen"))

from klt_model import cfa, dma, regs, testframe, tnr, top  # noqa: E402
import gen_hdr_vectors  # noqa: E402
import gen_tone_vectors  # noqa: E402
import gen_vectors  # noqa: E402
import klt_tnr_scenes as scenes  # noqa: E402
import vector_tests  # noqa: E402

# Second set of plane bases, clear of the first set, the records and the statistics
Y_BASE2 = 0x0050_0000
UV_BASE2 = 0x0060_0000

# Read latency that the test list gives the memory (+READ_LATENCY), which the minimum blanking includes
READ_LATENCY = 300
LINE_IDLE = 8
MIN_LINE_IDLE = 3

SEND_STREAM = gen_tone_vectors.SEND_STREAM
SEND_TEST = gen_tone_vectors.SEND_TEST
SEND_RESTART = gen_tone_vectors.SEND_RESTART
FLT_TEST_FRAME = gen_tone_vectors.FLT_TEST_FRAME


def minimum_frame_blank(width):
    """Fewest clocks from the last beat of a frame to the first of the next with the filter on."""
    return gen_tone_vectors.minimum_frame_blank(width) + width // 2 + 16 + READ_LATENCY


def filter_set(width, height, p010=False, enable=True, alternate=True, stats=None, pattern=None, strength=0,
               bayer=cfa.RGGB):
    """Register writes of a frame geometry with the scenes' filter setting and both base sets."""
    entry = gen_vectors.register_set(width, height, bayer, p010=p010, stats=stats)
    regs.alternate_writes(entry["regs"], Y_BASE2, UV_BASE2, alternate)
    entry["regs"].update(scenes.filter_writes(enable))
    if pattern is not None:
        entry["regs"][0x108] = pattern
    if strength:
        gen_tone_vectors.tone_set(entry, strength=strength)
    return entry


def stream(set_index, scene, frame):
    return {"kind": SEND_STREAM, "set": set_index, "scene": scene, "frame": frame}


def scene_run(set_index, scene, first, count):
    return [stream(set_index, scene, first + index) for index in range(count)]


def test_request(set_index):
    return {"kind": SEND_TEST, "set": set_index}


# ----------------------------------------------------------------------
# Expected results


def expect_test_crcs(test):
    """Program EXPECT_* and EXPECT_*2 of each set that sends a test sequence with the model's CRCs."""
    for index in sorted({item["set"] for item in test["sends"] if item["kind"] == SEND_TEST}):
        entry = test["sets"][index]
        results = top.run([{"test": True, "beats": [], "regs": entry["regs"]}])
        for result, offsets in zip(results, ((0x630, 0x634, 0x638), regs.EXPECT2)):
            crcs = (result["crc_y"], result["crc_uv"], result["crc_stats"] or 0)
            entry["regs"].update(dict(zip(offsets, crcs)))
            print(f"  set {index}: test frame {results.index(result) + 1} of {len(results)}, CRCs "
                  f"{' '.join(f'{crc:08x}' for crc in crcs)}, reference {'used' if result['ref_used'] else 'none'}")


def model_runs(test, beats_of_send):
    """Results of every granted frame; a restart starts a new model run on the same memory image."""
    runs, segments = [], []
    for item, beats in zip(test["sends"], beats_of_send):
        entry = test["sets"][item["set"]]
        if item["kind"] == SEND_RESTART:
            runs.append(segments)
            segments = []
        elif item["kind"] == SEND_TEST:
            segments.append({"test": True, "beats": [], "regs": entry["regs"], "set": item["set"]})
        elif segments and segments[-1]["set"] == item["set"] and not segments[-1].get("test"):
            segments[-1]["beats"].extend(beats)
        else:
            segments.append({"beats": list(beats), "regs": entry["regs"], "set": item["set"]})
    runs.append(segments)
    results, memory = [], top.Memory()
    pokes = test.get("pokes", ())
    for segments in runs:
        if segments:
            results += top.run([{key: value for key, value in seg.items() if key != "set"} for seg in segments],
                               frame_count=top.FIRST_FRAME_COUNT + len(results), pokes=pokes, memory=memory)
    return results


def write_expectation(directory, listing, slot, result, cfg, fields, block):
    """Expected planes at the frame's own base set, its statistics block and its record with word 0x18 whole."""
    geom, dma_cfg = cfg["geom"], cfg["dma"]
    gen_vectors.write_bytes(os.path.join(directory, f"y_{slot}.hex"), b"".join(result["y_rows"]))
    gen_vectors.write_bytes(os.path.join(directory, f"uv_{slot}.hex"), b"".join(result["uv_rows"]))
    if block is not None:
        gen_vectors.write_bytes(os.path.join(directory, f"stats_{slot}.hex"), block)
    gen_vectors.write_bytes(os.path.join(directory, f"rec_{slot}.hex"), dma.record_from_fields(fields))
    stats_flag = gen_vectors.STATS_NONE if block is None else gen_vectors.STATS_WRITTEN
    listing.write(
        f"{slot} {result['frame_count']:08x} 0 {dma_cfg['format']} {geom['width']} {geom['height']} "
        f"{result['y_base']:010x} {dma_cfg['y_stride']} {result['uv_base']:010x} {dma_cfg['uv_stride']} "
        f"{result['record_address']:010x} {stats_flag} {dma_cfg['stats_base']:010x}\n"
    )


def blend_shares(result, cfg):
    """Shares of luma and chroma samples that a filtered frame blends with its reference."""
    detail = tnr.detail(result["planes"]["luma"], result["planes"]["chroma"], cfg["tnr"], cfg["dma"]["format"],
                        result["reference"][:2])
    return np.mean(detail["k_luma"] < tnr.K_ONE), np.mean(detail["k_chroma"] < tnr.K_ONE)


def check_reference(results, test):
    """Compare the model's reference decisions with the ones the scenario states."""
    wanted = test.get("reference")
    if wanted is None:
        return
    seen = [result["ref_used"] for result in results]
    if seen != list(wanted):
        raise RuntimeError(f"the model filters frames {seen}, the scenario states {list(wanted)}")


def write_test(directory, test):
    sets = test["sets"]
    timing = test.get("timing", {})
    expect_test_crcs(test)
    gen_hdr_vectors.write_sets(directory, sets)

    # Streams, and the frames that each send gives
    beats_of_send, kinds, restarted = [], [], False
    with open(os.path.join(directory, "sends.txt"), "w") as listing:
        for index, item in enumerate(test["sends"]):
            cfg = regs.decode(regs.image(sets[item["set"]]["regs"]))
            if item["kind"] == SEND_RESTART:
                restarted = True
                beats_of_send.append([])
                listing.write(f"{index} {item['set']} 0 {SEND_RESTART}\n")
                print(f"  send {index}: stop and start")
                continue
            item = dict(item, after_restart=restarted)
            restarted = False
            if item["kind"] == SEND_TEST:
                frames = gen_tone_vectors.sequence_frames(cfg)
                beats_of_send.append([])
                kinds.extend((item, position) for position in range(frames))
                listing.write(f"{index} {item['set']} {frames} {SEND_TEST}\n")
                print(f"  send {index}: test request, {frames} frames")
                continue
            geom = cfg["geom"]
            image = scenes.raw(item["scene"], geom["width"], geom["height"], item["frame"], geom["bayer"])
            frame_timing = {"line_idle": timing.get("line_idle", LINE_IDLE),
                            "frame_idle": timing.get("frame_idle") or 2 * minimum_frame_blank(geom["width"])}
            words, beats = gen_tone_vectors.frame_stream([image], frame_timing)
            gen_hdr_vectors.write_words(os.path.join(directory, f"stream_{index}.hex"), words)
            beats_of_send.append(beats)
            kinds.append((item, 0))
            listing.write(f"{index} {item['set']} 1 {SEND_STREAM}\n")
            print(f"  send {index}: {item['scene']} frame {item['frame']}, {geom['width']}x{geom['height']} "
                  f"{'P010' if cfg['dma']['format'] else 'NV12'}, {int((words >> 31 == 0).sum())} beats", flush=True)

    results = model_runs(test, beats_of_send)
    if len(results) != len(kinds):
        raise RuntimeError(f"the model granted {len(results)} frames, the sends give {len(kinds)}")
    gen_tone_vectors.check_grid_bits(results, gen_tone_vectors.grid_rule(test, kinds))
    check_reference(results, test)

    # Expected records, planes and statistics blocks
    faults = 0
    blended = np.zeros(2)
    with open(os.path.join(directory, "expect.txt"), "w") as listing:
        for slot, (result, (item, _)) in enumerate(zip(results, kinds)):
            cfg = regs.decode(regs.image(sets[item["set"]]["regs"]))
            if result["aborted"]:
                raise RuntimeError(f"the model aborted frame {result['frame_count']}")
            fields = dict(result["record_fields"])
            block = gen_vectors.statistics_block(result, cfg) if cfg["dma"]["stats_enable"] else None
            faults |= fields["faults"]
            if result.get("test_failed"):
                faults |= FLT_TEST_FRAME
            write_expectation(directory, listing, slot, result, cfg, fields, block)
            kind = "test frame" if item["kind"] == SEND_TEST else "frame"
            if result["ref_used"]:
                shares = blend_shares(result, cfg)
                blended = np.maximum(blended, shares)
                reference = (f"reads {dma.reference_set(cfg['dma'], result['frame_count'])[0]:x}, blends "
                             f"{100 * shares[0]:.0f}% of luma and {100 * shares[1]:.0f}% of chroma")
            else:
                reference = f"no reference ({result['ref_reason']})"
            print(f"  {kind} {result['frame_count']}: {cfg['geom']['width']}x{cfg['geom']['height']} "
                  f"{'P010' if cfg['dma']['format'] else 'NV12'}, writes {result['y_base']:x}, {reference}, "
                  f"reference bits {fields['ref_used']}{fields['ref_failed']}, status {fields['status']:08x}")

    # A run that filters must blend in both planes somewhere, or it tests the reads alone
    if any(result["ref_used"] for result in results) and not np.all(blended > 0):
        raise RuntimeError("no filtered frame of the run blends both planes with its reference")

    with open(os.path.join(directory, "params.txt"), "w") as out:
        out.write(f"faults {faults}\nlight 0\nread_waits {int(test.get('read_waits', 0))}\n")
    with open(os.path.join(directory, "pokes.txt"), "w") as out:
        for records, address, value in test.get("pokes", ()):
            out.write(f"{records} {address:010x} {value & 0xFF:02x}\n")


# ----------------------------------------------------------------------
# Tests


def scenarios():
    tests = {}

    # Each scene in both formats, six frames of each, with a format change between them
    tests["static"] = {
        "sets": [filter_set(64, 16), filter_set(64, 16, p010=True)],
        "sends": scene_run(0, "static", 0, 6) + scene_run(1, "static", 6, 6),
        "reference": [0] + [1] * 5 + [0] + [1] * 5,
    }
    tests["edge"] = {
        "sets": [filter_set(96, 24, p010=True, stats=(8, 4, 0x3F00)), filter_set(96, 24, stats=(8, 4, 0x3F00))],
        "sends": scene_run(0, "edge", 0, 6) + scene_run(1, "edge", 6, 6),
        "reference": [0] + [1] * 5 + [0] + [1] * 5,
    }
    tests["fence"] = {
        "sets": [filter_set(128, 32), filter_set(128, 32, p010=True)],
        "sends": scene_run(0, "fence", 0, 6) + scene_run(1, "fence", 6, 6),
        "reference": [0] + [1] * 5 + [0] + [1] * 5,
    }

    # Geometry changes inside a run, and back
    tests["geometry"] = {
        "sets": [filter_set(64, 16), filter_set(96, 24), filter_set(64, 16, bayer=cfa.GRBG)],
        "sends": scene_run(0, "edge", 0, 3) + scene_run(1, "edge", 3, 3) + scene_run(2, "edge", 6, 3),
        "reference": [0, 1, 1, 0, 1, 1, 0, 1, 1],
    }

    # The enable changes with alternation on: a frame after one with the filter off still reads it
    tests["enable"] = {
        "sets": [filter_set(64, 16, enable=False), filter_set(64, 16), filter_set(64, 16, enable=False),
                 filter_set(64, 16)],
        "sends": scene_run(0, "static", 0, 2) + scene_run(1, "static", 2, 3) + scene_run(2, "static", 5, 1)
                 + scene_run(3, "static", 6, 2),
        "reference": [0, 0, 1, 1, 1, 0, 1, 1],
    }

    # Alternation and the enable switched on in one commit at frame 4 (even) and frame 9 (odd)
    tests["switch_on"] = {
        "sets": [filter_set(64, 16, p010=True, enable=False, alternate=False), filter_set(64, 16, p010=True),
                 filter_set(64, 16, p010=True, enable=False, alternate=False), filter_set(64, 16, p010=True)],
        "sends": scene_run(0, "edge", 0, 3) + scene_run(1, "edge", 3, 3) + scene_run(2, "edge", 6, 2)
                 + scene_run(3, "edge", 8, 3),
        "reference": [0, 0, 0, 0, 1, 1, 0, 0, 0, 1, 1],
    }

    # Back-to-back small frames at the minimum blanking with the filter on. With 300-cycle write
    # responses every reference row is answered before the next frame reads it, so the list runs the
    # same frames again with 1,000-cycle responses, where the reads of the last rows must wait.
    tests["minimum_blanking"] = {
        "sets": [filter_set(64, 16)],
        "sends": scene_run(0, "static", 0, 8),
        "reference": [0] + [1] * 7,
        "timing": {"line_idle": MIN_LINE_IDLE, "frame_idle": minimum_frame_blank(64) - 1},
    }
    tests["reads_wait"] = dict(tests["minimum_blanking"], read_waits=1)

    # Two test sequences between live frames, at full tone strength and at strength 0. Each has two
    # frames because the filter is on with alternation. The second test frame follows the first after a
    # line gap, so its reads wait for the first one's writes.
    tests["test_sequence"] = {
        "sets": [filter_set(64, 16, pattern=testframe.RAMP, strength=256, stats=(4, 2, 0x3F00)),
                 filter_set(64, 16, pattern=testframe.LFSR)],
        "sends": scene_run(0, "static", 0, 2) + [test_request(0)] + scene_run(0, "static", 2, 2)
                 + scene_run(1, "static", 4, 1) + [test_request(1)] + scene_run(1, "static", 5, 2),
        "reference": [0, 1, 0, 1, 0, 1, 1, 0, 1, 0, 1],
        "read_waits": 1,
    }
    return tests


def main():
    parser = vector_tests.parser("write the top-level noise filter test vectors")
    args = parser.parse_args()
    tests = {name: functools.partial(write_test, test=test) for name, test in scenarios().items()}
    return vector_tests.write_tests(tests, args.outdir, args.only)


if __name__ == "__main__":
    sys.exit(main())
