DMA
===

``klt_dma`` writes the Y and UV planes of each frame, its statistics block
and its metadata record to memory through the AXI4 write master. It packs
the 10-bit samples of the colour unit into 128-bit words, computes a CRC-32
of each plane, queues the words in one FIFO per plane and cuts them into
bursts. After the last plane burst of a frame has been granted it reads the
frame's statistics bank, and after every burst of the frame has been
answered it writes the record, whose status is taken from those answers.
The DMA works from frame descriptors queued by the sequencer at each grant,
so every granted frame gets its own record with its own addresses, also when
it is aborted before any of its data arrives. Each frame writes one of two
sets of plane bases, and the DMA tells the noise filter how many rows of the
previous frame are already answered in memory, so that the filter reads back
only rows that were written in full.

Ports
-----

=========  ====================  ==================================================
port       type                  function
=========  ====================  ==================================================
geom       geom_cfg_t            frame geometry, latched with each descriptor
cfg        dma_cfg_t             addresses of both base sets, alternation,
                                 strides, format, statistics enable, expected
                                 CRCs, exposure count and response limit,
                                 latched with each descriptor (``resp_limit``
                                 is used as it is)
frame      klt_frame_if.unit     idle (``flush`` is not used, see `Abort`_)
desc       klt_desc_if.dma       descriptors, aborts, status records, done
tnr        klt_tnr_if.dma        answered rows and plane CRCs of the reference
                                 frame, see `Reference link`_
y_in       klt_pix_if.snk        10-bit lanes, two lumas a beat
uv_in      klt_pix_if.snk        10-bit lanes, lane 0 Cb, lane 1 Cr
stats      klt_stats_if.dma      statistics bank readout and release
m_axi_*    flat                  AXI4 write master, see the interface
                                 specification
fault      klt_fault_if.src      corrected count, ECC_DATA, BUS_ERROR,
                                 BUS_TIMEOUT, TEST_FRAME
inj        inj_req_t             fault injection request
inj_done   logic                 pulse when a flip has been applied
=========  ====================  ==================================================

Modules
-------

================  ==========================================================
module            content
================  ==========================================================
klt_dma           instances, requests to the arbiter, faults and idle
klt_dma_pkg       requester numbers and the slot settings type
klt_dma_slots     descriptor slots, status intake, input frame, statistics
                  phase and record readiness
klt_dma_intake    two-entry input buffer with the purge of an aborted frame
klt_dma_plane     input buffer, packer, CRC, data FIFO and burst builder of
                  one plane (instances ``u_y`` and ``u_uv``)
klt_dma_stats     bank reader, statistics FIFO, burst cutting and block CRC
klt_dma_ledger    source, length, slot and W order position of every burst
                  sent on AW, with SECDED
klt_dma_issue     arbiter, AW register slice, outstanding count, response
                  order queue and response timeout
klt_dma_write     W order queue and W engine
klt_dma_record    record words, status and test frame compare, ``done``,
                  ``bus_error`` and ``FLT_TEST_FRAME``
klt_dma_rows      answered rows of each slot and plane, and the counts and
                  CRCs of the reference frame on ``tnr``
================  ==========================================================

Frames and descriptors
----------------------

The DMA holds up to two frames, each in a slot with its tag, frame count,
test flag, ``cfg`` and ``geom`` as latched when the descriptor was taken.
For the second frame of a test sequence (``desc_test_second``) the slot
takes ``expect2_crc_y``, ``expect2_crc_uv`` and ``expect2_crc_stats`` as its
expected CRCs, and for every other frame ``expect_crc_y``, ``expect_crc_uv``
and ``expect_crc_stats``.
``desc_ready`` is high while a slot is free, the DMA is out of reset and it
is not draining after a failed queue entry (see `Failed queue entries`_). A
slot is freed when the response to the frame's record has been collected.
Records are written in descriptor order.

``status_ready`` is high out of reset, except while a descriptor waits and
the status on ``desc`` belongs to no slot. That status is held until the
descriptor has been taken, because an aborted frame can end before the DMA
has room for its descriptor. Any other status whose tag no slot holds is
taken and dropped.

The input streams carry the frames in descriptor order. The oldest slot whose
input is not complete is the input frame, and every beat taken on ``y_in``
and ``uv_in`` belongs to it. Its input is complete after ``H`` luma rows and
``H/2`` chroma rows (counted in words from the row size, so ``eol`` is not
used), or at once when it is aborted. While no slot waits for input, the
plane input buffers fill and then hold their inputs not ready.

Each plane takes its input through ``klt_dma_intake``, a two-entry buffer
whose ``ready`` comes from a flop. See `Abort`_ for its purge.

Base sets
~~~~~~~~~

A frame writes its planes at one of two base sets, set 0 (``y_base``,
``uv_base``) or set 1 (``y_base2``, ``uv_base2``). The set is chosen when
the descriptor is taken, from ``cfg.alternate`` and bit 0 of
``desc_frame``, which is the frame count of record word 0x00:

=================  ===========  ===========
``cfg.alternate``  frame count  set written
=================  ===========  ===========
0                  any          0
1                  even         0
1                  odd          1
=================  ===========  ===========

