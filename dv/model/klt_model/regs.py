# Register decoding

import numpy as np

PWL_KNEES = 16
SHD_GRID = 33
SHD_POINTS = SHD_GRID * SHD_GRID
SHD_CHANNEL_WORDS = 576
GAMMA_ENTRIES = 1024
MAX_EXPOSURES = 3
HDR_STEPS = 2

# Reset values of the configuration registers that are not zero
RESET = {
    0x100: 0x0010_0040,
    0x204: 0x8000_0002,
    0x208: 0x8000_0002,
    0x430: 0x2,
    0x500: 0x0101,
    0x504: 0x3FFF,
    0x62C: 0xFFFF,
    0x708: 0xFF_FFFF,
}
for _k in range(PWL_KNEES):
    RESET[0x110 + 8 * _k] = (0x0100 << 16) | (0 if _k == 0 else 0xFFF)
    RESET[0x114 + 8 * _k] = 0 if _k == 0 else 0xFFF
    RESET[0x220 + 8 * _k] = 0 if _k == 0 else 0xFFFFF
    RESET[0x224 + 8 * _k] = (0x0040 << 16) | (0 if _k == 0 else 0x3FFF)
for _c in range(4):
    RESET[0x210 + 4 * _c] = 0x1000
for _n in (0, 4, 8):
    RESET[0x400 + 4 * _n] = 0x1000

# HDR registers: offset to writable bits, and their reset values
HDR_CTRL = 0x800
HDR_SAT = 0x804
HDR_RATIO = (0x808, 0x80C)
HDR_BLEND = (0x810, 0x818)
HDR_SLOPE = (0x814, 0x81C)
HDR_BLACK = (0x820, 0x828, 0x830)
HDR_BLACK_B = (0x824, 0x82C, 0x834)
HDR_MASK = {HDR_CTRL: 0x3, HDR_SAT: 0x0FFF_0FFF}
HDR_MASK.update({offset: 0x1_FFFF for offset in HDR_RATIO + HDR_SLOPE})
HDR_MASK.update({offset: 0x0FFF_0FFF for offset in HDR_BLEND + HDR_BLACK + HDR_BLACK_B})
HDR_RESET = {offset: 0 for offset in HDR_MASK}
HDR_RESET.update({HDR_CTRL: 0x1, HDR_SAT: 0x0FFF_0FFF})
HDR_RESET.update({offset: 0x100 for offset in HDR_RATIO})
HDR_RESET.update({offset: 0x0C00_0800 for offset in HDR_BLEND})
HDR_RESET.update({offset: 0x40 for offset in HDR_SLOPE})
RESET.update({offset: value for offset, value in HDR_RESET.items() if value})

# Tone registers
TONE_CTRL = 0x900
TONE_WEIGHT = 0x904
TONE_ZONE_X = 0x908
TONE_ZONE_Y = 0x90C
TONE_STEP_LAST = 0x910
TONE_LIMIT = 0x914
TONE_RECIP = tuple(0x918 + 4 * a for a in range(4))
TONE_RANGE = tuple(0x928 + 4 * n for n in range(5))
TONE_CURVE = tuple(0x93C + 4 * j for j in range(33))
EXPECT2 = (0x9C0, 0x9C4, 0x9C8)
TONE_RANGE_ENTRIES = 17
TONE_RESET = {
    TONE_CTRL: 0x0010_0000,
    TONE_WEIGHT: 0x0040_4040,
    TONE_ZONE_X: 0x2000_0401,
    TONE_ZONE_Y: 0x2000_0401,
    TONE_STEP_LAST: 0x2000_2000,
    TONE_LIMIT: 0x4000_4000,
}
TONE_RESET.update({offset: 0x0017_8000 for offset in TONE_RECIP})
TONE_RESET.update({offset: 0xFFFF_FFFF for offset in TONE_RANGE[:4]})
TONE_RESET[TONE_RANGE[4]] = 0xFF
TONE_RESET.update({offset: 10240 * j for j, offset in enumerate(TONE_CURVE)})
RESET.update({offset: value for offset, value in TONE_RESET.items() if value})

# Noise filter registers and the second set of plane bases
TNR_CTRL = 0xA00
TNR_LUMA = tuple(0xA04 + 4 * n for n in range(9))
TNR_CHROMA = tuple(0xA28 + 4 * n for n in range(9))
TNR_ENTRIES = 17
TNR_K_ONE = 256
TNR_RESET = {offset: 0x0100_0100 for offset in TNR_LUMA[:8] + TNR_CHROMA[:8]}
TNR_RESET.update({TNR_LUMA[8]: 0x100, TNR_CHROMA[8]: 0x100})
DMA_CTRL = 0x628
DMA_ALTERNATE = 1 << 2
Y_BASE2 = (0x640, 0x644)
UV_BASE2 = (0x648, 0x64C)

