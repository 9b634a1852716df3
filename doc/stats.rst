Statistics unit
===============

``klt_stats`` accumulates the statistics block of every frame from the R, G
and B stream between colour-difference reconstruction and the colour unit.
It only watches that stream. A pair is taken in every cycle in which
``in.valid`` and ``in.ready`` are both high, two pixels a clock at full rate,
and the unit has no way to hold the stream back. Each frame fills one of two
zone banks, which hold 192 zone records each in a RAM with SECDED, and counts
its 256 luma histogram bins in one bank of flops with parity. When the frame
has been counted, the histogram moves into a RAM bank with SECDED, and the
zone bank together with the histogram RAM makes up the frame's statistics
bank. When a frame is complete and the sequencer has ended it normally, its
bank is handed to the DMA over ``klt_stats_if``. The next frame fills the
other zone bank and the emptied counting bank. The contents of
the block (zone sums, clipped counts and histogram bins) are defined in the
interface specification, section "Statistics block".

Ports
-----

==========  ======================  ================================================
port        type                    function
==========  ======================  ================================================
clk         logic                   clock
rst         logic                   synchronous reset
geom        geom_cfg_t              frame geometry (only ``height`` is used)
cfg         stats_cfg_t             ``zone_w``, ``zone_h``, ``clip_level``
frame       klt_frame_if.unit       flush and idle
in          klt_pix_if.mon          42-bit lanes: [13:0] R, [27:14] G, [41:28] B
frame_done  logic                   one-cycle pulse of the safety manager when it
                                    ends a frame normally
rd          klt_stats_if.stats      bank hand-over and readout
inj         inj_req_t               fault injection request
inj_done    logic (out)             one-cycle pulse when a requested flip is written
fault       klt_fault_if.src        corrected count and ``FLT_ECC_DATA``
==========  ======================  ================================================

``geom`` and ``cfg`` must be stable from the first pair of a frame until its
bank is complete, which the frame grant ensures.

Pixel position
--------------

The unit counts rows and pairs itself. The pair with ``sof`` is row 0,
column 0, and every ``eol`` starts a new row at column 0. Lane 0 of pair
``j`` is column ``2j`` and lane 1 is column ``2j + 1``. The last pair of the
frame is the pair with ``eol`` in row ``geom.height - 1``. Pairs that arrive
while no frame is open (before ``sof`` or after the last pair) are ignored.

A frame may start only while ``frame.idle`` is high. A ``sof`` that arrives
while the unit is not idle is ignored together with the rest of its frame,
and the bound checker flags it.

Zones are tracked with a running zone index and an offset inside the zone
for the column and for the row, so no division is made. The index saturates
at 16 across and 12 down, which means no zone. With ``zone_w`` or ``zone_h``
at 0 no pixel is in a zone. Because the two pixels of a pair are stepped one
after the other, any zone width from 1 to 255 is allowed, and with an odd
width the two pixels of a pair can lie in adjacent zones. A zone that no
pixel reaches (to the right of the frame or below it) gets a record of four
zero words.

Histogram
---------

Every pixel of a frame adds one to bin ``(54 R + 183 G + 19 B) >> 14``,
whether or not it lies in a zone. The luma takes two stages (the three
constant products, then their sum), which give the bins of the pair in
stage 3.

The counts are kept in one counting bank of 256 codewords of 34 bits in
flops, with two read-modify-write ports, one for each pixel of the pair. In
stage 3 each port reads the codeword of its bin, and in stage 4 it adds the
increment and writes the sum back with fresh parity. When both pixels of a
pair fall in one bin, the port of lane 0 adds 2 and the port of lane 1 stays
idle, so two ports never write one bin. A bin that the pair ahead writes in
the cycle of the read is not yet in the flops, so the read takes the new
codeword from that write port instead. These two cases are the only hazards,
and a bin hit by every pixel at full rate counts exactly.

The counting bank exceeds 4,096 bits and is still kept in flops, because two
data-dependent updates per cycle cannot be served by a single-port macro.

Histogram parity
----------------

Each counter is kept with two parity bits. SECDED per bin would need a
decoder on each port, so the bins are only checked, and a failed check is
never corrected.

============  ================================================
bits          content
============  ================================================
[31:0]        count
32            even parity of count bits 0, 2, 4 to 30
33            even parity of count bits 1, 3, 5 to 31
============  ================================================