Strides, format and geometry are shared by both sets, and the statistics
block and the records keep their single bases. The slot keeps only the
chosen pair of bases, so a commit that changes ``ALTERNATE`` or a base acts
from the next descriptor taken. The DMA does not check that the two sets are
apart.

Packing
-------

Each sample ``v`` becomes one byte ``min(255, (v + 2) >> 2)`` in NV12 or one
16-bit little-endian word ``v << 6`` in P010. A luma beat gives its left
pixel first. A chroma beat gives Cb first, then Cr. Bytes fill a 128-bit word
from byte 0 upwards, so a word takes 8 beats in NV12 and 4 in P010. Rows are
a whole number of words because ``W`` is a multiple of 16.

Each plane's CRC-32 (zlib) is updated with every completed word, 16 bytes at
a time in byte order, which is the address order. It starts at
``0xFFFFFFFF`` for each frame and is inverted for the record.

FIFOs and bursts
----------------

Each plane has a ``klt_fifo`` of 256 words. Each 128-bit word is stored as
two 64-bit halves with 8 check bits each. As words are pushed, the plane's
burst builder tracks the address of the next word (``base + r x stride +
16 k``) and closes a burst when it holds 16 words, when the next word would
start a new 4 KB page, or at the end of a row. A closed burst's descriptor
(address, length, slot) enters the plane's burst queue of 32 entries. A burst
is therefore queued only after all its words are in the FIFO, so its address
can be issued at once and ``wvalid`` never drops inside a burst. The input is
held not ready while the FIFO or the burst queue of its plane is full.

Statistics block
----------------

The statistics phase of a frame starts when it is the oldest slot, its input
is complete, its status has arrived and every one of its plane bursts has
been granted. A frame whose status arrived with ``status_aborted`` has no
bank and skips the phase.

When ``DMA_CTRL.STATS`` was set for the frame and the frame is not aborted,
``klt_dma_stats`` waits for ``bank_valid``, reads words 0 to 255 with
``rd_en`` and ``rd_addr`` and pushes each ``rd_data`` into a 32-word
statistics FIFO (two checked halves, as in the plane FIFOs). A read is issued
only while the FIFO has room for it and for every read still in flight. When
the last word has arrived, ``release_bank`` is pulsed. The block is written
at ``STATS_BASE`` in bursts cut at every 256-byte boundary, so no burst is
longer than 16 beats or crosses a 4 KB page. A burst requests only when all
its words are in the FIFO. The CRC-32 of the 4,096 bytes is computed as the
words are pushed.

Otherwise the bank is released without being read. Banks arrive in frame
order, so a bank owed a release is released first, as soon as it is
presented, and the record does not wait for it. ``bank_valid`` is ignored
for three cycles from each release, so it may fall up to two cycles after
``release_bank``.

The corrections reported with each word on ``rd_corrected`` are added to the
frame's corrected-error count, as are the corrections of the statistics FIFO.
This holds for every word that arrives, also after the block has been
stopped, because the statistics unit counts them all in ``CORR_COUNT``. The
safety manager leaves the statistics unit's reports out of its own count.

The block is stopped, and the frame's record marked aborted, when:

* ``rd_error`` is set on a word. No further read is issued and the word and
  every later one are not pushed;
* the frame is aborted during the readout (a SLVERR or DECERR on one of its
  bursts, or ``abort`` with its tag);
* a double-bit error is read from the statistics FIFO or from any other DMA
  store for this frame (see `Errors and injection`_).

A stopped block issues no further burst. The bursts already
granted are sent in full and stay written, the bank is released once no
read is in flight, and the words left in the FIFO are then cleared.

Issue
-----

A round-robin arbiter chooses among four requesters: the Y burst queue, the
UV burst queue, the statistics block and the record of the oldest frame. The
search starts at the requester after the last one granted and wraps after
the record. A request is granted when the AW register slice has room, fewer
than 16 bursts are outstanding and the W order queue has room. A granted
burst enters the slice (``awid`` 0, INCR, 16-byte beats) and the W order
queue, and from then on counts as outstanding until its response. The slice
holds two addresses and presents the first on AW in the cycle after the
grant. Its room is taken from a flop, so ``awready`` never reaches the
arbiter or the burst queues in the same cycle. A burst waiting in the slice
already counts as outstanding, so at most 16 bursts are ever outstanding on
the bus. The W engine sends the bursts in the order of that queue, each from
its own FIFO or from the record, with ``wlast`` on the last beat. Every burst
sent on AW also gets an entry in the ledger, which `Failed queue entries`_
describes.

Record
------

The record of a frame requests when the frame's input is complete, its
status has arrived, its statistics phase is over, none of its bursts waits in
a burst queue and every burst of the frame already issued has been answered.
It is written as one burst of two beats at ``META_BASE + 32 x (frame count
mod 16)`` with the layout of the interface specification. Word ``0x18``
holds the width and height of the latched geometry and, in bits [29:28],
the exposure count latched with the descriptor (the register block has
already turned an ``EXPOSURES`` of 0 into 1). Bit 30 (``REC_REF_USED``) is
``status_ref_used`` and bit 31 (``REC_REF_FAILED``) is
``status_ref_failed``, both as the status entry gave them. The status word
is:

