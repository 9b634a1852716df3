Demosaic
========

The demosaic runs in two units. ``klt_green`` fills in the missing green
sample at every red and blue site, and ``klt_cdiff`` then rebuilds red and
blue from the colour-difference planes R-G and B-G. Both follow the thesis
"Effective color-difference-based interpolation algorithm for CFA images
demosaicking", Chapter 3.

Green reconstruction
--------------------

``klt_green`` takes the 14-bit Bayer stream from the shading unit and passes
every sample on together with a green value. At a green site the green value
is the sample itself. At a red or blue site it is reconstructed from a 7 x 7
neighbourhood by the edge-directed method of the thesis, Section 3.2.2. Every
pixel pair holds exactly one red or blue sample, so one reconstruction is
made per clock and the unit runs at the full rate of one pair per clock.

Ports
~~~~~

==========  ======  =====================================================
port        dir     function
==========  ======  =====================================================
clk         in      clock
rst         in      synchronous reset, active high
geom        in      ``geom_cfg_t`` (width, height and Bayer phase)
cfg         in      ``green_cfg_t`` (R, T1, T2 and De)
frame       unit    ``klt_frame_if`` (``flush`` in, ``idle`` out)
in          snk     ``klt_pix_if`` with 14-bit lanes
out         src     ``klt_pix_if`` with 28-bit lanes, the sample in [13:0]
                    and the green in [27:14]
fault       src     ``klt_fault_if`` (corrected count and ``FLT_ECC_DATA``)
inj         in      ``inj_req_t``, fault injection request
inj_done    out     one-cycle pulse when a requested flip is written
==========  ======  =====================================================

Registers
~~~~~~~~~

The four thresholds are run-time registers in the green block of the
register map. They are read from the committed set and change only between
frames.

=========  ==========  =======  =============================================
field      register    reset    meaning
=========  ==========  =======  =============================================
ratio      GRN_RATIO   0x180    R, unsigned with 8 fraction bits (1.5)
t1         GRN_T1      0x200    T1, least total edge strength of a
                                directional case (512)
t2         GRN_T2      0x2000   T2, greatest edge strength along the chosen
                                direction (8192)
de         GRN_DE      0x400    De, least difference between the two half
                                strengths of a one-sided case (1024)
=========  ==========  =======  =============================================

The reset values suit 14-bit data. An edge strength is a sum of three
second differences, so sensor noise of about 20 codes gives a total strength
of a few hundred in flat areas, below T1, which you should keep above the
noise floor of your sensor.

Neighbourhood
~~~~~~~~~~~~~

Let C be the red or blue sample at row y and column x, and write P(i, j) for
the sample at row y + i and column x + j. The method uses only the cross
through C:

=========  ===========  =========  ===========
name       sample       name       sample
=========  ===========  =========  ===========
C          P(0, 0)
L1         P(0, -1)     U1         P(-1, 0)
R1         P(0, +1)     D1         P(+1, 0)
L2         P(0, -2)     U2         P(-2, 0)
R2         P(0, +2)     D2         P(+2, 0)
L3         P(0, -3)     U3         P(-3, 0)
R3         P(0, +3)     D3         P(+3, 0)
=========  ===========  =========  ===========

L1, R1, U1, D1, L3, R3, U3 and D3 are green. L2, R2, U2 and D2 have the
colour of C. Samples outside the frame are mirrored about the edge pixel
(column -1 is column 1, column W is column W-2, and the same for rows), which
keeps the Bayer phase. The rows are mirrored by the line buffer and the
columns by the unit.

Edge strengths
~~~~~~~~~~~~~~

Each direction has a strength from the colour of C and two half strengths
from green, one for each side (thesis Equation 3-1). Every term is the
absolute second difference of three samples of one colour on a line:

==========  ================================  ===============================
strength    definition                        meaning
==========  ================================  ===============================
ech         \|L2 - 2 C + R2\|                 horizontal, colour of C
el          \|L3 - 2 L1 + R1\|                left half, green
er          \|R3 - 2 R1 + L1\|                right half, green
ecv         \|U2 - 2 C + D2\|                 vertical, colour of C
eu          \|U3 - 2 U1 + D1\|                upper half, green
ed          \|D3 - 2 D1 + U1\|                lower half, green
Eh          ech + el + er                     horizontal (Equation 3-2)
Ev          ecv + eu + ed                     vertical (Equation 3-2)
==========  ================================  ===============================

Each second difference lies in 0 to 32,766 (15 bits), and Eh and Ev in 0 to
98,298 (17 bits).

Estimates
~~~~~~~~~

Each green estimate is the mean of the two neighbouring greens plus a
quarter of the difference between C and the same-colour sample on each side
(Equations 3-3, 3-5 and 3-6). All of them are kept exactly in units of a
quarter code:

==========  ===================================  ============================
estimate    four times its value                 meaning
==========  ===================================  ============================
ah          2 (L1 + R1) + (C - L2) + (C - R2)    horizontal, both sides
av          2 (U1 + D1) + (C - U2) + (C - D2)    vertical, both sides
==========  ===================================  ============================

The one-sided estimates weight the two side differences instead (Equations
3-4 and 3-6). The weight of a side grows as the green half strength of the
other side grows, and the two weights of a direction add up to one:

* wl = er / (el + er), wr = 1 - wl, and
  4 awh = 2 (L1 + R1) + wl (C - L2) + wr (C - R2)
* wu = ed / (eu + ed), wd = 1 - wu, and
  4 awv = 2 (U1 + D1) + wu (C - U2) + wd (C - D2)

Case selection
~~~~~~~~~~~~~~

The reconstructed green g is chosen from five cases (Equation 3-7). The
horizontal test ``hor`` holds when the vertical strength is more than R times
the horizontal one, the total strength exceeds T1 and the horizontal strength
is below T2. The vertical test ``ver`` is the same with the directions
exchanged. The ratio is tested as a product, so a zero strength needs no
special rule:

* hor = (Ev > R Eh) and (Ev + Eh > T1) and (Eh < T2)
* ver = (Eh > R Ev) and (Ev + Eh > T1) and (Ev < T2)
* sh = \|el - er\| > De, sv = \|eu - ed\| > De

The first case that holds, in the order of the table, gives g:

======  ===================  ==============  ===============================
case    condition            g               configuration
======  ===================  ==============  ===============================
1       hor and sh           awh             horizontal, one side uniform
2       ver and sv           awv             vertical, one side uniform
3       hor                  ah              horizontal, both sides uniform
4       ver                  av              vertical, both sides uniform
5       otherwise            wv av + wh ah   neither direction, or both
======  ===================  ==============  ===============================

In case 5 the directions are blended by wv = Eh / (Ev + Eh) and wh = 1 - wv
(Equation 3-8), so the direction with the smaller strength gets the larger
weight.

Where a weight has a zero denominator (both of its strengths are zero) it is
one half. Note that with R below 1.0 both ``hor`` and ``ver`` can hold, and
the table order then decides.

Fixed-point arithmetic
~~~~~~~~~~~~~~~~~~~~~~

All arithmetic is on integers. Shifts of signed values are arithmetic, so
``>> n`` rounds towards minus infinity. Every case is brought to one form,
a base and a weighted difference, both in quarter codes:

======  =============================  ================  =======  =========
case    base b                         difference t      num n    den m
======  =============================  ================  =======  =========
1       2 (L1 + R1) + C - R2           R2 - L2           er       el + er
2       2 (U1 + D1) + C - D2           D2 - U2           ed       eu + ed
3       ah                             0                 none     none
4       av                             0                 none     none
5       ah                             av - ah           Eh       Ev + Eh
======  =============================  ================  =======  =========

The widths are: b signed 18 bits (-32,766 to 98,298), t signed 18 bits, n
unsigned 17 bits and m unsigned 18 bits.

The steps are:

1. Ratio test. With R as the 12-bit register value (8 fraction bits),
   ``Ev > R Eh`` is evaluated as ``256 Ev > R Eh`` on 29-bit unsigned
   products, and likewise for ``ver``. T1, T2 and De are compared as
   unsigned integers with the sums and differences above.
2. Weight. The weight ``w`` is an unsigned value with 10 fraction bits, 0
   to 1,024. For cases 3 and 4 it is 0. If ``m`` is zero it is 512.
   Otherwise ``klt_recip`` gives the 10-bit mantissa ``q`` and the exponent
   ``s`` of ``m`` (the position of its leading one), so that ``n q / 2^s``
   approximates ``1024 n / m`` (see the reciprocal in the common modules'
   specification), and ``w = min(1024, (n q + r) >> s)`` with
   ``r = 2^(s-1)`` for ``s`` above 0 and ``r = 0`` for ``s = 0``. The
   product ``n q`` is 17 x 10 bits.
3. Blend. ``S = 1024 b + w t``, a signed 30-bit value (the product ``w t``
   is 11 x 18 bits and exact).
4. Round and clamp. ``g = (S + 2048) >> 12``, clamped to 0 to 16,383.

The result is rounded once, at the end, so the only other error is in the
reciprocal.

Floating-point form
~~~~~~~~~~~~~~~~~~~

The floating-point model evaluates the same equations in double precision
from the same 14-bit samples: the strengths, estimates and case selection as
above (the ratio tests in their product form, with R = ratio / 256),
the weights as exact quotients with one half for a zero denominator, and g
clamped to 0 to 16,383 without rounding. The fixed-point unit must come
within 0.1 dB CPSNR of the floating-point model on the synthetic test set.

