# DMA memory image

import zlib

import numpy as np

from . import stats as stats_block

FMT_NV12 = 0
FMT_P010 = 1
RECORD_BYTES = 32
RECORD_SLOTS = 16

# Record status bits
ST_ABORTED = 1 << 0
ST_BUS_ERROR = 1 << 1
ST_MALFORMED = 1 << 2
ST_RECOVERY = 1 << 3
ST_STATS = 1 << 4
ST_TEST_FRAME = 1 << 5
ST_TEST_FAIL = 1 << 6
ST_GRID = 1 << 7
GRID_FRAME_LSB = 8
GRID_FRAME_MASK = 0xFF_FFFF

# Reference bits of record word 0x18
REF_USED = 1 << 30
REF_FAILED = 1 << 31


def pack_samples(samples, fmt):
    """Bytes of a row of 10-bit samples in NV12 or P010 form."""
    samples = np.asarray(samples, dtype=np.int64)
    if fmt == FMT_P010:
        return (samples << 6).astype("<u2").tobytes()
    return np.minimum(255, (samples + 2) >> 2).astype(np.uint8).tobytes()


def plane_rows(luma, chroma, fmt):
    """Row bytes of the Y and UV planes.

    luma is (H, W) 10-bit, chroma is (H/2, W/2, 2) with Cb in [..., 0] and
    Cr in [..., 1].
    """
    y_rows = [pack_samples(row, fmt) for row in luma]
    uv_rows = [pack_samples(row.reshape(-1), fmt) for row in chroma]
    return y_rows, uv_rows


def crc32(rows):
    """CRC-32 of a plane: zlib CRC of its rows in address order."""
    crc = 0
    for row in rows:
        crc = zlib.crc32(row, crc)
    return crc


def grid_status(grid_valid, grid_frame):
    """Status bits [31:7] of the tone grid that mapped a frame."""
    if not grid_valid:
        return 0
    return ST_GRID | (grid_frame & GRID_FRAME_MASK) << GRID_FRAME_LSB


def record_address(meta_base, frame_count):
    return meta_base + RECORD_BYTES * (frame_count % RECORD_SLOTS)


def record_bytes(frame_count, status, crc_y, crc_uv, corrected, faults, width, height, crc_stats=0,
                 exposures=1, ref_used=False, ref_failed=False):
    words = [
        frame_count & 0xFFFF_FFFF,
        status,
        crc_y,
        crc_uv,
        corrected & 0xFFFF_FFFF,
        faults,
        geometry_word(width, height, exposures, ref_used, ref_failed),
        crc_stats,
    ]
    return np.array(words, dtype="<u4").tobytes()


def record_from_fields(fields):
    """The 32 record bytes of parsed record fields, the reference bits included."""
    return record_bytes(fields["frame_count"], fields["status"] & 0xFFFF_FFFF, (fields["crc_y"] or 0) & 0xFFFF_FFFF,
                        (fields["crc_uv"] or 0) & 0xFFFF_FFFF, fields["corrected"], fields["faults"],
                        fields["width"], fields["height"], (fields.get("crc_stats") or 0) & 0xFFFF_FFFF,
                        fields.get("exposures", 1), fields.get("ref_used", 0), fields.get("ref_failed", 0))


def geometry_word(width, height, exposures=1, ref_used=False, ref_failed=False):
    """Record word 0x18: width, height, exposure count and the reference bits."""
    word = (width & 0xFFF) | (height & 0xFFF) << 16 | (exposures & 0x3) << 28
    return word | (REF_USED if ref_used else 0) | (REF_FAILED if ref_failed else 0)


def parse_record(data):
    words = np.frombuffer(bytes(data[:RECORD_BYTES]), dtype="<u4")
    return {
        "frame_count": int(words[0]),
        "status": int(words[1]),
        "crc_y": int(words[2]),
        "crc_uv": int(words[3]),
        "corrected": int(words[4]),
        "faults": int(words[5]),
        "width": int(words[6] & 0xFFF),
        "height": int((words[6] >> 16) & 0xFFF),
        "exposures": int((words[6] >> 28) & 0x3),
        "crc_stats": int(words[7]),
        "grid_valid": int(words[1] >> 7) & 1,
        "grid_frame": int(words[1] >> GRID_FRAME_LSB),
        "ref_used": int(words[6] >> 30) & 1,
        "ref_failed": int(words[6] >> 31) & 1,
    }


