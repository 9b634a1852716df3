# Tone grid choices of the expected records

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "model"))

from klt_model import dma, top  # noqa: E402

STATUS_LOW = 0x7F
FLT_ECC_DATA = 1 << 2


def _record(fields, grid_bits, node_errors):
    faults = fields["faults"]
    # The swap rule reads every ECC_DATA as a possible node error. Where the
    # test flips no grid node, hide the bit so that a lost grid is refused.
    if not node_errors:
        faults &= ~FLT_ECC_DATA
    return {"frame_count": fields["frame_count"], "status": (fields["status"] & STATUS_LOW) | grid_bits,
            "faults": faults}


def choices(results, records, node_errors=False):
    """Status bits [31:7] that the swap rule allows for each frame.

    results are the model's results of one start, and records the expected
    record fields of the same frames. The rule judges the grid of a record
    only by bits [6:0] and the fault flags of the records before it, and the
    scoreboard compares those exactly. A record whose grid is among the
    choices therefore passes top.lineage on the records read back.
    """
    allowed = []
    chosen = []
    for index, result in enumerate(results):
        options = [0] + [dma.grid_status(True, results[n]["frame_count"]) for n in range(index)]
        kept = []
        for grid_bits in options:
            trial = chosen + [_record(records[index], grid_bits, node_errors)]
            if not top.lineage(trial, results[: index + 1]):
                kept.append(grid_bits)
        if not kept:
            raise ValueError(f"the swap rule allows no grid for frame {result['frame_count']}")
        allowed.append(kept)
        chosen.append(_record(records[index], kept[0], node_errors))
    return allowed


def describe(grid_bits):
    if not grid_bits & dma.ST_GRID:
        return "no grid"
    return f"the grid of frame {grid_bits >> dma.GRID_FRAME_LSB}"


def write(directory, results, records, first_slot=0, node_errors=False, append=False):
    """Add the choices of one start to grids.txt, one line a slot: slot, count, values."""
    allowed = choices(results, records, node_errors)
    with open(os.path.join(directory, "grids.txt"), "a" if append else "w") as out:
        for offset, (result, values) in enumerate(zip(results, allowed)):
            out.write(f"{first_slot + offset} {len(values)} {' '.join(f'{value:08x}' for value in values)}\n")
            if len(values) > 1:
                print(f"  frame {result['frame_count']}: mapped with "
                      f"{' or '.join(describe(value) for value in values)}", flush=True)
    return allowed
