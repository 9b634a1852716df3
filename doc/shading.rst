Shading and gain
================

The shading unit (``klt_shading``) multiplies every linear sample by a lens
shading gain and a white-balance gain, and passes the 20-bit result to the
tone unit. The compression to 14 bits is done by the tone unit, after its
local gains (see :doc:`tone`). The shading gain comes from a 33x33 grid per
Bayer channel (R, Gr, Gb, B), interpolated bilinearly at every pixel. The unit prepares the
vertically interpolated gains of each row (the row gains) before the row
starts and interpolates horizontally per pixel, two pixels per clock.

Ports
-----

========  =====  ==========================================================
port      dir    function
========  =====  ==========================================================
clk       in     clock
rst       in     synchronous reset
geom      in     committed geometry (``W``, ``H``, Bayer phase)
cfg       in     ``shading_cfg_t``
frame     \-     ``klt_frame_if.unit``
tbl       \-     ``klt_tbl_if.slave``, 8 lanes, 9-bit address, 30-bit words
in        in     ``klt_pix_if.snk``, 20-bit lanes
out       out    ``klt_pix_if.src``, 20-bit lanes
fault     out    ``klt_fault_if.src``
inj       in     ``inj_req_t``, fault injection request
inj_done  out    one-cycle pulse when a requested flip is written
========  =====  ==========================================================

Grid and position
-----------------

Grid point ``(gx, gy)`` of channel ``c`` has the gain ``G[c][gy][gx]``
(15 bits, 12 fraction bits). Point ``gx`` lies on column ``gx * cell_w`` and
point ``gy`` on row ``gy * cell_h``, so point (0, 0) is the top-left pixel
and the grid spans ``32 * cell_w`` columns and ``32 * cell_h`` rows. The
fractions come from the step registers, ``step_x = round(65536 /
cell_w)`` and ``step_y = round(65536 / cell_h)``, which you program with the
cell sizes. No division is made in hardware.

For a pixel at column ``x`` and row ``y``:

* ``gx = min(floor(x / cell_w), 31)``, ``ox = x - gx * cell_w`` and
  ``fx = min(ox * step_x, 65535)``
* ``gy = min(floor(y / cell_h), 31)``, ``oy = y - gy * cell_h`` and
  ``fy = min(oy * step_y, 65535)``

``fx`` and ``fy`` are fractions with 16 bits. ``cell_w`` and ``cell_h`` must
be at least 2. For full coverage you program ``32 * cell_w >= W`` and
``32 * cell_h >= H``. Pixels beyond the grid use the last cell with a
fraction that saturates, as the formulas state. The unit counts ``gx`` and
``ox`` up from the row start and ``gy`` and ``oy`` up from the SOF.

The channel of a pixel is ``c = cfa_at(bayer, y mod 2, x mod 2)`` (0 R,
1 Gr, 2 Gb, 3 B), and the same index selects the white-balance gain.

Arithmetic
----------

All shifts below are arithmetic, so ``>>`` rounds towards minus infinity.

1. Row gain: ``R[c][gx] = T + (((B - T) * fy + 32768) >> 16)`` with
   ``T = G[c][gy][gx]`` and ``B = G[c][gy + 1][gx]``, for ``gx`` from 0 to
   32. It lies between ``T`` and ``B`` and fits in 15 bits.
2. Shading gain: ``s = L + (((U - L) * fx + 32768) >> 16)`` with
   ``L = R[c][gx]`` and ``U = R[c][gx + 1]``. With ``enable`` clear,
   ``s = 4096``.
3. Total gain: ``g = min((s * wb_gain[c] + 2048) >> 12, 65535)``, 16 bits
   with 12 fraction bits.
4. Output sample: ``v = min((p * g + 2048) >> 12, 1048575)`` for the
   20-bit input sample ``p``. The unit emits ``v`` on its 20-bit lane.

Active grid
-----------

The unit holds the active copy of the grid in 8 ``klt_ram_sp`` lanes of 273
words. A word holds two 15-bit gains (the lower point in [14:0]) and 8 check
bits. Point ``p = 33 gy + gx`` of channel ``c`` is in host word ``w =
floor(p / 2)``, which lane ``2c`` holds at address ``w`` for ``w < 273`` and
lane ``2c + 1`` at address ``w - 273`` otherwise. Point 1089 is unused.

The register block writes and reads the lanes through ``tbl`` while the unit
is idle. ``tbl.ready`` is high out of reset while the unit is not preparing
row gains. A
write stores the encoded word in every lane at ``tbl.addr``. A read returns
the decoded words on ``tbl.rdata`` with ``tbl.rvalid`` two cycles after the
transfer, and sets ``tbl.rerror`` for a lane whose word had a double-bit
error. Host reads raise no fault and are not counted, because the register
block handles their errors. While ``tbl.table_ready`` is low the unit holds the first pair
of a frame at its input.

Row gains
---------

The unit has two row-gain engines, one per row parity, because rows of even
and odd parity use disjoint channels and lanes. Each engine reads the words
of grid rows ``gy`` and ``gy + 1`` alternately (17 words each) for both
channels of its parity, decodes them and computes the 33 row gains of each
channel into the idle bank of a double-buffered register set. An engine
takes 41 cycles per row: a setup cycle, 34 reads and the read, decode,
pairing, multiply and store stages.

When the SOF reaches the head of the input, both engines start on rows 0 and
1, and the SOF waits until row 0 is ready. When the first pair of row ``y``
is taken, the engine of its parity starts on row ``y + 2`` if that row
exists. The first pair of a row waits until its row gains are ready, which
happens only if the input delivers two rows in less time than one engine
pass (never at widths of 64 and more without gaps). The unit inserts no
bubble inside a frame.

Timing
------

Each stage of the pixel path advances on one enable, which is high when the
output register is empty or ``out.ready`` is high. With no stalls a pair
leaves the unit 8 cycles after it was taken. The SOF of a frame is taken 41
cycles after it reached the head of the input skid buffer, while the
engines prepare rows 0 and 1. At full rate the testbench measured 41 stall
cycles at the start of a 96x16 frame and none after its first pair.

Frame control and errors
------------------------

``frame.flush`` clears every valid bit, the counters, the engines and the
row-gain ready flags in one cycle. ``frame.idle`` is high when no pair of a
frame is held in the unit and the last pair of the frame has been emitted.

A single-bit error in a grid word read by an engine is corrected and counted
on ``fault.corrected``. A double-bit error raises ``FLT_ECC_CONFIG`` for one
cycle and the word is used as received. The recovery that follows repairs
the table from the backup.

Fault injection
---------------

The active grid is injection target 9 (``INJ_SHD_ACTIVE``). While ``inj`` is
armed for it, the flip goes into the next word written through ``tbl``, and
``inj_done`` pulses in the cycle of the write. Table writes happen only in a
commit, the pass after reset or a repair, so an armed request waits for the
next of these. A write fills all eight lanes at once, and only lane 0 (host
words 0 to 272 of channel R) takes the flip in its 38-bit codeword.

A single flip is corrected and counted each time an engine reads the word,
and the output does not change. A double flip raises ``FLT_ECC_CONFIG`` when
an engine reads the word. A host read of the word returns ``tbl.rerror[0]``
set for a double flip and the corrected word for a single one. Note that an
engine reads only the grid rows that the frame reaches, so a flip in a lower
row of a small frame is seen by host reads alone.
