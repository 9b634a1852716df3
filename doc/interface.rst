Kloten-ISP interface specification
==================================

Kloten-ISP takes 12-bit companded Bayer pixels from a CSI-2 receiver at two
pixels per clock, reconstructs full colour with an edge-directed,
colour-difference demosaic and writes YUV 4:2:0 planes in NV12 or P010, a
statistics block and a per-frame metadata record to memory over an AXI4 write
master. A host programs it over APB4 and a safety controller watches a
dual-rail fault pair. This document specifies everything that can be seen at
the ports and in the registers. The arithmetic of each unit is specified in
its own document (see `Unit specifications`_).

Clock and reset
---------------

The block has one clock, ``clk`` (333 MHz, 3.0 ns), which drives the pixel
pipeline, the DMA and the APB slave, and one reset domain. ``rst_n`` is
asynchronous at the pin. Its assertion takes effect at once, without a clock
edge, because it sets the two flops of the reset synchronizer asynchronously
and also reaches the internal reset directly. ``s_axis_tready``,
``m_axi_bready`` and ``m_axi_rready`` therefore go low, and the fault pair
goes to (1, 0), as soon as ``rst_n`` falls. The release is synchronized by
the two flops, so the internal reset ends on the second rising edge after
``rst_n`` rises. The first cycle after reset is the cycle that starts at that
edge. Every flop inside uses a synchronous reset.

In reset the block accepts no transfer on any port. An entry marked "at once"
follows the fall of ``rst_n`` without a clock edge:

=================  ============================  ==============================
port               in reset                      first cycle after reset
=================  ============================  ==============================
s_axis_tready      0, at once                    1 (beats are dropped, see
                                                 `Stopped state`_)
pready             0                             may be 1; an access that was
                                                 waiting completes normally
pslverr, prdata    0                             as the access requires
m_axi_awvalid      0                             0
m_axi_wvalid       0                             0
m_axi_bready       0, at once                    1
m_axi_arvalid      0                             0
m_axi_rready       0, at once                    1
irq                0                             0
fault_p, fault_n   1, 0 (fault), at once         0, 1 (no fault)
=================  ============================  ==============================

A reset in mid-traffic loses the frame in flight, every staged and committed
register value and every table. Bursts already issued on AXI are abandoned.
The memory port must be reset with the block, because a reset may cut a
write burst between its beats: no W beat is sent in reset, and the DMA starts
afresh after it, so a burst whose address was taken is left short of beats.
Reads issued before the reset may still be answered after it: the block takes
and drops their beats (see `Reference reads`_).

Ports
-----

==================  =====  =====  ================================================
port                dir    width  function
==================  =====  =====  ================================================
clk                 in     1      clock
rst_n               in     1      asynchronous active-low reset
s_axis_tvalid       in     1      input beat valid
s_axis_tready       out    1      high whenever the block is out of reset
s_axis_tdata        in     32     pixel 0 (left) in [11:0], pixel 1 in [27:16]
s_axis_tkeep        in     4      bytes kept; [1:0] lane 0, [3:2] lane 1
s_axis_tuser        in     1      start of frame on the first beat of a frame
s_axis_tlast        in     1      end of line on the last beat of a line
s_axis_tdest        in     2      exposure index of the beat, 0 the longest (see
                                  `Staggered exposures`_)
m_axi_awid          out    4      always 0
m_axi_awaddr        out    40     burst start address, 16-byte aligned
m_axi_awlen         out    8      beats minus one, 0 to 15
m_axi_awsize        out    3      always 4 (16 bytes)
m_axi_awburst       out    2      always 1 (INCR)
m_axi_awcache       out    4      always 4'b0011
m_axi_awprot        out    3      always 3'b000
m_axi_awvalid       out    1      address valid
m_axi_awready       in     1      address ready
m_axi_wdata         out    128    write data, byte 0 in [7:0]
m_axi_wstrb         out    16     always all ones
m_axi_wlast         out    1      last beat of a burst
m_axi_wvalid        out    1      data valid
m_axi_wready        in     1      data ready
m_axi_bid           in     4      ignored (one ID)
m_axi_bresp         in     2      OKAY (0), EXOKAY (1, treated as OKAY), SLVERR
                                  (2), DECERR (3)
m_axi_bvalid        in     1      response valid
m_axi_bready        out    1      high whenever the block is out of reset
m_axi_arid          out    4      always 0
m_axi_araddr        out    40     burst start address, 16-byte aligned
m_axi_arlen         out    8      beats minus one, 0 to 15
m_axi_arsize        out    3      always 4 (16 bytes)
m_axi_arburst       out    2      always 1 (INCR)
m_axi_arcache       out    4      always 4'b0011
m_axi_arprot        out    3      always 3'b000
m_axi_arvalid       out    1      address valid
m_axi_arready       in     1      address ready
m_axi_rid           in     4      ignored (one ID)
m_axi_rdata         in     128    read data, byte 0 in [7:0]
m_axi_rresp         in     2      OKAY (0), EXOKAY (1, treated as OKAY), SLVERR
                                  (2), DECERR (3)
m_axi_rlast         in     1      last beat of a burst
m_axi_rvalid        in     1      read data valid
m_axi_rready        out    1      high whenever the block is out of reset
psel                in     1      APB select
penable             in     1      APB enable
pwrite              in     1      APB write
paddr               in     16     byte address; bits [1:0] are ignored
pwdata              in     32     write data
pstrb               in     4      write strobes; only 4'b1111 is accepted
pprot               in     3      ignored
prdata              out    32     read data, 0 on writes and errors
pready              out    1      APB ready
pslverr             out    1      APB error, valid with pready
irq                 out    1      level interrupt, active high
fault_p             out    1      fault pair, true rail
fault_n             out    1      fault pair, complement rail
==================  =====  =====  ================================================

Sensor input
------------

The input is an AXI4-Stream slave carrying two pixels per beat. A sensor
cannot be stalled, so ``s_axis_tready`` is high in every cycle out of reset and
the block takes every beat with ``s_axis_tvalid`` high. Beats enter a
1,024-pair elastic buffer. If it would overflow, the beat is lost, the
``EB_OVERFLOW`` fault is raised and recovery starts.

A frame is a sequence of lines. The first beat of a frame has ``tuser[0]``
set; the last beat of each line has ``tlast`` set. Lane 0 (``tdata[11:0]``) is
the left pixel of the pair. A beat with ``tkeep`` of ``4'b0011`` carries only
lane 0 and counts as one pixel. Such a beat always makes the frame
malformed, at that beat: as the last beat of a line it makes the line one
pixel short, and anywhere else it breaks the pairing of the line. Any other
``tkeep`` value than ``4'b1111`` and ``4'b0011`` is treated as a full beat.
Bits [15:12] and [31:28] of ``tdata`` are ignored.

The programmed geometry is ``FRAME_SIZE``: width ``W`` is a multiple of 16
from 64 to 3840 pixels, height ``H`` is even from 16 to 2160 lines. A frame
is well formed when it has exactly ``H`` lines of ``W`` pixels, the first
beat has SOF, no other beat has SOF and exactly the last beat of each line has
``tlast``. The checks are made in stream order at the buffer output, against
the configuration committed for the frame:

============================  =============================================
malformation                  detected at
============================  =============================================
line shorter than W           the beat with ``tlast`` (including a
                              lane-0-only last beat)
line longer than W            the first beat after the line's W-th
                              pixel, with or without ``tlast``
SOF inside a frame            that beat; it starts the next frame
beat before the first SOF     dropped silently while waiting for SOF
more than H lines             cannot occur: the frame ends after line H
fewer than H lines            a SOF before line H ends
============================  =============================================

A malformed frame raises the ``MALFORMED`` fault and is aborted (see `Frame
abort`_). The ingress then drops beats up to the next SOF in the buffer. When
the malformation is an early SOF, that SOF starts the next frame, so a line
one pixel short followed at once by SOF loses only the malformed frame.

The pipeline takes a frame only once the previous one has drained, and it
moves a line through its line buffers in ``W/2 + 3`` clocks. A sensor must
therefore leave at least 3 idle cycles after each line, and at least
``10 (W/2 + 3) + 600`` clocks between the last beat of a frame and the first
beat of the next, counted from the cycle of the last beat to the cycle of
the first (950 clocks at ``W`` = 64, 19,830 at 3,840, which the
4400x2250 timing exceeds ten times over). The tone unit's one-row delay
and the build of its last zone row are part of this figure. With the noise
filter on the gap grows further (see `Blanking with the filter on`_). With statistics on, the first beats
of two frames in a row must also be at least twice the memory's write
response time plus 400 clocks apart (with the memory ready three cycles in
four), because the DMA holds the descriptors of two frames and writes a
4,096-byte block for each. With this blanking the
pipeline drain and a pending commit fit in the elastic buffer at every width,
when the ``COMMIT`` write completes at least 300 cycles before the last beat
of the frame (see `Commit`_).
Shorter blanking is allowed but may overflow the buffer.