====  =================================================================
bit   set when
====  =================================================================
0     the frame was aborted (``abort`` of its tag, ``status_aborted``, a
      SLVERR or DECERR on one of its bursts, a double-bit error in one
      of its words, or a failed queue entry while it was held)
1     a SLVERR or DECERR was returned for one of the frame's plane or
      statistics bursts, or the status entry has ``status_read_error``
      (a reference read of the frame failed)
2     ``status_faults`` has ``FLT_MALFORMED``
3     the fault word has one of ``FLT_EB_OVERFLOW``, ``FLT_ECC_DATA``,
      ``FLT_ECC_CONFIG``, ``FLT_PROGRESS``, ``FLT_COUNTER`` or
      ``FLT_READ_ORDER`` (the frame
      went through recovery, or one of its words or a queue entry had a
      double-bit error)
4     all 256 words of the statistics block were sent and every
      statistics burst was answered OKAY
5     the descriptor had ``desc_test`` (a test frame)
6     a test frame whose record differs from the expected CRCs, or that
      was aborted
7     ``status_grid_valid``: a tone grid mapped the frame
31:8  ``status_grid_frame``, the frame count bits [23:0] of the frame
      whose pass built that grid (0 when bit 7 is clear)
====  =================================================================

Bits 7 to 31, and bits 30 and 31 of word ``0x18``, are copied from the
status entry as the sequencer captured them at the frame end, also for an
aborted frame. With ``status_ref_used``, ``status_ref_failed`` and
``status_read_error`` clear, every record is the one that the DMA wrote
before the noise filter existed.

For a test frame, the CRCs are compared in the cycle in which the record is
granted with the slot's expected CRCs: the Y and UV CRCs always, and record
word ``0x1C`` when ``DMA_CTRL.STATS`` was set for the frame. The first (or
only) frame of a test sequence is therefore checked against ``EXPECT_Y``,
``EXPECT_UV`` and ``EXPECT_STATS``, and the second against ``EXPECT_Y2``,
``EXPECT_UV2`` and ``EXPECT_STATS2``. A difference sets bit 6 and pulses
``FLT_TEST_FRAME`` for one cycle, once per record. An aborted test frame also
has bit 6 set but pulses no ``FLT_TEST_FRAME``, because the fault that aborted
it has already been raised.