Pipeline and latency
~~~~~~~~~~~~~~~~~~~~

The unit is a stall pipeline. Every stage advances when the output register
is empty or being taken. A skid buffer at the input keeps ``in.ready`` on a
register. Six rows of sample pairs are stored in ``klt_linebuf`` (K = 6,
36-bit words with check bits), which delivers the seven window rows of one
pair column at a time and mirrors the top and bottom rows. A horizontal
shift register of five pair columns then gives the eight sample columns
that the two pixels of a pair need, with the columns mirrored at the left
and right edges.

Output row y is produced while input row y + 3 arrives. After the last input
row of a frame the unit emits its last three rows from mirrored rows without
further input. At the end of every row the horizontal window takes two extra
cycles to shift in the mirrored right columns, so the unit takes at most
W/2 + 2 cycles per row. These are its only bubbles.

==================================  ==========================================
quantity                            value
==================================  ==========================================
vertical latency                    3 rows
horizontal latency                  2 pairs
pipeline depth                      14 enabled cycles from the skid buffer
                                    output to ``out``, plus 1 from ``in``
cycles per row                      W/2 + 2 with no stalls
tail after the last input pair      3 generated rows of W/2 + 2 cycles
                                    each, then the pipeline depth
==================================  ==========================================

Pair k of output row y is presented on ``out`` 14 enabled cycles after the
clock edge at which pair k + 2 of input row y + 3 leaves the skid buffer.
The last two output pairs of a row need no further input and follow at
one-cycle intervals. In the testbench a 64 x 16 frame took 657 cycles from
the start of its input until the unit was idle again, with neither side
stalling.

The datapath has eleven stages after the window, each holding at most one
multiplier. The two ratio products (12 x 17 bits) run side by side in one
stage, each as three partial products of four ratio bits, and the case
selection of the next stage adds them in its compare. The reciprocal takes
three stages, the weight product (17 x 10 bits) one, its rounding shift one,
and the blend product (11 x 18 bits) one.

Frame control, errors and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit counts input rows from ``sof``, ``eol`` and ``geom.height``, and
the pairs of its generated rows from ``geom.width``. A frame starts only
when the unit is idle, so the first pair of the next frame waits in the skid
buffer until the last pair of the current frame has left ``out``. A pair that
arrives with ``sof`` low while the unit waits for a frame is dropped.

A ``flush`` pulse clears every valid bit, the skid buffer, the counters and
the line-buffer flags, and ``in.ready`` may be high in the next cycle.
``idle`` is high from reset or flush until the first pair of a frame is
taken, and again once the last pair of the frame has left ``out`` and the
skid buffer is empty. In reset ``in.ready`` and ``out.valid`` are low.

Every line-buffer word carries SECDED check bits. A single-bit error is
corrected and counted on ``fault.corrected``. A double-bit error raises
``FLT_ECC_DATA`` for one cycle, and the uncorrected data goes on through the
pipeline, because the recovery that follows flushes the frame.

Fault injection
~~~~~~~~~~~~~~~

The line buffer is injection target 5 (``INJ_GREEN_ROW``). While ``inj`` is
armed for it, the unit XORs the flip into the 36-bit codeword of the next
pair taken at ``in`` as it is written into the line buffer, and pulses
``inj_done`` in that cycle. Generated rows write nothing and never take a
flip. A single flip is corrected and counted once in each window that reads
the word (up to six), and the output does not change. A double flip raises
``FLT_ECC_DATA`` at the first read.

Verification
~~~~~~~~~~~~

The unit has a testbench of its own (``tb_klt_green``), which compares every
output pair with the bit-exact model, checks ``sof``, ``eol`` and the number
of pairs of every frame, and counts the five cases as the unit chose them. A
run fails if any case is never hit. The bound checker ``klt_green_chk``
asserts output stability under backpressure, no more pairs out than in,
exactly one output pair per input pair per frame, no output while idle and
no input ready in reset. The stimulus comes from the test's own synthetic
images (stripes, stripes with a step, flat and noise frames in all four
phases for the directed set, with a zone plate in all four phases at a ratio
whose low four bits are set, so that every partial product of the ratio
test counts, and zone plates, fences, colour edges, ramps and
noise at widths 64, 96, 128 and 3840 for the frame set).

=========================  ====================================================
test                       what it covers
=========================  ====================================================
green_directed             directed windows for every case, all four phases
green_full_rate            frame set without stalls, cycle budget of
                           (W/2 + 2)(H + 3) plus the pipeline per frame
green_stalls               frame set with 30 % input gaps and 30 % backpressure
green_directed_stalls      directed set with 15 % gaps and 50 % backpressure
green_reset_flush          reset in mid-frame with input in the first cycle
                           after it, a flush in mid-frame followed by the same
                           frame clean, and stray pairs without ``sof`` while
                           idle
