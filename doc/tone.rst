Local tone mapping
==================

The tone unit (``klt_tone``) sits between the shading unit and the green
reconstruction. It gives every 2x2 quad of the frame its own gain, chosen
from the brightness of the zones around it in the previous frame, and then
compresses the 20-bit linear result to 14 bits with the global curve that
used to end the shading unit. The compression registers (``CMP_KNEE_A`` and
``CMP_KNEE_B``) are unchanged and now belong to this unit.

A frame's pass does two things at once. It maps the frame with the grid in
use, and it measures the frame's zones and builds the next grid from them.
The next grid replaces the one in use at a later grant, under the swap rule
below, so a frame is always mapped with a grid built from an earlier frame.
With ``TONE_CTRL.STRENGTH`` at 0 (its reset value) or no valid grid, every
gain is exactly 1.0 and the unit's output equals what the shading unit
gave before, bit for bit.

The unit is split in two modules. ``klt_tone`` holds the pixel path: the
luma and its logarithm, the range weights, the normalization, the gain,
the one-row delay with its line buffer, the gain multiply and the global
curve. ``klt_tone_grid`` holds the zone statistics, the grid build, the two
grid banks with their node-row caches, the swap rule and the record of the
grid in use, and it gives the pixel path the four nodes of each quad with
their spatial weights.

Ports
-----

=========  =====  ===========================================================
port       dir    function
=========  =====  ===========================================================
clk        in     clock
rst        in     synchronous reset
geom       in     committed geometry (``W``, ``H``, Bayer phase)
cfg        in     ``tone_cfg_t``, the committed tone registers
frame      \-     ``klt_frame_if.unit``
seq        \-     ``klt_tone_if.unit``, grants and starts in, grid in use out
in         in     ``klt_pix_if.snk``, 20-bit linear lanes from the shading unit
out        out    ``klt_pix_if.src``, 14-bit lanes to the green unit
fault      out    ``klt_fault_if.src``
inj        in     ``inj_req_t``, fault injection request
inj_done   out    one-cycle pulse when a requested flip is written
=========  =====  ===========================================================

``klt_tone_if`` carries, from the safety manager, ``grant`` (one cycle, at
every grant of a sensor or test frame) with ``frame_count`` (the count of
the frame granted), ``start`` (one cycle when ``CTRL.START`` is accepted),
``in_flight`` (high while a frame is in flight, from the cycle after its
grant to its end, or a test-frame sequence runs), ``test_start`` and
``test_end`` (one cycle each at the start and at the end of a test-frame
sequence). It carries back ``grid_valid`` and
``grid_frame`` (bits [23:0] of the frame count of the frame whose pass
built the grid that maps the current frame). These are fixed from the
cycle after a grant to the next grant, and the safety manager copies them
into the frame's record at its end.

Notation
--------

Log values are in units of 1/16,384 stop (14 fraction bits), log gains in
units of 1/4,096 stop (12 fraction bits). ``>>`` on a signed value is an
arithmetic shift, so ``(v + 2^(n-1)) >> n`` rounds half up. A quad is the
pixels of rows ``2k`` and ``2k + 1`` and columns ``2m`` and ``2m + 1``, with
``k`` from 0 to ``QH - 1 = H/2 - 1`` and ``m`` from 0 to ``QW - 1 = W/2 -
1``. One beat of the stream carries one row of a quad.

Configuration
-------------

=================  ==============================================================
field              meaning
=================  ==============================================================
strength           0 to 256 (256 is full strength); values above 256 count as 256
alpha              temporal blend, 0 to 16 (16 takes the new gain); above 16
                   counts as 16
weight_r, _g, _b   luma weights (8 bits each)
zone_cols, _rows   zone columns ``ZC`` (1 to 32) and rows ``ZR`` (1 to 18); 0
                   counts as 1, larger values as 32 and 18
zone_w, zone_h     zone width ``ZW`` and height ``ZH`` in quads
step_x, step_y     spatial steps of the inner node intervals
step_x_last,       spatial steps of the last node interval in each direction
step_y_last
boost, cut         limits of the log gain, 0 to 16,384 (4 stops). Values above
                   16,384 count as 16,384
