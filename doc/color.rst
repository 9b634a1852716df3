Colour unit
===========

``klt_color`` takes linear R, G and B at 14 bits for two pixels a clock from
the colour-difference unit and produces the luma and 4:2:0 chroma streams for
the DMA. Each pixel passes a 3x3 colour-correction matrix, an interpolated
gamma curve and the BT.709 conversion to 10-bit Y, Cb and Cr. The chroma of
each 2x2 block is averaged with the help of a one-row buffer. The unit is a
stall pipeline of 14 stages behind its input skid buffer and takes one pixel
pair in every cycle in which its outputs are not blocked.

Ports
-----

=========  ==================  ===================================================
port       type                function
=========  ==================  ===================================================
geom       geom_cfg_t          frame geometry (not used by the arithmetic)
cfg        color_cfg_t         matrix, offsets, gamma enable, range
frame      klt_frame_if.unit   flush and idle
tbl        klt_tbl_if.slave    gamma table copy port, 2 lanes, 8-bit address,
                               24-bit words
in         klt_pix_if.snk      42-bit lanes: [13:0] R, [27:14] G, [41:28] B
y_out      klt_pix_if.src      10-bit lanes, two lumas a beat, left in lane 0
uv_out     klt_pix_if.src      10-bit lanes, lane 0 Cb, lane 1 Cr
fault      klt_fault_if.src    corrected count, ECC_DATA and ECC_CONFIG
inj        inj_req_t           fault injection request
inj_done   logic (out)         one-cycle pulse when a requested flip is written
=========  ==================  ===================================================

Colour correction
-----------------

The nine coefficients ``ccm[n]`` (``n = 3 x row + column``) are signed 16-bit
values with 12 fraction bits (s3.12, range -8.0 to +7.99976). The offsets
``offset[c]`` are signed 15-bit values in units of the 14-bit input. For
output channel ``c`` of a pixel with inputs ``(R, G, B)``:

.. code-block:: text

   acc    = ccm[3c] * R + ccm[3c+1] * G + ccm[3c+2] * B
   v      = ((acc + 2048) >> 12) + offset[c]
   out[c] = min(max(v, 0), 16383)

``>>`` is an arithmetic shift (floor), so the matrix result is rounded half
up. ``acc`` needs 32 bits and never overflows them.

Gamma
-----

With ``cfg.gamma_enable`` set, each corrected value ``x`` (14 bits) indexes
the 1,024-entry table ``L`` of 12-bit entries. With ``i = x >> 4`` and
``f = x & 15``:

.. code-block:: text

   g = (L[i] * (16 - f) + L[i + 1] * f + 8) >> 4

The entry past the end is defined as ``L[1024] = L[1023]``, so values from
16,368 up give ``L[1023]``. The result lies between the two entries and needs
no clamp.

With ``cfg.gamma_enable`` clear the linear value is scaled to the 12-bit gamma
output as ``g = x >> 2`` and the table is not read.

Table storage
~~~~~~~~~~~~~

The active table is held as six copies, one for each of R, G and B of each of
the two pixels of a pair. Each copy has an even bank and an odd bank of 512
words of 24 bits with 8 SECDED check bits:

* even word ``w`` holds ``L[2w]`` in [11:0] and ``L[2w + 1]`` in [23:12];
* odd word ``w`` holds ``L[2w + 1]`` in [11:0] and ``L[2w + 2]`` in [23:12].

An even index ``i`` reads even word ``i >> 1`` and an odd index reads odd word
``i >> 1``, so a single read gives both entries of the interpolation. Each
bank is split by word parity into two RAMs of 256 words, so that a transfer
can write two words of a bank in one cycle. A read takes one RAM of a copy.

