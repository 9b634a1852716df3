Statistics unit
===============

``klt_stats`` accumulates the statistics block of every frame from the R, G
and B stream between colour-difference reconstruction and the colour unit.
It only watches that stream. A pair is taken in every cycle in which
``in.valid`` and ``in.ready`` are both high, two pixels a clock at full rate,
and the unit has no way to hold the stream back. Each frame fills one of two
banks. A bank holds 192 zone records in a RAM with SECDED and 256 luma
histogram counters in flops with parity. When a frame is complete and the sequencer has ended it normally,
its bank is handed to the DMA over ``klt_stats_if``. The next frame fills the
other bank. The contents of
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
constant products, then their sum). The third stage decodes the two bins of
the pair into an increment of 0, 1 or 2 for each of the 256 bins, and the
fourth adds the increment into every counter of the filling bank at once.
Each counter has its own incrementer, shared by the two banks, so the two
pixels of a pair in one bin add 2, and a bin hit in consecutive cycles is
never read before its last update. No read-modify-write of a selected
counter takes place, so there is no hazard to forward.

The counters are held in flops, 2 banks of 256 codewords of 34 bits. This is
the one array of the design over 4,096 bits that is not placed in RAM
macros, because two data-dependent updates per cycle cannot be served by a
single-port macro.

Histogram parity
----------------

Each counter is kept with two parity bits. SECDED per bin would need a
decoder beside each of the 256 incrementers, so the bins are only checked,
and a failed check is never corrected.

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
the check. Reset and the clear of a bank write zero, which is a valid word.

The parity is written with every update, computed from the new count after
the incrementer. The stored word of every bin that the pair updates is
checked in the same cycle. The check reads the stored word beside the
incrementer, not its sum, so the parity tree stays off the carry chain, and
its result is registered. A failed check raises ``FLT_ECC_DATA`` on
``fault`` two cycles after the word is read. For a pair taken in cycle *t*
the bins are read in cycle *t + 4* and the fault is raised in cycle *t + 6*.
The flag also holds the pipeline busy for one cycle, so the fault is raised
before the bank can complete. The safety manager then starts a recovery,
which aborts the frame and flushes the unit. A check is not made in the
cycle of a flush.

The four bins of a readout word are checked as the word is selected. A failed
check in any of them sets ``rd.rd_error`` and raises ``FLT_ECC_DATA`` in the
cycle of ``rd_data``, two cycles after the read, exactly as a double-bit
error in a zone word does. The word is returned as stored.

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

The unit fills the banks alternately, starting with bank 0 after reset. A
bank goes through four states:

============  ================================================================
state         meaning
============  ================================================================
free          cleared and ready for a frame
filling       the first pair of a frame has been taken
complete      the last pair of the frame has left the histogram pipeline and
              all 12 zone rows are in the RAM
shown         the sequencer has ended the frame normally, and the DMA may read
              the bank
============  ================================================================

When a bank is complete the unit moves on to the other bank and can raise
``frame.idle``, so the colour unit and the DMA may still be busy with the
frame. The safety manager pulses ``frame_done`` when it pushes the frame's
status record without the aborted bit, and in the next cycle the complete
bank is shown (``rd.bank_valid`` with ``rd.bank``). A frame that is aborted
never gets a ``frame_done``, so its bank is never shown. With two complete
or two shown banks, the older one goes first. ``rd.bank_valid`` and
``rd.bank`` do not change until ``rd.release_bank``, and ``bank_valid`` falls
in the cycle after the release unless the other bank is also shown.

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
``bank_valid`` is low. The histogram of the released bank is cleared in the
cycle after the release, so a read issued together with the release still
returns the counts, and the bank is ready for the next frame without a
clearing pass. A bank released without being read is cleared in the same
way.

Frame control
-------------

``frame.idle`` is high when the unit holds no frame and the bank that the
next frame will fill is free. It is therefore low from the cycle after the
first pair of a frame until the frame's bank is complete, and stays low while
the bank for the next frame waits for its release, so the sequencer grants
the next frame only after the readout. When the fill pointer names a shown
bank while the other bank is free, which a flush can cause, the unit moves
the pointer to the free bank.

``frame.flush`` acts in the cycle it is high. It clears the pipeline, the
position counters, the zone accumulators, the shadow and the writer, and
returns every filling or complete bank to free, with its histogram cleared.
A bank whose frame was flushed is therefore never shown, also when it was
complete, and the next frame never sees its counts. A shown bank is never
touched by a flush, so a readout in progress is not disturbed. A
``frame_done`` in the cycle of a flush still shows its bank. Reset clears
both banks.

