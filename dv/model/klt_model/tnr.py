# Temporal noise filter

import numpy as np

from . import dma

FMT_NV12 = dma.FMT_NV12
FMT_P010 = dma.FMT_P010
ENTRIES = 17
K_ONE = 256
BEAT_BYTES = 16
MAX_BEATS = 16
PAGE_BYTES = 4096


def pack(samples, fmt):
    """Row bytes of 10-bit samples as the DMA stores them."""
    return dma.pack_samples(samples, fmt)


def unpack(row, fmt):
    """10-bit reference samples of one row of plane bytes."""
    data = np.frombuffer(bytes(row), dtype=np.uint8)
    if fmt == FMT_P010:
        words = data.view("<u2").astype(np.int64)
        return words >> 6
    return data.astype(np.int64) << 2


def row_bytes(width, fmt):
    """Bytes of one row of either plane."""
    return 2 * width if fmt == FMT_P010 else width


def plane_rows(luma, chroma, fmt):
    """Row bytes of the Y and UV planes of an output frame."""
    return dma.plane_rows(np.asarray(luma, dtype=np.int64), np.asarray(chroma, dtype=np.int64), fmt)


def plane_crc(rows):
    """CRC-32 of a plane over its rows in row order."""
    return dma.crc32(rows)


def reference(luma, chroma, fmt):
    """Plane rows and CRCs that a frame leaves in memory for the next one.

    Returns (y_rows, uv_rows, crc_y, crc_uv), the bytes in the order the
    fetch engine reads them.
    """
    y_rows, uv_rows = plane_rows(luma, chroma, fmt)
    return y_rows, uv_rows, plane_crc(y_rows), plane_crc(uv_rows)


def reference_samples(y_rows, uv_rows, fmt):
    """Reference luma (H, W) and chroma (H/2, W/2, 2) from plane rows."""
    luma = np.array([unpack(row, fmt) for row in y_rows], dtype=np.int64)
    chroma = np.array([unpack(row, fmt) for row in uv_rows], dtype=np.int64)
    return luma, chroma.reshape(chroma.shape[0], -1, 2)


def bursts(base, stride, rows, size):
    """Bursts of a plane in issue order as (row, address, beats).

    Each row is split at 16 beats, at 4 KB boundaries and at its end.
    """
    result = []
    for row in range(rows):
        address = base + row * stride
        end = address + size
        while address < end:
            page_end = (address // PAGE_BYTES + 1) * PAGE_BYTES
            stop = min(end, page_end, address + MAX_BEATS * BEAT_BYTES)
            result.append((row, address, (stop - address) // BEAT_BYTES))
            address = stop
    return result


def difference(cur, ref):
    return np.abs(np.asarray(cur, dtype=np.int64) - np.asarray(ref, dtype=np.int64))


def motion(d):
    """3x3 sum of d with the neighbours outside the frame mirrored."""
    padded = np.pad(np.asarray(d, dtype=np.int64), 1, mode="reflect")
    height, width = d.shape
    total = np.zeros((height, width), dtype=np.int64)
    for dy in range(3):
        for dx in range(3):
            total += padded[dy:dy + height, dx:dx + width]
    return total


def chroma_motion(m):
    """Largest luma motion of each 2x2 block."""
    height, width = m.shape
    blocks = m.reshape(height // 2, 2, width // 2, 2)
    return blocks.max(axis=(1, 3))


def weight(m, shift, table):
    """Blend weight k (0 to 256) from motion through a 17-entry table."""
    entries = np.minimum(np.asarray(table, dtype=np.int64), K_ONE)
    if entries.shape != (ENTRIES,):
        raise ValueError(f"table of {entries.shape} entries, expected {ENTRIES}")
    x = np.minimum(np.asarray(m, dtype=np.int64) >> shift, 255)
    i = x >> 4
    f = x & 15
    return (entries[i] * (16 - f) + entries[i + 1] * f + 8) >> 4


def blend(cur, ref, k):
    """ref + ((k (cur - ref) + 128) >> 8), shifted arithmetically."""
    cur = np.asarray(cur, dtype=np.int64)
    ref = np.asarray(ref, dtype=np.int64)
    return ref + ((np.asarray(k, dtype=np.int64) * (cur - ref) + 128) >> 8)


def filter_frame(luma, chroma, ref_luma, ref_chroma, cfg):
    """Filtered luma and chroma of one frame against reference samples."""
    luma = np.asarray(luma, dtype=np.int64)
    chroma = np.asarray(chroma, dtype=np.int64)
    m = motion(difference(luma, ref_luma))
    k_luma = weight(m, cfg["shift"], cfg["luma_table"])
    if cfg["chroma_enable"]:
        k_chroma = weight(chroma_motion(m), cfg["shift"], cfg["chroma_table"])
    else:
        k_chroma = np.full(chroma.shape[:2], K_ONE, dtype=np.int64)
    out_luma = blend(luma, ref_luma, k_luma)
    out_chroma = blend(chroma, ref_chroma, k_chroma[..., None])
    return out_luma, out_chroma


def run(luma, chroma, cfg, fmt, ref=None):
    """One frame through the unit.

    luma is (H, W) and chroma (H/2, W/2, 2) of 10-bit samples. ref holds the
    reference plane rows (y_rows, uv_rows) for a filtered frame, or None for
    a frame passed through. Returns the output luma and chroma.
    """
    luma = np.asarray(luma, dtype=np.int64)
    chroma = np.asarray(chroma, dtype=np.int64)
    if ref is None:
        return luma.copy(), chroma.copy()
    ref_luma, ref_chroma = reference_samples(ref[0], ref[1], fmt)
    if ref_luma.shape != luma.shape or ref_chroma.shape != chroma.shape:
        raise ValueError("reference planes differ in size from the frame")
    return filter_frame(luma, chroma, ref_luma, ref_chroma, cfg)


def detail(luma, chroma, cfg, fmt, ref):
    """Motion and weights of a filtered frame, for reports and coverage."""
    ref_luma, ref_chroma = reference_samples(ref[0], ref[1], fmt)
    m = motion(difference(luma, ref_luma))
    k_luma = weight(m, cfg["shift"], cfg["luma_table"])
    mc = chroma_motion(m)
    if cfg["chroma_enable"]:
        k_chroma = weight(mc, cfg["shift"], cfg["chroma_table"])
    else:
        k_chroma = np.full(mc.shape, K_ONE, dtype=np.int64)
    return {"motion": m, "chroma_motion": mc, "k_luma": k_luma, "k_chroma": k_chroma}