recip_mantissa[a]  zone-area reciprocals, ``a`` = 0 inner zone, 1 last column,
recip_shift[a]     2 last row, 3 last column and row
curve[j]           target log luma at ``j x 0.625`` stops, ``j`` = 0 to 32
range[n]           range weight at ``n`` quarter stops, ``n`` = 0 to 16
cmp_x, cmp_y,      global compression curve, as before
cmp_slope
=================  ==============================================================

The zones tile the frame: columns 0 to ``ZC - 2`` are ``ZW`` quads wide and
the last column takes the remainder ``RW = QW - (ZC - 1) ZW``; rows 0 to
``ZR - 2`` are ``ZH`` quads high and the last row takes ``RH = QH - (ZR -
1) ZH``. You must program ``ZW``, ``ZH``, ``RW`` and ``RH`` at least 4,
the range weights at least 1, and the reciprocals and steps as below. Other
values give gains that are not specified, and never change the timing of
the frame or anything else the block writes. They raise no fault and count
no correction, because the unit never reads a node word that its pass did
not write.

Two of these cases have a defined outcome. When the zone grid reaches below
the frame, so that the last zone rows get no quad, the pass builds the node
rows down to the one that holds the frame's last quad row, and every node
row below it is taken as a copy of that row. With ``ZW`` and ``ZH`` at
least 4 the gains then follow the formulas below, with ``RH`` as it comes
out (0 or negative), unless the pass is discarded for the reason that
follows. When a zone row ends sooner than the builder needs for the row
above it (see `Builder`_), the pass is discarded as after a flush. Only
values below 4 can bring this.

For each zone-area class ``a`` with area ``A`` in quads (``ZW x ZH``,
``RW x ZH``, ``ZW x RH`` or ``RW x RH``) you program a mantissa ``M`` and a
shift ``P`` with ``M`` close to ``2^P / A``, for example ``P = 15 +
ceil(log2 A)`` and ``M = min(65535, round(2^P / A))``, which keeps ``M``
within its 16 bits. The steps are ``step_x =
round(32768 / ZW)``, ``step_x_last = round(65536 / (ZW + RW))``, and the
same for ``y`` with ``ZH`` and ``RH``.

Quad luma and its logarithm
---------------------------

The Bayer phase names the colour of each pixel of the quad (``R``, ``Gr``,
``Gb``, ``B``). The luma keeps 8 fraction bits::

    Y8 = weight_r x R + weight_g x (Gr + Gb) + weight_b x B
    X  = Y8 + 256                                   (below 2^31)

With ``e`` the position of the leading one of ``X`` (8 to 30)::

    N  = X << (30 - e)                              (bit 30 set)
    i  = (N >> 24) mod 64,  t = (N >> 10) mod 16384
    fl = LOG[i] + (((LOG[i+1] - LOG[i]) x t + 8192) >> 14)
    lq = min(327679, (e - 8) x 16384 + fl)

where ``LOG[i] = round(16384 x log2(1 + i/64))`` for ``i`` = 0 to 64. The
quad log luma ``lq`` is ``log2(Y8/256 + 1)`` in 1/16,384 stop, up to 20
stops.

The weight of each of the four sites is registered inside the unit from the
committed weights and Bayer phase, so a change of either reaches the luma
one cycle later. The committed registers change only at a grant, between
frames, so no quad sees the lag.

Zone statistics
---------------

Quad ``(k, m)`` belongs to zone column ``min(ZC - 1, floor(m / ZW))`` and
zone row ``min(ZR - 1, floor(k / ZH))``. Each zone of the current zone row
sums the ``lq`` of its quads in 40 bits. When the zone row's last quad row
has been summed, every zone of the row gets its mean log luma with the
reciprocal of its area class::

    Lz = min(327679, (S x M + 2^(P-1)) >> P)        (no rounding term when P = 0)

Grid build
----------

For each zone of the row, in column order, the node ``(Lz, g)`` is built
and written into the next grid bank at address ``32 x row + column``:

1. Target curve, with ``j`` the segment and ``f`` the position in it to 14
   bits, and 0.625 stops = 10,240::

     j = ((Lz >> 11) x 205) >> 10                    (= floor(Lz / 10240))
     f = ((Lz - 10240 j) x 3277) >> 11
     T = curve[j] + (((curve[j+1] - curve[j]) x f + 8192) >> 14)