Staggered exposures
~~~~~~~~~~~~~~~~~~~

A staggered HDR sensor reads out two or three exposures of one frame,
interleaved line by line, and the block merges them into one linear frame
before the front end (see :doc:`hdr`). ``HDR_CTRL.EXPOSURES`` sets the
exposure count ``E`` of the frame (1, 2 or 3, where 0 counts as 1).
``s_axis_tdest`` carries the exposure index of each beat, 0 for the longest
exposure and ``E - 1`` for the shortest, which is called the last exposure.
With ``E`` = 1 every beat must carry index 0 and the stream is the one
described above.

Each exposure is a complete frame of ``H`` lines of ``W`` pixels with its
own SOF on its first beat and ``tlast`` on the last beat of each line, and
every line rule above applies to each exposure on its own. Lines of
different exposures are never interleaved inside a line. A frame starts with
the SOF of exposure 0, the SOFs of the other exposures follow in index order,
and the frame ends when the last exposure's line ``H - 1`` ends. While the
checker waits for the start of a frame (after reset, a start, a frame end, a
frame abort or a recovery) every beat is dropped silently up to the first SOF
with index 0, whatever ``E`` is, so one malformed sensor frame gives exactly
one aborted record.

Lines of the longer exposures are held in the stagger store until the last
exposure has used them. Line ``N`` of the last exposure is merged with lines
``2 floor(N/2)`` and ``2 floor(N/2) + 1`` of every longer exposure (the rows
of its 2x2 quad), so it may start only after both have ended. The store keeps
the even and the odd rows of each longer exposure in two pools of words, one
word a pixel pair, filled in arrival order and reused circularly. A pool
holds ``P`` words: 32,768 with two exposures and 16,384 with three. Word
column ``c`` of row ``r`` of a longer exposure has the index ``n = floor(r/2)
x W/2 + c`` in its pool, and a word stays in use until the last exposure has
passed the same column of the odd row of that quad. These stagger rules are
checked per word, in stream order at the buffer output, with ``Q`` the number
of words of odd rows that the last exposure has passed in the frame so far:

* a beat of a longer exposure with pool index ``n`` is malformed when ``n >=
  P + Q``, because it would overwrite a word that the last exposure still has
  to read;
* the first beat of line ``N`` of the last exposure is malformed unless every
  longer exposure has ended at least ``2 floor(N/2) + 2`` lines.

A sensor that sends each line of a longer exposure ``D`` line slots ahead of
the same line of the last exposure, the longer line first within a slot,
meets both rules when ``1 <= D <= 2 (floor(P / (W/2)) - 1)``. The offset of
0 always breaks the second rule. Exposure 1 of a three-exposure frame is
bound by the same limits against exposure 2.

=====  =======  =============  ==============  ===============
width  words a  most lines     most lines      pool words
       row      ahead, E = 2   ahead, E = 3    (E = 2, E = 3)
=====  =======  =============  ==============  ===============
64     32       2,046          1,022           32,768, 16,384
640    320      202            100             32,768, 16,384
1280   640      100            48              32,768, 16,384
1920   960      66             32              32,768, 16,384
2560   1280     48             22              32,768, 16,384
3840   1920     32             14              32,768, 16,384
=====  =======  =============  ==============  ===============

With ``E`` greater than 1 these are also malformations, each detected at
its beat:

================================================  =========================
malformation                                      outcome
================================================  =========================
an exposure index of ``E`` or more (with ``E``    as any malformed beat
= 1, any index but 0)
an index that differs from the previous beat's    as any malformed beat
when that beat had no ``tlast``
a SOF with index 0 before the last exposure's     it starts the next frame,
line ``H - 1`` has ended                          as an early SOF does
a SOF with index ``e > 0`` before the SOF of      as any malformed beat
exposure ``e - 1``, or a second SOF of exposure
``e`` in the frame
a beat without SOF of an exposure whose SOF has   as any malformed beat
not come, or of an exposure that has ended ``H``
lines
a beat that breaks a stagger rule                 as any malformed beat
================================================  =========================

A malformed frame is aborted as described below, and the checker then drops
beats up to the next SOF with index 0. The minimum idle cycles after each
line and between frames given above hold for every line of every exposure,
and the gap between frames is counted from the last beat of the last
exposure.

Memory output
-------------

The output is an AXI4 write master with 128-bit data. Every burst uses ID 0,
INCR, 16-byte beats and at most 16 beats. A burst never crosses a 4 KB
boundary and never crosses the end of a plane row. The address of a burst is
issued only when all its data is queued inside the block, so ``wvalid`` is
never held low inside a burst for lack of data. W beats follow AW order. At
most 16 bursts are outstanding (issued on AW and not yet answered on B).
``awvalid`` and its payload, and ``wvalid`` and its payload, stay stable until
accepted. Responses come back in order because one ID is used.

A frame writes, in this order of issue per plane (the two planes are
interleaved round-robin):

1. the Y plane and the UV plane;
2. the statistics block, when ``DMA_CTRL.STATS`` is set and the frame was
   not aborted;
3. the metadata record, issued only after every earlier burst of the frame has
   returned its response.

Plane layouts
~~~~~~~~~~~~~

``Y_BASE``, ``UV_BASE`` and the strides are multiples of 16 bytes. Each stride
is at least the row size. Bytes between the row size and the stride are never
written.

=======  ===========  ==============  =========================================
format   plane        row size        row ``r`` address and content
=======  ===========  ==============  =========================================
NV12     Y            W bytes         Y_BASE + r x Y_STRIDE, one byte a pixel
NV12     UV           W bytes         UV_BASE + r x UV_STRIDE for r < H/2,
                                      Cb, Cr bytes alternating, one pair per
                                      2x2 block
P010     Y            2W bytes        Y_BASE + r x Y_STRIDE, one 16-bit little
                                      endian word a pixel, data in [15:6]
P010     UV           2W bytes        UV_BASE + r x UV_STRIDE for r < H/2, Cb,
                                      Cr words alternating
=======  ===========  ==============  =========================================

The colour unit produces 10-bit samples. P010 stores a 10-bit sample ``v`` as
``v << 6``. NV12 stores ``min(255, (v + 2) >> 2)``.

Each plane has a CRC-32 (the zlib polynomial, reflected, initial value and
final exclusive-or of ``0xFFFFFFFF``) over the bytes of its rows in address
order, row 0 first, padding excluded. It equals ``zlib.crc32`` of the
concatenated rows.

Statistics block
~~~~~~~~~~~~~~~~

The statistics unit sees the 14-bit R, G and B of every pixel as it leaves
colour-difference reconstruction, before the colour matrix. It never stalls
that stream. Every granted frame is accumulated, and when ``DMA_CTRL.STATS``
was set at the frame's grant the DMA writes the result as a 4,096-byte block
at ``STATS_BASE``: 192 zone records of 16 bytes in row-major zone order (16
zones across, 12 down), then 256 histogram bins of 4 bytes. A zone record
holds the 32-bit sums of R, G and B and the 32-bit count of clipped pixels,
at offsets 0, 4, 8 and 12. Bin ``n`` is at offset ``3072 + 4n``. Every word
is little endian.

Pixel ``(x, y)`` of the frame belongs to zone ``(zx, zy) = (x div ZW, y div
ZH)``, where ``ZW`` and ``ZH`` are ``STATS_ZONE.WIDTH`` and
``STATS_ZONE.HEIGHT``, when ``zx < 16`` and ``zy < 12``. Pixels to the right
of column ``16 ZW - 1`` or below row ``12 ZH - 1`` belong to no zone, and with
``ZW`` or ``ZH`` at 0 no pixel does. A zone that holds no pixel has four zero
words. A pixel is clipped when any of its R, G and B is at least
``STATS_CLIP``, so with ``STATS_CLIP`` at 0 every pixel is clipped. Sums and
counts wrap modulo 2\ :sup:`32`, which no legal geometry reaches.

Every pixel of the frame, in a zone or not, adds one to the bin ``(54 R + 183
G + 19 B) >> 14`` (the BT.709 luma weights in 8 fraction bits, then the top 8
of the 14 luma bits).

The histogram of a frame is counted in one bank of flops, where each bin is
held with two parity bits, one over the even and one over the odd bits of
its 32-bit count, because the bins are updated every cycle and a SECDED
decoder per bin would not fit. When the frame has been counted, the
histogram moves into a RAM bank with SECDED, two bins to a codeword of 64
data and 8 check bits as in a zone word, and the DMA reads it from there.
The move waits until the block of the previous frame has been read out. The
parity is checked every time a pixel updates a bin and when the bin moves.
Any failed parity check, a single flip included, is an uncorrectable error
found while the frame is counted. It raises ``ECC_DATA`` and starts a
recovery, which aborts the frame. In the RAM bank a single-bit error is
corrected and counted as in a zone word, and a double-bit error stops the
block and marks the record as a double-bit error in a zone word does.