The corrected-error count of the record is ``status_corrected`` plus the
corrections of the frame's own words in the DMA (see `Errors and
injection`_), saturating at 2\ :sup:`32` - 1. The fault word is
``status_faults`` with ``FLT_BUS_ERROR`` and ``FLT_BUS_TIMEOUT`` added when
the DMA raised them for the frame's bursts, and ``FLT_ECC_DATA`` added after
a double-bit error in one of the frame's words. The beats are assembled as
they are sent, so a correction found in the record burst's own W order
entry still reaches them, and so do the aborted and recovery bits (and bit 6
for a test frame) of a failed queue entry found before the last beat is
loaded.
The CRC words are those of the bytes that entered the FIFOs for the frame, so
for an aborted frame they cover only the data received before the abort (0,
the CRC of no bytes, when none was received). Word ``0x1C`` is the block's
CRC when bit 4 is set and 0 otherwise.

Responses
---------

``bready`` is high out of reset. Responses are matched in order with the
issued bursts. EXOKAY counts as OKAY. A SLVERR or DECERR on a plane or
statistics burst sets the frame's bus error and aborted bits, pulses
``bus_error`` with the frame's tag as ``error_tag`` and raises
``FLT_BUS_ERROR``. A SLVERR or DECERR on the record is not retried: it raises
``bus_error`` and ``FLT_BUS_ERROR`` only. The response to the record pulses
``done`` with the tag and the aborted bit, and frees the slot.

A response counter runs while at least one burst has had its last W beat
taken and has no response yet, and restarts at every response. When it
reaches ``cfg.resp_limit``, ``FLT_BUS_TIMEOUT`` is pulsed once and the frame
of the oldest waiting burst gets ``FLT_BUS_TIMEOUT`` in its record. The DMA
keeps waiting for the response.

Abort
-----

``abort`` with ``abort_tag`` marks the slot of that tag aborted, and a bus
error marks its own frame. For an aborted frame:

* no further burst is issued. Bursts of the frame that reach the head of a
  burst queue are dropped, and their words are popped from the FIFO in W
  order without being sent;
* every burst already granted is sent in full and its response collected;
* if the frame is the input frame, its input is complete at once, a partly
  built burst is closed and dropped, and each input then drops beats up to
  the next beat with ``sof``, which starts the next frame;
* exactly one record is written for it, with the aborted bit set, after its
  status has arrived.

An abort of a tag that no slot holds marks no slot. The frame is then marked
by its aborted status when its descriptor has been taken.

The DMA does not act on ``frame.flush`` because the flush that comes with an
abort may find an earlier frame still queued in the DMA. An abort always
names the newest granted frame and comes in the cycle of the flush, while
the flushed colour unit withdraws its output beat in the next cycle. At an
abort each ``klt_dma_intake`` therefore drops a held beat with ``sof`` and
every beat behind it, and keeps the beats ahead of it, which end an earlier
frame. Without the purge, a SOF of the aborted frame that waits behind the
end of the previous frame would start the next frame. The purge applies
to the beat taken in the abort cycle as well.

Reference link
--------------

The noise filter reads the previous frame back as its reference, and its
fetch engine must not read a row before the writes of that row have been
answered. The DMA therefore drives the ``dma`` side of ``klt_tnr_if``:

==============  =====  ======================================================
signal          width  function
==============  =====  ======================================================
``y_rows_ok``   12     luma rows of the reference frame, from the top, whose
                       every burst was answered OKAY
``uv_rows_ok``  12     the same for the chroma rows
``crc_y``       32     luma plane CRC of the reference frame, as in its record
``crc_uv``      32     chroma plane CRC of the reference frame, as in its
                       record
==============  =====  ======================================================

The reference frame is the frame of the descriptor taken before the newest
one. When the descriptor of frame ``n`` is taken, which is the cycle after
its grant and the cycle of ``link.start``, the four signals switch to frame
``n - 1`` in that same cycle and stay with it until the next descriptor is
taken. A descriptor is taken for every granted frame, also for one that is
aborted before its data arrives, so frame ``n - 1`` is always the frame
granted just before frame ``n``. It may still be held with bursts
outstanding, or its record may already have been answered, in which case
its counts are final. Note that the take falls in the cycle after the grant
only while ``desc_ready`` stays high, which the sequencer's grant rule gives
except after a failed queue entry, when the recovery that follows ends the
frame anyway. After reset the counts are 0 until the second descriptor is
taken.

Between two takes each count only grows. A row is counted once every burst
of it has been answered OKAY (EXOKAY counts as OKAY) and every row above it
is counted. A SLVERR or DECERR on a burst of a plane stops that plane's
count, so the row with the error and every row below it are never counted.
A row whose remaining bursts were dropped for an aborted frame is never
complete, so it is not counted either. A row is counted from the second
cycle after the cycle in which the response that completes it is taken on
B.

The DMA keeps a count per slot and plane. Bursts never cross a row end and
one AWID keeps the responses of a plane in address order, so it adds the
length of each answered plane burst to a word count of the current row and
counts the row when its words are complete (``W/16`` words in NV12, ``W/8``
in P010). The length comes from the ledger's response head. Each response is
registered before it is counted, so the counts add nothing to the paths
behind B. A failed queue entry (see `Failed queue entries`_) stops every
count until its slot takes a new descriptor, because the length of a later
response may come from the damaged entry. The recovery that follows flushes
any frame that waits for those rows.

``crc_y`` and ``crc_uv`` are the plane CRCs that the reference frame's
record carries in words ``0x08`` and ``0x0C``. Each is final once the last
row of its plane is counted. It is kept two cycles after the plane's last
word enters the FIFO, before that word can be answered. Until then the
signal may hold the CRC of an earlier frame, so sample it only when the
plane is counted in full.

Idle
----

``desc.idle`` and ``frame.idle`` are high when no slot is in use, all three
FIFOs and both burst queues are empty, the statistics reader is idle, no
burst is outstanding and the DMA is not draining. A release still owed to a bank that has not been
presented does not hold them low.

Errors and injection
--------------------

The FIFO words, queue entries and ledger entries carry SECDED. Every
corrected single-bit error is counted in ``fault.corrected`` and in the
record of the frame that the word belongs to. Each frame's DMA count starts
at 0 when its descriptor is taken. Every double-bit error raises
``FLT_ECC_DATA``.

===========================  ==================================================
store                        frame of a corrected word
===========================  ==================================================
Y and UV data FIFOs          words leave in frame order, so the plane counts
                             the words it holds for each slot, and the head
                             word belongs to the older slot that still holds
                             words
Y and UV burst queues        the slot of the head entry, counted in the same
                             way
statistics FIFO and the      the frame being read out (the record frame)
bank readout
W order queue                the slot field of the head entry
response order queue         the slot field of the head entry. The entry of a
                             record burst is read after that record has been
                             sent, so its correction goes to the next frame in
                             descriptor order (the other slot if it is in
                             use, otherwise the next descriptor taken).
issued burst ledger          the corrected slot field of the entry, counted
                             when the entry reaches the W side (see `Failed
                             queue entries`_)
===========================  ==================================================

A double-bit error in a FIFO word or in the bank readout is used as read,
but the frame of the word is marked aborted at once, as by a bus error: its
remaining bursts are dropped with their words, the bursts already granted
are sent and answered, and its record gets the recovery bit and
``FLT_ECC_DATA``. A bad statistics word also stops the block (see
`Statistics block`_). The recovery that follows aborts the frame then in
flight, which may be a later one.

Failed queue entries
~~~~~~~~~~~~~~~~~~~~

An entry of a burst queue, the W order queue, the response order queue or
the issued burst ledger that fails its check names no frame. Every frame
held in the DMA whose record beats have not all been loaded on W is then
marked aborted: none of its remaining bursts is issued, its remaining words
are dropped and its record gets the aborted and recovery bits and
``FLT_ECC_DATA``. A frame whose record burst was already issued keeps the
status it was issued with, and the bits reach the record beats that are
still to be loaded. A frame whose record beats have all been loaded is left
as written. In the cycle of the failure no burst of a held frame is sent and
no descriptor is taken.

=====================  ===========================  ===========================
queue                  failure found                failed entry
=====================  ===========================  ===========================
Y or UV burst queue    when the entry reaches the   popped without a grant; its
                       head                         words stay in the FIFO
W order queue          when the entry reaches the   a sent burst is started
                       head                         from the ledger; a dropped
                                                    burst is passed over and
                                                    its words stay in the FIFO
response order queue   when the entry's response    the response is matched
                       arrives                      from the ledger
issued burst ledger    when the entry reaches the   never used; the burst is
                       W head of the ledger         started from its W order
                                                    entry and its response
                                                    matched from its response
                                                    order entry
=====================  ===========================  ===========================

The entry of a record burst in the response order queue is therefore used
only after every beat of that record has been loaded, so a failure there
leaves the record as written and aborts the frame held behind it.

The slot of a burst queue head is never read from its entry. The plane
counts the queued bursts of each slot, as it counts FIFO words, and the head
belongs to the older slot that still has bursts. The entry keeps its slot
field, so its codeword stays at the 49 bits of the interface specification.

``klt_dma_ledger`` holds the source, length and slot of every burst sent on
AW, and the position of its entry in the W order queue, written at the
grant. Each entry is a 20-bit SECDED codeword (12 data bits and 8 check
bits), and the 16 entries sit in flops. The ledger keeps two head
registers: the codeword of the oldest sent burst that the W engine has not
started, and that of the oldest burst that has no response. A head register
loads the next entry when its burst is started or answered, or the entry
being written when the ledger holds no other. Each decoder reads its head
register, so the paths into the W engine start at a flop and pass through
one decoder and no 16-way read. When the head of the W order queue fails,
the position tells whether it is the sent burst at the ledger's W head.

Each entry is checked once, while it is held in the W head register, and
the result is reported in the second cycle after the register was loaded.
A single-bit error is corrected and counted once, in ``fault.corrected``
and in the record of the frame that the corrected slot field names. A
double-bit error raises ``FLT_ECC_DATA`` and aborts as a failed queue entry
does. The response side decodes its own head register and uses the
corrected fields, but reports nothing, so a flip is neither counted nor
raised twice. The first beat of a burst is loaded at the earliest in the
third cycle after its ledger entry is loaded, so a failed ledger entry of a
record burst gives that record the aborted and recovery bits and
``FLT_ECC_DATA`` in every beat.

This is enough under a single fault, because one upset damages a queue
entry or a ledger entry, never both. With a failed queue entry, the ledger
still gives the source, length and slot of every burst on AW, so each gets
exactly ``AWLEN + 1`` beats with ``wlast`` on the last, and each response is
matched to its burst, the record's included. With a failed ledger entry,
the queue entries are intact and give the same. A dropped burst has no
ledger entry, but its words never reach W. When its entry is passed over,
the words stay behind in the FIFO, and the later bursts of that FIFO, all of
aborted frames, take shifted words in exactly their own numbers.

Words left behind must not reach a later frame, so after a failed entry the
DMA drains. ``desc_ready`` stays low until every held frame has had its
record answered. Then each FIFO that still holds words pops one a cycle
without sending it, and descriptors are taken again once the three FIFOs
are empty.

Injection
~~~~~~~~~

Each data FIFO has a ``klt_inj_mask`` at the ``inject`` port of its low half,
so the flip lands in the first codeword (72 bits) of the next word written.
Each queue has one at its own ``inject`` port, and the ledger one behind its
encoder.

====================  ====================  ========  ==========================
target                store                 codeword  entry or word flipped
====================  ====================  ========  ==========================
``INJ_DMA_Y_FIFO``    ``u_y`` data FIFO     72        next luma word packed
``INJ_DMA_UV_FIFO``   ``u_uv`` data FIFO    72        next chroma word packed
``INJ_DMA_STATS``     statistics FIFO       72        next bank word read
``INJ_DMA_Y_BURST``   ``u_y`` burst queue   49        next luma burst closed
``INJ_DMA_UV_BURST``  ``u_uv`` burst queue  49        next chroma burst closed
``INJ_DMA_W_ORDER``   W order queue         16        next burst granted, a
                                                      dropped one included
``INJ_DMA_B_ORDER``   response order queue  11        next burst sent on AW
``INJ_DMA_LEDGER``    issued burst ledger   20        next burst sent on AW
====================  ====================  ========  ==========================

The data bits of an entry come first in its codeword, from bit 0: the slot,
the length and the word address of a burst queue entry; the slot, the drop
flag, the length and the source of a W order entry; the slot and the source
of a response order entry; the slot, the length, the source and the W order
position of a ledger entry. ``inj_done`` is the OR of the eight masks'
``done``. The flips of the two order queues and of the ledger are applied at
a grant, so they are reported a cycle late.

Throughput
----------

At full rate in P010 the two planes need 0.5 beats a clock on odd rows.
With 16 outstanding bursts of 16 beats and 300-cycle responses the master
carries about 0.75 beats a clock, so the FIFOs absorb the odd rows and drain
on even rows. The input is held not ready only while a plane FIFO or burst
queue is full, which the 256-word FIFOs avoid at full rate (see below). The
statistics block adds 17 bursts at most per frame, which the vertical
blanking covers.

Occupancy signals
-----------------

The full-rate run at the top level reads the peaks of these signals. Paths
are given from ``klt_isp``.

==============================  ============================================
path                            value
==============================  ============================================
``u_dma.data_count[0]``         Y data FIFO words (also ``u_dma.u_y.data_count``)
``u_dma.data_count[1]``         UV data FIFO words (also
                                ``u_dma.u_uv.data_count``)
``u_dma.data_count[2]``         statistics FIFO words (also
                                ``u_dma.u_stats.data_count``)
``u_dma.outstanding``           bursts granted and not yet answered, 0 to 16
                                (also ``u_dma.u_issue.outstanding``)
==============================  ============================================

Verification
------------

The unit testbench (``tb_dma``) drives both inputs the way the colour unit
does and checks every plane and block byte of every clean frame and every word
of every record against values it computes itself (zlib CRC-32 included). The
expected corrected-error count is the status count plus the corrections that
its statistics source reported with the words read and the flips that it made
in the frame's FIFO words and queue entries. The status entries carry a
grid bit and grid frame count that differ from frame to frame, with the bit
clear in every third frame, so every record also checks status bits 7 to 31.
Most flips go through ``inj``.
To flip the W order or response order entry of a burst of one chosen frame,
the testbench also forces extra flips into those queues' ``inject`` ports at
that burst's grant. The samples come from a
hash of frame, plane, row and column, so the testbench knows a frame's CRCs
before it streams it. Its memory model drops ``awready`` and ``wready`` on 25%
of cycles, answers after 1 to 300 cycles (700 in two tests), accepts W ahead of
AW and can withhold ``bvalid``. It finds the held frame, plane and row of
each burst from its address, refuses a burst that lies in no held frame's
planes or in a base set that no frame writes, and keeps a row model: per
frame and plane, the rows from the top whose bytes were all answered OKAY,
cut at the first row with an error response. In every cycle the testbench
compares ``y_rows_ok`` and ``uv_rows_ok`` with the model's counts of the
frame of the descriptor before the newest one, as they stood two cycles
earlier, and ``crc_y`` and ``crc_uv`` with its own CRC-32 of the plane bytes
once the plane is counted in full. The tests with failed queue entries
(``dma_ecc_owner`` and ``dma_queue_*``) leave this comparison out, because
the counts stop there. Its statistics source holds random banks in
frame order, presents each after a random delay, answers reads exactly two
cycles after ``rd_en``, reports one or two corrections on ``rd_corrected``
with about 3% of the words, can set ``rd_error`` on a chosen word, drops
``bank_valid`` one or two cycles after a release, and checks that every bank
is released once and read in order in full when its block is written. The
bound checker ``klt_dma_chk`` asserts the AXI rules (burst length, 4 KB pages,
alignment, AW and W stability, WLAST position, at most 16 outstanding), the
input hold rule (a beat may be withdrawn only in the cycle after an abort),
the readout rules (reads and releases only while a bank is presented, words
below 256), that a burst is granted only with its words queued, beat
conservation between each FIFO input and W (the words popped in a drain
counted as dropped), that the DMA is idle only with every response
collected, that a drain pops words only while no burst is on W, that the
counts of the reference frame never fall between two takes, that no count
passes its plane's rows, and that a count never changes after an error
response of its slot and plane until the slot takes a new descriptor. Its
cover points are both formats written, bursts cut at a page and at a row
end, 16 bursts outstanding, each FIFO and queue full, a single and a double
flip of each of the eight DMA targets, both held frames aborted by a failed
queue entry, a take with alternation into each base set, and each slot's
luma and chroma count held short of its plane's rows by an error response.

==================  =========================================================
test                what it covers
==================  =========================================================
dma_clean           six frames of random size, format, padding and base
dma_errors          SLVERR or DECERR on each of the 25 bursts of a 64x16
                    frame in turn (last Y, last UV and the record included),
                    each followed by a clean frame
dma_aborts          aborts before any data and in the first rows, between
                    clean frames
dma_timeout         responses inside the limit, then ``bvalid`` withheld
dma_reset           reset in mid-frame, a descriptor and the first beat
                    waiting at the end of reset, then clean frames
dma_rand_init       the clean run from a random state of every flop and RAM
dma_ecc             single-bit flips in the Y FIFO words while a frame
                    passes (memory exact, every correction counted in the
                    record, no fault), then double-bit flips
                    (``FLT_ECC_DATA``, the record aborted with the recovery
                    bit), the abort that follows and clean frames
dma_ecc_owner       a double flip in a Y, UV and statistics FIFO word and in
                    a W order and response order entry of a frame whose
                    pixels have all entered the DMA, with the next frame's
                    descriptor taken: that frame's record aborted with the
                    recovery bit and ``FLT_ECC_DATA``; the next one clean
                    after a FIFO word, and aborted in the same way after a
                    queue entry
dma_ecc_split       one corrected flip in each DMA FIFO and queue for each
                    of two frames whose words are held together, each
                    counted once in its own record
dma_stats           frames with statistics on, off and mixed at random
                    bases: block bytes, record CRC, status bit 4, readout
                    corrections in the record, bank released unread and no
                    block written when off
dma_stats_errors    SLVERR on the last statistics burst, DECERR on the
                    first, ``rd_error`` on a random, the first and the last
                    word (record aborted with the recovery bit and
                    ``FLT_ECC_DATA``, only words ahead of the error written
                    and exact), and an aborted frame with statistics on,
                    each followed by clean frames
dma_test_frame      test frames that match with and without statistics,
                    differ in Y, UV or the statistics CRC, are aborted with
                    and without a CRC difference, or have ``rd_error`` in
                    the block, as the only or first frame of a sequence and
                    as the second (checked against the second expected set,
                    with the other set programmed to wrong values): status
                    bits 5 and 6, and one ``FLT_TEST_FRAME`` pulse per
                    record that differs and is not aborted
dma_inject          single and double flips injected into the Y, UV and
                    statistics FIFOs (exactly one correction, counted in the
                    record, and memory exact, or ``FLT_ECC_DATA`` and a
                    record aborted with the recovery bit and
                    ``FLT_ECC_DATA``), and a target of another unit left
                    armed
dma_readout         corrections on every word read, with a bank read error,
                    statistics FIFO flips and test frames
dma_flush           an abort with the flush while the input is held: a SOF
                    and the next beat of a frame waiting for a slot, and a
                    SOF waiting behind a frame whose last chroma beats are
                    still to come; the good frames on either side are exact
dma_queue_y_burst   with two frames held, the first with all its words and
                    the second with four rows, a double flip injected into
                    the slot, length and address bits of a luma burst queue
                    entry of the first frame (both records aborted with the
                    recovery bit and ``FLT_ECC_DATA``, the entry passed over
                    and its words drained), then a single flip (one
                    correction, in the first frame's record), each followed
                    by exact clean frames
dma_queue_uv_burst  the same with the chroma burst queue
dma_queue_w_order   the same with the W order entry of a sent burst (slot,
                    length and source bits, the burst started from the
                    ledger) and of a dropped burst of the first frame,
                    aborted beforehand (passed over and drained)
dma_queue_b_order   the same with the response order entry of a sent burst
                    (slot and source bits, matched from the ledger), and a
                    double flip in the entry of a record burst: that record
                    as written and ``done`` not aborted, the frame held
                    behind it aborted with the recovery bit and
                    ``FLT_ECC_DATA``
dma_queue_ledger    the same with the ledger entry of a sent burst (slot,
                    length, source, position and check bits, the burst
                    started and matched from its order entries), a double
                    flip in the entry of a record burst (both records
                    aborted with the recovery bit and ``FLT_ECC_DATA``,
                    ``done`` aborted for both), and single flips in the slot
                    bit and in a random bit (one correction, in the first
                    frame's record)
dma_fill            with the bus stalled and the planes streamed apart, both
                    plane FIFOs full, then 16 bursts outstanding, the
                    statistics FIFO full, both burst queues full (two chroma
                    bursts a row across a page end) and, once the frame is
                    aborted, the W order queue full of dropped bursts
                    behind a held one; the clean frames exact
dma_aw_stall        the clean run with ``awready`` dropped on 90% of cycles
dma_measure         3840-pixel P010 lines at 4400x2250 line timing, 25%
                    drops, responses after exactly 300 cycles
dma_alternate       14 frames back to back at two fixed base sets, with
                    alternation on, then off for four frames (odd ones
                    included) and on again: each frame's bytes checked in its
                    own set before the set is written again, nothing written
                    in an unused set, and the counts and kept CRCs of the
                    previous frame, in full, after each take
dma_rows            SLVERR and DECERR on the first or the last burst of luma
                    rows 0, 5, 9 and 15 and chroma rows 0, 3 and 7, each
                    followed by a clean frame whose take shows the failed
                    frame's count stopped at the row with the error, between
                    clean frames taken while the previous frame is still
                    being answered
dma_rows_late       the same with responses after 1 to 700 cycles
dma_record_bits     frames with the reference unused, used, and used and
                    failed, and frames aborted with a read error (status bit
                    1 without ``FLT_BUS_ERROR`` from the DMA)
==================  =========================================================

The measurement runs 64 rows of 3840 pixels, one line every 2,467 cycles.
It reports the peak occupancy of the plane FIFOs and the largest lag behind
the sensor, which is the number of pairs that the elastic buffer would have
to hold. The requirement is that this lag stays below 1,024 pairs.

==================================  ============
figure                              result
==================================  ============
peak plane FIFO occupancy           25 of 256 words
longest input backpressure          0 cycles
largest lag behind the sensor       0 pairs
==================================  ============

The formal proof ``formal/dma_beats.sby`` runs the DMA with 8-word plane
FIFOs, 4-entry burst queues, a 16-word statistics FIFO and an 8-entry W
order queue, at 64x16 frames or at 16x2 frames, whose statistics block
starts within the bound. Descriptors, aborts, statuses, statistics banks,
read errors and corrections, resets and bus handshakes are free, and so are
the ECC flags of every FIFO and queue and the ledger's check flags, so a
double-bit error may abort any frame, or every held frame, in any cycle.
The data check runs as four parallel tasks, one for each plane and format,
at 64x16 frames. A 256-word block reaches W only past these depths, so a
second job, ``formal/dma_beats_block.sby``, builds the DMA with a 2-word
statistics block (the ``BLOCK_WORDS`` parameter, which only the proof
changes), 4-word plane and statistics FIFOs, 2-entry burst queues and a
4-entry W order queue, at 16x2 frames with fixed addresses. Its block
starts one word before a 16-word boundary and is cut into two bursts.

The harness holds four property groups, and a task picks groups with the
defines ``CHECK_WORDS``, ``CHECK_TAKEN``, ``CHECK_OWED`` and
``CHECK_LEDGER``. A task that defines none of them checks all four, as the
data tasks do. Each group runs in its own task because one solver run over
all of them is far slower than the runs of the groups side by side. The
burst beat and ledger groups relate the W order queue and the ledger, each
through its check bits, to each other and to AW, and the time of each
bounded step roughly doubles from step 18 on. They run in a third job,
``formal/dma_beats_burst.sby``, with the sizes of the other two but to
depths 24 and 27, three fewer steps than the count tasks, so that the job
ends within minutes.

=============  =====  =======  ===================================================
task           depth  engine   property
=============  =====  =======  ===================================================
count          30     bmc3     the words pushed into each of the three FIFOs
                               equal the words sent on W, the words dropped for
                               aborted frames, cleared from a stopped block or
                               popped in a drain, and the words still held; the
                               beats that the W engine takes from each source
                               never exceed the beats of the bursts it has
                               started, from the W order entry or the ledger,
                               and equal them between bursts; every W beat
                               loaded is sent exactly once (bounded)
data_*         20     bmc3     every group of the harness, and with every input
                               beat numbered, a chosen word of the task's plane
                               leaves on W unchanged and in its place (bounded)
reach          30     btormc   a statistics burst of a clean 16x2 frame is
                               granted (cover, so the count task sees the
                               statistics requester)
block words    33     bmc3     the word counts of the count task with the 2-word
                               block, whose statistics words are counted
                               (bounded)
block taken    33     bmc3     the beats taken against the bursts started, for
                               the four sources, the record included (bounded)
block reach    33     btormc   a statistics beat (first at step 32) and a record
                               beat (first at step 14, of a frame aborted early)
                               are loaded on W and a record is answered (cover)
owed,          24,    bmc3     the bursts sent on AW are owed their ``AWLEN + 1``
block_owed     27              beats and one ``wlast``, no beat or ``wlast`` is
                               loaded without one owed, and none is owed once
                               the W engine is idle with no sent burst left to
                               start (bounded)
ledger,        24,    bmc3     the ledger names every intact W order entry of a
block_ledger   27              sent burst, with its source and length (bounded)
=============  =====  =======  ===================================================

The engines are the ABC bounded model checker (bmc3) and btormc. The wall
times below were measured with every task of a job running at once, while
other jobs loaded the machine's eight cores (a load average of 10 to 20).

=====================  ===============================  =====================
job and task           before                           after
=====================  ===============================  =====================
dma_beats count        at step 25 of 30 after 62 min    192 s, pass
dma_beats data_*       30 to 54 min each, pass          108 to 213 s, pass
dma_beats reach        28 min, pass                     219 s, pass
dma_beats job          over 62 min                      220 s, pass
block words, taken     at step 28 of 33 after 31 min    223 s and 234 s, pass
                       (one count task)
block reach            17 min, pass                     541 s, pass
dma_beats_block job    over 31 min                      541 s, pass
owed, ledger           in the count task above          at steps 23 and 24 of
                                                        30 after 6 min
block_owed,            in the block count task above    at step 27 of 33 after
block_ledger                                            6 min
dma_beats_burst job,   \-                               184 s, pass
depths 24 and 27
=====================  ===============================  =====================

The table was measured with one parity bit in each ledger entry. With
SECDED ledger entries the three jobs pass at the same depths. The burst job
took 446 s at a load average of 20 to 34, and every one of its tasks ended
within 383 s. The dma_beats and dma_beats_block jobs took 1,680 s and
1,899 s when they ran beside each other and beside other work, at a load
average of 20 to 166.

With the reference link (the ``tnr`` port, the row counts and the length at
the ledger's response head) the three jobs still pass at the same depths.
They ran side by side, beside other work, at a load average of 30 to 110.
The dma_beats job took 502 s (its tasks 273 to 499 s), dma_beats_block took
1,095 s (454, 658 and 1,093 s) and dma_beats_burst took 677 s (651 to
676 s). The harness ties the new status fields and ``cfg.dma.alternate`` to
0 and reads nothing of the link, so the proofs cover no row count.

At depths 30 and 33 the burst job did not finish within the 2,400 s that
each proof job is given, so its two groups are bounded at 24 and 27 steps,
which are stated in the table. Their depth grows only with an unbounded
proof, which needs invariants that tie every W order entry to its ledger
entry through the check bits of both, and these have not been written. The ABC
property-directed prover, btormc and the SMT bounded engine with yices or
bitwuzla were tried on the two groups, and none of them decided the groups
sooner than bmc3. The data tasks check both groups to depth 20 at 64x16
frames. The before column comes from runs of the same design with every
group in one count task and the data and main reach tasks on the SMT
engine with yices.

The same conservation rules run as concurrent assertions in every
simulation through ``klt_dma_chk``.