2. Raw log gain in 1/4,096 stop, limited::

     raw = clamp((T - Lz + 2) >> 2, -cut, boost)

3. Temporal blend, with ``gp`` the same node of the grid in use, or 0 when
   no grid is valid::

     g = gp + (((raw - gp) x alpha + 8) >> 4)

``g`` lies between ``gp`` and ``raw``, so it stays within 4 stops. The node
word holds ``Lz`` in bits [18:0] and ``g`` as a 16-bit two's complement
number in bits [34:19]. Bits [55:35] are 0.

Quad gain
---------

The nodes sit at the zone centres. In units of half a quad the centre of
column ``c`` is ``Cx[c] = 2 c ZW + ZW`` for ``c < ZC - 1`` and ``Cx[ZC-1] =
2 (ZC - 1) ZW + RW``, and the centre of quad column ``m`` is ``p = 2m + 1``.
The quad takes the node columns ``c0`` and ``c1`` and the fraction ``Fx``
(12 bits):

* ``p < Cx[0]`` or ``p >= Cx[ZC-1]``: ``c0 = c1`` is the nearer outer
  column and ``Fx = 0``;
* otherwise ``c0`` is the last column with ``Cx[c0] <= p``, ``c1 = c0 + 1``
  and ``Fx = min(4095, ((p - Cx[c0]) x s) >> 4)``, where ``s`` is
  ``step_x_last`` when ``c0 = ZC - 2`` and ``step_x`` otherwise.

Rows ``r0``, ``r1`` and ``Fy`` follow in the same way from quad row ``k``,
``ZH``, ``RH``, ``step_y`` and ``step_y_last``. The spatial weights are::

    ax0 = 4095 - Fx,  ax1 = Fx,  ay0 = 4095 - Fy,  ay1 = Fy
    ws[u][v] = (ax[v] x ay[u]) >> 8                 (node (r_u, c_v))

With no valid grid every node is taken as ``(0, 0)``. For each of the four
nodes, with ``d = |lq - Lz|`` and ``n = d >> 12``::

    wr = range[16] x 16                                     n >= 16
    wr = (range[n] x 4096 + (range[n+1] - range[n]) x (d mod 4096)) >> 8
    w  = (ws x wr) >> 12

so the range weight is the table interpolated between quarter stops, in
units of 1/16. Then, over the four nodes::

    den = sum of w                  num = sum of w x g

The reciprocal of ``den`` comes from the shared 10-bit reciprocal and one
Newton-Raphson step. With ``(q, s)`` the mantissa and exponent of
``klt_recip`` for ``den`` (an input of 0 counts as 1)::

    dn = den >> (s - 15) if s >= 15, else den << (15 - s)
    c  = 2^26 - dn x q
    Y  = min(65535, (q x c + 2^18) >> 19)
    lg = clamp((num x Y + 2^(s+15)) >> (s + 16), -16384, 16384)
    ls = (lg x strength + 128) >> 8

``Y`` is ``2^31 / dn`` to about 15 bits. ``ls`` is the quad's log gain in
1/4,096 stop. Its linear gain ``G`` (12 fraction bits, 256 to 65,536)
comes from a fixed table, with ``n = ls >> 12`` (-4 to 4) and ``f = ls mod
4096``::

    i = f >> 6,  t = f mod 64
    h = EXP[i] + (((EXP[i+1] - EXP[i]) x t + 32) >> 6)
    G = ((h << (n + 4)) + 64) >> 7

where ``EXP[i] = round(32768 x 2^(i/64))`` for ``i`` = 0 to 64. Every pixel
``v`` of the quad becomes::

    v' = min(2^20 - 1, (v x G + 2048) >> 12)

and leaves through the global curve (``klt_pwl`` with 12 slope fraction
bits) as a 14-bit sample. With ``ls = 0``, ``G = 4096`` and ``v' = v``.

The tables ``LOG`` and ``EXP`` are generated by
``scripts/gen_tone_tables.py``, which writes ``rtl/tone/klt_tone_rom.sv``.

One-row delay and line buffer
-----------------------------