Latency
-------

A pair taken in cycle *t* is in the zone accumulators from cycle *t + 3* and
in the histogram counters from cycle *t + 5*. When the frame's last pair is
taken in cycle *t*, the bank is complete in cycle *t + 21* if that pair ends
a zone row, which then has to be written, and in cycle *t + 6* if the zone
rows were complete before. ``idle`` follows one cycle later when the other
bank is free. ``bank_valid`` rises in the cycle after ``frame_done``.

Zone bank RAM and ECC
---------------------

Each bank has one ``klt_ram_sp`` of 192 words of 144 bits, which the wrapper
builds from four ``fakeram7_2048x39`` macros (eight for both banks). A word
holds two SECDED codewords of 64 data bits and 8 check bits:

============  ================================================
bits          content
============  ================================================
[71:0]        codeword of R and G (record bits [63:0])
[143:72]      codeword of B and clipped count (record bits [127:64])
============  ================================================

The bank being filled is only written and the shown bank is only read, so
the writer and the DMA never meet on one RAM. Both codewords of a read word
are decoded in the cycle before ``rd_data``. A single-bit error is corrected
and counted in ``fault.corrected``, and ``rd.rd_corrected`` gives the same
count (0 to 2) with the word, so that the DMA can add it to the frame's
record. A double-bit error in either codeword sets ``rd.rd_error`` with that
word and raises ``FLT_ECC_DATA``. The word is returned as received.
``fault``, ``rd_corrected`` and ``rd_error`` come from flops and are valid in
the cycle of ``rd_data``. ``rd_corrected`` is 0 for histogram words, because
their parity corrects nothing. Neither the RAM nor the histogram is scrubbed,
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

The histogram banks are target 19 (``INJ_STATS_HIST``), with a codeword of
34 bits. While ``inj`` is armed for it, the flip goes into the word written
for the first pixel that reaches the counters, which is lane 0 of the next
pair in the fourth stage. Bit ``BIT`` of that bin's new codeword is flipped,
and bit ``BIT + 1`` too for a double flip, in the bank being filled.
``inj_done`` pulses in the cycle of that write, cycle *t + 4* for a pair
taken in cycle *t*. A request armed while no frame is counted waits for the
next frame. One word is flipped per arming.

Single and double flips have the same outcome. If the frame updates the bin
again, that update finds the broken word and raises ``FLT_ECC_DATA``, and
the rewrite carries fresh parity. If it does not, the readout sets
``rd_error`` on the word that holds the bin and raises ``FLT_ECC_DATA``. A
flip in a bank that is then flushed is cleared with the bank.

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
=====================  ======================================================

Every cover point below is listed in the coverage report.

=====================  ======================================================
cover point            event
=====================  ======================================================
c_hist_inject          a flip written into a histogram bin
c_hist_update_error    a failed parity check at an update
c_hist_read_error      a failed parity check at the readout
c_hist_next_update     a flipped bin updated again in the next cycle
c_zone_inject          a flip written into a zone record
c_zone_corrected       a corrected zone word
c_zone_read_error      a double-bit error in a zone word
c_pair_one_bin         both pixels of a pair in one bin
c_zone_clip            a clipped pixel counted in a zone
c_start_reading        a frame starts filling one bank while the DMA reads
                       the other
c_complete_reading     a bank completes while the DMA reads the other
c_read_release         a read issued with the release
c_flush_shown          a flush while a bank is shown
=====================  ======================================================

The case of two shown banks cannot be covered, although the unit handles
it. The safety manager ends a frame only while every unit is idle, and the
unit is not idle while its next bank is still shown.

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
stats_hist_single_readout   single flip in a bin that no later pixel updates,
                            ``rd_error`` and ``FLT_ECC_DATA`` on its word only,
                            with the flipped count in ``rd_data``
stats_hist_double_readout   the same with a double flip
stats_hist_parity_readout   double flip of bits 32 and 33, found at the readout
stats_release_with_read     the release issued with the last read
stats_read_overlap          frames that start and complete while the other
                            bank is read
==========================  ===================================================

Each histogram flip test expects exactly one ``FLT_ECC_DATA`` and no
correction, ``inj_done`` in cycle *t + 4* of the flipped pair, a recovery
flush, and clean banks for every frame after it.
