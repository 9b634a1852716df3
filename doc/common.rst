Common modules
==============

The modules in ``rtl/common`` are shared by every unit. They hold the error
correction, the RAM wrappers, the line-buffer controller, the queues and the
arithmetic blocks that more than one unit needs. The clocked modules run on
``clk`` and, where they keep control state, take the synchronous active-high
``rst`` from the reset synchronizer. The pipelined arithmetic modules have no
``rst`` because they hold only data, and they advance on their ``en`` input
like the stall pipelines of the units.

SECDED encoder and decoder
--------------------------

``klt_secded_enc`` and ``klt_secded_dec`` implement a Hsiao single-error
correcting, double-error detecting code. Both are combinational. The codeword
is ``{check, data}``, so data bit *j* is codeword bit *j* and check bit *i* is
codeword bit ``DATA_W + i``.

=========== ========= ================================================
Parameter   Default   Meaning
=========== ========= ================================================
DATA_W      32        data bits, 1 to 120 with 8 check bits, 1 to 57 with 7
CHECK_W     7         check bits (7 for 32-bit registers, 8 for RAM words)
=========== ========= ================================================

``klt_secded_enc``

=========== ====== ====================== =============================
Port        Dir    Width                  Meaning
=========== ====== ====================== =============================
data        in     DATA_W                 data word
code        out    DATA_W + CHECK_W       codeword ``{check, data}``
=========== ====== ====================== =============================

``klt_secded_dec``

============== ====== ====================== ==========================================
Port           Dir    Width                  Meaning
============== ====== ====================== ==========================================
code           in     DATA_W + CHECK_W       received codeword
data           out    DATA_W                 data, with a single flipped data bit fixed
corrected      out    1                      one bit was flipped (data or check) and fixed
uncorrectable  out    1                      syndrome is nonzero and matches no column
============== ====== ====================== ==========================================

The parity-check matrix is built at elaboration by a function in
``klt_secded_pkg``. Check bit *i* has the unit column. Data columns are taken
from the odd-weight vectors of CHECK_W bits with weight three or more, lowest
weight first. Within one weight the next column is the unused vector whose
rows carry the fewest ones so far (ties go to the lowest vector), which keeps
the row weights within one or two of each other. The decoder computes the
syndrome, flips the data bit whose column equals it, and reports:

================================ =========== =============== ===============
Syndrome                         corrected   uncorrectable   data
================================ =========== =============== ===============
zero                             0           0               as received
equal to a data column           1           0               bit fixed
weight one (check bit flipped)   1           0               as received
anything else                    0           1               as received
================================ =========== =============== ===============

Every double flip gives a nonzero even-weight syndrome, so it is always
flagged and never miscorrected.

Single-port RAM wrapper
-----------------------

``klt_ram_sp`` is the only way a unit instantiates single-port storage.

=========== ========= ================================================
Parameter   Default   Meaning
=========== ========= ================================================
DEPTH       1024      words, 2 or more
WIDTH       39        bits per word
=========== ========= ================================================

=========== ====== ====================== ==========================================
Port        Dir    Width                  Meaning
=========== ====== ====================== ==========================================
clk         in     1                      clock
en          in     1                      access this cycle
we          in     1                      write when ``en`` is high, read otherwise
addr        in     $clog2(DEPTH)          word address, below DEPTH
wdata       in     WIDTH                  write data
rdata       out    WIDTH                  read data of the last read
=========== ====== ====================== ==========================================

A read (``en`` high, ``we`` low) in cycle *t* gives its word on ``rdata`` in
cycle *t+1*. ``rdata`` then holds through idle cycles until the next access.
After a write ``rdata`` is undefined until the next read, because the macro
reads the old word while it writes (the flop version keeps ``rdata``). There
is no reset and no initial value.