The even row of a quad has to wait for its odd row. The unit stores each
even row, emits it with its quad gains while the odd row arrives, stores
the odd row with the gains and emits it while the next even row arrives.
The output is the input delayed by one row, with ``sof`` on the first pair
of row 0 and ``eol`` on the last pair of each row. After the frame's last
row the unit emits the stored row ``H - 1`` at one pair a cycle.

The line buffer is two single-port RAMs of ``W/2`` words in rotation: RAM 0
holds even rows and RAM 1 odd rows. A word is the two 20-bit pixels (bits
[39:0]) and the quad's ``ls`` (bits [55:40], 0 in RAM 0) with 8 SECDED
check bits. Each RAM is accessed at one fixed stage of the pipeline: RAM 0
at the input beat, where an even beat writes and an odd beat reads, and
RAM 1 ``L`` stages later, where an odd beat writes its pixels with their
gain and an even beat reads the stored odd row. A write and a read of one
RAM are therefore a whole row apart at any line gap, down to back-to-back
lines, and no RAM is accessed twice in a stage. The pixel path's stage
count ``L`` is given in the table of the pipeline below. A RAM is read only
when its flag says it holds a row of the current frame. Both flags clear
at reset and flush. The flag of RAM 1 also clears when a frame's first
pair passes stage 34. The flag of RAM 0 stays set between frames, because
every odd beat follows the even row of its own frame.

Pipeline
--------

The pixel path is one stall pipeline with a single enable, as in the other
units: every stage moves in a cycle in which the output register is empty
or taken. A two-entry skid buffer takes the input, and stage 0 is the input
beat, the cycle in which a pair leaves the skid buffer. Rows and columns
are counted from ``sof`` and the committed ``W`` and ``H``. Pairs that
arrive ahead of a ``sof`` are dropped.

Every input beat emits the pair in the same column of the row above it, so
the beats of row 0 emit nothing, an odd beat emits the even row that it has
just read from RAM 0, and an even beat emits the odd row that it reads from
RAM 1. After the last pair of row ``H - 1`` the unit takes no input for
``W/2`` cycles, in which it feeds beats of its own that replay row ``H - 1``
from RAM 1.

========  ====================================================================
stage     work
========  ====================================================================
0         input beat: row and column count, RAM 0 written (even row) or read
          (odd row)
1         RAM 0 word decoded
2 to 10   luma (each pixel weighed in two products, two sums, ``X``),
          leading one, normalizing shift, ``LOG`` table, interpolation,
          limit to ``lq``
7         lookup to ``klt_tone_grid`` (``look_*``), on odd beats
11        nodes and ``ws`` arrive beside ``lq``, and ``lq`` goes to the zone
          sums (``stat_*``)
12 to 33  distance, range weights, ``w``, the sums ``num`` and ``den``, the
          reciprocal (3 stages), the Newton-Raphson step, the quotient and its
          limit, the strength
34        RAM 1 (``L`` = 34): an odd beat writes its pixels and ``ls``, an
          even beat reads the stored odd row
35        RAM 1 word decoded, emitted pair chosen
36 to 41  ``EXP`` table, ``G``, gain multiply in two half products, rounding
          and clip to 20 bits
42 to 46  global curve (``klt_pwl``)
47        output register
========  ====================================================================

A pair therefore leaves on ``out`` 48 en-cycles after the beat that emits
it. At full rate this is ``W/2 + 49`` cycles after the pair was taken on
``in`` (81 cycles at ``W`` = 64). The unit takes one pair a cycle with no
bubble inside a line or between lines, back-to-back lines included.

RAM 0 is read only while its flag is set, which the first even write of a
frame does. The flag of RAM 1 clears when the frame's first pair passes stage
34 and is set by the first odd write. Each RAM word is read exactly once
after it is written, so a single-bit error is counted once on
``fault.corrected``. A double-bit error raises ``ECC_DATA`` in the cycle
after its word moves on from the decode stage, which is two cycles after
the read when the pipeline does not stall. The corrections of the line
buffer and of the grid module are added up in the cycle they occur.