Every codeword bit therefore belongs to the group of its own index parity,
and the XOR over each group of a good word is 0. Two adjacent bits always
fall into different groups, so a flip of any one or two adjacent bits fails
the check. Reset, a flush and the end of a move write zero, which is a valid
word.

The codeword that a port reads is checked in stage 4, beside the adder and
not on its sum, so the parity tree stays off the carry chain. A forwarded
codeword is checked as well. The result is registered, and a failed check
raises ``FLT_ECC_DATA`` on ``fault`` two cycles after the read register is
loaded. For a pair taken in cycle *t* the bins are read in cycle *t + 3*,
checked in cycle *t + 4* and the fault is raised in cycle *t + 6*. The flag
also holds the unit busy for one cycle, so the fault is raised before the
bank can complete. The safety manager then starts a recovery, which aborts
the frame and flushes the unit. A check is not made in the cycle of a
flush.

Histogram move
--------------

When the last pair of a frame has left the counting stages, the histogram
moves into the histogram RAM. The move waits until no bank holds the RAM,
that is, until the bank of the previous frame has been released or
discarded. It then reads the counting bank four bins at a time, in 64
cycles, and checks the parity of every bin it reads exactly as an update
does. Each group of four bins is encoded into two SECDED codewords and
written into one RAM word in the cycle after the next, so that word ``k``
holds bins ``4k`` to ``4k + 3``. The counting bank is cleared with the last
read, and the next frame finds it at zero.

A failed check at the move has the outcome of a failed check at an update.
``FLT_ECC_DATA`` is raised three cycles after the read, the unit stays busy
until it has been raised, and the recovery that follows flushes the unit,
so the bank is never shown.

When the move starts in cycle *m*, bins ``4k`` to ``4k + 3`` are read in
cycle *m + 1 + k* and written into the RAM in cycle *m + 3 + k*. A failed
check of one of them raises the fault in cycle *m + 4 + k*. The last write
is in cycle *m + 66* and the move ends in cycle *m + 67*.

Zone sums
---------

The current row of zones is accumulated in 16 records of flops (32-bit R, G
and B sums and clipped count). A pixel is clipped when any of its R, G and B
is at least ``clip_level``. In the stage after the input register the unit
forms, for each field, the values of both lanes and their sum. In the next
stage every zone adds whichever of these belongs to it: the pair sum when
both pixels lie in the zone, the one lane that does, or zero. Every zone has
its own adder and updates every cycle, so pairs split across zones, pairs
inside one zone and long runs in one zone all count at full rate without a
hazard.