def write_set(cfg, frame_count):
    """Plane bases (Y, UV) that a frame writes: set 1 for an odd frame count under alternation."""
    if cfg.get("alternate") and frame_count % 2:
        return cfg["y_base2"], cfg["uv_base2"]
    return cfg["y_base"], cfg["uv_base"]


def reference_set(cfg, frame_count):
    """Plane bases that frame n - 1 wrote under alternation: set 0 when n is odd, set 1 when even."""
    if frame_count % 2:
        return cfg["y_base"], cfg["uv_base"]
    return cfg["y_base2"], cfg["uv_base2"]


def run(luma, chroma, cfg, frame_count, status=0, corrected=0, faults=0, geom=None, stats=None, test=False,
        test_second=False, ref_used=False, ref_failed=False):
    """Writes of one completed frame: list of (address, bytes) and the CRCs.

    cfg is the dma section of the committed configuration. geom gives the
    width and height for the record (taken from luma when absent). stats is
    the frame's statistics block, written at stats_base when
    cfg["stats_enable"] is set. A test frame is checked against the expected
    CRCs before its record is written (EXPECT_*2 for the second frame of a
    test sequence), and a difference sets status bit 6 and test_failed.
    status may carry the tone grid bits [31:7]. The planes go to the base set
    that write_set() gives, and ref_used and ref_failed are the reference
    bits of record word 0x18.
    """
    fmt = cfg["format"]
    height, width = luma.shape
    if geom is not None:
        width, height = geom["width"], geom["height"]
    y_rows, uv_rows = plane_rows(luma, chroma, fmt)
    y_base, uv_base = write_set(cfg, frame_count)
    writes = []
    for row, data in enumerate(y_rows):
        writes.append((y_base + row * cfg["y_stride"], data))
    for row, data in enumerate(uv_rows):
        writes.append((uv_base + row * cfg["uv_stride"], data))
    crc_y = crc32(y_rows)
    crc_uv = crc32(uv_rows)

    # Statistics block after both planes
    written = None
    crc_stats = 0
    if cfg.get("stats_enable") and stats is not None:
        written = bytes(stats)
        crc_stats = stats_block.crc32(written)
        writes.append((cfg["stats_base"], written))
        status |= ST_STATS

    # Check a test frame against the expected CRCs
    test_failed = False
    if test:
        status |= ST_TEST_FRAME
        prefix = "expect2_" if test_second else "expect_"
        test_failed = crc_y != cfg.get(prefix + "crc_y", 0) or crc_uv != cfg.get(prefix + "crc_uv", 0)
        if written is not None:
            test_failed |= crc_stats != cfg.get(prefix + "crc_stats", 0)
        if test_failed:
            status |= ST_TEST_FAIL

    record = record_bytes(frame_count, status, crc_y, crc_uv, corrected, faults, width, height, crc_stats,
                          cfg.get("exposures", 1), ref_used, ref_failed)
    writes.append((record_address(cfg["meta_base"], frame_count), record))
    return {
        "writes": writes,
        "y_rows": y_rows,
        "uv_rows": uv_rows,
        "crc_y": crc_y,
        "crc_uv": crc_uv,
        "stats": written,
        "crc_stats": crc_stats,
        "test": bool(test),
        "test_second": bool(test and test_second),
        "test_failed": test_failed,
        "record": record,
        "record_address": record_address(cfg["meta_base"], frame_count),
        "y_base": y_base,
        "uv_base": uv_base,
    }


def apply(memory, writes):
    """Apply (address, bytes) writes to a sparse byte memory (dict)."""
    for address, data in writes:
        for index, byte in enumerate(data):
            memory[address + index] = byte
    return memory