The block of an aborted frame is not written, also when the frame is
aborted after its last pixel has been counted. Reset discards both banks.
Status bit 4 of the record says that the block was written and every burst
of it was answered OKAY, and word ``0x1C`` of the record then holds the
CRC-32 of the block's 4,096 bytes.

The block is read out of its bank after the frame has ended, and its
corrections and double-bit errors belong to that frame (see `Corrections and
errors in the record`_). A double-bit error ends the block early: the
bursts issued before the error stay written and no further statistics burst
is issued. The block of such a frame is incomplete, and only the record
says so.

Metadata record
~~~~~~~~~~~~~~~

Each frame that was granted gets exactly one 32-byte record, written as one
burst of two beats at ``META_BASE + 32 x (frame count mod 16)``:

======  ==========================================================
offset  content (32-bit little-endian words)
======  ==========================================================
0x00    frame count of the frame
0x04    status: [0] aborted, [1] bus error, [2] malformed,
        [3] recovery, [4] statistics written, [5] test
        frame, [6] test frame failed, [7] tone grid valid,
        [31:8] bits [23:0] of the frame count of the
        frame whose pass built the tone grid that mapped
        this frame (0 when bit 7 is clear, see
        :doc:`tone`)
0x08    CRC-32 of the Y plane (not defined if aborted)
0x0C    CRC-32 of the UV plane (not defined if aborted)
0x10    corrected-error count of the frame (see `Corrections
        and errors in the record`_)
0x14    fault flags: the fault status bits raised between this
        frame's grant and its end, and ``ECC_DATA`` after a
        double-bit error in one of its words in the DMA or in
        a DMA queue entry while it was held in the DMA
0x18    width [11:0], height [27:16] and exposure count
        [29:28] (1, 2 or 3) of the committed configuration of
        the frame, also when it was malformed; [30] reference
        used, [31] reference failed (see `Temporal noise
        reduction`_)
0x1C    CRC-32 of the statistics block when status bit 4 is
        set, otherwise 0
======  ==========================================================

The record's status is taken from the responses of the frame's own bursts: a
SLVERR or DECERR on any of them sets aborted and bus error. A record whose
write itself gets an error response is not retried; the bus fault is raised.

Corrections and errors in the record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every corrected single-bit error is counted once in ``CORR_COUNT`` and once
in exactly one record. Which record depends on where the word is stored:

=====================================  ========================================
store of the corrected word            record that counts it
=====================================  ========================================
a DMA store: the Y, UV and statistics  the frame whose data or burst the word
FIFOs, the burst queues, the W order   carries
and response order queues, the issued
burst ledger, and the
statistics zone bank and histogram
RAM bank as the DMA reads them out
any other store: the elastic buffer,   the frame in flight in the pixel units
the line buffers, the tone grid        when the error is corrected, or, when no
banks, the chroma row, the shadow      frame is in flight, the next frame
registers, the active tables, the      granted
working, backup and reserve sets,
table staging and its backup, also
when the scrubber finds the error
between frames
=====================================  ========================================

The response-order entry of a record burst is read only after that record
has been written, so a correction in it is counted in the record of the next
frame in grant order. The outcome of a correction in the cycle of a grant or
of a frame end is given in `Where requests meet`_.

A double-bit error in a word of the Y, UV or statistics FIFO, or in a
zone or histogram word as the DMA reads the block out, belongs to the frame
whose data the word carries, as a bus error does. The DMA issues none of that frame's
remaining bursts, drops its remaining words, completes the bursts already
issued and writes its record with the aborted and recovery bits and
``ECC_DATA`` in its fault flags. The frame may already have left the pixel
units. ``ECC_DATA`` is raised as for any other store (see `Fault pair`_) and
starts a recovery, which aborts the frame then in flight in the pixel units,
so a later frame that is already granted also gets an aborted record with
the recovery bit. A frame not yet granted gets no record: as in any
recovery the elastic buffer is emptied, so a frame whose SOF is already
buffered is dropped, and the next frame is the first whose SOF arrives
after the flush. 
The burst queues, the W order queue and the response order queue hold
entries that describe bursts, not pixel data. An entry that fails its check
cannot be trusted in any field, so it names no frame. A double-bit error in
one of them aborts every frame held in the DMA whose record burst has not
been issued: none of their remaining bursts is issued, their remaining words
are dropped, and each gets its record with the aborted and recovery bits and
``ECC_DATA``. AXI stays legal throughout. Every burst already issued on AW
gets exactly ``AWLEN + 1`` beats with ``WLAST`` on the last. The W side
takes the source and beat count of each issued burst from its W order
entry, or, when that entry is damaged, from the issued burst ledger, a copy
that is written at the issue, carries SECDED of its own and is out of reach
of the damaged entry. A double-bit error in a ledger entry is a damaged
queue entry as well, with the same outcome, and the W side then takes the
burst from its W order entry and the response from its response order
entry, which are checked on their own. A single-bit error in a ledger entry
is counted once, in the record of the frame whose burst the entry
describes. Every response is collected. A frame whose record burst has already
been issued keeps that record as issued, with the aborted and recovery bits
and ``ECC_DATA`` added while its beats are still to be sent.

The response-order entry of a record burst is read when the record's own
response arrives, after every beat of the record has been sent. A correction
in it is counted in the record of the next frame in descriptor order, as
stated above. A double-bit error in it leaves the record as written, because
the frame's planes, statistics block and record were all sent and the entry
carries nothing of them, and it aborts every later frame held in the DMA as
any other damaged queue entry does.

Temporal noise reduction
------------------------

The noise filter sits between the colour unit and the DMA and blends every
output sample with the same sample of a reference frame, which is the
previous frame's output as the DMA wrote it, read back over the read
channels of the memory port. Its arithmetic, streams and read order are
given in :doc:`tnr`. With ``TNR_CTRL.ENABLE`` clear (the reset value), or
for a frame without a usable reference, every output sample equals its
input and no read is issued, so the block writes the frames it wrote before
the filter existed, bit for bit.

Output sets
~~~~~~~~~~~

The DMA has two sets of plane bases: set 0 (``Y_BASE``, ``UV_BASE``) and set
1 (``Y_BASE2``, ``UV_BASE2``). With ``DMA_CTRL.ALTERNATE`` clear every frame
writes set 0. With it set, a frame with an even frame count writes set 0 and
a frame with an odd frame count writes set 1, so frame ``n`` reads frame
``n - 1`` from the set that frame ``n`` does not write. Strides, format and
geometry are shared by both sets. The two sets must not overlap, which the
block does not check. The statistics block and the records keep their single
bases.

Reference rule
~~~~~~~~~~~~~~

At the grant of frame ``n`` the block decides whether the frame is filtered.
Frame ``n`` has a usable reference only if all of these hold:

* ``TNR_CTRL.ENABLE`` and ``DMA_CTRL.ALTERNATE`` are set in the frame's
  committed set;
* frame ``n - 1`` was granted with ``DMA_CTRL.ALTERNATE`` set, with the same
  width, height, format, strides and both base sets, and no start, stop,
  recovery or block reset came between the two grants;
* frame ``n - 1`` left the pixel units with a normal end (not malformed,
  not aborted by a bus error and not cut by a recovery);
* no error response or overdue response of frame ``n - 1`` is known at the
  grant of frame ``n``, and frame ``n - 1``'s record does not say reference
  failed;
* both frames are live frames, or frame ``n`` is the second frame of a test
  sequence and frame ``n - 1`` the first frame of the same sequence.

Otherwise the frame reads nothing and passes through. The first frame after a
start, a recovery, a frame abort, a change of any of those registers by a
commit, or the switch-on of ``ALTERNATE``, therefore has no reference,
and neither has a test frame that opens a sequence or the first live frame
after a test sequence. Record word 0x18 bit 30 (reference used) is set for
every frame that was granted with a usable reference.

Reference reads
~~~~~~~~~~~~~~~

A filtered frame reads every row of both planes of frame ``n - 1`` once, in
row order within each plane, in bursts of at most 16 beats that cross no
4 KB boundary and no row end, with at most 16 bursts outstanding (issued on
AR and not yet ended by the last beat). The read channel has ID 0 and INCR
bursts of 16-byte beats. ``arvalid`` and its payload stay stable until
accepted. ``rready`` is high in every cycle out of reset, because the block
reserves room for every beat of a burst before it issues the burst.
``m_axi_rvalid``, ``m_axi_rdata``, ``m_axi_rresp`` and ``m_axi_rlast`` are
registered at the port, so a beat is acted on one cycle after it is taken.

