# Statistics block

import zlib

import numpy as np

ZONES_X = 16
ZONES_Y = 12
ZONES = ZONES_X * ZONES_Y
BINS = 256
WORDS = ZONES + BINS // 4
BLOCK_BYTES = 16 * WORDS
HISTOGRAM_OFFSET = 16 * ZONES
LUMA_WEIGHTS = (54, 183, 19)
LUMA_SHIFT = 14


def luma_bin(rgb):
    """Histogram bin of every pixel of an (..., 3) image."""
    rgb = np.asarray(rgb, dtype=np.int64)
    weighted = LUMA_WEIGHTS[0] * rgb[..., 0] + LUMA_WEIGHTS[1] * rgb[..., 1] + LUMA_WEIGHTS[2] * rgb[..., 2]
    return weighted >> LUMA_SHIFT


def zone_index(height, width, zone_w, zone_h):
    """Row-major zone of every pixel, -1 outside the grid."""
    if zone_w == 0 or zone_h == 0:
        return np.full((height, width), -1, dtype=np.int64)
    zx = np.arange(width, dtype=np.int64) // zone_w
    zy = np.arange(height, dtype=np.int64) // zone_h
    inside = (zy[:, None] < ZONES_Y) & (zx[None, :] < ZONES_X)
    return np.where(inside, zy[:, None] * ZONES_X + zx[None, :], -1)


def sums(rgb, cfg):
    """Zone sums (192, 4) as R, G, B and clipped count, and the 256 bins, all modulo 2^32."""
    rgb = np.asarray(rgb, dtype=np.int64)
    height, width, _ = rgb.shape
    zones = zone_index(height, width, cfg["zone_w"], cfg["zone_h"]).reshape(-1)
    pixels = rgb.reshape(-1, 3)
    clipped = np.any(pixels >= cfg["clip_level"], axis=1).astype(np.int64)
    inside = zones >= 0

    # Accumulate zone records
    records = np.zeros((ZONES, 4), dtype=np.int64)
    for channel in range(3):
        np.add.at(records[:, channel], zones[inside], pixels[inside, channel])
    np.add.at(records[:, 3], zones[inside], clipped[inside])

    # Count every pixel into its bin
    bins = np.bincount(luma_bin(pixels), minlength=BINS).astype(np.int64)
    return records & 0xFFFF_FFFF, bins & 0xFFFF_FFFF


def block(rgb, cfg):
    """The 4,096-byte statistics block of one frame.

    rgb is the (H, W, 3) 14-bit output of colour-difference reconstruction
    and cfg the stats section of the committed configuration.
    """
    records, bins = sums(rgb, cfg)
    return records.astype("<u4").tobytes() + bins.astype("<u4").tobytes()


def words(data):
    """The 256 readout words of a block as 128-bit integers, R or bin 4k in the low bits."""
    return [int.from_bytes(data[16 * index : 16 * index + 16], "little") for index in range(WORDS)]


def crc32(data):
    return zlib.crc32(bytes(data))