The register block writes the table through ``tbl`` two host words a
transfer, in ascending order. Transfer ``a`` carries word ``2a`` in lane 0 and
word ``2a + 1`` in lane 1 (host word ``w`` holds ``L[2w]`` in [11:0] and
``L[2w + 1]`` in [23:12]). Both are written into even words ``2a`` and
``2a + 1`` of all six copies. Odd word ``2a`` is built from the high entry of
lane 0 and the low entry of lane 1, and for ``a`` of 1 or more odd word
``2a - 1`` from the low entry of lane 0 and the high entry of lane 1 of the
transfer before it. After transfer 255 the unit takes one more cycle with
``tbl.ready`` low to write odd word 511 as ``{L[1023], L[1023]}``. The odd
banks are therefore correct only after a copy that writes transfers 0 to 255
in ascending order with no other write between them, which is how the
register block copies a table. A read through ``tbl`` returns even words
``2a`` and ``2a + 1`` of the first copy (the R copy of pixel 0), decoded, in
lanes 0 and 1 two cycles after the transfer.

While ``tbl.table_ready`` is low the pair with ``sof`` is held at the unit
input, whatever the gamma mode. The table port must only be driven while the
unit is idle. A table transfer takes the RAMs in the cycle it happens.

BT.709 conversion
-----------------

