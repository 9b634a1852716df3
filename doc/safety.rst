Safety manager
==============

``klt_safety`` decides when a frame may enter the pipeline, ends frames that
go wrong, brings the block back after a fault and tells the host and the
safety controller what happened. It holds the run-state sequencer, the frame
abort and recovery control, the fault collector with the fault pair and the
interrupt, the descriptor and status queues to the DMA, and the redundant
frame, line and exposure line counters. It also tells the tone unit of every
grant, start and test sequence and whether a frame or test sequence is in
flight. It records which tone grid mapped each frame, and it decides for
every frame whether the noise filter reads a reference.
The host sees it through the direct registers of :doc:`interface`. Its
configuration (masks and limits) comes from the committed safety registers
over ``klt_ctl_if``.

Run state
---------

===========  =================================================================
state        behaviour
===========  =================================================================
stopped      ``seq.run`` low, no grant. Entered at reset and when a stop has
             taken effect.
running      ``seq.run`` high, frames are granted.
stopping     ``seq.run`` high, no new grant. The frame in flight finishes;
             then the ingress is told to empty its buffer (``seq.restart``)
             and the state becomes stopped.
===========  =================================================================

``START`` reaches the sequencer only when the register block has accepted it
(a commit has completed, see :doc:`regs`). From stopped it goes to running in
the next cycle. From stopping it goes back to running. ``STOP`` from running
goes to stopping, or to stopped at once when no frame is in flight.
``STATUS.RUNNING`` is high in running and stopping.

Grant
-----

A grant is a one-cycle pulse on ``seq.grant`` and ``ctl.grant``
(``ctl.grant`` also pulses at a test start, see `Test frame`_). It is given in
a cycle in which all of these hold:

* the state is running and no recovery is in progress;
* the ingress shows ``sof_waiting``;
* no frame is in flight and every bit of ``unit_idle`` is high;
* the register block shows no ``hold`` (no commit pending or running, no
  restore pass), except for the grant of a test frame (see `Test frame`_);
* no descriptor is waiting and the DMA shows ``desc_ready``;
* no test frame starts in this cycle (see `Test frame`_).

At the grant the shadow set is loaded (see :doc:`regs`), the frame counter
copies advance, the frame takes the next tag (a 4-bit count that advances at
each grant) and the frame is in flight. In the next cycle ``desc_valid`` rises
with the tag and the new frame count and stays high until ``desc_ready``.

``commit_allow`` to the register block is high while no frame is in flight,
every bit of ``unit_idle`` is high, no grant is given in this cycle, no
recovery is in progress and no test sequence waits for a grant. A commit
pending at a grant therefore waits for the end of that frame, and a grant
waits for a running commit. The test frame must not meet a commit between its
start and its grant, because the generator has latched the committed set of
its start, which the checker will use for it.

The frame count of a frame is the value of the frame counter after its grant,
so the first frame after reset has count 1. The primary frame counter in the
ingress must advance in the cycle after the grant pulse, exactly like the two
copies kept here.

Test frame
~~~~~~~~~~

A test frame request is pending from a ``test_request`` pulse
(``CTRL.TEST``, accepted by the register block) until it is served or
cancelled. ``STATUS.TEST_PENDING`` shows the pending flag.

=========================================  ====================================
event                                      outcome
=========================================  ====================================
request while none is pending              the flag is set
request while one is pending               no effect
request between a test start and the end   the flag is set, and the request is
of that test frame                         served after the test frame
``STOP`` (also with ``TEST`` in the same   the flag is cleared
write)
=========================================  ====================================

A pending request is served while the state is running, in the first cycle
in which every grant condition above holds except ``sof_waiting``. In that
cycle ``seq.test_start`` and ``ctl.grant`` are pulsed for one cycle, the flag
is cleared and no grant is given, even when a sensor SOF is waiting. The
``ctl.grant`` pulse loads the committed set into the shadow, so the generator
sees the geometry, Bayer phase and pattern of that set from the next cycle.
The ingress then empties its buffer and feeds the test frame, whose SOF is
granted like any other. The first grant after ``seq.test_start`` is the test
frame's grant, and its descriptor has ``desc.desc_test`` set. Every other
descriptor has it clear, except that of the second frame of a pair (see
`Test frame pair`_). No second ``seq.test_start`` is given between a start
and the last grant of its sequence. If a recovery or a completed stop
pulses ``seq.restart`` before the grant, the test frame is dropped with the
rest of the buffer and the next grant is an ordinary one.

A ``COMMIT`` written after the test start raises ``hold``, but the commit may
start only after the test frame, so the test frame's grant does not wait for
that hold. The shadow load at that grant finds no new set, because no commit
can complete in between, and changes nothing.

When the status record of the test frame is pushed, after a normal end or an
abort, ``seq.test_end`` pulses for one cycle. It also pulses at a
``seq.restart`` while a test sequence is open (from ``seq.test_start`` to
its end), so every test start has exactly one test end. The ingress keeps
dropping sensor beats until the first sensor SOF after that pulse, so the
next sensor frame meets an idle pipeline.