AXI orders a read after a write only once the write has been answered, so
the DMA counts, per plane, the rows of frame ``n - 1`` from the top whose
every burst has been answered OKAY, and the block issues the first burst of
a reference row only once that row is counted. A row with an error response
is never counted. A read therefore never overtakes a write of the same
buffer, and with long write responses and short blanking a filtered frame
waits at its first uncounted reference row, holding back the pipeline; the
elastic buffer absorbs the wait within the blanking given below.

The block computes the CRC-32 of each reference plane over the bytes that it
reads, in the order and over the bytes of the plane CRC of `Plane layouts`_,
and compares it with the CRC that the DMA computed when it wrote frame
``n - 1``. A difference raises ``REF_CRC`` and sets record word 0x18 bit 31
(reference failed) in frame ``n``'s record. The frame is not aborted: its
planes were already filtered against the data read, and the next frame has
no reference.

After reset, and after a ``READ_ORDER`` fault, the block issues no read until
``rvalid`` has stayed low for ``RESP_LIMIT`` consecutive cycles, counted from
the cycle in which no address is presented any more, and takes and drops
every beat until then. An address already presented is held until taken, as
AXI requires, so every beat of a read issued before the reset or the fault
falls inside this wait. An address may still be presented first in the cycle
after the faulty beat is taken, and none later. Its beats fall inside the
wait. The wait counts against ``RESP_LIMIT`` of the set in use, so a commit
changes it from the next grant, also during a wait.

Reference faults
~~~~~~~~~~~~~~~~

==========================================  ===========  ===================================
event                                       fault        outcome
==========================================  ===========  ===================================
SLVERR or DECERR on a reference beat        BUS_ERROR    frame aborted, record aborted and
                                                         bus error; the block issues no
                                                         further read for the frame and
                                                         takes every beat already asked for
no beat for ``RESP_LIMIT`` cycles while a   BUS_TIMEOUT  frame aborted, record aborted and
read is outstanding                                      bus error, then the quiet wait
reference CRC differs                       REF_CRC      record reference failed, frame not
                                                         aborted, next frame has no
                                                         reference
``rlast`` on the wrong beat, or a beat      READ_ORDER   recovery, then the quiet wait
with nothing outstanding
single-bit error in a filter RAM or FIFO    none         corrected and counted in the record
                                                         of the frame in the pixel units
double-bit error in a filter RAM or FIFO    ECC_DATA     recovery
==========================================  ===========  ===================================

A frame abort of frame ``n`` on a read fault flushes the pixel units, lets
the DMA complete the bursts it already issued for the frame and write its
record, and drops input beats up to the next SOF in the buffer, as an abort
on a write error does.

Where reads, writes and aborts meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================================================  ===============================================
case                                                outcome
==================================================  ===============================================
frame ``n`` reads a row of frame ``n - 1`` whose    the read waits until every burst of the row is
writes are not yet answered                         answered OKAY
an error response to a write of frame ``n - 1``     the row is never counted; frame ``n`` has no
known before frame ``n``'s grant                    reference
an error response to a write of frame ``n - 1``     frame ``n - 1`` is aborted as usual, and frame
while frame ``n``, filtered against it, is in the   ``n`` is aborted too (record aborted and bus
pixel units                                         error); frame ``n + 1`` has no reference
frame ``n + 1`` writes the set that frame ``n``     cannot happen: frame ``n + 1`` is granted only
read                                                after frame ``n`` has left the pixel units, and
                                                    frame ``n`` has read all of its reference by
                                                    then
a frame abort or a recovery with reads              every issued burst still takes exactly its
outstanding                                         beats, which are dropped; the next filtered
                                                    frame issues no read until none is outstanding
a reset with reads outstanding                      their beats are dropped in the quiet wait after
                                                    the reset, without a fault
a byte of frame ``n - 1`` changed in memory         ``REF_CRC`` at the end of frame ``n``'s
before frame ``n`` reads it                         reference, record reference failed
==================================================  ===============================================

Blanking with the filter on
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A filtered frame leaves the pipeline one row later than it enters it, so
with ``TNR_CTRL.ENABLE`` set the gap between frames given in `Sensor input`_
grows by ``W/2 + 16`` clocks plus the memory's read latency (cycles from the
address of the first reference burst to its first beat).

A filtered frame reads each row of the previous frame about one frame period
after that row was written, and only once its writes are answered. The write
response time plus the read latency must therefore stay well below the frame
period (``H (W/2 + 3)`` clocks plus the gap); when they do not, the reads
wait, the pipeline holds the input back and the elastic buffer absorbs the
wait only as far as its room allows. At 64x16 frames with the minimum gap
and 300-cycle reads, write responses of 1,000 cycles keep the buffer below
half full, and 1,500 cycles overflow it.

After reset and after a ``READ_ORDER`` fault the read port stays quiet for
``RESP_LIMIT`` cycles (see `Reference reads`_), and a filtered frame
granted in that time waits for the wait to end. At the reset value of
``RESP_LIMIT`` (65,535 cycles, about 0.2 ms) this is far shorter than a
frame at full rate, but with small frames and short gaps you must program
``RESP_LIMIT`` below the time between frames.

APB4 slave
----------

The APB slave drives ``prdata``, ``pready`` and ``pslverr`` from flops. An
access acts in its first cycle without a wait, counted from the first cycle
of the access phase (``penable`` high). A write completes in the cycle after
the one in which it acts, and a read one cycle later still, so without waits
every write completes in the second cycle of the access phase and every read
in the third. This holds for direct registers, configuration registers and
tables alike, and for accesses that end in PSLVERR.

An access waits, with ``pready`` low, in these cases:

* a configuration register access while the hardware pass after reset writes
  the register RAMs, which takes the first 212 cycles after reset;
* a table access while the block owns the table RAMs: during the hardware
  pass after reset (``STATUS.INIT_BUSY``), during each of the two passes of
  a commit, at most 300 cycles each (reads only, because writes end in
  PSLVERR at once), during the repair pass of a
  recovery and during the restore pass of a table backup;
* a write to ``CTRL`` that sets ``COMMIT`` or ``START`` while
  ``STATUS.INIT_BUSY`` is set, so no accepted write is ever overwritten by the
  hardware pass.

Direct registers never wait. A read of a direct register returns the value in
the cycle before the one that completes it. A read of a configuration register
or a table word returns the word as stored when the read acts.

A write takes effect as follows, where the completing cycle is the one with
``pready`` high:

=====================================  ========================================
write                                  effect
=====================================  ========================================
``CTRL.START``, ``STOP``, ``TEST``     one-cycle request to the safety manager
                                       in the completing cycle
``WDG_SERVICE``                        watchdog service in the completing cycle
W1C of ``IRQ_STATUS`` and              bits cleared in the completing cycle
``FAULT_STATUS``
``CTRL.COMMIT``                        ``STATUS.BUSY`` set from the cycle after
                                       the completing cycle
``IRQ_ENABLE``, ``INJ_CTRL``           new value from the cycle after the
                                       completing cycle
configuration register, table word     stored when the write acts, one cycle
                                       before the completing cycle
=====================================  ========================================

``pslverr`` is set with ``pready`` in each of these cases, and the access has
no effect:

* an address that is not in the register map;
* ``pstrb`` other than ``4'b1111`` on a write;
* a write to a read-only register;
* a write to a configuration register or a table word while ``STATUS.BUSY``
  is set (a commit is pending or running);
* a write to a locked register while the committed ``LOCK`` bit is set;
* a write to ``CTRL`` with ``START`` or ``TEST`` set before any commit has
  completed;
* a write to ``INJ_CTRL`` with ``ARM`` set, ``KIND`` 0 or 1, a ``TARGET``
  listed in `Fault injection`_ and a last flipped bit (``BIT``, or ``BIT + 1``
  for ``KIND`` 1) at or above the codeword width of that target;
* a write to ``INJ_CTRL`` with ``ARM`` set, ``KIND`` 2, a ``TARGET`` from 0
  to 9 and a ``BIT`` at or above the width of that counter copy (32 for
  ``TARGET`` 0 and 1, 12 for 2 to 9).

Reads of write-only registers return 0 without error.

Register map
------------

Registers are 32 bits wide. There are two kinds. Direct registers (control,
status, interrupts, faults, watchdog service and fault injection) act at once.
Configuration registers are staged: the host writes a working copy, a commit
copies the working set into the committed set, and the units read only the
committed set, which changes at a frame grant. A read of a configuration
register returns the working copy. Every stored register carries 7 SECDED
check bits. Bits not listed read as 0 and are ignored on write.