The gamma outputs ``(R', G', B')`` (12 bits) are converted with integer
coefficients with 16 fraction bits that include the scaling from 12 to 10
bits:

.. code-block:: text

   Y  = ((cy[0] R' + cy[1] G' + cy[2] B' + 32768) >> 16) + y0
   Cb = ((cb[0] R' + cb[1] G' + cb[2] B' + 32768) >> 16) + 512
   Cr = ((cr[0] R' + cr[1] G' + cr[2] B' + 32768) >> 16) + 512

Every result is clamped to 0 to 1023. ``cfg.full_range`` selects the set:

==========  ==========================  ==========================  ==========================  ====
range       cy                          cb                          cr                          y0
==========  ==========================  ==========================  ==========================  ====
full        3481, 11709, 1182           -1876, -6310, 8186          8186, -7435, -751           0
limited     2981, 10027, 1012           -1643, -5527, 7170          7170, -6513, -657           64
==========  ==========================  ==========================  ==========================  ====

The coefficients are ``round(K x S x 65536 / 4095)`` of the BT.709 matrix
(``Kr`` 0.2126, ``Kb`` 0.0722), with ``S`` 1023 for both luma and chroma in
full range, and 876 for luma and 896 for chroma in limited range. The limited
chroma coefficient of G' is adjusted by one so that every chroma row sums to
zero and grey gives exactly 512.

Chroma downsampling
-------------------

Chroma is sited at the centre of each 2x2 block. Rows are counted from ``sof``
and ``eol``, starting at row 0. For the pair ``j`` of an even row the unit
stores the horizontal sums ``Cb0 + Cb1`` and ``Cr0 + Cr1`` (11 bits each) in
word ``j`` of the chroma row buffer. For pair ``j`` of the following odd row
it reads the word back and emits:

.. code-block:: text

   Cb = (sum_even_Cb + Cb0 + Cb1 + 2) >> 2
   Cr = (sum_even_Cr + Cr0 + Cr1 + 2) >> 2

The row buffer is one ``klt_ram_sp`` of 1,920 words of 22 data bits and 8
check bits. An odd row reads only words that the even row before it wrote in
the same frame, so no stale word is ever decoded.

Output streams
--------------

``y_out`` carries one beat for every input pair, with the luma of the left
pixel in lane 0 and the same ``sof`` and ``eol`` as the input. ``uv_out``
carries one beat for every pair of an odd row. Its ``sof`` is set on the
first beat of row 1 and its ``eol`` on the last beat of each odd row. A frame
of ``W x H`` therefore gives ``W/2 x H`` luma beats and ``W/2 x H/2`` chroma
beats.

Both outputs leave the last stage together. A luma beat and the chroma beat
of the same pair are held until each has been taken, and the pipeline
advances only when neither output still holds an untaken beat. The
consumer must therefore take both streams independently, as the DMA does.

Latency and flow control
------------------------

A pair that leaves the input skid buffer in cycle *t* reaches the outputs in
cycle *t + 14* when nothing stalls. There are no bubbles, so the unit keeps
one pair per clock within and between lines. The input is ready whenever the
skid buffer has room, and the skid buffer advances only when the last stage
can advance.

Flush and idle
--------------

``frame.flush`` clears every valid bit, the row and column counters, the
skid buffer and both outputs in the next cycle. The table and the row buffer
keep their contents. ``frame.idle`` is high when the skid buffer, every stage
and both outputs are empty.

Errors
------

Every stored word carries 8 SECDED check bits. A single-bit error is corrected
and counted in ``fault.corrected`` (up to six gamma reads and one row-buffer
read per cycle, plus the two words of a table read through ``tbl``,
saturating at 15). A
double-bit error in a gamma word raises ``FLT_ECC_CONFIG`` and in the row
buffer ``FLT_ECC_DATA``, each as a one-cycle pulse. Both outputs of
``fault`` come from flops, one cycle after the stage that read the word
advances, so the decoders are kept out of the fault collector's paths. The word is used as received, and the recovery that follows
flushes the frame. A double-bit error in a table read through ``tbl`` sets
the ``tbl.rerror`` bit of its lane and raises ``FLT_ECC_CONFIG``.

Fault injection
---------------

The unit holds two injection targets. While ``inj`` is armed for one of them,
the flip goes into the codeword of the next word written into that store, and
``inj_done`` pulses in the cycle of the write. One word is flipped per
arming.

======  =============  ========  ========================================  ==================
target  store          codeword  word that takes the flip                  double flip raises
======  =============  ========  ========================================  ==================
8       chroma row     30 bits   the next word written by an even row      ``FLT_ECC_DATA``
10      gamma table    32 bits   the next ``tbl`` write, lane 0 even word  ``FLT_ECC_CONFIG``
                                 of the first copy only
======  =============  ========  ========================================  ==================

A gamma transfer fills two even words and two odd words of all six copies,
and only the lane 0 even word of the R copy of pixel 0 is flipped. Table writes
happen only in a commit, the pass after reset or a repair, so a request for
target 10 waits for the next of these.

A single flip is corrected and counted at every read of the word, and the
outputs do not change. A double flip raises the fault in the table when the
word is read. The odd row that follows reads every chroma word of the even
row. A flipped gamma word is read by the pixel path only when the corrected R
value of pixel 0 indexes it with gamma enabled, and by any read of that word
through ``tbl``, which returns the first copy.

Verification
------------

The unit testbench (``tb_color``) copies each frame's table through ``tbl``
as the register block does, two words a transfer, reads two transfers back,
and compares every luma
and chroma beat, with its ``sof`` and ``eol``, against the reference model.
The vectors come from ``dv/unit/color/gen_vectors.py``, which runs the model
on ramps, noise, hard edges and a flat field at widths 64 and 96 and heights
16 and 18 (eight frames), with unity, random and saturating matrices,
identity, power-law and random tables, and every combination of range and
gamma mode. The bound
checker ``klt_color_chk`` asserts output stability, one luma beat for every
input pair and no output while idle.

==================  =========================================================
test                what it covers
==================  =========================================================
color_frames        eight frames back to back, no stalls
color_stalls        30% input gaps and 40% backpressure on each output
color_reset_flush   a flush in mid-frame and a reset in mid-frame, each
                    followed by the whole frame, the first pair presented in
                    the first cycle after reset
color_rand_init     random state of every flop and RAM at start
color_ecc           a single-bit flip in every word of one gamma copy
                    (outputs exact, corrections counted, no fault), then a
                    double-bit flip (``FLT_ECC_CONFIG`` raised), a flush
                    and a clean frame
color_inject        requested single and double flips into a gamma word that
                    the frame reads (read back through ``tbl``, then a frame)
                    and into the chroma row during a frame, each reported
                    once on ``inj_done``, and a request for another target
                    that is ignored
==================  =========================================================
