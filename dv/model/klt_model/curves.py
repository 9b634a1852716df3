# Test sensor curves

import numpy as np

from . import pwl

RAW_W = 12
LIN_W = 20
PIX_W = 14
DEC_SLOPE_FRAC = 8
CMP_SLOPE_FRAC = 12

# The test images are 14-bit linear; the sensor model scales them by 16
LINEAR_SHIFT = 4

# Square-law companding: code c decompands to about c * c / 64, an 18-bit range
SENSOR_DEC_KNEES = {
    "dec_x": [256 * k for k in range(16)],
    "dec_y": [1024 * k * k for k in range(16)],
    "dec_slope": [1024 * (2 * k + 1) for k in range(16)],
}

# Compression back to 14 bits by a single slope of 1/16
SENSOR_CMP_KNEES = {
    "cmp_x": [0] + [0xFFFFF] * 15,
    "cmp_y": [0] + [0x3FFF] * 15,
    "cmp_slope": [1 << (CMP_SLOPE_FRAC - LINEAR_SHIFT)] * 16,
}


def decompand(codes, knees):
    return pwl.evaluate(codes, knees["dec_x"], knees["dec_y"], knees["dec_slope"], DEC_SLOPE_FRAC, LIN_W)


def compress(values, knees):
    return pwl.evaluate(values, knees["cmp_x"], knees["cmp_y"], knees["cmp_slope"], CMP_SLOPE_FRAC, PIX_W)


def companding_inverse(knees):
    """Function from 20-bit linear values to the 12-bit codes that decompand nearest to them."""
    table = decompand(np.arange(1 << RAW_W), knees)
    return pwl.inverse_table(table)


def registers(dec_knees=SENSOR_DEC_KNEES, cmp_knees=SENSOR_CMP_KNEES):
    """Register writes (offset to value) that program both curves."""
    writes = {}
    for k in range(16):
        writes[0x110 + 8 * k] = (dec_knees["dec_slope"][k] & 0xFFFF) << 16 | dec_knees["dec_x"][k] & 0xFFF
        writes[0x114 + 8 * k] = dec_knees["dec_y"][k] & 0xFFFFF
        writes[0x220 + 8 * k] = cmp_knees["cmp_x"][k] & 0xFFFFF
        writes[0x224 + 8 * k] = (cmp_knees["cmp_slope"][k] & 0xFFFF) << 16 | cmp_knees["cmp_y"][k] & 0x3FFF
    return writes
