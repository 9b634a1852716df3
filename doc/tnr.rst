Temporal noise reduction
========================

The noise filter (``klt_tnr``) sits between the colour unit and the DMA, on
both the luma and the chroma stream. It averages each output sample with
the same sample of the previous frame's output, which it reads back from
memory, and it chooses the amount of averaging per sample from how far the
two frames differ around it. Sensor noise is independent from frame to
frame, so static areas lose most of their noise, while a moving edge, where
the two frames differ, keeps the current frame alone.

The unit has two parts. ``klt_tnr_fetch`` reads the reference planes over
the read channels of the memory port, checks their CRC-32 and unpacks them
into two reference streams. ``klt_tnr_filter`` computes the motion, the
weights and the blend, and holds the line buffer and the chroma row.
``klt_tnr`` connects the two and merges their fault reports.

A frame is either filtered or passed through. The sequencer decides at the
frame's grant whether the frame has a usable reference and gives the
decision on ``link.start`` with ``link.use_ref``. A frame is filtered only
when ``use_ref`` and ``TNR_CTRL.ENABLE`` are both set at ``start`` and no
flush comes in that cycle. The
sequencer sets ``use_ref`` only with ``ENABLE`` set, because the fetch
engine reads for every frame with ``use_ref`` and a frame that passes
through would leave those beats untaken. A frame without a
reference reads nothing, and every output beat equals its input beat. With
``TNR_CTRL.ENABLE`` clear (its reset value) no frame has a reference, so
the block writes the frames it wrote before the unit existed, bit for bit.

Ports
-----

=============  =====  ========================================================
port           dir    function
=============  =====  ========================================================
clk            in     clock
rst            in     synchronous reset
geom           in     committed geometry (``W``, ``H``)
cfg            in     ``tnr_cfg_t`` of ``klt_pkg``, the filter registers
format         in     committed output format, also the reference's format
y_stride       in     committed luma stride in bytes, a multiple of 16
uv_stride      in     committed chroma stride in bytes, a multiple of 16
resp_limit     in     committed response limit in cycles (``RESP_LIMIT``)
frame          \-     ``klt_frame_if.unit``
link           \-     ``klt_tnr_if.unit``, see `Reference link`_
y_in           in     ``klt_pix_if.snk``, two 10-bit lumas a beat from colour
uv_in          in     ``klt_pix_if.snk``, one (Cb, Cr) pair a beat, odd rows
y_out          out    ``klt_pix_if.src``, to the DMA, same form as ``y_in``
uv_out         out    ``klt_pix_if.src``, to the DMA, same form as ``uv_in``
m_axi_ar*      out    read address channel (see `Read port`_)
m_axi_r*       \-     read data channel
fault          out    ``klt_fault_if.src``
inj            in     ``inj_req_t``, fault injection request
inj_done       out    one-cycle pulse when a requested flip is written
=============  =====  ========================================================

The pixel links keep the form of the colour unit's outputs. ``y_in``
carries one beat for every pair of the frame, lane 0 the left pixel, with
``sof`` on the first beat of the frame and ``eol`` on the last beat of each
row. ``uv_in`` carries one beat for every pair of an odd row, lane 0 Cb and
lane 1 Cr, with ``sof`` on the first beat of row 1 and ``eol`` on the last
beat of each odd row. The colour unit holds a luma beat and its chroma beat
until each has been taken.

Reference link
--------------

``klt_tnr_if`` joins the unit to the sequencer in the safety manager, which
drives ``start``, ``use_ref`` and the bases, and to the DMA, which drives the
CRCs and the answered row counts. The unit drives the outcome back to the
sequencer.

=============  =====  ========================================================
signal         width  function
=============  =====  ========================================================
start          1      one cycle for every frame, in the cycle after its grant
use_ref        1      with ``start``: the frame is filtered against a reference
y_base         40     with ``start``: luma base of the reference frame
uv_base        40     with ``start``: chroma base of the reference frame
crc_y          32     luma plane CRC of the reference frame
crc_uv         32     chroma plane CRC of the reference frame
y_rows_ok      12     luma rows of the reference frame answered OKAY
uv_rows_ok     12     chroma rows of the reference frame answered OKAY
ref_done       1      one cycle when both reference planes were read and checked
ref_fail       1      with ``ref_done``: a plane's CRC differed
read_error     1      one cycle when the frame's reads end on an error response
                      or an overdue read
