# Record CRC checks

from . import dma, stats


def crc32_bitwise(data, crc=0):
    """Reflected CRC-32 one bit at a time, as the hardware computes it."""
    crc ^= 0xFFFF_FFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB8_8320 if crc & 1 else 0)
    return crc ^ 0xFFFF_FFFF


def read_rows(memory, base, stride, rows, row_bytes):
    """Row bytes read back from a sparse memory (address to byte)."""
    out = []
    for row in range(rows):
        start = base + row * stride
        try:
            out.append(bytes(memory[start + index] for index in range(row_bytes)))
        except KeyError as missing:
            raise ValueError(f"row {row} not written: address 0x{missing.args[0]:x}") from None
    return out


def check_record(memory, cfg_dma, record_address):
    """Check a record's CRCs against the planes in memory.

    Returns a list of mismatch messages, empty when the record agrees. The
    statistics block is checked when status bit 4 is set. The
    row count and width come from the record itself. An aborted record or
    a missing plane byte is reported as a mismatch, because its CRCs cannot
    be checked.
    """
    try:
        data = bytes(memory[record_address + index] for index in range(dma.RECORD_BYTES))
    except KeyError:
        return [f"no record at 0x{record_address:x}"]
    record = dma.parse_record(data)
    if record["status"] & dma.ST_ABORTED:
        return [f"record of frame {record['frame_count']} is aborted, its CRCs are not checked"]

    scale = 2 if cfg_dma["format"] == dma.FMT_P010 else 1
    row_bytes = record["width"] * scale
    problems = []
    planes = (
        ("Y", cfg_dma["y_base"], cfg_dma["y_stride"], record["height"], record["crc_y"]),
        ("UV", cfg_dma["uv_base"], cfg_dma["uv_stride"], record["height"] // 2, record["crc_uv"]),
    )
    for name, base, stride, rows, expected in planes:
        try:
            crc = dma.crc32(read_rows(memory, base, stride, rows, row_bytes))
        except ValueError as missing:
            problems.append(f"{name} plane: {missing}")
            continue
        if crc != expected:
            problems.append(f"{name} plane CRC 0x{crc:08x}, record says 0x{expected:08x}")

    # Statistics block, or a zero word when none was written
    if not record["status"] & dma.ST_STATS:
        if record["crc_stats"]:
            problems.append(f"statistics CRC 0x{record['crc_stats']:08x} without status bit 4")
        return problems
    try:
        block = read_rows(memory, cfg_dma["stats_base"], stats.BLOCK_BYTES, 1, stats.BLOCK_BYTES)
    except ValueError as missing:
        problems.append(f"statistics block: {missing}")
        return problems
    crc = dma.crc32(block)
    if crc != record["crc_stats"]:
        problems.append(f"statistics CRC 0x{crc:08x}, record says 0x{record['crc_stats']:08x}")
    return problems
