Common modules
==============

The modules in ``rtl/common`` are shared by every unit. They hold the error
correction, the RAM wrappers, the line-buffer controller, the queues and the
arithmetic blocks that more than one unit needs. All of them run on ``clk``
and use the synchronous active-high ``rst`` from the reset synchronizer.
Modules without ``rst`` keep no control state.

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
rdata       out    WIDTH                  read data
=========== ====== ====================== ==========================================

A read (``en`` high, ``we`` low) in cycle *t* gives its word on ``rdata`` in
cycle *t+1*. ``rdata`` then holds through idle cycles until the next access.
After a write ``rdata`` is undefined until the next read, because the macro
reads the old word while it writes (the flop version keeps ``rdata``). There is no reset and no initial value. Arrays of
4,096 bits or less are flops. Larger arrays are built from
``fakeram7_2048x39`` macros: words wider than 39 bits are split across macros
side by side, and depths over 2,048 stack rows of macros selected by the upper
address bits (the output select is registered with the read). Unused macro
bits are tied low and ignored.

The behavioural model of ``fakeram7_2048x39`` is in ``rtl/common/models`` and
is listed only in simulation file lists. Its array and output register start
unknown, or random under a random two-state start, and it is never
initialised.

Two-port RAM wrapper
--------------------

``klt_ram_1r1w`` gives one write and one registered read per cycle at any two
addresses.

=========== ========= ================================================
Parameter   Default   Meaning
=========== ========= ================================================
DEPTH       1024      words, 2 or more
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
not allowed. Arrays of 4,096 bits or less are flops. Larger arrays use the
platform's two-port register file ``fakeregfile_128x64`` (one read port and
one write port, 128 words of 64 bits): words wider than 64 bits are split
across macros and depths over 128 stack macros, with the read select
registered. Both clock pins take ``clk`` and the write mask is tied high. The
1,024-entry elastic buffer of 24-bit pairs with its check bits therefore takes
eight macros. The project's own behavioural model is in
``rtl/common/models``.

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