Direct registers
~~~~~~~~~~~~~~~~

======  ==============  ====  ================================================
offset  name            type  fields
======  ==============  ====  ================================================
0x000   ID              RO    0x4B4C5449
0x004   CTRL            WO    [0] START, [1] STOP, [2] COMMIT, [3] TEST
0x008   STATUS          RO    [0] RUNNING, [1] BUSY (commit pending or
                              running), [2] COMMITTED (a commit has completed
                              since reset), [3] INIT_BUSY, [4] LOCKED,
                              [5] RECOVERING, [6] FRAME_ACTIVE, [7]
                              COMMIT_FAILED (the last commit was cancelled),
                              [8] TEST_PENDING, [9] TEST_RUNNING (sensor
                              input is dropped for a test frame)
0x00C   FRAME_COUNT     RO    frames granted since reset
0x010   CORR_COUNT      RO    single-bit errors corrected since reset,
                              saturating
0x014   IRQ_STATUS      W1C   [0] FRAME_DONE, [1] FRAME_ABORTED, [2] FAULT,
                              [3] COMMIT_DONE, [4] COMMIT_FAILED
0x018   IRQ_ENABLE      RW    same bits as IRQ_STATUS
0x020   FAULT_STATUS    W1C   sticky fault bits, see `Faults`_
0x024   TEST_DROPPED    RO    sensor beats dropped for test frames since
                              reset, saturating
0x028   WDG_SERVICE     WO    write 0x5AA5C33C to service the watchdog
0x030   INJ_CTRL        RW    [0] ARM, [2:1] KIND (0 single-bit flip, 1
                              double-bit flip, 2 counter upset, 3 forced
                              timeout), [15:8] TARGET, [23:16] BIT; ARM
                              clears when the injection has been applied
======  ==============  ====  ================================================

Injection targets (``INJ_CTRL.TARGET``) are listed in `Fault injection`_.
``IRQ_STATUS.FAULT`` is set when a fault status bit that is
not masked by ``FAULT_IRQ_MASK`` is set. ``irq`` is high while
``IRQ_STATUS & IRQ_ENABLE`` is not zero.

Configuration registers
~~~~~~~~~~~~~~~~~~~~~~~

Locked registers (marked L) become read-only once a commit has made ``LOCK``
part of the committed set, and stay so until reset. Where a register or table
is given per colour channel ``c`` (R, Gr, Gb, B), Gr is the green in a row
with red, Gb the green in a row with blue.

======  ===============  ============================================  ===========
offset  name             fields                                        reset
======  ===============  ============================================  ===========
0x100   FRAME_SIZE (L)   [11:0] width W, [27:16] height H              0x0010_0040
0x104   BAYER            [1:0] phase: 0 RGGB, 1 GRBG, 2 GBRG, 3 BGGR   0
0x108   TEST_FRAME       [1:0] pattern of the test frame               0
0x110   DEC_KNEE_A[k]    at 0x110 + 8k, k = 0..15: [11:0] x,           see below
                         [31:16] slope (unsigned, 8 fraction bits)
0x114   DEC_KNEE_B[k]    at 0x114 + 8k: [19:0] y                       see below
0x190   BLACK[i]         at 0x190 + 4i, i = 2 x row parity + column    0
                         parity: [19:0] black level
0x1A0   DPC              [19:0] threshold, [31] enable                 0
0x200   SHD_CTRL         [0] shading enable                            0
0x204   SHD_CELL_X       [7:0] cell width, [31:16] x step              0x8000_0002
0x208   SHD_CELL_Y       [7:0] cell height, [31:16] y step             0x8000_0002
0x210   WB_GAIN[c]       at 0x210 + 4c, c = R, Gr, Gb, B:              0x1000
                         [15:0] gain (12 fraction bits)
0x220   CMP_KNEE_A[k]    at 0x220 + 8k: [19:0] x                       see below
0x224   CMP_KNEE_B[k]    at 0x224 + 8k: [13:0] y, [31:16] slope        see below
                         (12 fraction bits)
0x300   GRN_RATIO        [11:0] R (8 fraction bits)                    see green
0x304   GRN_T1           [19:0] T1                                     see green
0x308   GRN_T2           [19:0] T2                                     see green
0x30C   GRN_DE           [19:0] De                                     see green
0x340   CD_RATIO         [11:0] R (8 fraction bits)                    0x180
0x344   CD_T1            [19:0] T1                                     0x400
0x348   CD_T2            [19:0] T2                                     0x2000
0x34C   CD_DE            [19:0] De                                     0x400
0x400   CCM[n]           at 0x400 + 4n, n = 3 x row + column:          0x1000 on
                         [15:0] signed coefficient (12 fraction bits)  the diagonal
0x424   OFFSET[c]        at 0x424 + 4c, c = R, G, B: [14:0] signed     0
0x430   COLOR_CTRL       [0] gamma enable, [1] full range              0x2
0x500   STATS_ZONE       [7:0] zone width, [15:8] zone height          0x0101
0x504   STATS_CLIP       [13:0] clip level                             0x3FFF
0x600   Y_BASE_LO        [31:4] address bits [31:4]                    0
0x604   Y_BASE_HI        [7:0] address bits [39:32]                    0
0x608   UV_BASE_LO       as Y_BASE_LO                                  0
0x60C   UV_BASE_HI       as Y_BASE_HI                                  0
0x610   Y_STRIDE         [15:4] stride bits [15:4] (bytes)             0
0x614   UV_STRIDE        [15:4] stride bits [15:4] (bytes)             0
0x618   STATS_BASE_LO    [31:4] address bits [31:4]                    0
0x61C   STATS_BASE_HI    [7:0] address bits [39:32]                    0
0x620   META_BASE_LO     [31:5] address bits [31:5]                    0
0x624   META_BASE_HI     [7:0] address bits [39:32]                    0
0x628   DMA_CTRL         [0] format: 0 NV12, 1 P010, [1] STATS,        0
                         [2] ALTERNATE (base sets by frame count
                         parity)
0x62C   RESP_LIMIT (L)   [15:0] write response limit in cycles         0xFFFF
0x630   EXPECT_Y (L)     expected Y plane CRC-32 of a test frame       0
0x634   EXPECT_UV (L)    expected UV plane CRC-32 of a test frame      0
0x638   EXPECT_STATS     expected statistics block CRC-32 of a test    0
        (L)              frame
0x640   Y_BASE2_LO       second set: as Y_BASE_LO                      0
0x644   Y_BASE2_HI       second set: as Y_BASE_HI                      0
0x648   UV_BASE2_LO      second set: as UV_BASE_LO                     0
0x64C   UV_BASE2_HI      second set: as UV_BASE_HI                     0
0x700   WDG_CTRL (L)     [0] watchdog enable                           0
0x704   WDG_OPEN (L)     [23:0] a service d cycles after the previous  0
                         one is early for d <= WDG_OPEN
0x708   WDG_CLOSE (L)    [23:0] a service is in time up to d =         0xFF_FFFF
                         WDG_CLOSE + 1, and WATCHDOG is raised
                         WDG_CLOSE + 1 cycles after the last service
0x70C   PROGRESS (L)     [23:0] frame progress limit in cycles,        0
                         0 disables
0x710   PAIR_MASK (L)    [15:0] fault bits kept off the fault pair     0
0x714   FAULT_IRQ_MASK   [15:0] fault bits kept off IRQ_STATUS.FAULT   0
        (L)
0x718   LOCK (L)         [0] lock                                      0
0x800   HDR_CTRL (L)     [1:0] EXPOSURES, exposure count E (0 counts   0x1
                         as 1)
0x804   HDR_SAT          [11:0] saturation level of exposure 0,        0x0FFF_0FFF
                         [27:16] of exposure 1
0x808   HDR_RATIO1       [16:0] exposure ratio of exposure 1 to        0x100
                         exposure 0 (8 fraction bits)
0x80C   HDR_RATIO2       [16:0] exposure ratio of exposure 2 to        0x100
                         exposure 0 (8 fraction bits)
0x810   HDR_BLEND[s]     at 0x810 + 8s, s = 0, 1: [11:0] low,          0x0C00_0800
                         [27:16] high threshold of step s
0x814   HDR_SLOPE[s]     at 0x814 + 8s: [16:0] slope of step s         0x40
0x820   HDR_BLACK[e]     at 0x820 + 8e, e = 0..2: [11:0] black level   0
                         of phase 0, [27:16] of phase 1
0x824   HDR_BLACK_B[e]   at 0x824 + 8e: [11:0] black level of phase    0
                         2, [27:16] of phase 3