``STATUS.TEST_RUNNING`` is ``seq.test_running`` and ``TEST_DROPPED`` is
``seq.test_dropped``, both passed on as the ingress drives them. A test
frame is otherwise handled like a sensor frame, so an abort or a recovery
applies to it in the same way.

Test frame pair
~~~~~~~~~~~~~~~

With the input ``test_pair`` high (``TONE_CTRL.STRENGTH`` not 0, or the
noise filter on with alternation), a test
request sends a sequence of two test frames. The manager reads ``test_pair``
at the first grant of the sequence, when the set committed at the test start
is in place, because no commit can complete in between. The ingress latches
the same flag for its generator.

=====================================  ======================================
event                                  outcome
=====================================  ======================================
first grant of a pair                  ``desc_test`` set, ``desc_test_second``
                                       clear, the sequence stays armed
second grant of a pair                 ``desc_test`` and ``desc_test_second``
                                       set, the sequence is no longer armed
status record of the first frame       no ``seq.test_end``
status record of the second frame      ``seq.test_end``
``seq.restart`` during the sequence    ``seq.test_end``, the sequence is
(recovery, or a stop that takes        disarmed, and the next grant is an
effect)                                ordinary one
=====================================  ======================================

While the sequence is armed the grant ignores ``hold`` and ``commit_allow``
stays low, as between a test start and a single test frame's grant, so both
frames are generated and checked with one committed set. A request written
during the sequence is served after its end. A malformed or bus error abort
of the first frame does not end the sequence, because the ingress still
sends the second frame. Without ``test_pair`` the sequence is the single test
frame described above.

Tone unit link
~~~~~~~~~~~~~~

The manager drives the ``klt_tone_if.seq`` port ``tone`` as follows.

================  ============================================================
signal            behaviour
================  ============================================================
``grant``         one cycle, in the cycle of every grant (sensor or test
                  frame)
``frame_count``   the count the granted frame gets (the frame counter copy A
                  plus one), valid with ``grant``
``start``         ``ctl.start``, one cycle when the register block accepts
                  ``START``
``in_flight``     high while a frame is in flight (from the cycle after its
                  grant to its end) or a test sequence runs (from the
                  cycle after ``seq.test_start`` to the cycle of
                  ``seq.test_end``)
``test_start``    ``seq.test_start`` delayed by one cycle
``test_end``      ``seq.test_end`` delayed by one cycle
================  ============================================================

The two test events are registered because the tone unit's ``frame.idle``
follows them in the same cycle while both of them depend on ``unit_idle``,
which would close a combinational loop. The delay is harmless, because no
grant can follow either pulse within four cycles.

Note that a counter upset of copy A in the cycle of a grant (see
`Counters`_) is applied after ``frame_count`` has been taken, so the
descriptor then carries that count with the upset bit flipped. The copies
differ from the next cycle on, and the recovery that follows aborts the
frame.

When a frame's status record is pushed (normal end or abort), the entry also
takes ``tone.grid_valid`` and ``tone.grid_frame`` of that cycle. The grid
frame is stored as 0 when ``grid_valid`` is low. The DMA writes both into
record word ``0x04``.

Elastic buffer budget
~~~~~~~~~~~~~~~~~~~~~

A commit that is pending when a frame ends or is aborted starts as soon as
the pixel units are idle, and the next SOF waits in the elastic buffer until
it ends. After an abort the units are idle one cycle after the flush, so the
SOF is held for at most 300 cycles of apply pass, or 600 when the commit's
stage pass is still running, plus a few cycles of hand-over. Input arrives
at one pair per cycle at most, so at most about 600 pairs enter
the 1,024-pair buffer while the SOF is held, and the buffer does not
overflow at any width. A held SOF after a normal frame end waits in addition
for the pipeline drain, which the minimum vertical blanking of the interface
specification covers.

Frame end and abort
-------------------

A frame in flight ends in one of three ways.

===============  ==============================  ================================
end              taken when                      action
===============  ==============================  ================================
normal           ``seq.frame_end`` has been      status record pushed, not
                 seen and every bit of           aborted
                 ``unit_idle`` is high
malformed        ``seq.frame_abort``             ``flush``, ``desc.abort`` with
                                                 the tag, status record pushed
                                                 as aborted
bus error        ``desc.bus_error`` with the     ``flush``, ``seq.drop``,
                 tag of the frame in flight,     ``desc.abort``, status record
                 or a reference abort (see       pushed as aborted
                 `Reference aborts`_)
===============  ==============================  ================================

A bus error with the tag of an earlier frame, whose pixels have already
passed, needs no action here, because the DMA marks that frame's record. The
one exception is a frame that reads its reference from that earlier frame. The ingress
handles the rest of a malformed frame itself, so a malformed frame gets no
``seq.drop``.

The status record carries the frame's tag, the frame's correction count (see
`Correction count`_), the fault bits raised between its grant and its end,
the tone grid that mapped the frame (see `Tone unit link`_) and the three
reference bits of `Reference status`_. Records wait in a
two-entry queue until the DMA takes them with ``status_ready``.

``frame_done`` pulses in the cycle in which a normal end pushes its record.
It tells the statistics unit that the frame's bank may be handed to the DMA.
After an abort or a recovery it stays low, so the unit discards the bank at
the flush, also when the bank was already complete.