# Demosaic thresholds: R, T1, T2 and De of green, then of cdiff
DEMOSAIC_RESET = {
    0x300: 0x180,
    0x304: 0x200,
    0x308: 0x2000,
    0x30C: 0x400,
    0x340: 0x180,
    0x344: 0x400,
    0x348: 0x2000,
    0x34C: 0x400,
}


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def signed(value, width):
    """Two's complement value of the low width bits."""
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def image(writes=None):
    """A full register image: reset values with the given offsets written."""
    regs = dict(RESET)
    regs.update(DEMOSAIC_RESET)
    if writes:
        regs.update({offset: value & 0xFFFF_FFFF for offset, value in writes.items()})
    return regs


def decode(regs):
    """Committed configuration as dicts keyed by the klt_pkg field names."""

    # Keep the filter's reset tables out of the image, so that register files written from it stay as they were
    def get(offset):
        return regs.get(offset, TNR_RESET.get(offset, 0))

    cfg = {}
    size = get(0x100)
    cfg["geom"] = {
        "width": field(size, 0, 12),
        "height": field(size, 16, 12),
        "bayer": field(get(0x104), 0, 2),
    }
    exposures = max(1, field(get(HDR_CTRL), 0, 2))
    tone_ctrl = get(TONE_CTRL)
    cfg["ingress"] = {
        "test_pattern": field(get(0x108), 0, 2),
        "exposures": exposures,
        "test_pair": int(field(tone_ctrl, 0, 9) != 0
                         or (field(get(TNR_CTRL), 0, 1) and field(get(DMA_CTRL), 2, 1))),
    }
    dpc = get(0x1A0)
    cfg["frontend"] = {
        "dec_x": [field(get(0x110 + 8 * k), 0, 12) for k in range(PWL_KNEES)],
        "dec_slope": [field(get(0x110 + 8 * k), 16, 16) for k in range(PWL_KNEES)],
        "dec_y": [field(get(0x114 + 8 * k), 0, 20) for k in range(PWL_KNEES)],
        "black": [field(get(0x190 + 4 * i), 0, 20) for i in range(4)],
        "dpc_enable": field(dpc, 31, 1),
        "dpc_threshold": field(dpc, 0, 20),
        "linear_input": int(exposures > 1),
    }
    cell_x = get(0x204)
    cell_y = get(0x208)
    cfg["shading"] = {
        "enable": field(get(0x200), 0, 1),
        "cell_w": field(cell_x, 0, 8),
        "step_x": field(cell_x, 16, 16),
        "cell_h": field(cell_y, 0, 8),
        "step_y": field(cell_y, 16, 16),
        "wb_gain": [field(get(0x210 + 4 * c), 0, 16) for c in range(4)],
    }
    cfg["tone"] = decode_tone(get)
    for unit, base in (("green", 0x300), ("cdiff", 0x340)):
        cfg[unit] = {
            "ratio": field(get(base), 0, 12),
            "t1": field(get(base + 4), 0, 20),
            "t2": field(get(base + 8), 0, 20),
            "de": field(get(base + 12), 0, 20),
        }
    color_ctrl = get(0x430)
    cfg["color"] = {
        "ccm": [field(get(0x400 + 4 * n), 0, 16) for n in range(9)],
        "offset": [field(get(0x424 + 4 * c), 0, 15) for c in range(3)],
        "gamma_enable": field(color_ctrl, 0, 1),
        "full_range": field(color_ctrl, 1, 1),
    }
    zone = get(0x500)
    cfg["stats"] = {
        "zone_w": field(zone, 0, 8),
        "zone_h": field(zone, 8, 8),
        "clip_level": field(get(0x504), 0, 14),
    }
    dma_ctrl = get(DMA_CTRL)
    cfg["dma"] = {
        "y_base": (field(get(0x604), 0, 8) << 32) | (get(0x600) & 0xFFFF_FFF0),
        "uv_base": (field(get(0x60C), 0, 8) << 32) | (get(0x608) & 0xFFFF_FFF0),
        "y_base2": (field(get(Y_BASE2[1]), 0, 8) << 32) | (get(Y_BASE2[0]) & 0xFFFF_FFF0),
        "uv_base2": (field(get(UV_BASE2[1]), 0, 8) << 32) | (get(UV_BASE2[0]) & 0xFFFF_FFF0),
        "y_stride": get(0x610) & 0xFFF0,
        "uv_stride": get(0x614) & 0xFFF0,
        "stats_base": (field(get(0x61C), 0, 8) << 32) | (get(0x618) & 0xFFFF_FFF0),
        "meta_base": (field(get(0x624), 0, 8) << 32) | (get(0x620) & 0xFFFF_FFE0),
        "format": field(dma_ctrl, 0, 1),
        "stats_enable": field(dma_ctrl, 1, 1),
        "alternate": field(dma_ctrl, 2, 1),
        "resp_limit": field(get(0x62C), 0, 16),
        "expect_crc_y": get(0x630) & 0xFFFF_FFFF,
        "expect_crc_uv": get(0x634) & 0xFFFF_FFFF,
        "expect_crc_stats": get(0x638) & 0xFFFF_FFFF,
        "expect2_crc_y": get(EXPECT2[0]) & 0xFFFF_FFFF,
        "expect2_crc_uv": get(EXPECT2[1]) & 0xFFFF_FFFF,
        "expect2_crc_stats": get(EXPECT2[2]) & 0xFFFF_FFFF,
        "exposures": exposures,
    }
    cfg["hdr"] = decode_hdr(get, exposures)
    cfg["tnr"] = decode_tnr(get)
    cfg["safety"] = {
        "wdg_enable": field(get(0x700), 0, 1),
        "wdg_open": field(get(0x704), 0, 24),
        "wdg_close": field(get(0x708), 0, 24),
        "progress_limit": field(get(0x70C), 0, 24),
        "pair_mask": field(get(0x710), 0, 16),
        "irq_mask": field(get(0x714), 0, 16),
        "lock": field(get(0x718), 0, 1),
    }
    return cfg