0x900   TONE_CTRL        [8:0] STRENGTH (256 is full), [20:16] ALPHA   0x0010_0000
0x904   TONE_WEIGHT      [7:0] R, [15:8] G, [23:16] B luma weight      0x0040_4040
0x908   TONE_ZONE_X      [5:0] zone columns, [15:8] zone width in      0x2000_0401
                         quads, [31:16] x step
0x90C   TONE_ZONE_Y      [4:0] zone rows, [15:8] zone height in        0x2000_0401
                         quads, [31:16] y step
0x910   TONE_STEP_LAST   [15:0] x step, [31:16] y step of the last     0x2000_2000
                         node interval
0x914   TONE_LIMIT       [14:0] boost, [30:16] cut (1/4,096 stop)      0x4000_4000
0x918   TONE_RECIP[a]    at 0x918 + 4a, a = 0..3: [15:0] mantissa,     0x0017_8000
                         [21:16] shift of zone-area class a
0x928   TONE_RANGE[n]    at 0x928 + 4n, n = 0..4: range weights 4n     0xFFFF_FFFF,
                         to 4n + 3 in bytes 0 to 3 (entry 16 in        0xFF at n = 4
                         [7:0] of n = 4)
0x93C   TONE_CURVE[j]    at 0x93C + 4j, j = 0..32: [18:0] target log   10,240 j
                         luma at 0.625 j stops (1/16,384 stop)
0x9C0   EXPECT_Y2 (L)    expected Y plane CRC-32 of the second test    0
                         frame
0x9C4   EXPECT_UV2 (L)   expected UV plane CRC-32 of the second test   0
                         frame
0x9C8   EXPECT_STATS2    expected statistics block CRC-32 of the       0
        (L)              second test frame
0xA00   TNR_CTRL         [0] ENABLE, [1] CHROMA (chroma filtered),     0
                         [6:4] SHIFT
0xA04   TNR_LUMA[n]      at 0xA04 + 4n, n = 0..8: [8:0] luma weight    0x0100_0100,
                         2n, [24:16] weight 2n + 1 (entry 16 in        0x100 at
                         [8:0] of n = 8)                               n = 8
0xA28   TNR_CHROMA[n]    at 0xA28 + 4n, n = 0..8: chroma weights, as   as TNR_LUMA
                         TNR_LUMA
======  ===============  ============================================  ===========

The reset curves are the identity: decompanding knee 0 is (x 0, y 0, slope
0x0100) and knees 1 to 15 are (x 0xFFF, y 0xFFF, slope 0x0100); compression
knee 0 is (x 0, y 0, slope 0x0040) and knees 1 to 15 are (x 0xFFFFF, y
0x3FFF, slope 0x0040). The compression curve belongs to the tone unit (see
:doc:`tone`), which applies it after its gains. The tone registers at reset
keep the gain at 1.0 (strength 0) and hold one zone, an identity target
curve and flat range weights.

Tables
~~~~~~

The two tables are written by the host into their staging copies and reach
the units with a commit, like the configuration registers. A read returns the
staging copy.

=============  ===============  =============================================
offset         table            word content
=============  ===============  =============================================
0x4000 + 4a    shading grid     a = 576 c + w, c = R, Gr, Gb, B, w = 0..544:
                                [14:0] gain of grid point 2w, [29:15] gain of
                                point 2w + 1, point p = 33 gy + gx (12
                                fraction bits); point 1089 is unused
0x8000 + 4w    gamma LUT        w = 0..511: [11:0] entry 2w, [23:12] entry
                                2w + 1
=============  ===============  =============================================

Words ``576c + 545`` to ``576c + 575`` are not mapped. After reset the
hardware pass fills the shading grid with 0x1000 (unity gain) and the gamma
LUT with the identity (entry i is 4i).

Commit
------

Writing ``CTRL.COMMIT`` sets ``STATUS.BUSY``. From then until the commit ends,
configuration and table writes end in PSLVERR, so the set that is committed
is the staging content at the time of the ``COMMIT`` write. The commit then
runs two passes. The stage pass starts at once, also while a frame is in
flight, and copies the working registers and the table staging word by word
through the SECDED decoder into the backup. A double-bit error in any staging
word cancels the commit: the committed set stays in force,
``STATUS.COMMIT_FAILED`` and ``IRQ_STATUS.COMMIT_FAILED`` are set and the
``ECC_STAGING`` fault is raised. After a clean stage pass the apply pass is
taken when the pipeline is idle at a frame boundary: at once if no frame is
in flight, otherwise after the drain of the current frame. It writes the new
tables into the active copies and the committed set, and at the next grant
the shadow registers take the new values in one cycle. Each pass takes at
most 300 cycles. A commit whose ``COMMIT`` write completes at least 300
cycles before the drain ends therefore holds the next frame for at most 300
cycles after the drain, and with no frame in flight a commit ends at most
600 cycles after the write. ``STATUS.COMMITTED`` and
``IRQ_STATUS.COMMIT_DONE`` are set at its end. Configuration register reads
are served during a commit. Each one can hold up the register part of a pass
for a cycle, which stays inside these bounds.

A word in the working set that takes a double-bit error cannot be read back
correctly and must be rewritten by the host. A locked working register is
instead repaired from the committed set, because the host cannot rewrite it.

Where requests meet
~~~~~~~~~~~~~~~~~~~

======================================  =======================================
requests on one word or resource        outcome
======================================  =======================================
APB write and scrub write on one        the APB write is stored; the scrub
working register or table word          write is dropped, also when the
                                        scrubber read the word before the APB
                                        write
APB read and a commit pass or the       the APB read takes the working RAM;
scrubber on the working RAM             the pass or the scrubber waits
APB write and commit copy               cannot meet: the write ends in PSLVERR
Scrub and commit copy on one word       cannot meet: a commit pass starts
                                        only between scrub steps, and the
                                        scrubber pauses during the stage and
                                        apply passes
Shadow load at a grant and scrub write  the shadow load is stored
on one shadow word
Host clear (W1C) and a new fault on     the bit stays set (the clear acts in
one FAULT_STATUS or IRQ_STATUS bit      the completing cycle of the write)
Two faults in one cycle                 both bits are set; the fault pair and
                                        the record show both
START and STOP in one write             STOP wins
TEST and STOP in one write              STOP wins; the write never ends in
                                        PSLVERR
INJ_CTRL write and the clear of ARM by  the write is stored, and the request
an applied injection in the completing  it arms is applied to the next write
cycle of the write                      of its target
A corrected error outside the DMA and   counted in the granted frame's record
a grant in one cycle
A corrected error outside the DMA and   counted in the record of the next frame
a frame end in one cycle                granted; one corrected a cycle earlier
                                        is counted in the ending frame's record
COMMIT and START in one write           the commit is taken first; START is
                                        accepted if a commit has completed
                                        before, otherwise the write ends in
                                        PSLVERR and neither takes effect
======================================  =======================================

Scrub laps
~~~~~~~~~~

The register block scrubs the register sets and both tables while no pass
owns them. A host access that takes a scrubbed RAM delays its scrubber, and
so does a word that must be written back. The register scrubber loses at
most a cycle for every configuration register access, and a table scrubber
repeats the step in which the host reads or writes its table. Because a
write takes three cycles (the setup phase and two access cycles) and a read
four, the most traffic that APB4 allows is a write in every third cycle to
the configuration registers or to one table. The laps below are counted from one visit of a
word to the next.

=============  ==========================  ========  =========  ========  ====
scrubber       stores it walks             lap, no   lap, most  L, no     L
                                           traffic   traffic    traffic
=============  ==========================  ========  =========  ========  ====
register       slots 0 to 211 of the       424       636        425       637
               working, backup, reserve
               and shadow sets
shading table  8 staging and 8 backup      273       819        274       818
               banks, 273 addresses
gamma table    2 staging and 2 backup      256       768        257       767
               banks, 256 addresses
=============  ==========================  ========  =========  ========  ====

A working register or table staging word that an APB write stores with an
injected flip is found by cycle *t* + *L*, where *t* is the completing cycle
of that write (``pready`` high). Found means that the register block reports
the double-bit error (``ECC_STAGING``) or the corrected single-bit error to
the fault collector. The last column holds for any mix of APB traffic, the
column before it when the write is the only access to the scrubbed RAM. Every
other word that must be written back in the same lap adds one cycle.

The register scrubber stops during the stage and apply passes of a commit,
and a recovery repair replaces it with a repair walk over every slot. Both
read every working word, so a commit or repair that starts before the word
is found finds it itself, at the latest by its own end. The walk then starts
again at slot 211 after a commit, and at slot 0 after a repair or a cancelled
commit.

The table scrubbers stop while a pass of a commit (its stage and apply passes
count as two passes), a recovery repair or a restore pass of a table backup
runs, and resume at the address where they stopped. Each
such pass adds its length, from the cycle in which it starts to the cycle in
which it ends, and 3 cycles to *L*.

