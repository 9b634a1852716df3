#!/usr/bin/env python3
# Bayer phases and image set

import numpy as np

import model_test
import klt_images  # noqa: I001
from klt_model import cfa

checker = model_test.Checker("mosaic")

# Colours of the top-left 2x2 cell of each phase, R G B as 0 1 2
CELLS = {
    cfa.RGGB: [[0, 1], [1, 2]],
    cfa.GRBG: [[1, 0], [2, 1]],
    cfa.GBRG: [[1, 2], [0, 1]],
    cfa.BGGR: [[2, 1], [1, 0]],
}

# Mosaic an image whose channels are 0, 1 and 2, so each site shows its plane
print("phase cells")
height, width = 16, 64
planes = np.broadcast_to(np.arange(3), (height, width, 3))
for phase, cell in CELLS.items():
    raw = cfa.mosaic(planes, phase)
    expected = np.tile(np.array(cell), (height // 2, width // 2))
    checker.check(np.array_equal(raw, expected), f"{cfa.PHASE_NAMES[phase]} site colours")

    # Green sites on the red row are Gr, on the blue row Gb
    sites = cfa.site_map(phase, 2, 2)
    red_row = 0 if 0 in cell[0] else 1
    green_col = cell[red_row].index(1)
    checker.check(sites[red_row, green_col] == cfa.CFA_GR, f"{cfa.PHASE_NAMES[phase]} Gr on the red row")

# Phases are shifts of one another
base = np.tile(np.array(CELLS[cfa.RGGB]), (height // 2 + 1, width // 2 + 1))
for phase, (row, col) in ((cfa.GRBG, (0, 1)), (cfa.GBRG, (1, 0)), (cfa.BGGR, (1, 1))):
    moved = base[row : row + height, col : col + width]
    expected = np.tile(CELLS[phase], (height // 2, width // 2))
    checker.check(np.array_equal(moved, expected), f"{cfa.PHASE_NAMES[phase]} is RGGB moved by ({row}, {col})")

# Mirroring keeps the phase: a mirrored site has the colour of the site it stands for
print("mirroring")
sites = cfa.site_map(cfa.GRBG, height, width)
padded = cfa.pad_mirror(sites, 3)
rows = np.arange(-3, height + 3)
cols = np.arange(-3, width + 3)
expected = cfa.cfa_at(cfa.GRBG, rows[:, None] & 1, cols[None, :] & 1)
checker.check(np.array_equal(padded, expected), "mirrored sites keep the Bayer phase")
checker.check(list(cfa.mirror_index([-3, -2, -1, 0, width - 1, width, width + 1, width + 2], width))
              == [3, 2, 1, 0, width - 1, width - 2, width - 3, width - 4], "mirror indices")

# Image set: deterministic, 14-bit, and mosaics take the truth sample at each site
print("image set")
first = klt_images.image_set(64, 48)
second = klt_images.image_set(64, 48)
checker.check(sorted(first) == sorted(second), "same image names")
for name, truth in first.items():
    checker.check(np.array_equal(truth, second[name]), f"{name} deterministic")
    checker.check(truth.shape == (48, 64, 3), f"{name} shape")
    checker.check(truth.min() >= 0 and truth.max() <= 16383, f"{name} 14-bit range")
    for phase in CELLS:
        raw = cfa.mosaic(truth, phase)
        index = np.tile(np.array(CELLS[phase]), (24, 32))
        rows, cols = np.indices(raw.shape)
        checker.check(np.array_equal(raw, truth[rows, cols, index]), f"{name} {cfa.PHASE_NAMES[phase]} mosaic")

checker.finish()
