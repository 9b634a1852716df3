HDR merge
=========

The merge unit (``klt_hdr``) sits between the input checker and the front
end. With one exposure it passes each pixel pair through, the 12-bit
companded sample zero-extended to 20 bits. With two or three exposures it
holds the lines of the longer exposures in the stagger store and, on every
beat of the last exposure, merges the matching samples of all exposures into
one 20-bit linear pair. The stream that leaves it is an ordinary frame of
``H`` lines, so every unit after it works as before, and the front end
bypasses its decompanding and black level (``frontend_cfg_t.linear_input``).

The input checker has already checked every beat against the exposure and
stagger rules of the interface specification (section "Staggered
exposures"), so the unit never sees a beat that breaks them. A frame
aborted for a line longer than ``W`` leaves that line open at ``W/2`` pairs
without ``eol`` until the flush.

Ports
-----

========  =====  ===========================================================
port      dir    function
========  =====  ===========================================================
clk       in     clock
rst       in     synchronous reset
geom      in     committed geometry (``W``, ``H``)
cfg       in     ``hdr_cfg_t``, the committed HDR registers
frame     \-     ``klt_frame_if.unit``
in        in     ``klt_exp_if.snk``, 12-bit lanes with the exposure index
out       out    ``klt_pix_if.src``, 20-bit lanes
lines     out    ``klt_lines_if.src``, lines of each exposure in the frame
fault     out    ``klt_fault_if.src``
inj       in     ``inj_req_t``, fault injection request
inj_done  out    one-cycle pulse when a requested flip is written
========  =====  ===========================================================

``cfg.exposures`` gives ``E``, where 0 counts as 1. ``cfg.black[e][i]`` is
the black level of exposure ``e`` and phase ``i``, ``cfg.ratio[0]`` and
``cfg.ratio[1]`` the ratios of exposures 1 and 2, and ``low``, ``high``,
``slope`` and ``saturation`` hold one entry per step. The Bayer phase of
``geom`` is not used, because the phase index depends on the position only.

Merge arithmetic
----------------

Every lane is merged on its own, except for the quad level. For the pixel
``(x, y)``, phase ``i = 2 (y mod 2) + (x mod 2)`` and the raw 12-bit samples
``s[e]`` of exposures ``e = 0 .. E-1`` at that pixel:

1. Black level, per exposure and phase (``HDR_BLACK``)::

     b[e] = max(0, s[e] - black[e][i])

2. Exposure ratio, which brings every shorter exposure to the scale of
   exposure 0 (``HDR_RATIO1``, ``HDR_RATIO2``, 8 fraction bits)::

     v[0] = b[0]
     v[e] = min(2^20 - 1, (b[e] x ratio[e] + 128) >> 8)      e = 1, 2

3. Quad level of step ``s`` (``s = 0 .. E-2``): the largest ``b[s]`` over the
   four pixels of the 2x2 quad that holds ``(x, y)``, that is columns
   ``2 floor(x/2)`` and ``2 floor(x/2) + 1`` of rows ``2 floor(y/2)`` and
   ``2 floor(y/2) + 1`` of exposure ``s``. Both rows of a quad use it, so the
   four colours of a quad always come from the same mix of exposures.

4. Blend weight of step ``s``, with 12 fraction bits (``HDR_BLEND``,
   ``HDR_SLOPE``)::

     w[s] = 4096                                        if level >= high[s]
          = 0                                           else if level <= low[s]
          = min(4096, ((level - low[s]) x slope[s]) >> 4)   otherwise

   The host sets ``slope[s]`` to ``round(65536 / (high[s] - low[s]))``.

5. Blend of step ``s``, where ``a[0] = v[0]`` is the longer input and
   ``v[s+1]`` the shorter one. The product is signed and the shift is an
   arithmetic shift (rounding to minus infinity after adding half)::

     m[s] = a[s] + (((v[s+1] - a[s]) x w[s] + 2048) >>> 12)

6. Clip bound. A sample at or above its saturation level (``HDR_SAT``) is a
   lower bound of the scene, so when the raw sample of exposure ``s`` at the
   pixel is at or above ``sat[s]``::

     m[s] = max(m[s], v[s])

   Then ``a[s+1] = m[s]``.

The output lane is ``m[E-2]``: one step with two exposures (long with
short), two with three (long with medium, then that result with short). Every
value stays inside ``0 .. 2^20 - 1``, because ``m[s]`` lies between
``a[s]`` and ``v[s+1]`` before the clip bound and ``v[s]`` after it.

Stagger store
-------------

The store is four banks of single-port RAM, each 16,384 words of two 12-bit
raw samples (the stored pair of a longer exposure, before its black level)
and 8 SECDED check bits. The banks form the pools of the interface
specification:

========  ============================  ============================
exposure  even rows                     odd rows
count
========  ============================  ============================
2         exposure 0 in banks 0 and 2   exposure 0 in banks 1 and 3
          (pool index bit 14 selects    (pool index bit 14 selects
          bank 2)                       bank 3)
3         exposure 0 in bank 0,         exposure 0 in bank 1,
          exposure 1 in bank 2          exposure 1 in bank 3
========  ============================  ============================

The word of pool index ``n`` sits at address ``n mod 16384`` of its bank.
A beat of a longer exposure writes one word into one bank. A beat of the
last exposure reads, at one address, the words of both rows of its quad from
every longer exposure, so it makes at most one access to each bank and a
bank is never written and read in one cycle.

Each pool has a mark of what the current frame has written, its count of
words written since the frame's start. Marks clear at reset, at the start of
each frame and at every flush. A read of a word at or past the mark is not
decoded and raises nothing. The input checker's stagger rules make such a
read impossible, and the unit's checker asserts that it never happens.

A single-bit error in a read word is corrected and counted, a double-bit
error raises ``ECC_DATA`` and starts a recovery, as for every line buffer.
Each bank is an injection target (22 to 25).

Pipeline and timing
-------------------

Every stage advances on one enable, which is high when the output register
is empty or ``out.ready`` is high. ``in.ready`` comes from the input skid
buffer (``klt_skid``), which the enable drains. Each beat leaves the skid
buffer in one cycle, so the unit takes one beat per clock and never inserts
a bubble, neither at a line end nor between exposures. A beat of a longer
exposure is written into the store and leaves nothing in the pipeline. A
beat of the last exposure runs through these stages:

=========  ================================================================
stage      work
=========  ================================================================
0          the beat at the skid output is placed in its exposure (row,
           column and pool index ``n``), checked against the marks, and
           written into or read from the store
1          SECDED decode of every bank read, words sorted by exposure and
           row parity
2          black level of the four quad samples of exposures 0 and 1 and of
           the beat, clip flags
3          quad levels, ratio partial products
4          sum, rounding and clamp of ``v[1]`` and ``v[2]``, threshold
           compares and ``level - low``
5          slope products
6          weights, difference of step 0
7 to 9     step 0: partial products, rounded sum, clip bound
10         difference of step 1
11 to 13   step 1: partial products, rounded sum, clip bound into the
           output register
=========  ================================================================

Both steps always run. With ``E`` = 2 the weight and clip flag of step 1 are
forced to 0, so step 1 passes ``m[0]`` unchanged. With ``E`` = 1 the
exposure 0 input of step 0 is the raw sample of the beat, without black
level, and both weights and clip flags are 0, so the output lane is the
sample zero-extended to 20 bits. The latency is therefore the same for
every ``E``: with no stalls ``out.valid`` rises 15 cycles after the cycle in
which the beat was taken at ``in`` (``in.valid`` and ``in.ready`` high).

``out.sof`` and ``out.eol`` are the ``sof`` and ``eol`` of the last
exposure's beat. The first merged pair of a frame therefore carries SOF, and
every line of the last exposure ends with ``eol``.

The stagger store needs at most one access per bank in a cycle. For each
value that it computes, a data path stage holds at most one multiply of up
to 12 x 17 bits, two adds, or the partial products of a split multiply.
Two multiplies are split so that no carry chain runs their whole width
behind the fan-out of the late operand:

* The ratio product is formed as the low and the high 6 bits of ``b[e]``
  times ``ratio[e]``, and the next stage adds the two and the rounding half.
* The 21 x 14-bit blend product is formed as the low 10 and the high 11 bits
  of the difference times the low 7 and the high 6 weight bits, and the next
  stage adds the four to the rounding half and the longer input in one sum.

Frame control and line counters
-------------------------------

The unit counts the rows and columns of each exposure from its SOF and the
line ends, and the pool index from them. A frame starts with the SOF of
exposure 0 and ends with the ``eol`` of line ``H - 1`` of the last
exposure. Between frames the unit drops every beat up to the next SOF of
exposure 0, and it drops a beat with an exposure index of ``E`` or more.

``lines.lines[e]`` counts the lines of exposure ``e`` that have entered the
unit in the current frame. It advances when a beat with ``eol`` is taken at
``in``, is cleared when the SOF of exposure 0 is taken (a SOF beat that also
ends a line counts 1) and at a flush, and stays 0 for ``e >= E``. The safety
manager keeps two copies of each counter.

``frame.idle`` is high when no beat that was taken at ``in`` is still in
the skid buffer or in the pipeline. Note that this is also the case between
lines of a frame while the store holds lines of the longer exposures.

``frame.flush`` clears in one cycle the skid buffer, every valid bit, the
row, column and pool counters, the marks and the line counters. The RAM
words stay, but the cleared marks make them unreadable to the next frame.

Errors and fault injection
--------------------------

A bank read decodes its word in stage 1, and the report is registered with
the decoded words, so it appears two cycles after the read when the
pipeline does not stall. A single-bit error is corrected, and
``fault.corrected`` counts one for each corrected word (up to four in a
cycle). A double-bit error raises ``FLT_ECC_DATA`` for one cycle, and the
word is used as received until the recovery flushes the unit. A word that
was not read reports nothing.

Banks 0 to 3 are injection targets 22 to 25 (``INJ_STORE_BANK0`` to
``INJ_STORE_BANK3``). While ``inj`` is armed for a bank, the unit XORs the
flip into the 32-bit codeword of the next word written into that bank and
pulses ``inj_done`` in that cycle. One word is flipped per arming. Every
word of a longer exposure is read by the two lines of the last exposure
that share its quad, so a single flip is corrected and counted twice and a
double flip raises ``FLT_ECC_DATA`` twice, once at each read.

The store is built from eight ``fakeram7_2048x39`` per bank (see the memory
map in :doc:`internal`).

Limits
------

The unit relies on the input checker for the exposure and stagger rules and
checks none of them. A read of a word past its mark, which those rules
exclude, returns 0 and is flagged by the unit's checker. The pool index is
21 bits wide, enough for the largest frame of the interface specification.
The configuration must not change while a frame is inside the unit. It
changes only at a grant, between frames.