``frame.idle`` is high when no frame is between its first input pair and
its last output pair, the skid buffer is empty and the grid module is not
busy. A flush clears the skid buffer, the stage valid bits, the row count,
the RAM flags and the pending error reports in one cycle, and the grid
module clears its zone sums and its pass with the same flush.

Limits
~~~~~~

* ``W`` and ``H`` are even, ``W`` is at most 3,840 and ``H`` at least 2. Each
  RAM holds 1,920 words.
* The unit holds its input for ``W/2`` cycles after a frame's last pair, and
  its last output pair leaves ``W/2 + 49`` cycles after that pair. The
  minimum blanking of the interface specification covers both.
* The last statistic of a frame reaches the grid module 11 en-cycles after
  the frame's last pair.

Grid store and swap rule
------------------------

The two grid banks are single-port RAMs of 576 node words with SECDED (the
56-bit code of the line buffers). The bank in use is read by the pixel
path, into flop caches of three node rows, and by the builder for ``gp``.
The builder writes the next bank. Reads of the bank in use are arbitrated,
the builder first. When a grid is valid and its zone grid tiles the frame,
every node of the bank in use is read exactly twice in a frame that runs to
its end: once into the node-row cache (rows 0, 1 and 2 when the frame starts
and row ``r0 + 2`` whenever ``r0`` advances, rows past ``ZR - 1`` not at
all) and once by the builder. When no grid is valid the banks are not read.

The swap follows the unit's own pass in stream order:

* a pass starts at the first pair of a frame and builds every zone row in
  turn; it becomes eligible when its last zone row is written with no
  flush during the pass;
* at a grant, an eligible pass swaps in: its bank becomes the bank in use,
  the grid becomes valid and ``grid_frame`` takes the frame count of the
  pass's frame;
* a flush (frame abort or recovery) during a pass discards that pass, and
  the grid in use stays. A flush after the pass has become eligible does
  not discard it, so whether a frame that is aborted near its end leaves
  a grid depends on where its last rows were when the abort came, and the
  record of the next frame says which grid it was mapped with;
* ``test_start``, ``test_end`` and a change of the zone grid make the grid
  not valid, discard an eligible pass and spoil the pass in flight, so a
  test pattern never steers a live frame. The zone grid is ``W``, ``H``,
  ``ZC``, ``ZR``, ``ZW`` and ``ZH`` as the unit uses them (after the rules
  for 0 and for large values), and the unit compares it with the one it saw
  last, so a commit that changes it takes effect at the grant that loads it;
* ``start`` makes the grid not valid at the next grant. While a frame is
  in flight or a test sequence runs (``in_flight`` high) it leaves the
  pass of that frame or sequence alone, whether the pass is still being
  built or already eligible, so the frame in flight is mapped to its end
  with the grid it was granted and its pass swaps in at that next grant.
  With ``in_flight`` low it also discards an eligible pass, so the next
  frame is mapped with gain 1.0;
* a double-bit error in a node of the bank in use raises ``ECC_DATA`` and
  makes the grid not valid. The recovery that follows discards the pass
  in flight.

The record of each frame states ``grid_valid`` and ``grid_frame`` of the
grid that mapped it (record word 0x04).

Grid module
-----------

``klt_tone_grid`` holds everything of the grid. Its zone sums are in
``klt_tone_zones``, the builder in ``klt_tone_build``, and the node-row
caches with the lookup pipeline in ``klt_tone_cache`` (node selection along
each axis in ``klt_tone_cache_axis``). The two banks, their arbiter, the
SECDED encoder and decoder and the swap rule are in ``klt_tone_grid``
itself.

==============  =====  =====================================================
port            dir    function
==============  =====  =====================================================
en              in     stall enable of the pixel path. ``frame_start``,
                       the lookup and the statistic are taken only with
                       ``en`` high
flush           in     clears the zone sums, the builder, the lookup
                       pipeline and the pass in one cycle
geom, cfg       in     committed geometry and tone registers
seq             \-     ``klt_tone_if.unit``
frame_start     in     the first pair of a frame enters the unit
look_valid,     in     one lookup per quad, on the odd-row beat, with the
look_col,              quad column ``m`` and quad row ``k``
look_row
node[3:0],      out    nodes and ``ws`` of the lookup issued 4 en-cycles
spatial[3:0]           earlier, order (r0, c0), (r0, c1), (r1, c0),
                       (r1, c1), held while ``en`` is low