When the pair that ends a zone row is added (the ``eol`` of the last image
row of the zone row, or the frame's last pair while a zone row is open), the
16 completed records are copied into a shadow register and the accumulators
restart from zero. The writer then moves the shadow into the bank RAM, one
record per cycle, in 16 cycles. A new zone row can complete after one image
row at the earliest, so lines must hold at least 16 pairs (32 pixels), which
every legal width does.

Zone rows that no image row reaches (``zy x zone_h >= height``, all 12 when
the zones are off) are written as zeros. At the start of a frame the writer
steps through the zone rows, adding ``zone_h`` to the first line of each, to
find the first such row, and writes the zero records of it and every row
after it in the cycles in which no shadow record is waiting. In every legal
geometry the zero records are written long before the frame ends. Every one
of the 192 records of a bank is therefore written in every frame, and a zone
bank needs no clearing.

Banks and readout
-----------------

The unit fills the zone banks alternately, starting with bank 0 after reset.
A bank goes through four states:

============  ================================================================
state         meaning
============  ================================================================
free          ready for a frame
filling       the first pair of a frame has been taken
complete      the last pair of the frame has left the counting stages, all 12
              zone rows are in the zone RAM, and the histogram has moved into
              the histogram RAM
shown         the sequencer has ended the frame normally, and the DMA may read
              the bank
============  ================================================================

The histogram RAM is held by the one bank that is complete or shown, so at
most one bank is in either state. A frame that has been counted while the
other bank is still shown waits for its release before its histogram can
move.

When a bank is complete the unit moves on to the other bank and can raise
``frame.idle``, so the colour unit and the DMA may still be busy with the
frame. The safety manager pulses ``frame_done`` when it pushes the frame's
status record without the aborted bit, and in the next cycle the complete
bank is shown (``rd.bank_valid`` with ``rd.bank``). A frame that is aborted
never gets a ``frame_done``, so its bank is never shown. ``rd.bank_valid``
and ``rd.bank`` do not change until ``rd.release_bank``, and ``bank_valid``
falls in the cycle after the release.

Read word ``a`` of the shown bank by raising ``rd.rd_en`` with ``rd.rd_addr``
in cycle *t*. ``rd.rd_data`` holds the word in cycle *t + 2* and keeps it
until the next read.

==============  ==============================================================
address         content
==============  ==============================================================
0 to 191        zone record ``16 zy + zx``: R in [31:0], G in [63:32],
                B in [95:64], clipped count in [127:96]
192 to 255      bins ``4k`` to ``4k + 3`` for ``k = a - 192``, bin ``4k`` in
                [31:0]
==============  ==============================================================

Reads must only be made while ``bank_valid`` is high, at addresses below
256, and any number of cycles apart. ``release_bank`` is ignored while
``bank_valid`` is low. A read issued together with the release still
returns the word, because the next move starts at the earliest in the cycle
after the release and writes its first word two cycles later. A bank
released without being read is freed in the same way. Neither RAM needs a
clearing pass, because every frame writes all 192 zone records and all 64
histogram words.

Frame control
-------------

``frame.idle`` is high when the unit holds no frame and the bank that the
next frame will fill is free. It is therefore low from the cycle after the
first pair of a frame until the frame's bank is complete, which includes
the move of its histogram and so waits for the release of the previous bank,
and stays low while the zone bank for the next frame waits for its release,
so the sequencer grants the next frame only after the readout. When the fill pointer names a shown
bank while the other bank is free, which a flush can cause, the unit moves
the pointer to the free bank.

``frame.flush`` acts in the cycle it is high. It clears the pipeline, the
position counters, the zone accumulators, the shadow and the writer, stops
a move, clears the counting bank and returns every filling or complete bank
to free. A bank whose frame was flushed is therefore never shown, also when
it was complete, and the next frame never sees its counts. A move stopped
by a flush leaves the histogram RAM partly written, which the next move
overwrites. A shown bank is never touched by a flush, so a readout in
progress is not disturbed. A ``frame_done`` in the cycle of a flush still
shows its bank. Reset clears the counting bank and frees both banks.

Latency
-------

A pair taken in cycle *t* is in the zone accumulators from cycle *t + 3* and
in the histogram counters from cycle *t + 5*. When the frame's last pair is
taken in cycle *t* and the histogram RAM is free, the move starts in cycle
*t + 5* and the bank is complete in cycle *t + 73*. The last zone row is
written within that time. When the RAM is still held, the move starts in
the cycle after the release of the bank that holds it, and the bank is
complete 69 cycles after the release. ``idle`` follows one cycle after the
bank is complete when the other zone bank is free. ``bank_valid`` rises in
the cycle after ``frame_done``.

Bank RAMs and ECC
-----------------

Each bank has one ``klt_ram_sp`` of 192 words of 144 bits, which the wrapper
builds from five ``fakeram7_256x32`` macros (ten for both banks). A word
holds two SECDED codewords of 64 data bits and 8 check bits:

============  ================================================
bits          content
============  ================================================
[71:0]        codeword of R and G (record bits [63:0])
[143:72]      codeword of B and clipped count (record bits [127:64])
============  ================================================

The histogram RAM is one ``klt_ram_sp`` of 64 words of 144 bits, which the
wrapper builds from seven ``fakeram7_64x21`` macros. A word holds two
codewords with the same code as a zone word:

============  ================================================
bits          content
============  ================================================
[71:0]        codeword of bins ``4k`` ([31:0]) and ``4k + 1``
              ([63:32]), check bits in [71:64]
[143:72]      codeword of bins ``4k + 2`` and ``4k + 3``
============  ================================================

The zone bank being filled is only written and the shown bank is only read,
and the histogram RAM is written only by a move, which runs while no bank
holds it, so a writer and the DMA never meet on one RAM. Both codewords of a
read word, zone or histogram, are decoded in the cycle before ``rd_data``. A
single-bit error is corrected and counted in ``fault.corrected``, and
``rd.rd_corrected`` gives the same count (0 to 2) with the word, so that the
DMA can add it to the frame's record. A double-bit error in either codeword
sets ``rd.rd_error`` with that word and raises ``FLT_ECC_DATA``. The word is
returned as received. ``fault``, ``rd_corrected`` and ``rd_error`` come from
flops and are valid in the cycle of ``rd_data``. The RAMs are not scrubbed,
so a word read twice reports its error twice.

Fault injection
---------------

The zone banks are injection target 13 (``INJ_STATS_BANK``). While ``inj``
is armed for it, the flip goes into the first codeword (bits [71:0]) of the
next record written into either zone bank, at the encoder output, and
``inj_done`` pulses in the cycle of that write. One record is flipped per
arming. Writes happen only while a frame is in progress, so a request armed
while the unit is idle waits for the next frame. The flipped record is the
first written after arming, which is either a record of a completed zone
row or a zero record of a zone row below the frame, as the writer order
above gives. A flipped record that belongs to a frame that is then flushed
is overwritten by the next frame and never read.

A single flip is corrected when the DMA reads the word, counted on
``fault.corrected`` and ``rd_corrected``, and the block is unchanged. A
double flip sets ``rd_error`` on that word and raises ``FLT_ECC_DATA``.

The counting bank is target 19 (``INJ_STATS_HIST``), with a codeword of
34 bits. While ``inj`` is armed for it, the flip goes into the word written
for the first pixel that reaches the counters, which is lane 0 of the next
pair in stage 4. Bit ``BIT`` of that bin's new codeword is flipped, and bit
``BIT + 1`` too for a double flip. ``inj_done`` pulses in the cycle of that
write, cycle *t + 4* for a pair taken in cycle *t*. A request armed while no
frame is counted waits for the next frame. One word is flipped per arming.

Single and double flips have the same outcome. If the frame updates the bin
again, that update finds the broken word and raises ``FLT_ECC_DATA``, and
the rewrite carries fresh parity. If it does not, the move finds it and
raises ``FLT_ECC_DATA``. Either way the recovery aborts the frame and its
bank is never shown. A flip in a frame that is then flushed is cleared with
the counting bank.

The histogram RAM is target 21 (``INJ_HIST_RAM``), with a codeword of 72
bits. While ``inj`` is armed for it, the flip goes into the first codeword
(bits [71:0]) of the next word written into the RAM, and ``inj_done`` pulses
in the cycle of that write. A request armed while no move runs waits for the
next move and lands in its word 0 (bins 0 and 1 with their check bits). With
the RAM free that write is in cycle *t + 8* for a frame whose last pair is
taken in cycle *t*. When the DMA reads the flipped word (block word 192 for
word 0), a single flip is corrected and counted on ``fault.corrected`` and
``rd_corrected``, and a double flip sets ``rd_error`` on that word and raises
``FLT_ECC_DATA``, as in a zone word. A flip in a move that is then stopped by
a flush is lost with the rest of that histogram.

Checker
-------

``klt_stats_chk`` is bound to every instance by ``klt_stats_bind.sv``.

=====================  ======================================================
assertion              property
=====================  ======================================================
a_read_valid           ``rd_en`` only while ``bank_valid``
a_release_valid        ``release_bank`` only while ``bank_valid``
a_read_addr            ``rd_addr`` below 256 with ``rd_en``
a_bank_held            ``bank_valid`` and ``bank`` hold until a release
a_sof_idle             a frame starts only while ``idle`` is high
a_bank_before_idle     a started frame that is not flushed completes its bank
                       before ``idle`` rises
a_shown_after_done     ``bank_valid`` at most two cycles after a
                       ``frame_done`` that finds a complete bank
a_idle_empty           nothing in the pipeline while ``idle`` is high
a_shadow_free          a zone row completes only after the previous one has
                       been drained
a_bank_port            the DMA never reads the bank RAM that is being written
a_corrected            at most two corrections per word
a_move_free            a move starts and runs only while no bank is complete
                       or shown
a_hist_port            the histogram RAM is never read and written in one
                       cycle
a_one_held             at most one bank is complete or shown
a_move_once            a move never starts while another is running
=====================  ======================================================

Every cover point below is listed in the coverage report.

=====================  ======================================================
cover point            event
=====================  ======================================================
c_hist_inject          a flip written into a bin of the counting bank
c_hist_update_error    a failed parity check at an update or at the move
c_hist_next_update     a flipped bin updated again in the next cycle
c_hist_forward         a bin read while the pair ahead writes it
c_hist_move            the last read of a move
c_hist_move_wait       a counted frame waiting for the histogram RAM
c_hist_move_error      a failed parity check at the move
c_hist_ram_inject      a flip written into the histogram RAM
c_hist_corrected       a corrected histogram word
c_hist_read_error      a double-bit error in a histogram word
c_zone_inject          a flip written into a zone record
c_zone_corrected       a corrected zone word
c_zone_read_error      a double-bit error in a zone word
c_pair_one_bin         both pixels of a pair in one bin
c_zone_clip            a clipped pixel counted in a zone
c_start_reading        a frame starts filling one bank while the DMA reads
                       the other
c_read_release         a read issued with the release
c_flush_shown          a flush while a bank is shown
=====================  ======================================================

Two shown banks, or a bank that completes while the DMA reads the other,
cannot occur, although the bank logic would handle them. A bank completes
only after its histogram has moved, which waits for the release of the
other bank.

Tests
-----

The tests are in the statistics list and run the testbench ``tb_stats``.
Vectors come from the Python model, and the testbench checks every word of
every bank that it reads against them. The bin of a flipped pixel and the
later pixels in the same bin are computed by the testbench from the luma
weights.

==========================  ===================================================
test                        stimulus and check
==========================  ===================================================
stats_flat_full_rate        flat frames at full rate
stats_noise_full_rate       noise and a demosaiced scene at full rate
stats_noise_gaps            noise with input gaps, dropped ``ready`` and read
                            gaps
stats_alternate             pairs that change bin every cycle, with the two
                            lanes swapped or equal
stats_zones                 zone sizes from 0 to 255, including odd widths
stats_clip                  pixels around six clip levels
stats_slow_reader           a reader that holds the next frame back
stats_release_unread        banks released without a read
stats_flush                 a flush halfway through a frame, with a bank shown
stats_reset                 a reset halfway through a frame
stats_rand_init             random start of every flop and memory
stats_ecc_single            single flip in a zone record, corrected at the read
stats_ecc_double            double flip in a zone record, ``rd_error`` and
                            ``FLT_ECC_DATA``
stats_hist_single_update    single flip in a bin updated again in the next
                            cycle, ``FLT_ECC_DATA`` in cycle *t + 6* of that
                            pair
stats_hist_double_update    double flip in a bin updated again 41 pairs later,
                            with input gaps
stats_hist_parity_update    single flip of bit 33
stats_hist_single_move      single flip in a bin that no later pixel updates,
                            ``FLT_ECC_DATA`` from the move check of its bin in
                            cycle *t + 9 + b/4* after the last pair *t* (bin
                            *b*), no ``rd_error``
stats_hist_double_move      the same with a double flip
stats_hist_parity_move      double flip of bits 32 and 33, found at the move
stats_hist_forward          pixels drawn from one to four adjacent bins, so
                            that both lanes and consecutive pairs keep meeting
                            in one bin
stats_hist_forward_gaps     the same with input gaps and dropped ``ready``
stats_move_flush            a flush in the middle of a move
stats_move_wait_flush       a flush while a counted frame waits for the
                            histogram RAM, with a slow reader
stats_ram_single            single flip in the histogram RAM, corrected on
                            word 192 of the armed frame only
stats_ram_double            double flip in the histogram RAM, ``rd_error``
                            and ``FLT_ECC_DATA`` on word 192 only, with the
                            flipped counts in ``rd_data``
stats_ram_single_check      single flip of check bit 71
stats_ram_double_edge       double flip of bits 63 and 64, across the data
                            and check bits
stats_release_with_read     the release issued with the last read
stats_read_overlap          frames that start and complete while the other
                            bank is read
==========================  ===================================================

Each flip test of the counting bank expects exactly one ``FLT_ECC_DATA``
and no correction, ``inj_done`` in cycle *t + 4* of the flipped pair, a
recovery flush, and clean banks for every frame after it. Each flip test of
the histogram RAM expects ``inj_done`` in cycle *t + 8* after the last pair
of the armed frame.