green_rand_init            random initial state of every flop and RAM
green_ecc                  a single-bit error (corrected and counted, output
                           exact) and a double-bit error (``FLT_ECC_DATA``,
                           then a flush and a clean frame)
green_inject               a single and a double flip requested through
                           ``inj`` part way into a frame, each reported once
                           on ``inj_done``, with the same checks as green_ecc
green_precision            fixed point against floating point, green plane
                           against the true green, 28 frames
=========================  ====================================================

The fixed-point green plane loses at most 0.02 dB against the floating-point
form on the precision frames, well inside the 0.1 dB CPSNR budget of the
whole demosaic.

Decisions on the thesis text
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The extracted text of Section 3.2.2 is damaged in most equations. Each
equation below was rebuilt from the symbols that survive, the prose around
it and the symmetry of the Bayer cross. The thesis numbers the samples of
its figure; the table uses the names of this document.

========  ==============================  ==============================  ==============================
equation  what the text shows             what was chosen                 why
========  ==============================  ==============================  ==============================
3-1       six strength names with a       second differences of three     the surviving indices name a
          factor 2, one minus and one     samples of one colour on a      far green, a near green and
          plus sign each, and sample      line: C with L2 and R2 (U2      the opposite near green, which
          indices out of order            and D2), and each near green    fits only a difference centred
                                          with its far green and the      on the near green, and the
                                          opposite near green             greens three pixels out must
                                                                          be used
3-2       names and plus signs only       Ev = ecv + eu + ed, and the     the prose builds each
                                          same horizontally               direction from these three
3-3       a mean of two greens and two    the estimates table, with       the indices and the prose
          colour differences over four    C - L2 on the left and C - R2   pair the centre with the
                                          on the right                    sample two pixels to each side
3-4       one quotient and one "1 - w"    wl = er / (el + er),            a side must gain weight as
                                          wr = 1 - wl, and the same       the other side loses
                                          vertically                      uniformity
3-5, 3-6  weighted and plain sums of      the weights of a direction      kept as printed, so with
          the three terms, no factor on   add up to one                   equal weights the one-sided
          the colour terms                                                estimate carries half the
                                                                          colour correction of the
                                                                          two-sided one
3-7       five branches with their        order 1 to 5 of the case        the prose numbers the cases
          relations scrambled             table, ``>`` for R, T1 and      in this order and states
                                          De, ``<`` for T2                every relation
3-7       a ratio of the two strengths    Ev > R Eh as a product          no divide, and Eh = 0 needs
                                                                          no rule
3-8       one quotient and one "1 - w"    wv = Eh / (Ev + Eh),            the weaker direction gets
                                          wh = 1 - wv                     the larger weight
all       no rule for 0 / 0               a weight of one half            both sides are equally
                                                                          uniform
========  ==============================  ==============================  ==============================

Colour-difference reconstruction
--------------------------------

``klt_cdiff`` takes the sample and reconstructed green of every pixel from
``klt_green`` and rebuilds red and blue from the colour-difference planes R-G
and B-G (thesis Section 3.2.3). Each plane is known at the sites of its own
colour and is filled in two passes. Pass 1 estimates the diagonal class, that
is R-G at blue sites and B-G at red sites, from the four diagonal neighbours
(Section 3.2.4). Pass 2 estimates the horizontal and vertical classes, both
differences at every green site, from the four axial neighbours, two of which
are pass-1 results (Section 3.2.5). R and B are then green plus the completed
differences (Section 3.2.6). Every pixel pair holds one red or blue site and
one green site, so pass 1 makes one estimate and pass 2 two estimates per
clock, and the unit runs at one pair per clock.

Ports
~~~~~

==========  ======  =====================================================
port        dir     function
==========  ======  =====================================================
clk         in      clock
rst         in      synchronous reset, active high
geom        in      ``geom_cfg_t``: width, height and Bayer phase
cfg         in      ``cdiff_cfg_t``: R, T1, T2 and De
frame       unit    ``klt_frame_if``: ``flush`` in, ``idle`` out
in          snk     ``klt_pix_if`` with 28-bit lanes: [13:0] sample,
                    [27:14] green
out         src     ``klt_pix_if`` with 42-bit lanes: [13:0] R, [27:14] G,
                    [41:28] B
fault       src     ``klt_fault_if``: corrected count and ``FLT_ECC_DATA``
inj         in      ``inj_req_t``, fault injection request
inj_done    out     one-cycle pulse when a requested flip is written
==========  ======  =====================================================

Registers
~~~~~~~~~

One set of four thresholds serves both passes. The registers are in the
colour-difference block of the register map and are read from the committed
set.

