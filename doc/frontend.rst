Front end
=========

The front end (``klt_frontend``) turns the 12-bit companded samples into
20-bit linear samples. It decompands each sample with a 16-knee curve,
subtracts a black level chosen by the pixel's position in the 2x2 Bayer
cell, and replaces defective pixels by comparing each sample with its eight
same-colour neighbours in a 5x5 window. It takes and emits one pixel pair per
clock.

The unit receives its pairs from the HDR merge unit (see :doc:`hdr`) on
20-bit lanes. With one exposure a lane holds the companded sample in bits
[11:0]. With two or three exposures it holds the merged sample, which is
already linear and black-corrected, so the unit skips decompanding and black
level for it (``cfg.linear_input``, set by the register block when
``HDR_CTRL.EXPOSURES`` is 2 or 3).

Ports
-----

========  =====  ==================================================
port      dir    function
========  =====  ==================================================
clk       in     clock
rst       in     synchronous reset
geom      in     committed geometry (``W``, ``H``)
cfg       in     ``frontend_cfg_t``
frame     \-     ``klt_frame_if.unit``
in        in     ``klt_pix_if.snk``, 20-bit lanes
out       out    ``klt_pix_if.src``, 20-bit lanes
fault     out    ``klt_fault_if.src``
inj       in     ``inj_req_t``, fault injection request
inj_done  out    one-cycle pulse when a requested flip is written
========  =====  ==================================================

Arithmetic
----------

Below, ``x`` is the column (0 to W-1) and ``y`` the row (0 to H-1) of a
sample, counted from the frame's SOF. The steps run in this order on every
sample.

Decompanding
~~~~~~~~~~~~

The sample ``s`` (bits [11:0] of the input lane) is mapped by the common PWL
evaluator (``klt_pwl``, specified with the common modules) with 12-bit input,
20-bit output and 8 slope fraction bits, using knees ``dec_x[k]``,
``dec_y[k]`` and ``dec_slope[k]`` (registers ``DEC_KNEE_A`` and
``DEC_KNEE_B``). The result is ``d``.

Black level
~~~~~~~~~~~

``b = max(d - black[2 * (y mod 2) + (x mod 2)], 0)``. The index depends on
the position only, not on the Bayer phase.

Linear input
~~~~~~~~~~~~

With ``linear_input`` set, ``b`` is the whole 20-bit input lane, and the
curve and the black levels are not used. With it clear, bits [19:12] of the
lane are ignored. Both paths have the same latency, so the timing below holds
for either setting.
``linear_input`` comes from the committed set and must not change inside a
frame, which the shadow registers ensure.

Defect correction
~~~~~~~~~~~~~~~~~

The eight same-colour neighbours of a sample ``c = b(x, y)`` are the samples
at ``(x + i, y + j)`` for ``i`` and ``j`` in {-2, 0, 2}, without ``(0, 0)``.
Rows and columns outside the frame are mirrored about the edge sample:
column -2 is column 2, column -1 is column 1, column W is column W-2 and
column W+1 is column W-3, and rows the same way with H. Mirroring keeps the
Bayer phase, so a neighbour always has the colour of ``c``. Note that the
neighbour of column 1 at column -1 is column 1 itself, and likewise at the
other edges.

With ``hi`` and ``lo`` the largest and smallest of the eight neighbours and
``t`` the threshold ``dpc_threshold``:

==========================================  =================
condition (``dpc_enable`` set)              output
==========================================  =================
``c > hi`` and ``c - hi > t``               ``hi``
``c < lo`` and ``lo - c > t``               ``lo``
otherwise                                   ``c``
==========================================  =================

With ``dpc_enable`` clear the output is ``c``. The comparison uses the full
20-bit values and never wraps. The output lane carries the 20-bit result.

Line buffer and timing
----------------------

The black-level-corrected samples go into a ``klt_linebuf`` with 4 stored
rows of 40-bit words (two 20-bit samples, lane 0 in bits [19:0]) and 8 check
bits. The line buffer mirrors rows. The unit mirrors columns itself from a
window of three pairs.

Output row ``y`` is emitted while input row ``y + 2`` arrives. After the
frame's last input row the unit feeds two generated rows through the line
buffer and emits rows H-2 and H-1 from its stored rows without further
input. The next frame's SOF waits at the input until both generated rows
have been fed.

The last pair of every row is emitted from mirrored columns after the row's
last input pair, in a slot that the unit leaves empty behind every row, so
the unit takes one bubble cycle per row. With no stalls the first pair of
output row ``y`` leaves the unit 13 cycles after the first pair of input row
``y + 2`` was taken (``in.valid`` and ``in.ready`` high). At full rate the
testbench measured 512 pairs in 527 input cycles for a 64x16 frame (0.972
pairs per clock), one bubble for each row after the first.

Each stage advances on one enable, which is high when the output register
is empty or ``out.ready`` is high. ``in.ready`` comes from the input skid
buffer.

Frame control and errors
------------------------

``frame.flush`` clears every valid bit, the row and column counters, the
input skid buffer and the line buffer in one cycle. The line buffer is reset
rather than cleared, because a clear keeps words that are already in its
read stages. ``frame.idle`` is high when the input skid buffer is empty and
every frame that entered the unit has left it.

A single-bit error in a line-buffer word is corrected and counted on
``fault.corrected``. A double-bit error raises ``FLT_ECC_DATA`` for one
cycle. The window word is used as received, and recovery then flushes the
unit.

The unit counts rows and columns from the SOF and ``geom`` and expects
well-formed frames, because the input checker aborts malformed ones and the
sequencer flushes the pipeline. Between frames it drops pairs without SOF.
Inside a frame the ``sof`` and ``eol`` flags of the input are not used.

Fault injection
---------------

The line buffer is injection target 4 (``INJ_FRONTEND_ROW``). While ``inj``
is armed for it, the unit XORs the flip into the 48-bit codeword of the next
word that a live row writes into the line buffer, and pulses ``inj_done`` in
that cycle. Generated rows write nothing, so a request armed during them
waits for the first word of the next frame. One word is flipped per arming,
and another flip needs ``inj.arm`` to fall first.

Every stored word is read again by the windows of the next rows. A single
flip is therefore corrected and counted once in each window that reads the
word (up to four), and the output does not change. A double flip raises
``FLT_ECC_DATA`` at the first of these reads.
