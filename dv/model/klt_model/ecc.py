# Record attribution of ECC events

from . import dma

FLT_ECC_DATA = 1 << 2

# Stores read by the DMA; their corrections belong to the frame whose data
# the word carries
DMA_STORES = frozenset({
    "y_fifo", "uv_fifo", "stats_fifo", "y_burst", "uv_burst", "w_order", "b_order", "ledger",
    "zone_readout", "hist_ram",
})

# DMA queues whose entries describe bursts; a double-bit error in one names
# no frame
QUEUE_STORES = frozenset({"y_burst", "uv_burst", "w_order", "b_order", "ledger"})

# Stores on the pixel and register side; their corrections belong to the
# frame in the pixel units, or to the next frame granted
PIXEL_STORES = frozenset({
    "elastic", "frontend_row", "green_row", "cdiff1_row", "cdiff2_row", "chroma_row",
    "zone_bank", "store_bank", "shading_active", "gamma_active", "shadow", "working", "backup", "reserve",
    "table_staging", "table_backup",
})

# Injection targets of INJ_CTRL kinds 0 and 1: store and codeword width
TARGETS = {
    0: ("working", 39),
    1: ("table_staging", 38),
    2: ("table_staging", 32),
    3: ("elastic", 37),
    4: ("frontend_row", 48),
    5: ("green_row", 36),
    6: ("cdiff1_row", 64),
    7: ("cdiff2_row", 96),
    8: ("chroma_row", 30),
    9: ("shading_active", 38),
    10: ("gamma_active", 32),
    11: ("y_fifo", 72),
    12: ("uv_fifo", 72),
    13: ("zone_bank", 72),
    14: ("stats_fifo", 72),
    15: ("y_burst", 49),
    16: ("uv_burst", 49),
    17: ("w_order", 16),
    18: ("b_order", 11),
    19: ("histogram", 34),
    20: ("ledger", 20),
    21: ("hist_ram", 72),
    22: ("store_bank", 32),
    23: ("store_bank", 32),
    24: ("store_bank", 32),
    25: ("store_bank", 32),
}

# Counter upset targets of INJ_CTRL kind 2: counter width in bits
COUNTER_WIDTHS = {0: 32, 1: 32, 2: 12, 3: 12}


def highest_bit(target, double):
    """Highest BIT that INJ_CTRL accepts for a target (BIT + 1 is flipped too when double)."""
    width = TARGETS[target][1]
    return width - 2 if double else width - 1


def highest_counter_bit(target):
    """Highest BIT that INJ_CTRL accepts for a counter upset of a target."""
    return COUNTER_WIDTHS[target] - 1


def owner(store, data_frame=None, pixel_frame=None, next_grant=None):
    """Frame count of the record that counts one corrected error.

    data_frame is the frame whose data or burst the word carries, pixel_frame
    the frame in flight in the pixel units when the correction is made (None
    between frames) and next_grant the frame granted next.
    """
    if store in DMA_STORES:
        if data_frame is None:
            raise ValueError(f"a correction in {store} needs the frame of its word")
        return data_frame
    if store not in PIXEL_STORES:
        raise ValueError(f"unknown store {store}")
    if pixel_frame is not None:
        return pixel_frame
    if next_grant is None:
        raise ValueError(f"a correction in {store} between frames needs the next grant")
    return next_grant


def record_counts(events, frames):
    """Bounds of the corrected-error count of each record.

    events lists dicts with the keys of owner() and "reads", the number of
    reads that correct the word, or None where only at least one is known.
    Returns {frame count: (minimum, maximum)}, maximum None when unbounded.
    """
    bounds = {frame: [0, 0] for frame in frames}
    for event in events:
        frame = owner(event["store"], event.get("data_frame"), event.get("pixel_frame"),
                      event.get("next_grant"))
        if frame not in bounds:
            raise ValueError(f"a correction is owed to frame {frame}, which is not run")
        reads = event.get("reads")
        bounds[frame][0] += 1 if reads is None else reads
        if reads is None or bounds[frame][1] is None:
            bounds[frame][1] = None
        else:
            bounds[frame][1] += reads
    return {frame: tuple(pair) for frame, pair in bounds.items()}


def dma_double(store):
    """Record fields of the frame whose DMA word took a double-bit error."""
    if store not in ("y_fifo", "uv_fifo", "stats_fifo"):
        raise ValueError(f"{store} is not a DMA data FIFO")
    return {"aborted": True, "status": dma.ST_ABORTED | dma.ST_RECOVERY, "faults": FLT_ECC_DATA,
            "corrected": 0}


def queue_double(held):
    """Record fields of each frame held in the DMA when a queue entry fails its check.

    held maps the frame count of every frame held in the DMA to True when its
    record burst has already been issued. Every frame whose record burst is
    still to come is aborted with the recovery bit and ECC_DATA. A frame whose
    record was issued keeps it, with the same bits added while its beats are
    still to be sent, which a port cannot order against the error, so it is
    returned as None.
    """
    fields = {}
    for frame, issued in held.items():
        if issued:
            fields[frame] = None
        else:
            fields[frame] = {"aborted": True, "status": dma.ST_ABORTED | dma.ST_RECOVERY,
                             "faults": FLT_ECC_DATA}
    return fields


def histogram_flip(found_at):
    """Record fields of the frame whose histogram bin failed a parity check.

    A single flip fails a check as a double flip does. Found at an update or
    at the move into the histogram RAM bank, the recovery aborts the frame and
    no block is written.
    """
    if found_at not in ("update", "move"):
        raise ValueError(f"a histogram check is made at an update or at the move, not {found_at}")
    return {"aborted": True, "status": dma.ST_ABORTED | dma.ST_RECOVERY, "faults": FLT_ECC_DATA,
            "partial_stats": False}
