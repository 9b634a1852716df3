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
exposures"), so the unit never sees a beat that breaks them.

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
   lower bound of the scene, so when ``s[s] >= sat[s]``::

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
