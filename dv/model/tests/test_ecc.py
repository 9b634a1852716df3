#!/usr/bin/env python3
# Record attribution of corrected and uncorrectable errors in the model

import model_test
from klt_model import dma, ecc

checker = model_test.Checker("ecc")

# DMA corrections follow the data, others the frame in the pixel units
checker.check(ecc.owner("y_fifo", data_frame=3, pixel_frame=4) == 3, "Y FIFO word of frame 3")
checker.check(ecc.owner("stats_fifo", data_frame=5, pixel_frame=6) == 5, "readout of frame 5")
checker.check(ecc.owner("zone_readout", data_frame=5, pixel_frame=6) == 5, "zone bank readout")
checker.check(ecc.owner("elastic", data_frame=3, pixel_frame=4) == 4, "elastic buffer in frame 4")
checker.check(ecc.owner("working", next_grant=2) == 2, "scrubber between frames")
for store, kwargs in (("y_fifo", {"pixel_frame": 4}), ("green_row", {}), ("nowhere", {"pixel_frame": 1})):
    try:
        ecc.owner(store, **kwargs)
        checker.check(False, f"{store} without its frame refused")
    except ValueError:
        checker.check(True, f"{store} without its frame refused")

# Bounds add up per record
events = [
    {"store": "working", "next_grant": 2, "reads": 1},
    {"store": "y_fifo", "data_frame": 3, "pixel_frame": 4, "reads": 1},
    {"store": "green_row", "pixel_frame": 4, "reads": None},
    {"store": "elastic", "pixel_frame": 4, "reads": 1},
]
bounds = ecc.record_counts(events, range(1, 5))
checker.check(bounds == {1: (0, 0), 2: (1, 1), 3: (1, 1), 4: (2, None)}, f"bounds {bounds}")
try:
    ecc.record_counts(events, range(1, 4))
    checker.check(False, "a correction owed to a frame that is not run refused")
except ValueError:
    checker.check(True, "a correction owed to a frame that is not run refused")

# Codeword edges of INJ_CTRL
checker.check(ecc.highest_bit(0, False) == 38 and ecc.highest_bit(0, True) == 37, "working register")
checker.check(ecc.highest_bit(7, False) == 95 and ecc.highest_bit(8, True) == 28, "pass-2 and chroma")
checker.check(all(ecc.highest_bit(target, False) == 71 for target in (11, 12, 13, 14)), "DMA stores")
checker.check(ecc.highest_bit(15, False) == 48 and ecc.highest_bit(16, True) == 47, "burst queues")
checker.check(ecc.highest_bit(17, False) == 15 and ecc.highest_bit(18, True) == 9, "order queues")
checker.check(ecc.highest_bit(19, False) == 33, "histogram bin with its parity")
checker.check(sorted(ecc.TARGETS) == list(range(26)), "every target listed")

# Counter upsets reach bit 31 of a frame counter and bit 11 of a line counter
checker.check([ecc.highest_counter_bit(target) for target in range(4)] == [31, 31, 11, 11],
              "counter widths")

# Queue corrections follow the burst's frame
checker.check(ecc.owner("y_burst", data_frame=3, pixel_frame=4) == 3, "Y burst queue entry of frame 3")
checker.check(ecc.owner("b_order", data_frame=2, pixel_frame=3) == 2, "response order entry of frame 2")

# A double-bit error in a DMA FIFO word marks its frame
fields = ecc.dma_double("uv_fifo")
checker.check(fields["status"] == dma.ST_ABORTED | dma.ST_RECOVERY and fields["faults"] == 1 << 2,
              "aborted, recovery and ECC_DATA")
try:
    ecc.dma_double("w_order")
    checker.check(False, "an order FIFO carries no data")
except ValueError:
    checker.check(True, "an order FIFO carries no data")

# A damaged queue entry aborts every frame whose record burst is still to come
fields = ecc.queue_double({2: False, 3: False})
checker.check(all(fields[frame]["status"] == dma.ST_ABORTED | dma.ST_RECOVERY
                  and fields[frame]["faults"] == 1 << 2 for frame in (2, 3)), "both held frames aborted")
checker.check(ecc.queue_double({2: True, 3: False})[2] is None, "an issued record is kept")

# A histogram bin fails its check at the update or at the move
checker.check(not ecc.histogram_flip("update")["partial_stats"], "no block after an update error")
checker.check(not ecc.histogram_flip("move")["partial_stats"], "no block after a move error")
try:
    ecc.histogram_flip("scrub")
    checker.check(False, "a histogram check outside the update and move refused")
except ValueError:
    checker.check(True, "a histogram check outside the update and move refused")

checker.finish()