=============  =====  ========================================================

The rules of the link are these, where frame ``n`` is the frame that
``start`` opens and frame ``n - 1`` the one granted before it.

* ``start`` comes in the cycle after the grant, the first cycle in which the
  committed registers, and so ``geom``, ``cfg``, ``format`` and the strides,
  hold frame ``n``'s values. ``use_ref``, ``y_base`` and ``uv_base`` are
  valid in that cycle only, and the unit captures the bases then.
* ``use_ref`` is set only when frame ``n`` has a usable reference under the
  reference rule of the interface specification, which needs
  ``TNR_CTRL.ENABLE`` and ``DMA_CTRL.ALTERNATE``.
* With ``DMA_CTRL.ALTERNATE`` set, a frame with an even frame count (word
  0x00 of its record) writes set 0 (``Y_BASE``, ``UV_BASE``) and one with an
  odd count writes set 1 (``Y_BASE2``, ``UV_BASE2``). ``y_base`` and
  ``uv_base`` therefore name set 0 when frame ``n``'s count is odd and set 1
  when it is even. With ``ALTERNATE`` clear every frame writes set 0.
* ``y_rows_ok`` and ``uv_rows_ok`` count, from the cycle of ``start`` (in
  which the DMA takes frame ``n``'s descriptor) until the DMA takes the next
  descriptor, the rows of frame ``n - 1`` from the top of each plane whose
  every burst was answered OKAY. They only grow in that time. A row with an
  error response, and every row after it in its plane, is never counted.
  The unit issues no burst of reference row ``q`` before ``q`` is below the
  count of its plane.
* ``crc_y`` and ``crc_uv`` are the plane CRCs of the same frame ``n - 1``.
  Each is final once its plane's last row is counted, and the unit samples
  it when it compares, at the end of the frame's reference. A value given
  with ``start`` is not kept.
* ``read_error`` rises in exactly the cycles in which the unit raises
  ``FLT_BUS_ERROR`` or ``FLT_BUS_TIMEOUT`` (see `Read port`_). The sequencer
  aborts the frame in flight on it, as on a write error of that frame.

Arithmetic
----------

Every sample is 10 bits, ``cur`` from the colour unit and ``ref`` from the
reference. Rows ``y`` and columns ``x`` count luma pixels from 0.

**Unpacking.** A P010 word ``w`` (16 bits, little endian) gives
``ref = w[15:6]``. An NV12 byte ``b`` gives ``ref = 4b``.

**Difference.** ``d(y, x) = |cur(y, x) - ref(y, x)|``, 10 bits.

**Motion.** ``m(y, x)`` is the sum of ``d`` over the 3x3 neighbourhood of
``(y, x)``, 14 bits (at most 9,207). A neighbour outside the frame is
mirrored about the edge pixel: row -1 reads row 1, row ``H`` reads row
``H - 2``, column -1 reads column 1 and column ``W`` reads column ``W - 2``.

**Chroma motion.** The chroma sample of column ``c`` in chroma row ``r``
takes ``mc = max(m(2r, 2c), m(2r, 2c + 1), m(2r + 1, 2c), m(2r + 1, 2c + 1))``.

**Weight.** With ``S = TNR_CTRL.SHIFT`` (0 to 7) and ``T`` the plane's
17-entry table (``TNR_LUMA`` for luma, ``TNR_CHROMA`` for chroma, each entry
0 to 256):

.. code-block:: text

   x = min(m >> S, 255)
   i = x >> 4
   f = x & 15
   k = (T[i] x (16 - f) + T[i + 1] x f + 8) >> 4

``k`` is 0 to 256, 256 being the current frame alone. An entry above 256
is taken as 256. With ``TNR_CTRL.CHROMA`` clear, every chroma ``k`` is 256.

**Blend.** For Y, Cb and Cr alike, with an arithmetic shift:

.. code-block:: text

   out = ref + ((k x (cur - ref) + 128) >> 8)

The product fits 19 signed bits. ``out`` always lies between ``ref`` and
``cur``, so no clip is needed, and ``k`` = 256 gives ``cur`` exactly.

**NV12 dead zone.** An NV12 reference holds 8 bits, so the DMA stores
``min(255, (out + 2) >> 2)`` and the next frame reads ``4b`` back. On a
static area the stored byte stops moving once the blend moves ``out`` by
less than the packing's rounding, which with ``cur`` steady holds for

.. code-block:: text

   -640 / k  <=  cur - 4b  <  384 / k

so at ``k`` = 32 the stored level settles anywhere from 11 ten-bit steps
below ``cur`` to 20 above it. The band leans high because both the blend and
the packing round half up, and on a noisy flat area the mean level settles
about one 8-bit code above the scene's. P010 has no such band. The PSNR
make target prints the mean level beside the PSNR for this reason.

Streams and latency
-------------------

**Pass-through frames.** Each beat goes from ``y_in`` to ``y_out`` and from
``uv_in`` to ``uv_out`` through its own skid buffer, at most three cycles
later, with no RAM access and no row delay. After reset, until the first
``start``, the unit treats every beat as part of a pass-through frame and
reads nothing.

**Filtered frames.** The filter takes a luma beat only together with a
beat of the luma reference stream, and on an odd row only together with
the chroma beat and a beat of the chroma reference stream, so the four
streams advance in step. The 3x3 window delays the luma by one row: output
row ``y`` leaves while input row ``y + 1`` arrives, and the last output row
is emitted after the frame's last input row from the stored rows. The
chroma beat of chroma row ``r`` leaves with the luma beats of output row
``2r + 1``, whose motion it needs. Output beats carry ``sof`` and ``eol`` as
the input does. The filter keeps one pair a clock as long as the reference
streams keep up and the input leaves at least one idle cycle after each
row. With rows back to back it holds the input for one cycle after each
row. An output beat leaves 14 cycles after the input beat of the same
column one row below. After the last input beat of a frame the unit emits
the last row and is idle within ``W/2`` + 16 cycles, when each row was
followed by its idle cycle and the outputs are taken.

**RAMs.** The line buffer holds the two previous rows as words of
``(cur0, cur1, ref0, ref1)``, 40 data bits and 8 check bits, in the
line-buffer controller of the common modules (``K`` = 2, three row RAMs of
1,920 words that rotate). The chroma row
holds, for each chroma column, Cb, Cr, their references and the largest
motion of the even row's two lumas, 54 data bits and 8 check bits, in one
single-port RAM of 1,920 words: written in the output's even rows and read
in its odd rows.

Read port
---------

=================  =====  =====  ==============================================
port               dir    width  function
=================  =====  =====  ==============================================
m_axi_arid         out    4      always 0
m_axi_araddr       out    40     burst start address, 16-byte aligned
m_axi_arlen        out    8      beats minus one, 0 to 15
m_axi_arsize       out    3      always 4 (16 bytes)
m_axi_arburst      out    2      always 1 (INCR)
m_axi_arcache      out    4      always 4'b0011
m_axi_arprot       out    3      always 3'b000
m_axi_arvalid      out    1      address valid
m_axi_arready      in     1      address ready
m_axi_rid          in     4      ignored (one ID)
m_axi_rdata        in     128    read data, byte 0 in [7:0]
m_axi_rresp        in     2      OKAY (0), EXOKAY (1, treated as OKAY), SLVERR
                                 (2), DECERR (3)
m_axi_rlast        in     1      last beat of a burst
m_axi_rvalid       in     1      data valid
m_axi_rready       out    1      high whenever the unit is out of reset
=================  =====  =====  ==============================================

In reset ``m_axi_arvalid`` and ``m_axi_rready`` are low. ``m_axi_rready``
is high in every cycle out of reset, because the engine reserves FIFO room
for a burst's beats when it grants the burst.

**Port timing.** The AR outputs come from the address register. Every input
of the read port, the link and the frame control reaches the engine's logic as
the table gives.

==========================  ===================================================
input                       path into the engine
==========================  ===================================================
``rvalid``, ``rdata``,      one register stage at the port (``rid`` and
``rresp``, ``rlast``        ``rresp[0]`` are not used). A beat taken in cycle
                            ``t`` is checked, pushed and added to the CRC in
                            cycle ``t + 1``.
``arready``                 the address register's valid flop, and a register
                            that tells the ledger in cycle ``t + 1`` of a
                            handshake in cycle ``t``. The ledger also learns
                            in cycle ``t + 1`` whether an address was
                            presented in cycle ``t``, so it sees AR and R with
                            the same delay.
``y_rows_ok``,              one register stage before the row compare of the
``uv_rows_ok``              grant
``start``, ``use_ref``,     not registered. They set the frame state, and
``flush``                   ``start`` and ``flush`` also gate the grant
                            directly so that no address follows them. The
                            unit counts on all three leaving flops.
``y_base``, ``uv_base``     captured at ``start`` into the address register and
                            the next row base. The stride is added to the next
                            row base in the cycle after ``start``.
``crc_y``, ``crc_uv``       not registered, into the 32-bit compare that ends
                            in a flop
==========================  ===================================================

Because room is reserved at the grant, the R register needs no skid buffer.
A beat in the register still counts as a beat to come in the room compare.

**Order.** A filtered frame reads every luma row ``y`` at
``y_base + y x y_stride`` and every chroma row ``r`` at
``uv_base + r x uv_stride``, ``W`` bytes a row in NV12 and ``2W`` in P010,
rows in order within each plane. Each row is split into bursts in address
order, each as long as the limits allow: a burst ends after 16 beats, at a
4 KB boundary or at the row's end, whichever comes first. The two planes
are issued by one arbiter that takes, among the planes that may issue, the
plane whose FIFO has the fewer beats held or still to come, luma on a tie.
One address is presented at a time, and a burst is granted only while no
address waits, so at most one address is issued every two cycles.

**When a burst may issue.** A plane may issue its next burst when all of
these hold: the frame is filtered and has not ended its reads, the plane's
FIFO has room for the burst's beats beyond every beat already in the FIFO
or still to come, fewer than 16 bursts are granted and not yet answered in
full (an address waiting for ``arready`` counts), no error response was
seen in the frame, and the burst's row ``q`` is answered as the link gave it
one cycle earlier (``q < y_rows_ok`` for luma, ``q < uv_rows_ok`` for
chroma). The address channel holds ``arvalid`` and its fields until
``arready``. The first burst of a frame is granted two cycles after
``start`` at the earliest.

**FIFOs.** Each plane has a FIFO of 1,024 beats, enough for two
3,840-pixel P010 rows, in the FIFO on a single-port RAM of the common
modules (512 words of 288 bits). An entry holds a beat as two codewords of
64 data bits and 8 check bits, the low half of the beat in bits 71:0,
because the common SECDED code covers at most 120 data bits with 8 check
bits. Its output is unpacked into the reference
stream of that plane: two lumas a beat, or one (Cb, Cr) pair a beat, with
``sof`` on the frame's first beat and ``eol`` on each row's last.

**CRC.** The engine computes the CRC-32 of each reference plane over the
row bytes in the order read, the same bytes and order as the DMA's plane
CRC, from the R beats that it takes. Two cycles after it pushes the last
beat of a plane's last row with no error in the frame, it compares the
result with ``crc_y`` or ``crc_uv`` as the link gives them in that cycle.
When both planes are done it pulses ``ref_done``, five cycles after the
later plane's last beat was taken at the port, with ``ref_fail`` set if
either differed, and a difference also raises ``FLT_REF_CRC``. A frame with
an error response, an overdue read, a protocol fault or a flush gets no
``ref_done``.

**Error responses.** A beat with SLVERR or DECERR that would be pushed
into a FIFO raises ``FLT_BUS_ERROR`` and ``read_error`` once in the frame.
The response of a beat that is dropped anyway (in the quiet wait, or of a
burst of an ended frame) is not checked. The engine then issues no further
burst for the frame, takes every beat of the bursts already issued and
drops them. No CRC is compared for that frame. The frame abort that the
fault starts flushes the filter, which may be waiting for reference beats
that will not come.

**Overdue data.** A burst is outstanding from the cycle its address is
taken (``arvalid`` and ``arready``) to its last beat. When ``rvalid`` stays
low at the port for ``resp_limit`` consecutive cycles while a burst is
outstanding, counting the cycle of the address handshake, the engine raises
``FLT_BUS_TIMEOUT`` and ``read_error`` two cycles after the last of those
cycles, forgets its outstanding bursts and enters the quiet wait. A limit
of 0 acts as 1. An address still waiting for ``arready`` is not
outstanding and is never timed. It stays on the bus until taken, as AXI
requires, and the quiet wait lasts until its beats have come.

**Protocol faults.** ``rlast`` on a beat other than the burst's last, a
burst's last beat without ``rlast``, or a beat with no burst outstanding
raises ``FLT_READ_ORDER`` and enters the quiet wait. The beat that shows
the fault is dropped. The fault bit rises two cycles after that beat was
taken at the port.

**Quiet wait.** The engine issues no burst and takes and drops every beat.
It counts only the cycles in which no address is presented, because after
a fault the ledger has forgotten an address that may still wait for
``arready``, and the beats of that address must fall inside the wait. The
wait ends once ``rvalid`` has been low at the port for ``resp_limit``
consecutive cycles (at least one) in which no address was presented,
counted from the cycle after the beat or the silent cycle that ended in the
fault. The next address can be presented three cycles after the last of
those cycles. A memory that answers within the response limit therefore
finishes every burst taken before or during the wait inside it. The engine
enters the wait after reset too, without a fault, because bursts issued
before the reset may still be answered, and counts from the last cycle of
the reset, in which ``rready`` is low. A frame granted with a reference
while the engine waits starts its reads after the wait. The wait counts
against ``RESP_LIMIT`` of the set in use, so a commit changes it from the
next grant, also during a wait.

**End of a frame's reads.** An error response, an overdue read, a protocol
fault and a flush each end the current frame's reads: from the cycle after
the event no new address is presented for that frame, and only the next
``start`` with ``use_ref`` reads again. The safety manager follows each of
these faults with a frame abort or a recovery, which flushes the unit.
``busy`` tells the wrapper that a reference beat is held in either FIFO or
stream, that a burst is outstanding outside the quiet wait, or that an
address is on AR, and keeps ``frame.idle`` low.

**Flush.** ``frame.flush`` clears both FIFOs, the CRC state and the
unpacking, and ends the frame's reads, so no address is presented from the
cycle after the flush. A ``start`` does the same to the reads of an earlier
frame. An address already presented is held until
``arready``, as AXI requires, and counts as issued. Bursts already issued
stay outstanding and their beats are taken and dropped. The next filtered
frame issues its first burst only once no burst of an earlier frame is
outstanding.

Faults
------

=========================================  =======================  ===========================
event                                      fault bit                corrected count
=========================================  =======================  ===========================
SLVERR or DECERR on a reference beat       ``FLT_BUS_ERROR``        \-
no beat for ``resp_limit`` cycles          ``FLT_BUS_TIMEOUT``      \-
``rlast`` misplaced, stray beat            ``FLT_READ_ORDER``       \-
reference CRC differs                      ``FLT_REF_CRC``          \-
double flip in a TNR RAM or FIFO           ``FLT_ECC_DATA``         \-
single flip in a TNR RAM or FIFO           \-                       one per word read
=========================================  =======================  ===========================

Each fault bit is raised for one cycle. A word is checked at every read,
so a single flip is counted at each read of the word. A FIFO entry is
checked when the filter's input stage takes the first sample of its beat,
once for each of its two codewords, and an entry flushed before that is not
reported. The input stage holds up to two samples ahead of the pair that
uses them, so when the filter is waiting for reference data, as for the
first beat of a frame, an entry is checked at most 8 cycles after the
handshake of its beat on R. A line-buffer word is
read for every output row whose window takes it from the RAM, twice for
input rows 0 to ``H`` - 2 and once for row ``H`` - 1, and a window that
takes one word twice counts it once. A word written in one frame and never
read is never reported.

Injection targets
-----------------

======  ==================  ==================================================
target  name                RAM
======  ==================  ==================================================
30      ``TNR_ROWS``        line buffer of (cur, ref) pairs, 48-bit words
31      ``TNR_CHROMA``      chroma row, 62-bit words
32      ``TNR_Y_FIFO``      luma reference FIFO, low 72-bit codeword of an entry
33      ``TNR_UV_FIFO``     chroma reference FIFO, low 72-bit codeword of an entry
======  ==================  ==================================================

An armed injection flips the requested bit, or that bit and the next, of
the next word written into the target, and pulses ``inj_done`` then. As in
the DMA FIFOs, a FIFO entry's flip goes into its low codeword, so ``BIT``
runs from 0 to 71 for targets 32 and 33. A bit index past the codeword is
refused by the register block, and the unit ignores it.

Flush and idle
--------------

``frame.flush`` clears every valid bit, counter and skid buffer of the
filter in the next cycle, and the engine as above. RAM contents are kept.
A flush in the cycle of ``start`` wins over it. The frame that starts is
aborted, reads nothing and passes through, and ``frame.idle`` returns once
the bursts of earlier frames are answered.
``frame.idle`` is high when the filter holds no beat, both FIFOs are empty,
no burst is outstanding outside the quiet wait and no address is on AR.

Proofs
------

Two SymbiYosys jobs of ``formal/proofs.list`` cover the unit, both at
64-pixel lines. You run them with ``make formal``, or one alone with
``sby -f formal/JOB.sby`` from the repository root. The times below are
those of one run of each job as ``scripts/run_formal.sh`` starts it, on a
machine of 8 cores that other jobs kept at a load of about 65, and they give
each task's processor time and the job's wall time.

==========  ==============================================  ===========================  ===============
job         property                                        method and size              time
==========  ==============================================  ===========================  ===============
tnr_fetch   ``order``: each reference row's beats are       ``order``: k-induction at    15 s, 97 s and
            granted exactly once, in address order, cut at  depth 4. ``beats``:          45 s, 64 s wall
            16 beats, 4 KB and the row end, never before    k-induction at depth 2.
            the row is counted as answered, and leave on    ``reach``: cover at depth
            AR as granted. ``beats``: every R beat taken    40. 16-beat FIFOs, a ledger
            lands in the FIFO of its burst's plane, never   of 4 bursts, free starts,
            a full one, none lost or duplicated, unless it  flushes, resets, answered
            is dropped as `Read port`_ states, and the      rows, ARREADY and R inputs
            faults, ``read_error`` and the quiet wait
            follow that section
tnr_lines   the feed gives the line buffer the frame's      ``prove``: k-induction at    9 s and 13 s,
            rows and one generated row, every window row    depth 4, heights 2 to 30,    9 s wall
            comes mirrored from the RAM written with it in  RAMs, codes, weights and
            this frame, no RAM in the window is written,    blends cut, free valids,
            and a chroma row word is read only after the    stalls, flushes and
            even row above wrote it in this frame, never    reference choice, starts
            written again before that read, and never read  only while idle (assumed).
            and written in one cycle, and a flush in the    ``cover``: depth 40 at
            cycle of a start leaves the feed idle and the   4-pixel lines
            frame unfiltered
==========  ==============================================  ===========================  ===============

Both harnesses see the read port and the filter's stages the way the RTL
does, so a change of the port register or of a pipeline stage needs a
change of the harness. Each property is also a concurrent assertion of a
bound checker, which every unit test runs:

============================================  ===========================================
property                                      assertions
============================================  ===========================================
reference read order                          ``klt_tnr_fetch_chk``: ``a_issue_order``,
                                              ``a_row_end``, ``a_answered``,
                                              ``a_first_alone``, ``a_stop``,
                                              ``a_ar_stable``
R beats land once in their FIFO               ``klt_tnr_fetch_chk``: ``a_route``,
                                              ``a_beat_lands``, ``a_beat_live``,
                                              ``a_not_full``, ``a_beat_register``
quiet wait and ``read_error``                 ``klt_tnr_fetch_chk``: ``a_quiet``,
                                              ``a_quiet_address``, ``a_read_error``,
                                              ``a_read_error_cause``
line buffer rows and windows                  ``klt_tnr_chk``: ``a_lines_column``,
                                              ``a_lines_live``, ``a_lines_gen``, and
                                              ``klt_linebuf_chk`` on every line buffer
chroma row order                              ``klt_tnr_chk``: ``a_chroma_read_written``,
                                              ``a_chroma_write_read``,
                                              ``a_chroma_one_access``
flush in the cycle of a start                 ``klt_tnr_chk``: ``a_flush_start``, and
                                              ``klt_tnr_fetch_chk``: ``a_flush_reads``
============================================  ===========================================

``tnr_fetch`` runs with a ledger of 4 bursts to stay within a few minutes.
The full ledger of 16 is checked by the unit tests and the bound checker
only.