Frame control
-------------

Stopped state
~~~~~~~~~~~~~

Reset leaves the block stopped. While stopped the ingress keeps
``s_axis_tready`` high and drops every beat without raising a fault, and the
block writes nothing to memory. The host programs the registers and tables,
commits and writes ``CTRL.START``. The ingress then waits for the first SOF
that arrives at its input after the start. ``CTRL.STOP`` lets the frame in
flight finish and then stops; beats of later frames are dropped.

Grant
~~~~~

A new SOF is held at the head of the elastic buffer until the sequencer
grants it. The grant is given when every pixel unit has emitted the previous
frame, the DMA has read out the statistics bank that the new frame will fill,
and any commit is done. At the grant the shadow registers take the committed
values in one cycle, the frame count advances and a frame descriptor (frame
count, addresses, strides and format) is queued to the DMA. Every unit
therefore sees exactly one configuration per frame.

Frame end
~~~~~~~~~

When the last pixel of a frame has passed the colour unit, the frame's
corrected-error count, fault flags and status are queued for the DMA, which
writes them in the frame's record after its last plane and statistics burst
has been answered. ``IRQ_STATUS.FRAME_DONE`` is set when a record without
the aborted bit has been written and answered, ``FRAME_ABORTED`` when one
with it has.

Frame abort
~~~~~~~~~~~

A malformed frame or a SLVERR or DECERR response aborts the frame. The pixel
units are flushed, the DMA stops issuing bursts for that frame, sends the data
of every burst whose address it has issued, collects every response and
writes the record with the aborted bit. The ingress drops beats up to the
next SOF in the buffer. A frame aborted before its data reaches the DMA still
gets its own record, because the DMA works from the descriptors queued at
each grant.

Recovery
~~~~~~~~

Recovery is started by an elastic buffer overflow, a double-bit error in a
line buffer, FIFO, elastic buffer, shadow register or active table, a
progress timeout or a counter mismatch. It flushes every pixel unit in one
cycle, empties the elastic buffer, aborts the frame in flight at the DMA
(a double-bit error in a DMA store has already aborted the frame of the word
as well, see `Corrections and errors in the record`_), repairs the
committed set from the backup where needed and has the ingress wait for the
first SOF that arrives at its input after the flush. ``STATUS.RECOVERING`` is
set meanwhile. Recovery returns to run within a bound given in the safety
manager's specification, plus the wait for that SOF. The frame behind the
second SOF after any single fault is bit-exact.

Known-answer test frame
~~~~~~~~~~~~~~~~~~~~~~~

A test frame checks the whole path from the input checker to memory without
a sensor. Writing ``CTRL.TEST`` sets ``STATUS.TEST_PENDING``. The request is
served while the block is running, at the first cycle in which a grant could
be given if a SOF were waiting: no frame in flight, every unit idle, no
commit and no recovery. In that cycle the committed set is loaded into
the units, as at a grant, and no commit is taken from then until the grant of the last frame of the
test sequence, so every frame of the sequence is generated and checked
with the configuration committed when the request was served. The ingress then
empties the elastic buffer and feeds it, in place of the sensor, with one
frame of the committed geometry, Bayer phase and ``TEST_FRAME`` pattern
(``STATUS.TEST_RUNNING``). It emits one beat a cycle, with
``tuser[0]`` on the first beat, ``tlast`` on the last beat of each line and
16 idle cycles after each line. It pauses while the elastic buffer is
within one pair of full, so a late grant never overflows the buffer. The
frame is granted and processed like a
sensor frame and gets its own frame count, descriptor and record, with
status bit 5 set.

Sensor beats that arrive from the start of the test frame until the first
sensor SOF with index 0 after the test frame has ended in the pipeline (its record queued
for the DMA, whether or not it was aborted) are dropped without a fault and
counted in ``TEST_DROPPED``. The beats that were in the elastic buffer at the
start are discarded uncounted. Sensor frames resume at that SOF, which then
meets an idle pipeline, so no sensor frame waits at the buffer head for the
test frame's drain. While a frame is in flight the
request waits for its end, so with the sensor streaming the test frame
replaces the sensor frame that follows. A second ``TEST`` while a request
is pending has no effect, and one written while a test sequence runs is
served after the sequence. ``STOP`` cancels a pending request.

The record of a test frame is checked in the DMA before it is written. If
``DMA_CTRL.STATS`` is clear, the CRCs of the two planes are compared with
``EXPECT_Y`` and ``EXPECT_UV``. If it is set, the statistics block's CRC is
also compared with ``EXPECT_STATS``. A difference sets status bit 6 and
raises the ``TEST_FRAME`` fault, which is not of the recovery class. An
aborted test frame also has status bit 6 set, but raises no ``TEST_FRAME``
fault, because the fault that aborted it has already been raised. The
``TEST_FRAME`` fault concerns the test frame alone: it keeps that frame from
clearing the fault pair, and a clean frame granted after the test frame
clears the pair as usual (see `Fault pair`_).

Pixel ``(x, y)`` of the test frame has the 12-bit value given by
``TEST_FRAME``:

=======  ==========  ==========================================================
pattern  name        value
=======  ==========  ==========================================================
0        bars        eight vertical bars of width ``W/8``, left to right white,
                     yellow, cyan, green, magenta, red, blue and black; a
                     pixel is 0xFFF when its bar contains the colour of its
                     CFA site (R, G for both greens, or B) and 0 otherwise
1        ramp        ``(67 x + 131 y) mod 4096``
2        LFSR        the low 12 bits of a 16-bit Galois LFSR with feedback
                     0xB400, which holds 0xACE1 at pixel (0, 0) and steps
                     once per pixel in raster order, ``s' = (s >> 1) xor
                     (0xB400 if s is odd else 0)``
3        checker     0xFFF when ``((x >> 3) xor (y >> 3))`` is odd, else 0
=======  ==========  ==========================================================

With ``E`` greater than 1 the test frame is a staggered frame of ``E``
exposures, so the start-up check covers the merge. Pixel ``(x, y)`` of
exposure ``e`` has the value of pixel ``((x - e) mod W, y)`` of the pattern
above, so each exposure is the pattern shifted right by its index. The
generator sends its lines in slots ``t = 0, 1, ...``: in slot ``t`` it sends
line ``t - 2e`` of each exposure ``e`` in index order, where that line
exists, each line followed by 16 idle cycles. Each exposure is therefore two
lines behind the one before, and the frame passes the stagger rules at every
width. The merge uses the committed HDR registers.

With ``TONE_CTRL.STRENGTH`` above 0, or with ``TNR_CTRL.ENABLE`` and
``DMA_CTRL.ALTERNATE`` both set, the request sends a sequence of two such
frames, so the start-up check covers the tone unit's gain path and the
noise filter's read path: the second frame is filtered against the first
one's output as read back from memory (see `Reference rule`_). The
tone grid is made not valid when the sequence starts, so the first frame
is mapped with gain 1.0 and builds a grid, and the second frame is mapped
with that grid at the programmed strength. Each frame is granted and
recorded as a test frame. The first is checked against ``EXPECT_Y``,
``EXPECT_UV`` and ``EXPECT_STATS``, the second against ``EXPECT_Y2``,
``EXPECT_UV2`` and ``EXPECT_STATS2``. The generator sends the second frame
right after the first, and the sequence ends when the second frame has
ended in the pipeline. The grid is made not valid again at that end, so a
test pattern never steers a live frame. A recovery during the sequence, or a
``STOP`` that takes effect during it (after the frame in flight has ended),
ends it, and no second frame is sent after it. A ``START`` written before
such a ``STOP`` has taken effect cancels the stop, and the sequence goes on. Sensor beats are
dropped until the sequence has ended, as for a single test frame.

A ``START`` written while a frame is in flight, in a test sequence or not,
leaves that frame's tone pass alone. The frame is mapped to its end with the
grid it was granted, and the next frame is mapped with the grid that its pass
built (record word 0x04 bit 7 set, its frame count in bits [31:8]). This
holds while the pass is still being built and after it is complete, while
the frame drains from the units behind the tone unit, up to the frame's end.
A ``START`` written while a test sequence runs (from the start of its first
frame to the end of its last), between its two frames included, leaves the first frame's pass alone in the same way, so the
second frame is mapped with that grid. The grid in use before the ``START``
maps no later frame.

A ``START`` written while no frame is in flight (``STATUS.FRAME_ACTIVE``
reads 0) and no test sequence runs discards the grid that the last frame
built, so the next frame is mapped with gain 1.0 (record word 0x04 bit 7
clear) and builds a new grid, as the first frame after the first ``START``
does. A frame granted in the cycle in which the ``START`` takes effect is
not yet in flight.

Fault injection
~~~~~~~~~~~~~~~