Arrays of 4,096 bits or less are flops. For a larger array the wrapper picks,
at elaboration, one of the platform's single-port macros and a tiling of
ceil(DEPTH/d) rows by ceil(WIDTH/w) columns of that macro (d words of w bits).
It takes the macro whose tiling has the least area, counting every macro with
the 2 um placement halo on each side that the layout keeps around it (the
layout's ``MACRO_PLACE_HALO``). Between two tilings of equal area the one with
fewer macros wins, and after that the earlier row of the table below. The
sizes are copied by hand from the platform's LEF files into a table in the
wrapper, so you must update that table if the platform changes.

================== ======= ====== ============= ===================
Macro              Words   Bits   Size (um)     With halo (um\ :sup:`2`)
================== ======= ====== ============= ===================
fakeram7_64x21     64      21     5.51 x 11.2   144.6
fakeram7_64x25     64      25     13.11 x 6.0   171.1
fakeram7_64x28     64      28     14.63 x 6.0   186.3
fakeram7_128x64    128     64     16.72 x 21.6  530.4
fakeram7_256x32    256     32     8.36 x 42.0   568.6
fakeram7_256x34    256     34     8.93 x 42.0   594.8
fakeram7_64x256    64      256    33.25 x 46.8  1,892.3
fakeram7_256x256   256     256    33.25 x 84.0  3,278.0
fakeram7_2048x39   2,048   39     20.33 x 166.6 4,150.7
================== ======= ====== ============= ===================

Columns take successive slices of ``wdata`` from bit 0, and the unused top
bits of the last column are tied low and ignored. Rows are selected by the
upper address bits. Only the macros of the addressed row are enabled, and
the row of a read is registered so that the output multiplexer picks the
right row in the next cycle. The multiplexer therefore sits between the
macro output (0.218 ns from the clock edge in the platform's Liberty files)
and ``rdata``, and whatever the user does with ``rdata`` in that cycle,
usually a SECDED decode, must fit in the same 3.0 ns cycle. The deepest
stacks in the design are 15 rows (1,920-word line buffers on
``fakeram7_128x64``), a 4-level multiplexer. The memory table in the internal
interface specification lists the outcome for every array.

Every macro cell has the path ``g_macros.g_row[r].g_column[c].u_macro``
inside the wrapper, whichever macro was chosen, and its array is
``u_macro.mem``. A testbench can flip a stored bit there: word ``a`` of the
wrapper is word ``a mod d`` of row ``a / d``, and bit ``b`` is bit ``b mod w``
of column ``b / w``.

Each macro has a behavioural model in ``rtl/common/models`` with the LEF's
port names (``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``,
``rd_out``). The models are listed only in simulation file lists, and every
list that reads the wrapper must read all nine because the wrapper names
them all. A model registers the read word on every enabled cycle, so a write
also returns the old word. Its array and output register start unknown, or
random under a random two-state start, and it is never initialised.

Two-port RAM wrapper
--------------------

``klt_ram_1r1w`` gives one write and one registered read per cycle at any two
addresses. It is built from flops only.

=========== ========= ================================================
Parameter   Default   Meaning
=========== ========= ================================================
DEPTH       16        words, 2 or more
WIDTH       36        bits per word
=========== ========= ================================================

=========== ====== ====================== ==========================================
Port        Dir    Width                  Meaning
=========== ====== ====================== ==========================================
clk         in     1                      clock
we          in     1                      write ``wdata`` at ``waddr``
waddr       in     $clog2(DEPTH)          write address
wdata       in     WIDTH                  write data
re          in     1                      read at ``raddr``
raddr       in     $clog2(DEPTH)          read address
rdata       out    WIDTH                  read data, the cycle after ``re``, held until the next read
=========== ====== ====================== ==========================================

A read of the address written in the same cycle gives undefined data and is
not allowed. An array of more than 4,096 bits stops elaboration with an
error. The platform's two-port register file ``fakeregfile_128x64`` is not
used: in its abstract half of the signal pins end 24 nm from a supply stripe
on the same M4 track, and the router cannot reach them. Larger two-port
storage is therefore built as a paired FIFO on the single-port wrapper (see
below).

Line-buffer controller
----------------------

``klt_linebuf`` stores K rows of a frame and delivers, for every column of an
output row, the window of K+1 rows around it. It uses K+1 ``klt_ram_sp`` in
rotation. While a live row comes in, the K stored rows are read at its column
and the incoming word is written into the spare RAM, so no RAM is read and
written in one cycle. The incoming word itself is the bottom row of the
window.

=========== ========= ================================================
Parameter   Default   Meaning
=========== ========= ================================================
K           4         stored rows, 1 to 6
WIDTH       40        data bits per word (8 check bits are added)
DEPTH       1920      words per row, 2 or more
=========== ========= ================================================

=============== ====== ====================== ==========================================
Port            Dir    Width                  Meaning
=============== ====== ====================== ==========================================
clk             in     1                      clock
rst             in     1                      synchronous reset
clear           in     1                      start of frame or flush, acts whether or not ``en`` is high
en              in     1                      stall enable, every stage advances only when high
in_valid        in     1                      a word (or a generated slot) is presented this cycle
in_first        in     1                      the word is column 0 of its row
in_last         in     1                      the word is the last column of its row (passed through)
in_gen          in     1                      the row is a generated bottom row, ``in_data`` is ignored
in_data         in     WIDTH                  incoming word
inject          in     WIDTH + 8              XOR mask on the codeword written this cycle (zero in use)
out_valid       out    1                      ``out_data`` holds a window word
out_first       out    1                      the window word is column 0
out_last        out    1                      the window word is the last column
out_data        out    (K+1) x WIDTH          window rows, index 0 is the top row, index K the bottom row
corrected       out    1                      one-cycle pulse, a single-bit error was corrected in this window word
uncorrectable   out    1                      one-cycle pulse, a double-bit error was found in this window word
=============== ====== ====================== ==========================================

A word is taken when ``en`` and ``in_valid`` are both high. The unit drives
every row as a run of words from ``in_first`` to ``in_last``, with the same
number of words in every row of a frame and any number of idle or stalled
cycles in between. Row sequencing is as follows:

1. Assert ``clear`` for at least one cycle before the frame, or in the same
   cycle as its first word. It clears the row count, the rotation and every
   RAM flag. A word taken in the same cycle is row 0 of the new frame.
2. Drive the H rows of the frame as live rows (``in_gen`` low).
3. Drive ``ceil(K/2)`` generated rows (``in_gen`` high on every word) of the
   same width. Their data is ignored and no RAM is written.

For input row *r* (live or generated) the window is output row
``y = r - ceil(K/2)``, so the first ``ceil(K/2)`` live rows give no output
(``out_valid`` stays low) and the generated rows give the last ``ceil(K/2)``
output rows. Window index *i* holds row ``y - floor(K/2) + i``. For even K the
centre row is index K/2. For odd K it is index ``(K-1)/2``, with one more row
below the centre than above it (for K = 1 the window is rows *y* and *y+1*).
Rows outside the frame are reflected about the edge row, so row -1 is row 1
and row H is row H-2, which keeps the Bayer phase. H must be at least K+1.

``out_data``, ``out_valid``, ``out_first`` and ``out_last`` for a word taken in
cycle *t* appear after the second following enabled clock edge (latency two
``en`` cycles). They hold while ``en`` is low. ``corrected`` and
``uncorrectable`` are registered on the same edge as ``out_data`` and are high
for exactly one cycle. They combine every RAM read for that word, so two
errors in one window word count once.

Each RAM has a flag that is set when a live row starts writing into it and
cleared by ``rst`` and ``clear``. A RAM without its flag is never decoded and
its output is never used, so RAM contents from power-up or an earlier frame
never raise an error. During generated rows nothing is written and all K+1
RAMs hold the last K+1 live rows, from which the reflected rows are taken.

Column mirroring at the left and right edges stays in the units.

The controller takes the row state of a new row from small counters in the
cycle of its first word, so the first word needs no set-up cycle. Words of
one frame run back to back, and a frame can start in the cycle after the last
word of the previous frame because words in flight finish with the rows they
were read from.

To inject a fault for a latent-fault test, drive ``inject`` with one or two
set bits in the cycle of a live word. The mask flips the stored codeword,
which is then corrected or flagged each time a later window reads that word.

FIFO
----

``klt_fifo`` is a first-word-fall-through FIFO with an optional SECDED code
on every entry. It keeps an array of up to 4,096 bits (DEPTH times the
codeword width) in flops on a ``klt_ram_1r1w``, and puts a larger one into a
single-port RAM in the paired organization described below
(``klt_fifo_pair``). The ports and their meaning are the same in both.

=========== ========= ================================================
Parameter   Default   Meaning
=========== ========= ================================================
DEPTH       16        entries, 2 or more (even and 4 or more when paired)
WIDTH       32        data bits
ECC         1         add 8 check bits to every entry
=========== ========= ================================================

=============== ====== ========================= ==========================================
Port            Dir    Width                     Meaning
=============== ====== ========================= ==========================================
clk             in     1                         clock
rst             in     1                         synchronous reset, empties the FIFO
clear           in     1                         synchronous flush, same effect as ``rst``
push            in     1                         write ``wdata``, ignored while ``full``
wdata           in     WIDTH                     write data
inject          in     WIDTH + 8                 XOR mask on the pushed codeword (WIDTH bits if ECC is 0)
full            out    1                         ``count`` equals DEPTH
pop             in     1                         take the head entry, only while not ``empty``
rdata           out    WIDTH                     head entry, valid while ``empty`` is low
empty           out    1                         no head entry
count           out    $clog2(DEPTH+1)           entries pushed and not yet popped
corrected       out    1                         one-cycle pulse, the entry now at the head was corrected
uncorrectable   out    1                         one-cycle pulse, the entry now at the head has a double-bit error
=============== ====== ========================= ==========================================

``count`` and ``full`` change in the cycle after a push or pop, and ``count``
includes every entry that waits in a register. The FIFO holds exactly DEPTH
entries. One push and one pop can happen in every cycle, full or empty. A
push while ``full`` and a pop while ``empty`` are ignored, and the bound
checker flags both as errors. A unit that must not stall (the elastic
buffer) checks ``full`` itself and treats an entry it cannot push as an
overflow.

The ``inject`` mask is XORed into the codeword of the entry pushed in that
cycle and travels with it. An entry is decoded before it reaches the head,
and ``corrected`` or ``uncorrectable`` is high for one cycle in the first
cycle in which that entry shows on ``rdata``, once however long it waits, so
a unit can charge the report to the frame that the entry belongs to. An
entry with an uncorrectable error is still delivered, with its received data
bits.

``rst`` or ``clear`` in cycle *t* empties the FIFO at the end of *t*. A push
in that cycle is dropped, a RAM read in flight and a pair that waits for its
write are discarded, a read due in that cycle is not issued, and no
``corrected`` or ``uncorrectable`` pulse follows. The FIFO never reads a RAM word or a register that it has not
written since the last ``rst`` or ``clear``, so power-up contents raise no
error.

Flop organization
~~~~~~~~~~~~~~~~~

The entry is written into the flop array, read into an output register in the
next cycle, decoded and loaded into the head register. A pushed entry
reaches the head three cycles after the push.

Paired organization
~~~~~~~~~~~~~~~~~~~

A single-port RAM cannot write and read in one cycle, so one RAM word of
``klt_ram_sp`` holds two entries (DEPTH/2 words of twice the codeword width)
and the port alternates between a write slot and a read slot, starting with
a write slot after ``rst`` or ``clear``. Pushes fill pairs at up to one pair
every second cycle and pops drain them at the same rate, so the port can
keep up with one push and one pop in every cycle. This shape is also smaller
than two banks of one entry a word: the elastic buffer's 512 words of 74 bits
take 6 ``fakeram7_256x32`` (3,411 um\ :sup:`2` with halo) against
4,244 um\ :sup:`2` for two banks of 512 x 37, and a DMA plane half's 128 x 144
takes 3 ``fakeram7_128x64`` (1,591 um\ :sup:`2`) against 2,053 um\ :sup:`2`.

Every entry is in exactly one of these places, in order from the newest:

================ ========= ====================================================
Place            Entries   Use
================ ========= ====================================================
assembly         1         first entry of a pair, waits for the second push
pending pair     2         complete pair, waits for a write slot
RAM              DEPTH     pairs in push order
read in flight   2         pair read in the last cycle, captured at the end of this one
head queue       6         decoded entries, the oldest on ``rdata``
================ ========= ====================================================

The rules for one cycle are:

* In a write slot the pending pair is written to the RAM. A pair is
  completed at most every second cycle, so the pending register is always
  free for the next pair.
* In a read slot the oldest pair is read if the RAM holds one and the head
  queue holds 4 entries or fewer, so the pair always finds room whatever the
  pops. A read refused at 5 or 6 entries is issued two cycles later at 3 or
  more, which arrive before the queue runs dry.
* An entry skips the RAM only while nothing older waits in it. The pending
  pair moves straight to the head queue when the RAM is empty, no read is in
  flight and the queue has room for two. A pushed entry, behind the assembly
  entry if there is one, goes straight to the head queue when in addition no
  pair is pending.

A pushed entry therefore shows on ``rdata`` in the cycle after the push when
the FIFO was empty, and ``empty`` is high only when ``count`` is zero. The
unit test checks this in every cycle. The bound checker
(``klt_fifo_pair_chk``) asserts that ``count`` equals the entries held in the
places above, that a completed pair never lands on a waiting one, that the
head queue never holds more than 6 entries and that the port never gets a
write and a read in one cycle.

Skid buffer
-----------

``klt_skid`` is a two-entry valid/ready buffer whose ``in_ready`` comes
straight from a flop. It passes one word per cycle while ``out_ready`` stays
high and holds up to two words when the output stalls. ``in_ready`` is low
during reset and in the first cycle after it.

=========== ====== ========= ==========================================
Port        Dir    Width     Meaning
=========== ====== ========= ==========================================
clk         in     1         clock
rst         in     1         synchronous reset, drops both entries
in_valid    in     1         input word offered
in_ready    out    1         input word taken when both are high
in_data     in     WIDTH     input word
out_valid   out    1         output word offered, held until taken
out_ready   in     1         output word taken when both are high
out_data    out    WIDTH     output word
=========== ====== ========= ==========================================

Piecewise-linear curve
----------------------

``klt_pwl`` evaluates a curve of 16 knees for decompanding (12 to 20 bits,
SLOPE_FRAC 8) and for compression (20 to 14 bits, SLOPE_FRAC 12).

=========== ========= ================================================
Parameter   Default   Meaning
=========== ========= ================================================
IN_W        12        input bits
OUT_W       20        output bits
SLOPE_W     16        unsigned slope bits
SLOPE_FRAC  8         fraction bits of the slope
=========== ========= ================================================

=========== ====== ================== ==========================================
Port        Dir    Width              Meaning
=========== ====== ================== ==========================================
clk         in     1                  clock
en          in     1                  stall enable, every stage advances only when high
x           in     IN_W               input sample
knee_x      in     16 x IN_W          knee inputs
knee_y      in     16 x OUT_W         knee outputs
slope       in     16 x SLOPE_W       segment slopes
y           out    OUT_W              output sample
=========== ====== ================== ==========================================

The segment *k* is the largest index with ``x >= knee_x[k]``, so knees are
normally ascending but need not be. The output is::

    y = min(2**OUT_W - 1, knee_y[k] + ((x - knee_x[k]) * slope[k] + 2**(SLOPE_FRAC-1)) >> SLOPE_FRAC)

which rounds half up. When ``x`` is below every knee the segment is 0 and
the offset ``x - knee_x[0]`` is taken as zero, so ``y = knee_y[0]``. The
latency is five ``en`` cycles: compare, select and subtract, multiply (a
20-bit offset is split into 16-bit and 4-bit halves so that no stage holds
more than one 16x16 multiply), join and round, then add and saturate. Knees
must not change while samples are in the pipeline.

Reciprocal
----------

``klt_recip`` gives a 10-bit floating-point reciprocal for the demosaic
weights.

=========== ====== ================== ==========================================
Port        Dir    Width              Meaning
=========== ====== ================== ==========================================
clk         in     1                  clock
en          in     1                  stall enable
x           in     IN_W (24)          unsigned denominator
mantissa    out    10                 reciprocal mantissa, 512 to 1023
exponent    out    $clog2(IN_W)       position of the leading one of ``x``
=========== ====== ================== ==========================================

The result stands for ``mantissa * 2**-(exponent + 10)``. With *p* the
position of the leading one of ``x``, the ten bits from the leading one down
form the normalized mantissa *m* (512 to 1023, with zeros shifted in when *p*
is below 9). The table holds ``round(2**19 / (m + 0.5))`` for each *m*, the
reciprocal of the centre of the interval that the dropped bits can fill. An
input of zero gives the result of an input of one (mantissa 1023, exponent
0). The latency is three ``en`` cycles: leading-one detection, normalizing
shift, and table look-up.

Over every input from 1 to 2**24 - 1 the relative error
``|mantissa * 2**-(exponent + 10) * x - 1|`` is at most 0.00145 (about
2**-9.43), and it is reached at x = 16,416,767.

The table is the module ``klt_recip_rom``, generated by
``scripts/gen_recip_table.py``. Rerun the script after any change to it.

CRC-32
------

``klt_crc32`` computes the zlib CRC-32 (reflected polynomial 0xEDB88320,
initial value 0xFFFFFFFF, final inversion) over a stream of 128-bit words in
byte address order. Byte *n* of a word is ``data[8n+7:8n]``, and only the
first ``bytes`` bytes of a word count, so the last word of a plane row can be
partial.

=========== ====== ========= ==========================================
Port        Dir    Width     Meaning
=========== ====== ========= ==========================================
clk         in     1         clock
rst         in     1         synchronous reset
valid       in     1         a word is presented
start       in     1         the word is the first of a new stream
data        in     128       word, byte 0 in bits 7:0
bytes       in     5         bytes that count, 1 to 16 (0 adds nothing)
crc         out    32        CRC-32 of the stream so far
=========== ====== ========= ==========================================

A word presented in cycle *t* is included in ``crc`` from cycle *t+2*, and
one word can be presented in every cycle. The first stage computes the data
term of the word from a cleared register, with the valid bytes moved to the
top of the word. The second stage advances the running register over the given number of
zero bytes with a constant matrix chosen by the byte count, and adds the
data term. Both matrices are computed at elaboration.

Reset synchronizer
------------------

``klt_rst_sync`` turns the pin ``rst_n`` into the core reset ``rst``. It
asserts ``rst`` as soon as ``rst_n`` falls, without a clock, and releases it
on the second rising clock edge after ``rst_n`` rises. It holds the only
asynchronous flops of the design.

======= ====== ========= ==========================================
Port    Dir    Width     Meaning
======= ====== ========= ==========================================
clk     in     1         clock
rst_n   in     1         external reset, active low, asynchronous
rst     out    1         core reset, active high
======= ====== ========= ==========================================

Checkers
--------

The checkers are bound to every instance by ``rtl/common/klt_common_bind.sv``.

=================== ==================================================================
Checker             Properties
=================== ==================================================================
klt_fifo_chk        no push while full (except in a clear cycle), no pop while empty
klt_skid_chk        output word and valid held until ready, the same on the input
klt_linebuf_chk     no read of a RAM without its flag, no write to a RAM in the
                    window, no write in a generated row, every window row taken from
                    the RAM that holds that frame row or from the input word
=================== ==================================================================

Verification
------------

The unit tests are listed in ``dv/lists/common.tests``.

======================= ===================================================================
Test                    What it checks
======================= ===================================================================
common_secded           every single flip corrected and every double flip flagged, on four
                        data words, for 32 bits with 7 check bits and 2, 8, 22, 24, 27, 28,
                        30, 36, 40, 48, 56, 64, 88 and 120 bits with 8 (every width the
                        units use)
common_ram              both wrappers against a model: flops, one macro row, stacked and
                        side-by-side macros
common_linebuf          K = 1, 2, 4, 6 and 6 with words of 24, 88, 40, 28 and 56 bits at
                        64-pixel lines, and K = 4 with full-width rows on macros, against a model of the window with reflection, under
                        random stalls and gaps, a width increase, a frame of K+1 rows, and
                        injected single and double flips
common_linebuf_rand_*   the same from a random state of every flop and RAM model, where any
                        error reported in a clean frame fails
common_fifo, *_rand_*   FIFOs of 16, 5, 256 and 1,024 words under random pushes, pops and
                        flushes against a queue, with injected flips, and the skid buffer
                        under random backpressure
common_pwl              both curve sizes against the formula on random and ascending knees
common_recip            every input below 1,024, every mantissa at every wider exponent, and
                        random inputs against exact 1/x and the error bound
common_crc32            random streams of partial rows against zlib, one word per cycle
common_rst_sync         a pin low from time zero, asynchronous assertion, release after two
                        edges, short pulses
======================= ===================================================================

The proofs are listed in ``formal/proofs.list``.

====================== =====================================================================
Proof                  Property and depth
====================== =====================================================================
secded_32_7            every single flip corrected, every double flip flagged, clean words
                       untouched, 32 data bits with 7 check bits, depth 1 (no state)
secded_56_8            the same for 56 data bits with 8 check bits, depth 1
linebuf_order          K = 4 at 64-pixel lines (rows of 1 to 32 words, heights 5 to 15, free
                       stalls, gaps, clears and aborts): no row read before it is written or
                       overwritten before it is read, reads only from flagged RAMs, every
                       word of a row at its own column address; unbounded, by k-induction
                       with k = 4
====================== =====================================================================

The line-buffer proof states the placement of rows as invariants that tie the
controller's counters, rotation and flags to the rows that the harness has
written, which lets the induction close in four steps. The same properties run
in simulation as the concurrent assertions of ``klt_linebuf_chk``, and the
SECDED properties as those of ``dv/unit/common/klt_secded_chk.sv``, bound into
the SECDED testbench.

Every RTL file and testbench of the library is clean under
``verilator --lint-only -Wall`` and ``slang``. The proof harnesses are checked
by ``slang`` and read by Yosys. Verilator reports their free-running initial
value and unused outputs, which are intended in a harness.