``flush`` is a one-cycle pulse for the pixel units behind the ingress
(frontend, shading, green, cdiff, colour, statistics). The ingress is
controlled by ``seq.drop`` and ``seq.restart`` and the DMA by ``desc.abort``,
so neither may take ``flush`` on its ``frame`` port: a flush would empty the
elastic buffer and lose a SOF that is already buffered.

Correction count
~~~~~~~~~~~~~~~~

The manager keeps one correction count for the status records, saturating at
``0xFFFF_FFFF``. It adds the reports of every unit except those marked in
the parameter ``RECORDED_UNITS``: the DMA and the statistics unit, whose
corrections the DMA counts in the record of the frame that the corrected
word belongs to (see :doc:`dma`). ``CORR_COUNT`` takes the reports of every
unit.

The summed reports are registered once, so a report counts from the cycle
after the unit makes it. The count also runs while no frame is in flight and
restarts only after a frame end. The status record of a frame takes the
count with the report registered in the cycle of the end, and the count
starts from 0 in the next cycle. A grant does not clear it, so corrections
made between frames go to the next frame granted.

=================================================  ============================
correction reported by a unit                      counted in the record of
=================================================  ============================
while a frame is in flight                         that frame
while no frame is in flight                        the next frame granted
in the cycle of a grant                            the granted frame
in the cycle before a frame end                    the ending frame
in the cycle of a frame end                        the next frame granted
=================================================  ============================

Noise filter reference
----------------------

The noise filter blends each frame with the previous frame's output, which
it reads back from memory. The manager decides for every frame whether that
reference may be used, and it tells the filter in the cycle after the grant.
Only then does ``cfg`` hold the granted frame's committed values, because
the register block loads the shadow set at the grant edge and shows it on
``cfg_out`` one cycle later (see :doc:`regs`). The decision is made in
``klt_safety_ref``.

Link
~~~~

The manager drives the ``klt_tnr_if.seq`` port ``tnr``. The DMA drives the
answered-row counts and the plane CRCs of the same link, which the manager
does not read.

==============  ===  ===========================================================
signal          dir  behaviour
==============  ===  ===========================================================
``start``       out  one cycle, the cycle after every grant (sensor or test
                     frame)
``use_ref``     out  with ``start``: the frame reads its reference
``y_base``      out  with ``start``: luma base of the set that frame n-1 wrote,
                     ``Y_BASE`` when frame n's count is odd and ``Y_BASE2``
                     when it is even
``uv_base``     out  with ``start``: chroma base, ``UV_BASE`` or ``UV_BASE2``
                     by the same parity
``ref_done``    in   one cycle when both reference planes were read and
                     compared
``ref_fail``    in   with ``ref_done``: a plane CRC differed
``read_error``  in   one cycle when the frame's reads end on SLVERR, DECERR or
                     overdue data
==============  ===  ===========================================================

The frame count is the count in word 0x00 of the frame's record, which is the
frame counter copy A in the cycle of ``start``. The bases are driven in every
cycle and are valid with ``start``. ``ref_done`` is taken only while a frame
is in flight.

Reference rule
~~~~~~~~~~~~~~

Frame n reads its reference only if all of these hold at its ``start``:

* ``TNR_CTRL.ENABLE`` and ``DMA_CTRL.ALTERNATE`` are set in frame n's
  committed set;
* frame n is not the first frame of a test sequence;
* frame n has the same width, height, format, strides and four plane bases
  as frame n-1;
* frame n-1 was started with ``ALTERNATE`` set;
* frame n-1 was a live frame and frame n is live, or frame n-1 opened the
  test pair whose second frame is frame n;
* frame n-1 ended normally (not malformed, not aborted by a bus error or a
  reference abort, not cut by a recovery);
* nothing of the following happened from the ``start`` of frame n-1 up to
  and including the grant of frame n: a ``START`` or ``STOP`` accepted by
  the register block, a recovery, a reset, a write error (``desc.bus_error``)
  with the tag of frame n-1, a ``BUS_TIMEOUT`` report of any unit, or
  ``ref_done`` with ``ref_fail`` during frame n-1.

This is the rule of the interface specification. The enable of frame n-1
does not matter, because a frame that passes through still writes the set of
its parity. A commit that switches the enable and ``ALTERNATE`` on together
therefore gives frame n no reference at either parity, because frame n-1 was
started without alternation, and frame n+1 reads frame n. The first frame
after a start, a recovery or a reset never has a reference, and neither has
the first live frame after a test sequence.

Note that the DMA names no frame when it reports an overdue write response.
The manager counts every ``BUS_TIMEOUT`` report against the frame started
last, so a late response of an older frame can also take the reference away.
A ``START`` written while the block is already running counts as a start.

Reference state
~~~~~~~~~~~~~~~

The state takes 197 flops, 194 for the frame started last and three for the
frame in flight:

==========  ====  ==============================================================
state       bits  content
==========  ====  ==============================================================
key         193   width, height, format, both strides and the four plane bases,
                  taken at ``start``; the low four bits of strides and bases
                  always read as 0 and are not stored