``INJ_CTRL`` arms one fault. ``KIND`` 0 and 1 flip codeword bit ``BIT`` (and
``BIT + 1`` for a double flip) of the next word written into the target after
``ARM`` is set, at the SECDED encoder in front of the store, and ``ARM``
clears when the flip has been applied. Where one write fills several RAMs at
once (the lanes of the shading grid, the copies of the gamma LUT, the two
halves of a DMA FIFO word), the flip goes into the first of them. ``BIT``
must lie inside the codeword of the target, and for a double flip so must
``BIT + 1``. A write that arms a flip beyond the codeword width in the table
below ends in PSLVERR and has no effect, so ``BIT`` runs from 0 to the width
less one for a single flip and to the width less two for a double flip. A
single flip is corrected and counted at every read of the word (the issued
burst ledger is checked once, before the first beat of its burst, so a
single flip there is counted once). A double flip raises the fault given below when the word is read, and a
recovery follows. A table word is written only by a commit, the hardware
pass after reset or a repair, so a flip armed for an active table lands in
the next of these.

======  ==========================================  =========  ==================
target  store                                       codeword   double flip raises
                                                    bits
======  ==========================================  =========  ==================
0       working register (next APB write)           39         ECC_STAGING
1       shading grid staging (next APB write)       38         ECC_STAGING
2       gamma LUT staging (next APB write)          32         ECC_STAGING
3       elastic buffer                              37         ECC_DATA
4       front-end line buffer                       48         ECC_DATA
5       green line buffer                           36         ECC_DATA
6       colour-difference pass-1 line buffer        64         ECC_DATA
7       colour-difference pass-2 line buffer        96         ECC_DATA
8       colour unit chroma row                      30         ECC_DATA
9       shading grid active copy                    38         ECC_CONFIG
10      gamma LUT active copy                       32         ECC_CONFIG
11      DMA Y plane FIFO                            72         ECC_DATA
12      DMA UV plane FIFO                           72         ECC_DATA
13      statistics zone bank                        72         ECC_DATA
14      DMA statistics FIFO                         72         ECC_DATA
15      DMA Y plane burst queue                     49         ECC_DATA
16      DMA UV plane burst queue                    49         ECC_DATA
17      DMA W order queue                           16         ECC_DATA
18      DMA response order queue                    11         ECC_DATA
19      statistics histogram flop bank (parity)     34         ECC_DATA, also for
                                                               a single flip
20      DMA issued burst ledger                     20         ECC_DATA
21      statistics histogram RAM bank               72         ECC_DATA
22      stagger store bank 0                        32         ECC_DATA
23      stagger store bank 1                        32         ECC_DATA
24      stagger store bank 2                        32         ECC_DATA
25      stagger store bank 3                        32         ECC_DATA
26      tone line buffer, RAM 0 (even rows)         64         ECC_DATA
27      tone line buffer, RAM 1 (odd rows)          64         ECC_DATA
28      tone grid bank 0                            64         ECC_DATA
29      tone grid bank 1                            64         ECC_DATA
30      noise filter line buffer                    48         ECC_DATA
31      noise filter chroma row                     62         ECC_DATA
32      noise filter luma reference FIFO            72         ECC_DATA
33      noise filter chroma reference FIFO          72         ECC_DATA
======  ==========================================  =========  ==================

The next word written into a burst queue is the entry of the next burst
closed for that plane, and into the W order and response order queues and
the issued burst ledger the entry of the next burst issued, of any source. The next word written into
the histogram counting bank is the bin updated by the next pixel that enters
the histogram. The next word written into the histogram RAM bank is the
next word of a histogram move, and the flip goes into its first codeword
(bits [71:0]). Armed while no move runs, it lands in word 0 (bins 0 and 1
and their check bits), which the DMA reads as block word 192. The next word written into a stagger store bank is the next pixel
pair of a longer exposure that the merge unit stores there (see :doc:`hdr`
for which bank holds which rows), and every beat of the last exposure that
merges with the word reads it again, so a single flip there is corrected and
counted at each of those reads. The next word written into a tone line-buffer RAM is the next pair of its row parity
that the tone unit stores, and into a tone grid bank the next node that the
tone unit builds into it. A node is read twice in every frame that its bank
maps while the grid is valid and its zones tile the frame (see :doc:`tone`), so a single flip there is
counted at each of those reads, and a double flip in the bank in use also
makes the grid not valid. Because the bins carry parity and not SECDED, a single flip
there is found and not corrected, and it raises ``ECC_DATA`` as a double
flip does.

``KIND`` 2 and 3 (counter upsets and forced timeouts) are described in the
safety manager's specification. A counter upset flips bit ``BIT`` of a
frame counter copy (``TARGET`` 0 and 1, 32 bits), of a line counter copy
(``TARGET`` 2 and 3, 12 bits) or of a copy of an exposure line counter of
the merge unit (``TARGET`` 4 + e for copy A and 7 + e for copy B of
exposure e, 12 bits). The copies of all three exposure line counters exist
at every exposure count. The counter of an exposure at or above ``E`` stays
0, so an upset of one of its copies is applied, ``ARM`` clears, and
``COUNTER`` is raised and a recovery started as for any other copy. A write that arms a counter upset of one of
these targets with ``BIT`` at or past the width of its counter ends in
PSLVERR and has no effect, as a flip beyond the codeword does. The register
block checks no ``TARGET`` that is not listed for a kind and no ``BIT`` of a
forced timeout. A target that is not listed for a kind is never reached,
and ``ARM`` then stays set until you rewrite ``INJ_CTRL``.

Faults
------

=====  ===============  =====================================================
bit    name             cause
=====  ===============  =====================================================
0      EB_OVERFLOW      elastic buffer overflow
1      MALFORMED        malformed frame
2      ECC_DATA         double-bit error in a line buffer, FIFO, DMA queue,
                        tone grid bank or the elastic buffer, or a failed
                        parity check of a histogram bin
3      ECC_CONFIG       double-bit error in a shadow register or active table
4      ECC_STAGING      double-bit error in a working register or table
                        staging word
5      BUS_ERROR        SLVERR or DECERR response to a write or a
                        reference read
6      BUS_TIMEOUT      write response or reference read data later than
                        RESP_LIMIT cycles
7      WATCHDOG         watchdog serviced d cycles after the previous
                        service with d <= WDG_OPEN, or not serviced
                        within WDG_CLOSE + 1 cycles of it (the count is
                        given in the safety manager document, Watchdog,
                        progress timeout and fault injection)
8      PROGRESS         no frame progress for PROGRESS cycles in a frame
9      COUNTER          duplicated frame or line counters disagree
10     ECC_BACKUP       double-bit error in a backup word
11     TEST_FRAME       a test frame's CRCs differ from the expected values,
                        or the test frame was aborted
12     REF_CRC          a reference plane's CRC-32 as read differs from the
                        CRC in the reference frame's record
13     READ_ORDER       ``rlast`` on the wrong beat, or an R beat with no
                        read outstanding
=====  ===============  =====================================================

Frame progress is the grant, a line end accepted on ``s_axis`` (a beat with
``tlast``, of any exposure, outside a test sequence), a line of the last
exposure leaving the elastic buffer or a line of any exposure entering the
merge unit. ``PROGRESS`` is raised when two of these events of a frame, from
its grant to its last line, are more than ``PROGRESS`` cycles apart, so a
limit no shorter than the longest gap between two line ends at the sensor
input never faults a frame that the sensor sends without a stall.

Single-bit errors are corrected and counted in ``CORR_COUNT`` and in one
frame's record (see `Corrections and errors in the record`_). They raise no
fault.

Fault pair
~~~~~~~~~~

``(fault_p, fault_n)`` is ``(0, 1)`` when there is no fault and ``(1, 0)``
when there is. Equal values never appear on a working block, so a safety
controller treats them as a failure of the pair itself. The pair goes to
fault within 16 cycles of the detection of any fault whose bit is not set in
``PAIR_MASK``. It returns to no fault when a frame that was granted after the
last such detection completes with a record that is not aborted and no new
fault. It returns to no fault two cycles after the write response of that
record is taken. A ``TEST_FRAME`` detection counts as a detection for the test frame
only, so a frame granted after the test frame can still clear the pair. A
failed test frame never clears it. ``FAULT_STATUS`` bits stay set until the
host clears them.

Unit specifications
-------------------

The arithmetic of each unit, its latency and its limits are given in:

* :doc:`common` (shared modules)
* :doc:`ingress`, :doc:`hdr`, :doc:`frontend`, :doc:`shading`, :doc:`tone`
* :doc:`demosaic` (green and colour-difference reconstruction)
* :doc:`color`, :doc:`tnr`, :doc:`stats`, :doc:`dma`
* :doc:`regs`, :doc:`safety`