def decode_tone(get):
    """Tone settings keyed by the tone_cfg_t fields, as the registers hold them."""
    ctrl, weight, limit, last = get(TONE_CTRL), get(TONE_WEIGHT), get(TONE_LIMIT), get(TONE_STEP_LAST)
    zone_x, zone_y = get(TONE_ZONE_X), get(TONE_ZONE_Y)
    ranges = [field(get(TONE_RANGE[n >> 2]), 8 * (n & 3), 8) for n in range(TONE_RANGE_ENTRIES)]
    return {
        "strength": field(ctrl, 0, 9),
        "alpha": field(ctrl, 16, 5),
        "weight_r": field(weight, 0, 8),
        "weight_g": field(weight, 8, 8),
        "weight_b": field(weight, 16, 8),
        "zone_cols": field(zone_x, 0, 6),
        "zone_rows": field(zone_y, 0, 5),
        "zone_w": field(zone_x, 8, 8),
        "zone_h": field(zone_y, 8, 8),
        "step_x": field(zone_x, 16, 16),
        "step_y": field(zone_y, 16, 16),
        "step_x_last": field(last, 0, 16),
        "step_y_last": field(last, 16, 16),
        "boost": field(limit, 0, 15),
        "cut": field(limit, 16, 15),
        "recip_mantissa": [field(get(offset), 0, 16) for offset in TONE_RECIP],
        "recip_shift": [field(get(offset), 16, 6) for offset in TONE_RECIP],
        "curve": [field(get(offset), 0, 19) for offset in TONE_CURVE],
        "range": ranges,
        "cmp_x": [field(get(0x220 + 8 * k), 0, 20) for k in range(PWL_KNEES)],
        "cmp_y": [field(get(0x224 + 8 * k), 0, 14) for k in range(PWL_KNEES)],
        "cmp_slope": [field(get(0x224 + 8 * k), 16, 16) for k in range(PWL_KNEES)],
    }


def tnr_table(get, offsets):
    """The 17 weights of a noise filter table, two to a word."""
    return [field(get(offsets[n >> 1]), 16 * (n & 1), 9) for n in range(TNR_ENTRIES)]


def decode_tnr(get):
    """Noise filter settings keyed by the tnr_cfg_t fields."""
    ctrl = get(TNR_CTRL)
    return {
        "enable": field(ctrl, 0, 1),
        "chroma_enable": field(ctrl, 1, 1),
        "shift": field(ctrl, 4, 3),
        "luma_table": tnr_table(get, TNR_LUMA),
        "chroma_table": tnr_table(get, TNR_CHROMA),
    }


