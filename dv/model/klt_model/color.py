# Colour unit

import numpy as np

from .regs import signed

PIX_MAX = (1 << 14) - 1
YUV_MAX = (1 << 10) - 1

# BT.709 coefficients (16 fraction bits, 12-bit in, 10-bit out): Y, Cb, Cr rows and luma offset
BT709 = {
    1: (np.array([[3481, 11709, 1182], [-1876, -6310, 8186], [8186, -7435, -751]]), 0),
    0: (np.array([[2981, 10027, 1012], [-1643, -5527, 7170], [7170, -6513, -657]]), 64),
}


def correct(rgb, cfg):
    """3x3 matrix with offsets, clamped to 14 bits."""
    ccm = np.array([signed(value, 16) for value in cfg["ccm"]], dtype=np.int64).reshape(3, 3)
    offset = np.array([signed(value, 15) for value in cfg["offset"]], dtype=np.int64)
    acc = np.einsum("ij,hwj->hwi", ccm, rgb)
    return np.clip(((acc + 2048) >> 12) + offset, 0, PIX_MAX)


def gamma(values, cfg, lut):
    """12-bit gamma output of 14-bit values."""
    if not cfg["gamma_enable"]:
        return values >> 2
    table = np.append(np.asarray(lut, dtype=np.int64) & 0xFFF, int(lut[-1]) & 0xFFF)
    index = values >> 4
    fraction = values & 15
    return (table[index] * (16 - fraction) + table[index + 1] * fraction + 8) >> 4


def convert(rgb, cfg):
    """10-bit Y, Cb, Cr of 12-bit gamma-coded R', G', B'."""
    matrix, luma_offset = BT709[int(cfg["full_range"])]
    acc = (np.einsum("ij,hwj->hwi", matrix, rgb) + 32768) >> 16
    acc = acc + np.array([luma_offset, 512, 512])
    return np.clip(acc, 0, YUV_MAX)


def downsample(chroma):
    """Average each 2x2 block of (Cb, Cr)."""
    height, width, _ = chroma.shape
    blocks = chroma.reshape(height // 2, 2, width // 2, 2, 2)
    return (blocks.sum(axis=(1, 3)) + 2) >> 2


def yuv(rgb, cfg, lut):
    """10-bit Y, Cb and Cr of every pixel, before downsampling."""
    rgb = np.asarray(rgb, dtype=np.int64)
    return convert(gamma(correct(rgb, cfg), cfg, lut), cfg)


def run(rgb, cfg, lut):
    """Luma (H, W) and chroma (H/2, W/2, 2) of a 14-bit RGB frame (H, W, 3)."""
    full = yuv(rgb, cfg, lut)
    return full[..., 0], downsample(full[..., 1:])