stat_valid,     in     the quad's ``lq`` for the zone sums, in quad order
stat_col,
stat_row,
stat_level
busy            out    a zone row waits or is built, a node is being
                       written, a node row is being loaded, or a read's
                       report is still to leave
corrected       out    a correction in a node read, two cycles after it
uncorrectable   out    double-bit error in a node read of the bank in use,
                       two cycles after it
inj, inj_done   \-     injection targets 28 and 29
==============  =====  =====================================================

The lookups and the statistics must come in quad order: ``m`` from 0 to
``QW - 1`` in each quad row and the quad rows in turn. The node selection is
stepped from one quad to the next and restarts at ``m = 0`` and ``k = 0``.
A statistic may come any fixed number of en-cycles after its lookup.

Zone sums
~~~~~~~~~

A statistic is added into the sum of its zone column one cycle after it is
taken, with one 40-bit adder. The sum of its zone is selected when the
statistic is taken and registered with it, together with the zone column in
one-hot form, so nothing lies between these flops and the add but the add
itself. When the statistic before it is still being added into the same
zone, the registered sum is that adder's result instead, and it is 0 when
that add ends a zone row. The zone column and zone row are counted from
the quad position, so nothing divides. When the last quad of a zone row has
been added, the 32 sums are copied into a shadow and cleared in the same
cycle, and the row is handed to the builder. The sums of the next zone row
start at once. The frame's last quad row always ends a zone row and the
pass, even when the zone grid is programmed larger than the frame.

Builder
~~~~~~~

The builder works on the shadow in two steps that run side by side, one
node at a time in column order:

=============  ======  =======================================================
step           cycles  work
=============  ======  =======================================================
level          8       load ``S``, three 16 x 16 partial products of
                       ``S x M``, their sum, the shift and limit to ``Lz``,
                       the segment ``j`` and ``Lz - 10240 j``
gain           6       ``f``, two partial products of the curve slope
                       (low 14 bits and high 6 bits), ``T``, the limits,
                       the blend multiply and the node write
=============  ======  =======================================================

Each step has its own multiplier and no stage holds more than one 16 x 16
multiply. The gain step takes the right operand of its multiply from one
register, which holds ``f`` during the two slope products and the scale
3277 of ``f`` otherwise, and the left operand through a select that a flop
sets a cycle ahead. The alignment selects of the level step are flops set a
cycle ahead too, and the level step shifts ``S`` down 16 bits after each
partial product, so no state decode lies in front of a multiply. The level
step starts its sum from the rounding term and adds each partial product
as two 32-bit halves, the low half's carry entering the high half in the
next cycle, so no carry chain is longer than 32 bits. The level step hands
each node to the gain step through one register, so a node leaves every 8
cycles. A zone row of ``ZC`` zones is
written at most ``8 ZC + 10`` cycles after its last statistic (266 cycles at
32 zones, measured). The minimum blanking allows 400 cycles from the frame's last
pair to the end of the build, which leaves 134 cycles between the last pair
and the last statistic for the pixel path. Inside a frame a zone row takes at
least ``8 QW`` en-cycles, because ``ZH`` is at least 4 quad rows of two
lines each, while a build takes at most ``2 QW + 10`` cycles, because ``ZW``
is at least 4. The shadow therefore holds a row until its build is done.

The builder reads ``gp`` of each node from the bank in use when it starts
the node's gain step, and uses 0 without reading when no grid is valid. The
node word is encoded, flipped when an injection asks for it, registered and
written into the bank not in use in the next cycle. The pass becomes
eligible when that write of its last node is made.

Banks and arbitration
~~~~~~~~~~~~~~~~~~~~~

Each bank is one ``klt_ram_sp`` of 576 words of 64 bits (the 56-bit node
word and 8 check bits at address ``32 x row + column``). The bank in use is
only read and the other bank is only written, so a bank sees at most one
access a cycle. The builder and the cache share the read port of the bank
in use, the builder first. The builder reads once a node, at most once in 8
cycles. A read is decoded in the cycle after it is made, and a double-bit
error makes the grid not valid from the next cycle. The decoder's flags are
registered before they leave the module, because the decoder output comes
too late in the cycle for the fault collector. A correction is therefore
counted on ``corrected``, and a double-bit error pulses ``uncorrectable``,
two cycles after the read, in the first cycle in which the grid is not
valid. The fault pair rises 4 cycles after the read.