def tnr_writes(luma=None, chroma=None, shift=0, enable=True, chroma_enable=True):
    """Register writes of a noise filter setting; a table of None is 256 throughout."""
    writes = {TNR_CTRL: int(bool(enable)) | int(bool(chroma_enable)) << 1 | (shift & 0x7) << 4}
    for offsets, table in ((TNR_LUMA, luma), (TNR_CHROMA, chroma)):
        table = [TNR_K_ONE] * TNR_ENTRIES if table is None else list(table)
        if len(table) != TNR_ENTRIES:
            raise ValueError(f"a noise filter table holds {TNR_ENTRIES} weights, not {len(table)}")
        for n, offset in enumerate(offsets):
            pair = table[2 * n : 2 * n + 2]
            writes[offset] = sum((value & 0x1FF) << (16 * index) for index, value in enumerate(pair))
    return writes


def alternate_writes(writes, y_base2, uv_base2, alternate=True):
    """Add the second base set and DMA_CTRL.ALTERNATE to register writes, keeping the other DMA_CTRL bits."""
    writes.update({Y_BASE2[0]: y_base2 & 0xFFFF_FFF0, Y_BASE2[1]: (y_base2 >> 32) & 0xFF,
                   UV_BASE2[0]: uv_base2 & 0xFFFF_FFF0, UV_BASE2[1]: (uv_base2 >> 32) & 0xFF})
    control = writes.get(DMA_CTRL, 0) & ~DMA_ALTERNATE
    writes[DMA_CTRL] = control | (DMA_ALTERNATE if alternate else 0)
    return writes