=========  ==========  =======  =============================================
field      register    reset    meaning
=========  ==========  =======  =============================================
ratio      CD_RATIO    0x180    R, unsigned with 8 fraction bits (1.5)
t1         CD_T1       0x400    T1, least total edge strength of a
                                directional case (1024)
t2         CD_T2       0x2000   T2, greatest edge strength along the chosen
                                direction (8192)
de         CD_DE       0x400    De, least difference between the two half
                                strengths of a one-sided case (1024)
=========  ==========  =======  =============================================

The total strength of pass 1 sums four directions, so T1 is twice the green
default.

Notation
~~~~~~~~

For a pixel at row y and column x, P(i, j) is the sample and G(i, j) the
green at row y + i and column x + j. At a red or blue site the known
difference of its own colour is Q(i, j) = P(i, j) - G(i, j), a signed value
from -16,383 to 16,383. The colour of a site is given by ``cfa_at`` and the
Bayer phase. Positions outside the frame are mirrored about the edge pixel
(column -1 is column 1, column W is column W-2, and the same for rows).

Pass 1: diagonal class
~~~~~~~~~~~~~~~~~~~~~~

At a red or blue site C = P(0, 0) the unit estimates the difference of the
other colour X (B-G at a red site, R-G at a blue site). The X sites nearest
to C are its four diagonal neighbours, and the thesis estimates from them
along the rising diagonal (NE to SW) and the falling diagonal (NW to SE).

=====  ==========  ===========================  =====  ==========
name   position    colour                       name   position
=====  ==========  ===========================  =====  ==========
NE     (-1, +1)    X                            NE3    (-3, +3)
SW     (+1, -1)    X                            SW3    (+3, -3)
NW     (-1, -1)    X                            NW3    (-3, -3)
SE     (+1, +1)    X                            SE3    (+3, +3)
NE2    (-2, +2)    colour of C                  SW2    (+2, -2)
NW2    (-2, -2)    colour of C                  SE2    (+2, +2)
U2     (-2, 0)     colour of C                  D2     (+2, 0)
L2     (0, -2)     colour of C                  R2     (0, +2)
U1     (-1, 0)     green                        D1     (+1, 0)
L1     (0, -1)     green                        R1     (0, +1)
=====  ==========  ===========================  =====  ==========

NE3 to SE3 are X sites too. The window of pass 1 is therefore seven rows by
seven columns.