Node-row caches
~~~~~~~~~~~~~~~

Three flop rows of 32 nodes hold node rows ``r``, ``r + 1`` and ``r + 2``,
node row ``r`` in row ``r mod 3``. The lookup pipeline has four stages that
advance with ``en``:

1. Node selection gives ``c0``, ``c1`` and ``Fx`` (and once per quad row
   ``r0``, ``r1`` and ``Fy``). The count of centres at or below ``p`` and
   the product ``(p - Cx[c0]) x s`` are stepped by ``2 s`` from quad to
   quad and restarted at each centre, which gives the same ``Fx`` as the
   multiply.
2. The cache is read (nodes forced to 0 with no valid grid), and the four
   products ``ax[v] x ay[u]`` are formed.

Stages 3 and 4 only register the answer, which therefore appears 4
en-cycles after the lookup. The node selection keeps its own register of
the limited zone counts, so a new count reaches it one cycle after the rest
of the module. That is always before the first lookup of the next frame.

In the cycle after a grant that leaves a valid grid, the cache starts to
load node rows 0 to ``min(2, ZR - 1)`` at one node a cycle, less the cycles
the builder takes. Between frames the builder is idle, so the load ends
``3 ZC + 2`` cycles after the grant. The first lookup of a frame comes on
the odd row of quad row 0, at least ``QW`` en-cycles after the frame's
first pair. With ``ZW`` at least 4, ``3 ZC + 2`` is less than ``QW`` at
every width, so the first rows are always there.

Once the first lookup of a quad row with a new ``r0`` has read the cache,
row ``min(ZR - 1, r0 + 2)`` is loaded into the slot that held ``r0 - 1``.
Every older lookup has read the cache by then, so no lookup loses its row.
The new row is needed when ``r0`` advances again, at least ``ZH`` quad rows
(``8 QW`` en-cycles) later, while the load takes at most ``2 ZC + 2``
cycles with the builder's reads. Rows past ``ZR - 1`` are never loaded. A flush,
a grant or a grid that is not valid stops the loads, and the cycle after a
grant that leaves a valid grid starts them again.

Swap rule in the module
~~~~~~~~~~~~~~~~~~~~~~~

The frame count of each grant is kept, and a pass takes it at
``frame_start`` together with the bank not in use. ``frame_start`` also
drops an eligible pass that no grant took, because its bank is about to be
written again. ``test_start``, ``test_end``, a zone-grid change, a
double-bit error and a zone row that is ready while the builder is still
busy also spoil a pass in flight, so that it never becomes eligible. A
``start`` with ``in_flight`` low drops an eligible pass at once. Every
``start`` sets a flag, and the next grant clears the grid in use before it
swaps in an eligible pass.

The node-row cache loads a row below the last one that the grid's pass
built from that last row instead. The row is kept with the grid at the swap
and taken from the address of the pass's last node write.

``grid_valid`` and ``grid_frame`` are registered at each grant. The
register block loads its shadow set at the grant, so a changed zone grid
reaches the unit one cycle later. A zone-grid change in the cycle after a
grant therefore cancels the grid of that grant, and the outputs show the
cancelled values from that cycle on. A ``start`` in that cycle does not,
because the frame just granted keeps its grid. Note that a double-bit error
during a frame leaves the outputs as they were at the grant, because they
describe the grid that mapped the frame.

Faults
------

=========================================  ========================================
event                                      outcome
=========================================  ========================================
single-bit error in a line-buffer word or  corrected and counted, at every read
a node word
double-bit error in a line-buffer word     ``ECC_DATA``, recovery
double-bit error in a node of the bank in  ``ECC_DATA``, recovery, grid not valid
use
=========================================  ========================================

Injection targets 26 and 27 are RAM 0 and RAM 1 of the line buffer (the
next even or odd pair stored), 28 and 29 the grid banks 0 and 1 (the next
node that the builder writes into that bank).