usable      1     the frame may serve as the next frame's reference, as far as
                  its kind, alternation, end and errors go
start       1     the grant of the cycle before
used        1     ``use_ref`` of the frame in flight
failed      1     ``ref_done`` with ``ref_fail`` seen for the frame in flight
==========  ====  ==============================================================

At every ``start``, ``usable`` takes ``DMA_CTRL.ALTERNATE`` of the started
frame, or 0 for a test frame that does not open a pair. The second test frame
of a pair and a single test frame therefore leave 0, which is how a test
sequence clears the state. These events clear ``usable``:

* reset;
* a ``START`` or ``STOP`` accepted by the register block;
* the start of a recovery;
* the end of the frame by any abort (malformed, bus error, reference abort or
  recovery);
* ``desc.bus_error`` with the tag of the frame started last, also after its
  end;
* a ``BUS_TIMEOUT`` report from any unit;
* ``ref_done`` with ``ref_fail`` while a frame is in flight.

A clear in the cycle of ``start`` wins over the load there. It takes the
reference from frame n+1, and frame n keeps its decision. A test start does
not clear the state, because the first test frame never reads a reference
and a test start that ends before its grant always comes with a restart.
Reports of the units reach the state in their own cycle, not through the
register stage of the fault collector.

Reference aborts
~~~~~~~~~~~~~~~~

Two events abort the frame in flight (frame n) as a write error of its own
does, with ``flush``, ``seq.drop``, ``desc.abort`` with its tag and a status
record pushed as aborted:

* ``read_error`` while frame n is in flight;
* ``desc.bus_error`` with the tag of frame n-1 (the tag of frame n less one)
  while frame n is in flight, if frame n was started with ``use_ref``. This
  holds from the cycle of ``start`` on, so an error in that cycle aborts the
  frame too. In that cycle the frame's SOF is still at the head of the
  elastic buffer. The ingress drops it with the rest of the frame, and the
  noise filter takes the flush over the start, so the aborted frame neither
  enters the pixel units nor reads its reference.

In the second case frame n waits for reference rows that the DMA will never
count, so it is ended at once rather than by the progress timeout. An error
on the statistics block or the record of frame n-1 aborts frame n as well. A
write error of frame n-1 in the cycle of frame n's grant or earlier gives
frame n no reference and aborts nothing. A malformed abort or a recovery in
the same cycle takes precedence over a reference abort, as over a write
error.

Reference status
~~~~~~~~~~~~~~~~

Each status record carries three reference bits, which the DMA writes into
the frame's record:

=====================  ========================================================
field                  value
=====================  ========================================================
``status_ref_used``    ``use_ref`` of the frame (record word 0x18 bit 30)
``status_ref_failed``  ``ref_done`` with ``ref_fail`` seen from the frame's
                       ``start`` up to and including the cycle of its end
                       (record word 0x18 bit 31)
