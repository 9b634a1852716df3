DMA
===

``klt_dma`` writes the Y and UV planes of each frame and its metadata record
to memory through the AXI4 write master. It packs the 10-bit samples of the
colour unit into 128-bit words, computes a CRC-32 of each plane, queues the
words in one FIFO per plane and cuts them into bursts. The record of a frame
is written after every burst of that frame has been answered, and its status
is taken from those answers. The DMA works from frame descriptors queued by
the sequencer at each grant, so every granted frame gets its own record with
its own addresses, also when it is aborted before any of its data arrives.

Ports
-----

=========  ====================  ==================================================
port       type                  function
=========  ====================  ==================================================
geom       geom_cfg_t            frame geometry, latched with each descriptor
cfg        dma_cfg_t             addresses, strides, format and response limit,
                                 latched with each descriptor (``resp_limit`` is
                                 used as it is)
frame      klt_frame_if.unit     idle (``flush`` is not used, see `Abort`_)
desc       klt_desc_if.dma       descriptors, aborts, status records, done
y_in       klt_pix_if.snk        10-bit lanes, two lumas a beat
uv_in      klt_pix_if.snk        10-bit lanes, lane 0 Cb, lane 1 Cr
stats      klt_stats_if.dma      statistics readout, tied off
m_axi_*    flat                  AXI4 write master, see the interface
                                 specification
fault      klt_fault_if.src      corrected count, ECC_DATA, BUS_ERROR, BUS_TIMEOUT
=========  ====================  ==================================================

Frames and descriptors
----------------------

The DMA holds up to two frames, each in a slot with its tag, frame count,
``cfg`` and ``geom`` as latched when the descriptor was taken. ``desc_ready``
is high while a slot is free and the DMA is out of reset, and
``status_ready`` is high out of reset. A slot is freed when the response to the
frame's record has been collected. Records are written in descriptor order.

The input streams carry the frames in descriptor order. The oldest slot whose
input is not complete is the input frame, and every beat taken on ``y_in``
and ``uv_in`` belongs to it. Its input is complete after ``H`` luma rows and
``H/2`` chroma rows (counted in words from the row size, so ``eol`` is not
used), or at once when it is aborted. While
no slot waits for input, both inputs are held not ready.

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

Issue
-----

A round-robin arbiter chooses among three requesters: the Y burst queue, the
UV burst queue and the record of the oldest frame. A request is granted when
the AW register slice has room, fewer than 16 bursts are outstanding and the
W order queue has room. A granted burst enters the slice (``awid`` 0, INCR,
16-byte beats) and the W order queue, and from then on counts as
outstanding until its response. The slice holds two addresses and presents
the first on AW in the cycle after the grant. Its room is taken from a flop,
so ``awready`` never reaches the arbiter or the burst queues in the same
cycle. A burst waiting in the slice already counts as outstanding, so at
most 16 bursts are ever outstanding on the bus. The W engine sends the bursts in the order of
that queue, each from its own FIFO or from the record, with ``wlast`` on the
last beat.

The record of a frame requests when the frame's input is complete, its
status has arrived on ``desc``, none of its bursts waits in a burst queue and
every burst of the frame already issued has been answered. It is written as
one burst of two beats at ``META_BASE + 32 x (frame count mod 16)`` with the
layout of the interface specification. The status word is:

====  =================================================================
bit   set when
====  =================================================================
0     the frame was aborted (``abort`` of its tag, ``status_aborted``, or
      a SLVERR or DECERR on one of its bursts)
1     a SLVERR or DECERR was returned for one of the frame's plane bursts
2     ``status_faults`` has ``FLT_MALFORMED``
3     ``status_faults`` has one of ``FLT_EB_OVERFLOW``, ``FLT_ECC_DATA``,
      ``FLT_ECC_CONFIG``, ``FLT_PROGRESS`` or ``FLT_COUNTER`` (the frame
      went through recovery)
4     never set: the statistics unit is not built
====  =================================================================

The fault word of the record is ``status_faults`` with ``FLT_BUS_ERROR`` and
``FLT_BUS_TIMEOUT`` added when the DMA raised them for the frame's bursts.
The CRC words are those of the bytes that entered the FIFOs for the frame, so
for an aborted frame they cover only the data received before the abort (0,
the CRC of no bytes, when none was received). A status whose tag no slot
holds is taken and dropped.

Responses
---------

``bready`` is high out of reset. Responses are matched in order with the
issued bursts. EXOKAY counts as OKAY. A SLVERR or DECERR on a plane burst
sets the frame's bus error and aborted bits, pulses ``bus_error`` with the
frame's tag as ``error_tag`` and raises ``FLT_BUS_ERROR``. A SLVERR or DECERR
on the record is not retried: it raises ``bus_error`` and ``FLT_BUS_ERROR``
only. The response to the record pulses ``done`` with the tag and the aborted
bit, and frees the slot.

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

An abort of a tag that no slot holds has no effect. The DMA does not act on
``frame.flush`` because the flush that comes with an abort may find an earlier
frame still queued in the DMA. The abort by tag ends the aborted frame alone.

Idle
----

``desc.idle`` and ``frame.idle`` are high when no slot is in use, both FIFOs
and burst queues are empty and no burst is outstanding.

Errors
------

The FIFO words carry SECDED. A corrected single-bit error is counted in
``fault.corrected``. A double-bit error raises ``FLT_ECC_DATA``, and the
word is sent as read. The recovery that follows aborts the frame.

Statistics
----------

The statistics unit is not built. The DMA holds ``stats.rd_en`` and
``stats.release_bank`` low, never writes a statistics block and never sets
status bit 4.

Throughput
----------

At full rate in P010 the two planes need 0.5 beats a clock on odd rows.
With 16 outstanding bursts of 16 beats and 300-cycle responses the master
carries about 0.75 beats a clock, so the FIFOs absorb the odd rows and drain
on even rows. The input is held not ready only while a plane FIFO or burst
queue is full, which the 256-word FIFOs avoid at full rate (see below).

Verification
------------

The unit testbench (``tb_dma``) drives both inputs the way the colour unit
does, with random samples, and checks every plane byte of every clean frame
and every record against values it computes itself (zlib CRC-32 included).
Its memory model drops ``awready`` and ``wready`` on 25% of cycles, answers
after 1 to 300 cycles (700 in one test), accepts W ahead of AW and can
withhold ``bvalid``. The bound checker ``klt_dma_chk`` asserts the AXI rules
(burst length, 4 KB pages, alignment, AW and W stability, WLAST position, at
most 16 outstanding), that a burst is granted only with its words queued,
and beat conservation between each FIFO input and W.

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
                    passes (memory exact, corrections counted, no fault),
                    then double-bit flips (``FLT_ECC_DATA``), the abort that
                    follows and clean frames
dma_measure         3840-pixel P010 lines at 4400x2250 line timing, 25%
                    drops, responses after exactly 300 cycles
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
FIFOs and 4-entry burst queues at 64-pixel lines, with free input beats,
descriptors, aborts, statuses, resets and bus handshakes. Both of its tasks
are bounded model checks:

=====  =====  ================================================================
task   depth  property
=====  =====  ================================================================
count  30     the words pushed into each FIFO equal the words sent on W, the
              words dropped for aborted frames and the words still held, and
              every W beat loaded is sent exactly once
data   20     with every input beat numbered, a chosen word of a chosen plane
              leaves on W unchanged and in its place
=====  =====  ================================================================

The same conservation rules run as concurrent assertions in every
simulation through ``klt_dma_chk``.