The four diagonal half strengths measure the X samples on each side of C
(``ene`` and ``esw`` are the thesis's top-right and bottom-left strengths),
the colour strengths measure C's own colour through C, and the green
strengths measure the green plane across C (Equations 3-9 and 3-10). In the
table, P and G without a position are taken at C:

========  ====================================================  =================
strength  definition                                            range
========  ====================================================  =================
ene       \|P(NE3) - 2 P(NE) + P(SW)\|                          0 to 32,766
esw       \|P(SW3) - 2 P(SW) + P(NE)\|                          0 to 32,766
enw       \|P(NW3) - 2 P(NW) + P(SE)\|                          0 to 32,766
ese       \|P(SE3) - 2 P(SE) + P(NW)\|                          0 to 32,766
ecr       \|P(NE2) - 2 P + P(SW2)\|                             0 to 32,766
ecf       \|P(NW2) - 2 P + P(SE2)\|                             0 to 32,766
ech       \|P(L2) - 2 P + P(R2)\|                               0 to 32,766
ecv       \|P(U2) - 2 P + P(D2)\|                               0 to 32,766
egh       \|G(L2) - G\| + \|G(L1) - G(R1)\| + \|G - G(R2)\|     0 to 49,149
egv       \|G(U2) - G\| + \|G(U1) - G(D1)\| + \|G - G(D2)\|     0 to 49,149
Er        ecr + ene + esw (rising diagonal)                     0 to 98,298
Ef        ecf + enw + ese (falling diagonal)                    0 to 98,298
Eh        ech + egh (horizontal)                                0 to 81,915
Ev        ecv + egv (vertical)                                  0 to 81,915
Et        Er + Ef + Eh + Ev (total)                             0 to 360,426
========  ====================================================  =================

The case tests follow the green pass, with the rising diagonal in the role
of the horizontal direction:

* tr = (Ef > R Er) and (Et > T1) and (Er < T2)
* tf = (Er > R Ef) and (Et > T1) and (Ef < T2)
* sr = \|ene - esw\| > De, sf = \|enw - ese\| > De

The estimate d of X-G at C comes from the first case that holds:

======  ==========  ==================================================
case    condition   d
======  ==========  ==================================================
1       tr and sr   wne Q(NE) + (1 - wne) Q(SW), wne = esw / (ene + esw)
2       tf and sf   wnw Q(NW) + (1 - wnw) Q(SE), wnw = ese / (enw + ese)
3       tr          (Q(NE) + Q(SW)) / 2
4       tf          (Q(NW) + Q(SE)) / 2
5       otherwise   wr (Q(NE) + Q(SW)) / 2 + (1 - wr) (Q(NW) + Q(SE)) / 2,
                    wr = Ef / (Er + Ef)
======  ==========  ==================================================

A side with a large half strength is not uniform, so the weight of each
neighbour grows with the strength of the opposite side, and in case 5 the
weaker diagonal gets the larger weight.

Pass 2: horizontal and vertical classes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At a green site both differences are missing. For each X in R and B, V(i, j)
is the X-G value at (i, j) after pass 1: the known Q at an X site, or the
pass-1 estimate d at a site of the other colour. The four axial neighbours
U1, D1, L1 and R1 are red or blue sites, so each has a V. For R-G at a green
site in a red row, L1 and R1 are known and U1 and D1 are pass-1 results
(horizontal class), and for B-G it is the other way round (vertical class).
Both classes use the same equations. The window of pass 2 is three rows of
pass-1 results by three columns.

========  ==============================================  =================
strength  definition                                      range
========  ==============================================  =================
hn        \|G(U1) - G\|                                   0 to 16,383
hs        \|G(D1) - G\|                                   0 to 16,383
hw        \|G(L1) - G\|                                   0 to 16,383
he        \|G(R1) - G\|                                   0 to 16,383
Eh        hw + he + \|V(L1) - V(R1)\|                     0 to 65,532
Ev        hn + hs + \|V(U1) - V(D1)\|                     0 to 65,532
========  ==============================================  =================

G is the green at the centre, which at a green site is the sample. The half
strengths are shared by both estimates of a site; Eh and Ev are computed for
each X.

* th = (Ev > R Eh) and (Eh + Ev > T1) and (Eh < T2)
* tv = (Eh > R Ev) and (Eh + Ev > T1) and (Ev < T2)
* sh = \|hw - he\| > De, sv = \|hn - hs\| > De

======  ==========  ==================================================
case    condition   d
======  ==========  ==================================================
1       th and sh   we V(R1) + (1 - we) V(L1), we = hw / (hw + he)
2       tv and sv   wn V(U1) + (1 - wn) V(D1), wn = hs / (hn + hs)
3       th          (V(L1) + V(R1)) / 2
4       tv          (V(U1) + V(D1)) / 2
5       otherwise   wh (V(L1) + V(R1)) / 2 + (1 - wh) (V(U1) + V(D1)) / 2,
                    wh = Ev / (Eh + Ev)
======  ==========  ==================================================

Red and blue planes
~~~~~~~~~~~~~~~~~~~

Every pixel now holds G, R-G and B-G. The outputs are

* R = clamp(G + (R-G), 0, 16383)
* B = clamp(G + (B-G), 0, 16383)

and G is passed on unchanged. At a red site R-G is Q, so R equals the sample,
and the same holds for B at a blue site.

Zero denominators
~~~~~~~~~~~~~~~~~

A weight whose two strengths are both zero is one half. Note that with R
below 1.0 both directional tests of a pass can hold, and the table order
then decides.

Fixed-point arithmetic
~~~~~~~~~~~~~~~~~~~~~~

All arithmetic is on integers and the strengths above are exact. Shifts of
signed values are arithmetic. Every estimate of both passes is brought to
one form, a base ``b`` and a difference ``t`` in half codes, with a weight
``w``:

=========  ===================  ========================  ==========  ===============
case       base b               difference t              num n       den m
=========  ===================  ========================  ==========  ===============
1, pass 1  2 Q(SW)              2 (Q(NE) - Q(SW))         esw         ene + esw
2, pass 1  2 Q(SE)              2 (Q(NW) - Q(SE))         ese         enw + ese
3, pass 1  Q(NE) + Q(SW)        0                         none        none
4, pass 1  Q(NW) + Q(SE)        0                         none        none
5, pass 1  Q(NW) + Q(SE)        Q(NE) + Q(SW) - b         Ef          Er + Ef
1, pass 2  2 V(L1)              2 (V(R1) - V(L1))         hw          hw + he
2, pass 2  2 V(D1)              2 (V(U1) - V(D1))         hs          hn + hs
3, pass 2  V(L1) + V(R1)        0                         none        none
4, pass 2  V(U1) + V(D1)        0                         none        none
5, pass 2  V(U1) + V(D1)        V(L1) + V(R1) - b         Ev          Eh + Ev
=========  ===================  ========================  ==========  ===============

``b`` is signed 16 bits (-32,766 to 32,766) and ``t`` signed 18 bits. ``n``
is unsigned 17 bits and ``m`` unsigned 18 bits in pass 1, 16 and 17 bits in
pass 2.

The steps are:

1. Ratio test. With R as the 12-bit register value (8 fraction bits),
   ``Ef > R Er`` is evaluated as ``256 Ef > R Er`` on 29-bit unsigned
   products, and the same for the other tests. T1, T2 and De are compared
   as unsigned integers.
2. Weight. ``w`` is unsigned with 10 fraction bits, 0 to 1,024. For cases
   3 and 4 it is 0. If ``m`` is zero it is 512. Otherwise it is taken from
   the reciprocal of ``m`` given by ``klt_recip`` (the reciprocal of the
   common modules) as ``w = min(1024, (n q + 2^(s-1)) >> s)``, where ``q``
   and ``s`` are the 10-bit mantissa and the exponent that ``klt_recip``
   returns for ``m``, so that 1/m is close to q / 2^(s+10). The exponent is
   the position of the leading one of ``m``, and the rounding term is zero
   when ``s`` is zero. This is the same weight as in the green pass.
3. Blend. ``S = 1024 b + w t``, a signed 28-bit value (the product ``w t``
   is 11 x 18 bits and exact).
4. Round. ``d = (S + 1024) >> 11``, a signed 15-bit value from -16,383 to
   16,383. The estimate is a convex blend of its neighbours, so no clamp is
   needed.

Pass-1 results are stored as these integers and pass 2 reads them exactly.
R and B are clamped as above.

Floating-point form
~~~~~~~~~~~~~~~~~~~

The floating-point model evaluates the same equations in double precision
from the same 14-bit samples and greens: pass-1 estimates and all of pass 2
are real numbers, the ratio tests are taken in product form with R = ratio /
256, the weights are exact quotients with one half for a zero denominator,
and R and B are clamped to 0 to 16,383 without rounding. Pass 2 reads the
real pass-1 results, so its strengths and cases can differ from the
fixed-point model's. The fixed-point unit must come within 0.1 dB CPSNR of
the floating-point model on the synthetic test set.

Edges
~~~~~

Pass 1 reads the input mirrored about the frame edges. Pass 2 reads the
pass-1 results of the frame mirrored in the same way, so at row 0 the row
above is pass-1 row 1, and at column W-1 the column to the right is pass-1
column W-2. Mirroring keeps the Bayer phase, so a mirrored site has the
colour of the site it stands for.

Pipeline and latency
~~~~~~~~~~~~~~~~~~~~

The unit is a stall pipeline behind a skid buffer at its input, and every
stage advances on one enable, the registered ready of a skid buffer at its
output. Two line buffers (``klt_linebuf``) cascade:

=======  =========  ===========  ===========================  ====
pass     window     stored rows  word                         RAMs
=======  =========  ===========  ===========================  ====
1        7 x 7      6            two (P, G) records, 56 bits  7
2        3 x 3      2            two (G, R-G, B-G) records,   3
                                 88 bits
=======  =========  ===========  ===========================  ====

Every word is stored with 8 SECDED check bits. A pass-2 record holds G
([13:0]), R-G ([28:14]) and B-G ([43:29]) of one pixel, with zero
differences at green sites, which pass 2 never reads.

Pass 1 shifts five pair columns through a horizontal window to reach three
pixels either side of its centre, and pass 2 shifts three pair columns. The
input is taken at one pair per clock, except that after the last pair of
each row the unit spends two cycles on the mirrored right columns of pass 1.
Pass 2 emits the last pair of a row in the cycle after, which always finds a
free slot because pass 1 gives no output while it fills the first two
columns of the next row. The unit therefore takes at most W/2 + 2 cycles per
row.

Output row y is produced while input row y + 4 arrives: pass-1 row y + 1
needs input row y + 4, and pass 2 needs pass-1 rows y - 1 to y + 1. After the
last input row the unit produces its last four rows without further input
(three generated rows for pass 1 and one for pass 2). The first pair of the
next frame waits in the input skid buffer until the frame has left ``out``.

==================================  ==========================================
quantity                            value
==================================  ==========================================
vertical latency                    4 rows
horizontal latency                  3 pairs
pipeline depth                      39 enabled cycles from the input skid
                                    buffer to ``out.valid`` (40 from the
                                    input handshake)
cycles per row                      W/2 + 2 with no stalls
tail after the last input pair      4 rows of W/2 + 2 cycles, plus 40 cycles
==================================  ==========================================

Output pair p of row y is therefore valid 40 enabled cycles after input
pair p + 3 of row y + 4 was taken at ``in``, where pair W/2 - 1 + k stands for
the k-th cycle after the row's last pair, and one cycle later for the last
pair of a row. A 64 x 16 frame with no stalls takes 720 cycles from its
first input pair to its last output pair.

Each estimate forms its two ratio products (12 x 17 bits) in one stage as
three partial products of four ratio bits each, and the direction test of
the next stage adds them in its compare.

Frame control, errors and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit counts rows from ``sof`` and ``geom.height`` and columns from
``geom.width``. A pair that arrives with ``sof`` low while the unit waits for
a frame is dropped. A ``flush`` pulse clears every valid bit, both skid
buffers, the counters and the line-buffer flags. ``in.ready`` is low in the
cycle after the pulse and high again in the one after that. ``idle`` is high from reset or flush until the first pair
of a frame is taken, and again once the last pair of the frame has left
``out``. ``in.ready`` and ``out.valid`` are low in every cycle in which
``rst`` is high, from the first, and a pair offered in the first cycle after
reset waits for ``in.ready``, which rises in the second.

A single-bit error in either line buffer is corrected and counted on
``fault.corrected`` (0 to 2 a cycle). A double-bit error raises
``FLT_ECC_DATA`` for one cycle, and the uncorrected data goes on through the
pipeline, because the recovery that follows flushes the frame.

Fault injection
~~~~~~~~~~~~~~~

Each line buffer is an injection target of its own. While ``inj`` is armed
for one of them, the unit XORs the flip into the codeword of the next word
that a live row writes into that buffer, and pulses ``inj_done`` in that
cycle.

======  ===================  ========  =======================================
target  store                codeword  word that takes the flip
======  ===================  ========  =======================================
6       pass-1 line buffer   64 bits   the next input pair taken at ``in``
7       pass-2 line buffer   96 bits   the next pass-1 result, including the
                                       results of the three rows generated
                                       for pass 1
======  ===================  ========  =======================================

The row generated for pass 2 writes nothing and never takes a flip. A single
flip is corrected and counted once in each window that reads the word, and
the output does not change. A double flip raises ``FLT_ECC_DATA`` at the
first read. The unit testbench checks both targets with the run
``cdiff_inject``.

Decisions on the thesis text
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The extracted text of Section 3.2.4 is garbled and Sections 3.2.5 and 3.2.6
are missing. The thesis states that the colour-difference pass follows the
green procedure of Section 3.2.2, so each equation was rebuilt from the
symbols that survive, the prose, the green pass and the symmetry of the
Bayer pattern.

==========  ==============================  ==============================  ==============================
equation    what the text shows             what was chosen                 why
==========  ==============================  ==============================  ==============================
3-9         e_a for vertical, horizontal,   Er, Ef, Eh and Ev as in the     the surviving sums are
            diagonal and reverse diagonal   strength table                  e_a = e_rb + e_rg for the axes
            as sums of "rb", "rg" and "r"                                   and e_r + e_r + e_rb for the
            terms                                                           diagonals
3-9         diagonal half strengths with    second differences of X         as in green, a half strength
            "2", R subscripts 1, 3, 6       samples centred on the near     is centred on the near
                                            diagonal neighbour, reaching    neighbour; this reaches a red
                                            three rows out                  sample three rows away, so
                                                                            pass 1 is a 7-row window
3-9, 3-10   "rb" terms 2 B1 - B3 - B7,      second differences of C's       matches the subscripts and
            2 B1 - B5 - B9 and two more     colour through C along each     their pairing on opposite
                                            of the four directions          sides of B1
3-9         "rg" terms with G subscripts    three absolute differences of   three terms survive per line;
            in pairs, "2" and "*"           green across C along each       a symmetric choice inside
                                            axis                            five rows
3.2.4       four strengths, cases of        five cases on the diagonals;    Figure 3.9 and the prose
            Figure 3.9 on the diagonals     Eh and Ev enter only the        show only diagonal cases; the
                                            total Et tested against T1      axial strengths still count
                                                                            towards the smoothness test
3.2.4       estimates not legible           neighbour averages of Q, one    the colour-difference plane is
                                            side weighted in cases 1 and    low-pass; a colour Laplacian
                                            2, no colour Laplacian term     added to R-G would leak the
                                                                            curvature of B into it
3.2.5       missing                         the same five cases on the      the section is two pages and
                                            axes over a 3 x 3 window of     the thesis says it references
                                            pass-1 results                  the diagonal results
3.2.5       half strengths                  first differences of green      a 3-row window cannot hold a
                                            from the centre                 second difference centred on
                                                                            U1 or D1
3.2.5       direction strengths             half strengths plus the         the difference plane is what
                                            change of V across the centre   is interpolated
3.2.6       missing                         R = G + (R-G), B = G + (B-G),   Figure 3.4 and the
                                            clamped to 14 bits              requirements
all         thresholds                      one set for both passes         four registers are specified
all         no rule for 0 / 0               a weight of one half            both sides are equally
                                                                            uniform
==========  ==============================  ==============================  ==============================
