# Whole-block model

import numpy as np

from . import cdiff, color, dma, frontend, green, hdr, ingress, regs, shading, stats, testframe

FLT_MALFORMED = 1 << 1
FIRST_FRAME_COUNT = 1


def pipeline(raw, cfg, grid, lut):
    """Luma, chroma, the statistics block and the intermediate planes of one well-formed 12-bit frame.

    raw is the (H, W) frame, or the list of E exposures of a staggered frame.
    """
    geom = cfg["geom"]
    if isinstance(raw, (list, tuple)):
        exposures = [np.asarray(image, dtype=np.int64) for image in raw]
        merged = hdr.merge(exposures, cfg["hdr"])
    else:
        exposures = [np.asarray(raw, dtype=np.int64)]
        merged = exposures[0]
    linear = frontend.run(merged, cfg["frontend"], geom)
    pixels = shading.run(linear, cfg["shading"], geom, grid)
    greens = green.run(pixels, cfg["green"], geom)
    rgb = cdiff.run(pixels, greens, cfg["cdiff"], geom)
    luma, chroma = color.run(rgb, cfg["color"], lut)
    return {
        "raw": exposures[0],
        "exposures": exposures,
        "merged": merged,
        "linear": linear,
        "pixels": pixels,
        "green": greens,
        "rgb": rgb,
        "luma": luma,
        "chroma": chroma,
        "stats": stats.block(rgb, cfg["stats"]),
    }


def run(segments, frame_count=FIRST_FRAME_COUNT):
    """Expected memory writes of every granted frame.

    segments is a list of dicts, each with "beats" (a list of ingress.Beat)
    and optionally "regs" (register writes, offset to value, over the reset
    values), "shading" ((4, 33, 33) gains) and "gamma" (1,024 entries). A
    segment with "test" set holds no beats and stands for one known-answer
    test frame, generated from the committed geometry, Bayer phase and
    TEST_FRAME pattern, staggered when HDR_CTRL.EXPOSURES is above 1.
    Table words among the register writes (offsets from 0x4000) are written
    into the tables, and "shading" or "gamma" replaces a table whole. A
    segment's configuration is the committed set for every frame granted
    from its beats; a segment without one keeps the previous configuration.
    Every segment but the last must end at a frame boundary.

    Returns one dict per granted frame with the frame count, the checker's
    verdict, the plane rows and writes of a completed frame, the statistics
    block when it is written (else None) and the record. An aborted frame's
    CRCs depend on how much of it reached memory, so its record fields crc_y
    and crc_uv are None and it has no plane writes. The TEST_FRAME fault of
    a failed test frame is raised after its end, so it is in no record's
    fault flags here; test_failed tells that it is raised.
    """
    results = []
    register_image = regs.image()
    grid = regs.shading_reset()
    lut = regs.gamma_reset()

    for index, segment in enumerate(segments):
        if "regs" in segment:
            register_image = regs.image(segment["regs"])
            grid, lut = _tables(segment["regs"], grid, lut)
        if "shading" in segment:
            grid = np.asarray(segment["shading"], dtype=np.int64)
        if "gamma" in segment:
            lut = np.asarray(segment["gamma"], dtype=np.int64)
        cfg = regs.decode(register_image)
        geom = cfg["geom"]

        # Generate a test frame in place of the sensor
        if segment.get("test"):
            if segment.get("beats"):
                raise ValueError(f"test segment {index} holds sensor beats")
            kind = cfg["ingress"]["test_pattern"]
            count = cfg["ingress"]["exposures"]
            raw = testframe.exposures(kind, geom["width"], geom["height"], geom["bayer"], count)
            if count == 1:
                frame = ingress.Frame(image=raw[0], lines=geom["height"])
            else:
                frame = ingress.Frame(exposures=raw, lines=geom["height"])
            results.append(_frame_result(frame, cfg, grid, lut, frame_count, test=True))
            frame_count += 1
            continue

        # Only the last segment may leave a frame open; that frame gets no record
        frames = ingress.split(segment["beats"], geom["width"], geom["height"], cfg["ingress"]["exposures"])
        if frames and frames[-1].incomplete:
            if index != len(segments) - 1:
                raise ValueError(f"segment {index} ends inside a frame")
            frames.pop()

        for frame in frames:
            results.append(_frame_result(frame, cfg, grid, lut, frame_count))
            frame_count += 1
    return results


def _tables(writes, grid, lut):
    """Apply host table words among register writes to the current tables."""
    shading_words = {offset: value for offset, value in writes.items() if 0x4000 <= offset < 0x8000}
    gamma_words = {offset: value for offset, value in writes.items() if 0x8000 <= offset < 0x8800}
    if shading_words:
        grid = regs.shading_from_words(shading_words, grid)
    if gamma_words:
        lut = regs.gamma_from_words(gamma_words, lut)
    return grid, lut


def _frame_result(frame, cfg, grid, lut, frame_count, test=False):
    geom = cfg["geom"]
    dma_cfg = cfg["dma"]
    address = dma.record_address(dma_cfg["meta_base"], frame_count)
    if frame.malformed:
        status = dma.ST_ABORTED | dma.ST_MALFORMED
        if test:
            status |= dma.ST_TEST_FRAME | dma.ST_TEST_FAIL
        fields = {
            "frame_count": frame_count,
            "status": status,
            "crc_y": None,
            "crc_uv": None,
            "corrected": 0,
            "faults": FLT_MALFORMED,
            "width": geom["width"],
            "height": geom["height"],
            "exposures": dma_cfg["exposures"],
            "crc_stats": 0,
        }
        return {
            "frame_count": frame_count,
            "malformed": frame.malformed,
            "aborted": True,
            "test": test,
            "test_failed": test,
            "stats": None,
            "crc_stats": 0,
            "writes": [],
            "record": None,
            "record_fields": fields,
            "record_address": address,
        }

    planes = pipeline(frame.image if frame.exposures is None else frame.exposures, cfg, grid, lut)
    out = dma.run(
        planes["luma"], planes["chroma"], dma_cfg, frame_count, geom=geom, stats=planes["stats"], test=test
    )
    out.update(
        {
            "frame_count": frame_count,
            "malformed": "",
            "aborted": False,
            "record_fields": dma.parse_record(out["record"]),
            "planes": planes,
        }
    )
    return out


def memory_image(results):
    """Sparse byte memory (address to byte) after every frame's writes, in order."""
    memory = {}
    for result in results:
        dma.apply(memory, result["writes"])
    return memory


def run_block(register_writes, frames, shading_grid=None, gamma_lut=None):
    """Expected results for one configuration and a list of input frames.

    Each frame is an (H, W) array of 12-bit codes or a list of
    ingress.Beat (for a malformed frame); all of them form one stream.
    """
    beats = []
    for frame in frames:
        if isinstance(frame, np.ndarray):
            beats.extend(ingress.beats_from_image(frame))
        else:
            beats.extend(frame)
    segment = {"beats": beats, "regs": register_writes}
    if shading_grid is not None:
        segment["shading"] = shading_grid
    if gamma_lut is not None:
        segment["gamma"] = gamma_lut
    return run([segment])