``status_read_error``  a reference abort in the cycle of the frame's end, also
                       when a malformed abort or a recovery ended the frame in
                       that cycle (the DMA sets the record's bus error bit)
=====================  ========================================================

With ``TNR_CTRL.ENABLE`` or ``DMA_CTRL.ALTERNATE`` clear no frame has a
reference and the filter reads nothing, so all three bits stay 0 and no
reference abort can occur. Every record and every other output is then the
same as before the filter was added.

Recovery
--------

Recovery starts when a fault of the recovery class is reported:
``EB_OVERFLOW``, ``ECC_DATA``, ``ECC_CONFIG``, ``PROGRESS``, ``COUNTER`` or
``READ_ORDER``.
In the cycle after the report the manager:

* pulses ``flush``, ``seq.restart`` and ``ctl.repair``;
* aborts the frame in flight, if any, at the DMA by tag and pushes its status
  record as aborted;
* loads the majority of the three frame counters into all of them
  (``seq.count_load`` with ``seq.count_value``, and both copies here), the
  majority of the two line counter copies and the primary line counter into
  both copies, and likewise for each exposure line counter.

``STATUS.RECOVERING`` stays high until the register block signals
``repair_done``. Recovery-class faults reported meanwhile are recorded in
``FAULT_STATUS`` but do not start a second recovery. The repair takes at most
435 cycles without host accesses and 645 under back-to-back host writes, and
a commit pass running at the request may delay its start by at most 520
cycles (a stage pass and the restore walk of a cancelled commit), so
recovery returns to run within 1,165 cycles, plus the wait for the first SOF
that arrives at the ingress after the restart. The bound checker and the
unit testbench hold the looser bound of 1,465 cycles. With a stop
pending, recovery ends in stopped.

Fault collector
---------------

Every unit reports faults as one-cycle pulses at the bit positions of
``fault_e`` on ``unit_fault``. The manager ORs them with its own
(``COUNTER``, ``PROGRESS`` and ``WATCHDOG``) into the detections of the
cycle, which it registers once before acting on them. ``TEST_FRAME`` is
raised by the DMA and collected like any other unit fault. It is not of the
recovery class, so it reaches ``FAULT_STATUS``, the interrupt and the fault
pair but starts no recovery. The DMA raises it only for a test frame whose
CRCs differ from the expected values, not for an aborted one. ``REF_CRC``
from the noise filter is handled the same way: it is recorded and reaches the
interrupt and the pair through their masks, the frame is not aborted and no
recovery starts. The next frame loses its reference through the
``ref_fail`` input of the link instead (see `Reference state`_).
``READ_ORDER`` is of the recovery class. ``BUS_ERROR`` and ``BUS_TIMEOUT``
from the fetch engine start no recovery, and a read error response ends the
frame through ``read_error`` (see `Reference aborts`_).

=================  ============================================================
output             rule
=================  ============================================================
``FAULT_STATUS``   bit set by a detection, cleared by a host W1C; a detection
                   in the cycle of the clear wins
``IRQ_STATUS``     ``FAULT`` set by a detection not masked by
                   ``FAULT_IRQ_MASK``; ``FRAME_DONE`` and ``FRAME_ABORTED``
                   set by ``desc.done``; ``COMMIT_DONE`` and ``COMMIT_FAILED``
                   by the register block; W1C
``irq``            registered OR of ``IRQ_STATUS & IRQ_ENABLE``
``CORR_COUNT``     sum of the ``corrected`` counts of every unit, saturating
=================  ============================================================

Fault pair
~~~~~~~~~~

A detection not masked by ``PAIR_MASK`` sets the pair state, which is held
in two separate flops, one true and one complement, that drive ``fault_p``
and ``fault_n``. The pair shows fault two cycles after the unit's report.
Each unit reports within a few cycles of its check, well inside the 16-cycle
limit. In reset both rails are forced to fault.

The pair state clears when ``desc.done`` reports a record that is not aborted
for a frame that was granted after the last unmasked detection. The manager
keeps one bit per tag. A grant sets the bit of its tag, an unmasked detection
clears every bit, and ``done`` clears the pair state only if the bit of
``done_tag`` is set. A frame in flight at the time of a fault can therefore
never clear the pair.

Because detections are registered once, a detection acts one cycle after the
unit reports it. The cycles in which a grant and a detection meet are
handled as follows:

=====================================  ========================================
grant                                  bit of the granted tag
=====================================  ========================================
in the cycle of the unit's report      cleared by the detection in the next
                                       cycle
in the cycle after the report, when    set, because the frame was granted
the detection acts                     after the report
=====================================  ========================================

A ``done`` in the cycle in which a detection acts never clears the pair.

A ``TEST_FRAME`` detection concerns the test frame alone. The DMA reports it
when it checks the test frame's record, and by then the next sensor frame
may have been granted. If ``TEST_FRAME`` is the only unmasked detection of
the cycle, it clears only the bits of the tags that were granted as test
frames (a second set of bits, written at every grant), so a sensor frame
granted after the test frame still clears the pair and the failed test frame
never does. A frame granted in the cycle in which such a detection acts
gets its bit, a test frame included, by the rule above.

Counters
--------

The frame counter is kept three times: the primary copy in the ingress and
two copies here. All three are compared in every cycle. A difference raises
``COUNTER`` and starts a recovery, which loads the bitwise majority of the
three into all three. A single upset in any copy is thus outvoted and cleared,
and the frame after the next SOF has the right count. The comparison pauses
while a recovery runs, because the counters are being reloaded.

The line counter is kept twice here. Both copies follow the primary line
counter of the ingress: in each cycle in which ``seq.line_count`` changes,
both copies advance by one, or clear when the new value is 0. Both copies
and the value of ``seq.line_count`` one cycle earlier are compared in every
cycle, and a difference raises ``COUNTER``. An upset in either copy or a
jump of the primary by more than one line is detected.

The merge unit counts the lines of each exposure that have entered it in the
current frame (``lines.lines[e]``, see :doc:`hdr`). Each of these three
counters is kept twice here, as copies A and B, and both copies follow it
by the rule of the line counter copies above: on a change they advance by
one, or clear when the new value is 0. Both copies and the counter's value
one cycle earlier are compared in every cycle outside a recovery, and a
difference raises ``COUNTER`` and starts a recovery. The merge unit clears
its counters at the flush of that recovery, and the copies clear with them.
With one exposure only the counter of exposure 0 moves.

Watchdog, progress timeout and fault injection
----------------------------------------------

The window watchdog (``WDG_CTRL``, ``WDG_OPEN``, ``WDG_CLOSE``), the frame
progress timeout (``PROGRESS``) and fault injection (``INJ_CTRL``) complete
the safety manager.

===============  ==============================================================
feature          rule
===============  ==============================================================
watchdog         With ``WDG_CTRL`` set, a counter counts cycles since the last
                 service (or since the enable). A service when the count is
                 below ``WDG_OPEN`` raises ``WATCHDOG``. A service at a count
                 from ``WDG_OPEN`` to ``WDG_CLOSE``, both included, is in the
                 window. A count that reaches ``WDG_CLOSE`` with no service in
                 that cycle raises ``WATCHDOG``. Either fault restarts the
                 count. The count is 0 in the first cycle with the watchdog
                 enabled and in the cycle after a service or a fault. A
                 service d cycles after the previous one is early for d ≤
                 ``WDG_OPEN`` and in the window for ``WDG_OPEN`` < d ≤
                 ``WDG_CLOSE`` + 1. Without a service, ``WATCHDOG`` is raised
                 ``WDG_CLOSE`` + 1 cycles after the last one.
progress         With ``PROGRESS`` not 0, a frame in flight that makes no
                 progress for ``PROGRESS`` cycles before its ``frame_end``
                 raises ``PROGRESS`` (recovery). See `Progress timeout`_.
injection        ``KIND`` 2 (counter upset) flips bit ``BIT`` of a stored
                 counter chosen by ``TARGET``: 0 frame copy A, 1 frame copy
                 B, 2 line copy A, 3 line copy B, 4 + e copy A and 7 + e
                 copy B of the line counter of exposure e. A frame copy holds
                 32 bits and a line or exposure copy 12. The register block
                 refuses with PSLVERR
                 a counter upset whose ``BIT`` is at or past the width of its
                 copy, so every upset that arrives flips exactly one bit.
                 The flip is applied to the value that the copy takes in
                 that cycle, after a grant or line advance, so an upset that
                 meets an advance is kept.
                 ``KIND`` 3 (forced timeout)
                 raises ``PROGRESS`` in the next cycle of a frame in flight
                 before its ``frame_end``, whatever the limit. ``ARM`` clears
                 when the injection has been applied.
===============  ==============================================================

Progress timeout
~~~~~~~~~~~~~~~~

The progress counter restarts at each of these events of a frame in flight:

* the grant of the frame;
* a line end accepted at the sensor input (``input_line_end``, a beat with
  ``tlast`` taken on ``s_axis``, of any exposure);
* a change of ``seq.line_count`` (a line of the last exposure leaving the
  elastic buffer);
* a change of any exposure line counter of the merge unit.

The counter is 0 in the cycle after an event and counts every cycle without
one. ``PROGRESS`` is raised in the cycle in which the counter reaches the
limit. Two events ``PROGRESS`` cycles apart therefore never fault, and two
events ``PROGRESS`` + 1 cycles apart always do. Timing stops at
``frame_end``, so the drain of the pipeline is not timed.

Because line ends count as they enter the block, a hold in the pipeline
(the shading unit's row gains at the first pair of a frame, or a filtered
frame that waits for a reference row) does not lengthen the gap. The limit
need only cover the longest gap between two line ends of any exposure at the
sensor input. A stall of the sensor in the middle of a line longer than the
limit still faults, because no line end arrives and the buffer output stops
once it has passed the beats that came before. A pipeline that stops while
the sensor keeps sending is found by the elastic buffer overflow instead.

The ingress drops every sensor beat while a test sequence runs
(``seq.test_running``), so line ends taken in that window do not count. A
test frame makes progress through ``seq.line_count`` and the exposure
counters alone.

Injections of ``KIND`` 0 and 1 (bit flips) do not reach the safety manager.
The register block applies them to its own staging words or sends them to
the units that hold the target store, as listed in the interface
specification's "Fault injection" table (see also :doc:`regs`). With
``KIND`` 2, a ``TARGET`` above 9 changes no counter and is not acknowledged,
so ``ARM`` stays set until you rewrite ``INJ_CTRL``.

Ports
-----

==============  =================================  ==============================
port            type                               function
==============  =================================  ==============================
test_pair       logic                              committed pair flag of the
                                                   test sequence
geom            geom_cfg_t                         committed geometry (width and
                                                   height of the reference key)
dma_cfg         dma_cfg_t                          committed DMA registers (both
                                                   base sets, strides, format,
                                                   ``ALTERNATE``)
tnr_enable      logic                              ``TNR_CTRL.ENABLE`` of the
                                                   committed set
seq             klt_seq_if.ctrl                    gating of the ingress
desc            klt_desc_if.ctrl                   descriptors, aborts, records
ctl             klt_ctl_if.safety                  register block
lines           klt_lines_if.mon                   exposure line counters of the
                                                   merge unit
tone            klt_tone_if.seq                    grants and test sequence to
                                                   the tone unit, grid in use
                                                   back
tnr             klt_tnr_if.seq                     reference decision to the
                                                   noise filter, its outcome
                                                   back
flush           logic                              pulse to the pixel units
                                                   behind the ingress
frame_done      logic                              pulse to the statistics unit
                                                   at a normal frame end
unit_idle       logic [PIPE_UNITS-1:0]             idle of every pixel unit and
                                                   the statistics unit
unit_fault      logic [FAULT_UNITS-1:0][15:0]      fault pulses of every unit
unit_corrected  logic [FAULT_UNITS-1:0][3:0]       corrected counts
input_line_end  logic                              a beat with ``tlast`` taken
                                                   at the sensor input
fault_p,        logic                              fault pair
fault_n
irq             logic                              level interrupt
==============  =================================  ==============================

The parameters ``PIPE_UNITS`` and ``FAULT_UNITS`` set the widths (10 and 12 in
``klt_isp``, also the defaults). ``klt_isp`` drives ``input_line_end`` from
its own ports (``s_axis_tvalid``, ``s_axis_tready`` and ``s_axis_tlast``).
``RECORDED_UNITS`` has one bit a unit of ``unit_corrected`` and defaults to
bits 6 and 8, the DMA and the statistics unit in ``klt_isp``. ``unit_idle`` carries the ``frame.idle`` of the pixel
units from the ingress to the colour unit in bits 0 to 5, that of the
statistics unit in bit 6, that of the merge unit in bit 7, that of the tone
unit in bit 8 and that of the noise filter in bit 9. The merge unit reports
its faults and corrections in unit 9 of ``unit_fault`` and ``unit_corrected``,
the tone unit in unit 10 and the noise filter in unit 11, so the older units
keep their places. The noise filter is not in ``RECORDED_UNITS``, because its
corrections belong to the frame in the pixel units like those of every other
pixel unit. The statistics unit holds its idle low until
the bank that the next frame will fill has been read out, so the grant waits
for the readout. The DMA is left out on purpose. Its idle stays low until the
record of a frame has been answered, and that record is queued only at the
frame end, so a frame end or grant that waited for it would never come. The
DMA is instead gated by ``desc_ready``.

Test plan
---------

The unit testbench ``dv/unit/safety/tb_safety.sv`` drives models of the
ingress, the DMA, the pixel units and the register block. It checks:

* stopped after reset, the fault pair at fault in reset and clear after it,
  start and stop;
* the grant conditions one at a time (busy units, a commit hold, a missing
  ``desc_ready``) and the descriptor contents;
* a normal frame end with its status record;
* corrections reported between frames, in flight, in the cycle of a grant,
  in the cycle before a frame end and in the cycle of the end, each counted
  in the record of the table in `Correction count`_, and corrections of the
  DMA and the statistics unit counted in ``CORR_COUNT`` only;
* a malformed frame and a bus error abort, with flush, drop, abort tag and
  record;
* recovery from each recovery-class fault, with the bound on
  ``STATUS.RECOVERING``;
* the fault pair raised at most 16 cycles after the unit's report, kept
  through a frame in flight at the time of the fault, and dropped after the
  next clean frame;
* ``PAIR_MASK`` and ``FAULT_IRQ_MASK``, W1C clears and a clear in the cycle of
  a new fault;
* the interrupt for frame done, frame aborted, fault, commit done and commit
  failed;
* a counter upset in each copy (by injection): detected, outvoted and cleared
  by the recovery, and the next frame with the right count;
* an upset of each frame counter copy in the cycle of a grant whose advance
  toggles the upset bit (bits 0 to 3), and of each line and exposure counter
  copy in the cycle in which its counter moves (by one line, or back to 0):
  the copies differ in exactly that bit, ``ARM`` clears, ``COUNTER`` and a
  recovery follow, and the next frame has the right count;
* an upset of copy A at a grant: the tone link has the count before the
  flip, the descriptor the count with the bit flipped, and the bound checker
  holds;
* staggered frames of two and three exposures whose longer exposures run
  ahead of the last one for longer than the progress limit: the exposure
  counter copies follow the merge unit and no fault is raised, while a stall
  of every exposure still raises ``PROGRESS``;
* an upset in copy A and in copy B of each exposure line counter in the
  middle of a staggered frame, and a jump of an exposure counter by two
  lines: ``COUNTER``, recovery, an aborted record, both copies cleared with
  the merge unit's counters, and two clean frames after it;
* the watchdog serviced inside, before and after its window, and the
  progress timeout by a stall in the middle of a frame and by injection;
* line ends at the sensor input exactly ``PROGRESS`` cycles apart while the
  buffer output is held for longer: no fault. One gap of ``PROGRESS`` + 1
  cycles: ``PROGRESS`` in the cycle of the late line end. Sensor line ends
  during a test frame: no progress, and the timeout ``PROGRESS`` + 1 cycles
  after the grant;
* a commit pending when a frame is aborted: ``commit_allow`` rises once the
  units are idle and the next SOF waits 810 cycles for the commit hold;
* a counter upset armed for a target that holds no counter (10): no effect
  and ``ARM`` kept;
* ``frame_done`` exactly in the cycles in which a record without the aborted
  bit is pushed, and ``test_end`` exactly when the record of the last test
  frame of a sequence is pushed (after a normal end and after a bus error
  abort) or at a restart during a sequence;
* ``ctl.grant`` at every grant and test start, and ``commit_allow`` low from
  a test start to the last grant of its sequence;
* the tone link in every cycle: ``grant`` and ``start`` as they happen,
  ``frame_count`` equal to the count the ingress counter takes, the test
  events one cycle late, and ``in_flight`` from the cycle after each grant to
  the frame's record or abort and over each test sequence. The directed
  checks look at ``in_flight`` during a frame and after its end, between the
  two frames of a test pair, and at a grant that meets a ``START``, where it
  is low;
* a test frame pair: both grants marked as test frames and only the second
  as the second, the second granted through a commit hold, no test end after
  the first record and one after the second, a request during the pair
  served after it, and the grid bits of each record taken at its end (with
  the frame count 0 when no grid is valid);
* a pair ended by a recovery between its frames, by ``STOP`` between its
  frames and by a recovery in its first frame: one test end each, no second
  test frame, and the next grant an ordinary one;
* a commit requested between a test start and its grant: the test frame is
  granted, and the commit starts after its end;
* a failed test frame that keeps the pair at fault while a sensor frame
  granted after it clears the pair, and a ``TEST_FRAME`` detection together
  with another fault, which clears every tag;
* a grant in the cycle in which a detection acts (after a malformed abort,
  after a fault between frames, and after a ``TEST_FRAME`` detection, for a
  sensor and for a test frame): the granted frame's clean record clears the
  pair. A grant in the cycle of the unit's report does not;
* test frame requests: pending while a commit hold blocks them, a second
  request without effect, ``STOP`` cancelling the request, a request while
  stopped served as soon as ``START`` takes effect, ``desc_test`` on the test
  frame's grant only, a request during a test frame served at the first idle
  point after it, a test start winning against a waiting sensor SOF, no start
  without ``desc_ready``, and a start cancelled by a recovery before its
  grant;
* stop with a frame in flight, and reset in the middle of a frame;
* ``start`` in the cycle after every grant, and the bases of the set of the
  frame before at every ``start``, checked against the frame count parity;
* the reference rule with each condition false on its own: the enable,
  ``ALTERNATE``, each of the nine key fields changed by a commit (and a
  commit outside the key that keeps the reference), ``STOP`` and ``START``,
  ``START`` while running, a recovery between frames, a malformed frame
  before, a write error of the frame before between frames and in the cycle
  of the grant, an overdue report between frames, a failed reference (in the
  middle of the frame and in the cycle of its end), the first frame of a test
  pair and of a single test frame, the first live frame after each, and the
  first frame after a reset;
* the enable and ``ALTERNATE`` switched on in one commit at an even and at
  an odd frame: no reference, and the reference in the next frame;
* a reference read error and a write error of the reference frame, in the
  middle of the frame and in the cycle of ``start``, each with flush, drop,
  abort tag and a record with aborted, reference used and read error, and
  no abort for a frame that reads no reference (also when the frame before
  read one);
* ``REF_CRC``: in ``FAULT_STATUS``, the interrupt and the pair, no recovery,
  the frame not aborted and its record with reference failed;
* ``READ_ORDER``: a recovery with an aborted record and no reference in the
  next frame;
* the three reference bits at 0 in every record while the filter is off.

Every test runs with the safety checker bound, and one run starts from a
random state of every flop. The grants at a detection, the upsets at an
advance, the upsets of copy A at a grant and the progress gaps run alone, in
tests of their own that select them with ``+case``.

The formal harness ``formal/safety_recovery.sby`` proves by k-induction at
depth 20 that, with a register block that answers a repair within 8 cycles,
recovery ends at most 9 cycles after it starts, for any faults, frames, test
frame requests and host requests. The bound grows one for one with the repair
time. ``klt_safety_chk`` checks the full bound of 1,465 cycles as concurrent
SVA in every simulation. It checks that a grant never meets a frame in flight
or a recovery, and meets a commit hold only after a test start. It also checks
that a test start never meets a grant, a frame in flight, a commit hold or a
recovery, that a descriptor has ``desc_test`` set only after a test start and
``desc_test_second`` exactly on the second grant of a pair, that test starts
and ends alternate, that the tone link's grant and frame count match the grant
and the descriptor (with the upset bit flipped when copy A is upset at the
grant), that the tone link's ``in_flight`` follows the grants, frame ends,
test starts and test ends in every cycle, that every frame end finds room for
its record in the status queue, so no ``frame_done`` or ``test_end`` is lost,
and that an upset of any counter copy is seen in the next cycle.

For the noise filter the checker asserts that ``start`` follows exactly one
cycle after each grant, that ``use_ref`` comes only with ``start``, the
enable and ``ALTERNATE``, that no first test frame and no first frame after
a start or recovery uses a reference, that bases and strides are multiples
of 16 bytes at ``start``, and that ``ref_done`` comes only while a frame is
in flight. It also keeps its own account of the reasons of the rule, from
the events and a full copy of the key fields, and asserts at every
``start`` that ``use_ref`` is set exactly when no reason holds. It covers a
reference used, no reference for each of the eleven reasons alone, the
switch-on at an even and at an odd frame, a frame aborted by a read error, a
frame aborted by its reference frame's write error and a failed reference.

``formal/safety_watchdog.sby`` proves the watchdog window by k-induction at
depth 20, for WDG_OPEN and WDG_CLOSE from 0 to 15 and over their full range.
Both harnesses drive the safety manager through one shared environment,
``formal/klt_safety_hookup.sv``. It ties the commit reports, the interrupt
controls and the corrected counts to 0, lets one unit report faults and
leaves every other input free, the exposure line counters, the sensor line
ends, the pair flag, the tone unit's grid in use, the noise filter's outcome
and read error, the enable and the reference key fields included. Both proofs pass with the
reference decision in place (recovery 4 s, watchdog 3 s for both tasks,
each run alone). Each
harness sets the fault clear (never for the recovery proof, in every cycle
for the watchdog proof).