def tone_recip(area):
    """Mantissa and shift of a zone-area reciprocal: P = 15 + ceil(log2 A), M = round(2^P / A).

    M then lies from 2^15 to 2^16 - 1 and fits its 16-bit field. The 16 of the
    rule in the specification would give 2^16 for every power-of-two area.
    """
    area = max(int(area), 1)
    shift = 15 + (area - 1).bit_length()
    return min((2 * (1 << shift) + area) // (2 * area), 0xFFFF), shift


def tone_steps(size, rest):
    """Spatial steps of an inner and of the last node interval."""
    return min((65536 + size) // (2 * size), 0xFFFF), min((2 * 65536 + size + rest) // (2 * (size + rest)), 0xFFFF)


def tone_writes(width, height, strength=256, alpha=16, zones=(1, 1), zone_size=None, weights=(64, 64, 64),
                boost=0x4000, cut=0x4000, curve=None, ranges=None, expect2=None):
    """Register writes of a tone setting for a W x H frame.

    zones is (ZC, ZR). zone_size (ZW, ZH) in quads defaults to the quad
    count over the zone count, rounded down. The reciprocals and the steps
    follow from the zone sizes. curve is the 33 target levels (identity
    when None) and ranges the 17 range weights (flat when None).
    """
    quad_cols, quad_rows = width // 2, height // 2
    columns, rows = zones
    zone_w, zone_h = zone_size or (quad_cols // columns, quad_rows // rows)
    rest_w = quad_cols - (columns - 1) * zone_w
    rest_h = quad_rows - (rows - 1) * zone_h
    curve = [10240 * j for j in range(33)] if curve is None else list(curve)
    ranges = [255] * TONE_RANGE_ENTRIES if ranges is None else list(ranges)
    step_x, step_x_last = tone_steps(zone_w, rest_w)
    step_y, step_y_last = tone_steps(zone_h, rest_h)
    writes = {
        TONE_CTRL: (strength & 0x1FF) | (alpha & 0x1F) << 16,
        TONE_WEIGHT: weights[0] | weights[1] << 8 | weights[2] << 16,
        TONE_ZONE_X: columns | zone_w << 8 | step_x << 16,
        TONE_ZONE_Y: rows | zone_h << 8 | step_y << 16,
        TONE_STEP_LAST: step_x_last | step_y_last << 16,
        TONE_LIMIT: boost | cut << 16,
    }
    areas = (zone_w * zone_h, rest_w * zone_h, zone_w * rest_h, rest_w * rest_h)
    for offset, area in zip(TONE_RECIP, areas):
        mantissa, shift = tone_recip(area)
        writes[offset] = mantissa | shift << 16
    for n, offset in enumerate(TONE_RANGE):
        entries = ranges[4 * n : 4 * n + 4]
        writes[offset] = sum((value & 0xFF) << (8 * index) for index, value in enumerate(entries))
    for offset, level in zip(TONE_CURVE, curve):
        writes[offset] = level & 0x7FFFF
    if expect2 is not None:
        writes.update(dict(zip(EXPECT2, expect2)))
    return writes


def decode_hdr(get, exposures):
    """HDR settings: black[exposure][phase], and the ratio, thresholds, slope and saturation of each step."""
    blend = [get(offset) for offset in HDR_BLEND]
    black = []
    for e in range(MAX_EXPOSURES):
        pair_a, pair_b = get(HDR_BLACK[e]), get(HDR_BLACK_B[e])
        black.append([field(pair_a, 0, 12), field(pair_a, 16, 12), field(pair_b, 0, 12), field(pair_b, 16, 12)])
    return {
        "exposures": exposures,
        "black": black,
        "ratio": [field(get(offset), 0, 17) for offset in HDR_RATIO],
        "low": [field(word, 0, 12) for word in blend],
        "high": [field(word, 16, 12) for word in blend],
        "slope": [field(get(offset), 0, 17) for offset in HDR_SLOPE],
        "saturation": [field(get(HDR_SAT), 16 * s, 12) for s in range(HDR_STEPS)],
    }


def hdr_writes(exposures, black=None, ratio=(0x100, 0x100), low=(0x800, 0x800), high=(0xC00, 0xC00),
               saturation=(0xFFF, 0xFFF), slope=None):
    """Register writes of an HDR setting; the slope defaults to round(65536 / (high - low))."""
    black = black or [[0] * 4 for _ in range(MAX_EXPOSURES)]
    if slope is None:
        slope = [(65536 + (top - bottom) // 2) // (top - bottom) if top > bottom else 0 for bottom, top in zip(low, high)]
    writes = {HDR_CTRL: exposures, HDR_SAT: saturation[0] | saturation[1] << 16}
    for s in range(HDR_STEPS):
        writes[HDR_RATIO[s]] = ratio[s]
        writes[HDR_BLEND[s]] = low[s] | high[s] << 16
        writes[HDR_SLOPE[s]] = min(slope[s], 0x1_FFFF)
    for e in range(MAX_EXPOSURES):
        writes[HDR_BLACK[e]] = black[e][0] | black[e][1] << 16
        writes[HDR_BLACK_B[e]] = black[e][2] | black[e][3] << 16
    return writes


def shading_reset():
    """Grid after the hardware pass: unity gain everywhere."""
    return np.full((4, SHD_GRID, SHD_GRID), 0x1000, dtype=np.int64)


def gamma_reset():
    """Gamma LUT after the hardware pass: entry i is 4i."""
    return 4 * np.arange(GAMMA_ENTRIES, dtype=np.int64)


def shading_words(grid):
    """Host words (offset to value) of a (4, 33, 33) grid."""
    words = {}
    for channel in range(4):
        points = np.append(np.asarray(grid[channel]).reshape(-1), 0)
        for word in range((SHD_POINTS + 1) // 2):
            low = int(points[2 * word]) & 0x7FFF
            high = int(points[2 * word + 1]) & 0x7FFF
            words[0x4000 + 4 * (SHD_CHANNEL_WORDS * channel + word)] = low | high << 15
    return words


def shading_from_words(words, grid=None):
    """(4, 33, 33) grid from host words written over grid (reset when None)."""
    grid = (shading_reset() if grid is None else np.array(grid, dtype=np.int64)).reshape(4, -1)
    for channel in range(4):
        for word in range((SHD_POINTS + 1) // 2):
            offset = 0x4000 + 4 * (SHD_CHANNEL_WORDS * channel + word)
            if offset in words:
                value = words[offset]
                grid[channel, 2 * word] = value & 0x7FFF
                if 2 * word + 1 < SHD_POINTS:
                    grid[channel, 2 * word + 1] = (value >> 15) & 0x7FFF
    return grid.reshape(4, SHD_GRID, SHD_GRID)


def gamma_words(lut):
    """Host words (offset to value) of a 1,024-entry gamma LUT."""
    lut = np.asarray(lut)
    return {
        0x8000 + 4 * word: (int(lut[2 * word]) & 0xFFF) | (int(lut[2 * word + 1]) & 0xFFF) << 12
        for word in range(GAMMA_ENTRIES // 2)
    }


def gamma_from_words(words, lut=None):
    """1,024-entry gamma LUT from host words written over lut (reset when None)."""
    lut = gamma_reset() if lut is None else np.array(lut, dtype=np.int64)
    for word in range(GAMMA_ENTRIES // 2):
        offset = 0x8000 + 4 * word
        if offset in words:
            lut[2 * word] = words[offset] & 0xFFF
            lut[2 * word + 1] = (words[offset] >> 12) & 0xFFF
    return lut
