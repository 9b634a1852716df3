Input checker
=============

The input checker (``klt_ingress``) takes the sensor stream, holds it in the
1,024-pair elastic buffer and checks each frame in stream order at the buffer
output before it enters the pipeline. A frame holds one, two or three
exposures, interleaved line by line, and the checker passes only beats that
the merge unit can use. It also gates frames for the sequencer, keeps the
primary frame and line counters and generates the known-answer test frame
(``klt_ingress_gen``). The sensor cannot be stalled, so ``s_axis_tready`` is
high in every cycle out of reset and low in reset.

Ports
-----

==================  =====  =================================================
port                dir    function
==================  =====  =================================================
clk, rst            in     clock and synchronous reset
geom                in     committed geometry (``W``, ``H``, Bayer phase)
cfg                 in     ``ingress_cfg_t``, pattern of the test frame,
                           exposure count ``E`` (0 counts as 1) and the
                           pair flag of the test sequence
s_axis_*            in     sensor stream, as in the interface specification,
                           ``s_axis_tdest`` the exposure index
seq                 \-     ``klt_seq_if.ingress``
frame               \-     ``klt_frame_if.unit``
out                 out    ``klt_exp_if.src``, 12-bit lanes and the exposure
                           index of each pair
fault               out    ``klt_fault_if.src``
inj                 in     ``inj_req_t``, injection request
inj_done            out    pulse when a flip has been written into the buffer
==================  =====  =================================================

Normal operation
----------------

Every beat with ``s_axis_tvalid`` high is registered. A registered beat is
pushed into the buffer when the input gate is open, and dropped otherwise.
A buffer word holds both pixels, the exposure index (``s_axis_tdest``), the
SOF and end-of-line flags and a flag for a beat with only lane 0 kept
(``tkeep`` of ``4'b0011``). Lane 1 of such a beat is stored as 0. Words are
29 bits with 8 SECDED check bits and are held in a ``klt_fifo`` of 1,024
entries. At that size the FIFO uses its paired organization (see the FIFO
section of the common modules specification): two words share one word of a
single-port RAM of 512 x 74 bits, built from six ``fakeram7_256x32``, and the
port alternates between writing and reading pairs, so one push and one pop
can happen in every cycle. While a test frame
runs, the generator takes the place of the input register (see
`Known-answer test frame`_).

The FIFO delivers decoded words. A popped word passes two registers and then
reaches the buffer head, four cycles after its push when the buffer is
empty. The checker takes its decision on the
head and writes the result into the output register, which drives ``out``.
The pop, the two registers and the head advance on one enable that is high
when the output register is empty or ``out.ready`` is high, and that is held
low while an ungranted SOF is at the head. The 1,024 pairs held count the
FIFO's entries, the two registers and the head, so the FIFO itself never
fills.

A frame SOF is a beat with SOF and exposure index 0. The SOF of a later
exposure belongs to the frame in flight and never starts a frame. The input
gate follows the sequencer, whatever ``E`` is:

* After reset, after ``seq.restart`` and after ``frame.flush`` the gate is
  closed. While it is closed every beat is dropped without a fault.
* While the gate is closed and ``seq.run`` is high, the first frame SOF opens
  it and is pushed.
* While the gate is open every beat is pushed. If ``seq.run`` is low when a
  frame SOF arrives, that beat is dropped and the gate closes, so the frame
  in flight finishes and later frames are dropped.

Grant
~~~~~

A frame SOF at the buffer head waits for the grant. ``seq.sof_waiting`` is
high while it waits. A ``seq.grant`` pulse while ``sof_waiting`` is high lets the
SOF pass, and it leaves the head in the cycle after the grant if ``out`` is
not stalled. A grant while ``sof_waiting`` is low lets nothing pass.

``seq.frame_start``, ``seq.frame_end``, ``seq.frame_abort`` and the fault
pulses are registered, so each is high for one cycle in the cycle after the
beat that caused it left the head.

With an empty buffer and a granted frame a beat reaches ``out.valid`` six
cycles after it is presented on ``s_axis``.

Frame checks
------------

The checker counts the pixels of the current line (2 for a full beat, 1 for
a lane-0-only beat) and the completed lines of each exposure. Because the
lines of different exposures are never interleaved, one pixel counter serves
every exposure. At a frame SOF that passes, the checker takes the exposure
count from ``cfg`` for the whole frame and clears the state of every
exposure. For a beat at the head of a granted frame:

=========================================  ===================================
condition                                  outcome
=========================================  ===================================
frame SOF                                  malformed, and the beat stays at
                                           the head as the SOF of the next
                                           frame
pixels before the beat already W           malformed (line too long)
a lane-0-only beat anywhere in a line      malformed (line too short)
``tlast`` and the line's pixel count,      malformed (line too short)
this beat included, is not W
any rule of the next table broken          malformed
``tlast`` and the count is W               end of line of the beat's
                                           exposure, and after line H of the
                                           last exposure the frame ends
otherwise                                  the beat passes
=========================================  ===================================

With one exposure only the index rule of the next table can fail, so a
frame with ``E`` = 1 is checked as before, and any beat with an index other
than 0 is malformed. Index ``e`` denotes the beat's exposure and ``E - 1``
the last one.

=========================================  ===================================
rule                                       the beat is malformed when
=========================================  ===================================
index                                      ``e`` is ``E`` or more
line                                       the line in progress has pixels
                                           and belongs to another exposure
SOF order                                  it has SOF and exposure ``e - 1``
                                           has had none, or ``e`` has had one
started and ended                          it has no SOF and ``e`` has had no
                                           SOF or has ended H lines
pool room                                  ``e`` is a longer exposure and the
                                           room of the pool of its row is 0
quad rows                                  it opens line ``N`` of the last
                                           exposure and a longer exposure has
                                           ended ``N | 1`` lines or fewer
=========================================  ===================================

The quad rule is the interface specification's ``2 floor(N/2) + 2`` lines,
compared without an adder. The pool rule is the rule ``n >= P + Q`` of the
same section, kept as a count of room. The pool index ``n`` of a beat equals
the number of words its pool has received in the frame, so the checker
holds ``P + Q - n`` for each pool instead of ``n`` and ``Q``. At the frame
SOF every room is ``P`` (32,768 with two exposures, 16,384 with three). A
passed beat of a longer exposure takes one from the room of its pool, and a
passed beat in an odd row of the last exposure adds one to every room. A
room never exceeds ``P``, because the quad rule keeps ``Q`` at or below every
``n``, so each fits in 16 bits.

The checker keeps this state for each exposure, cleared by every frame SOF
that passes:

================  ======  ======================================================
state             bits    content
================  ======  ======================================================
``started[e]``    1       the SOF of exposure ``e`` has passed
``lines[e]``      12      lines of exposure ``e`` ended in the frame
``room[e][p]``    16      room of the pool of rows of parity ``p``, for the
                          longer exposures 0 and 1 only
================  ======  ======================================================

Beside it the checker holds, for the frame, the pixel count of the line in
progress (12 bits), the exposure of the last passed beat (2 bits) and the
index of the last exposure (2 bits).

A passed beat goes to ``out`` with its exposure index, ``sof`` set on the
first beat of each exposure and ``eol`` set on a beat with ``tlast``. When
line H of the last exposure ends, ``seq.frame_end`` pulses for the beat and
the checker waits for the next frame SOF. The longer exposures have ended
then, because the quad rule holds for line H - 1. A beat that is not a frame
SOF while the checker waits is dropped silently, a SOF of exposure 1 or 2
included.

A malformed beat is never passed. On it ``seq.frame_abort`` and
``FLT_MALFORMED`` pulse for one cycle, and the checker drops beats from the
buffer up to the next frame SOF, which then waits for its grant. An early
frame SOF is therefore the start of the next frame, and a line one pixel
short followed at once by SOF loses only the malformed frame. When the SOF
that follows at once belongs to exposure 1, it is dropped with the rest of
the frame.

``seq.drop`` aborts the granted frame without a fault. It acts from the
cycle after the grant, in which the frame's SOF is still at the head, until
the frame's last beat has left the head. The beat that leaves the head in
the cycle of the drop is not passed, the output register is emptied and the
checker drops beats up to the next frame SOF, so no beat of the frame
reaches ``out`` after the drop. A granted SOF that cannot leave in that
cycle is dropped when it does. At any other time ``seq.drop`` only empties
the output register.

Elastic buffer overflow
-----------------------

The buffer holds up to 1,024 pairs, counted from the push until the pair
leaves the head (passed or dropped), so the prefetched words count. The
count is ``held`` (11 bits, 0 to 1,024), which you can read at
``u_ingress.held`` from ``klt_isp`` to find the peak occupancy of a run. A
beat that is to be pushed while 1,024 pairs are held, with none leaving the
head in that cycle, is lost. ``FLT_EB_OVERFLOW`` pulses and the gate closes, and
stays closed until ``seq.restart`` or ``frame.flush``, which the sequencer
issues for recovery. A held count of 1,024 is legal and raises no fault.

Restart and flush
-----------------

``seq.restart`` and ``frame.flush`` have the same effect. In one cycle the
buffer is emptied, the read pipeline and the output register are cleared,
the checker waits for a frame SOF, a pending grant is forgotten and the gate
closes. The frame counter keeps its value. The next frame is the first frame
SOF that arrives at the input with ``seq.run`` high after the pulse. Both act in the
cycle in which they are high, ahead of a grant or a beat in that cycle.

``frame.idle`` is high when the checker is not inside a granted frame and
the output register is empty. Beats of a frame that waits for its grant do
not make the unit busy.

Counters
--------

``seq.frame_count`` is the primary frame counter. It is cleared by reset,
loaded with ``seq.count_value`` by ``seq.count_load`` and incremented by
every ``seq.grant`` pulse, in the cycle after the pulse, so that it moves
with the sequencer's own copies. A load and a grant in one cycle give
``count_value + 1``.

``seq.line_count`` is ``lines[E - 1]``, the lines of the last exposure
completed since the frame SOF of the frame in flight. It returns to 0 when a
frame SOF passes the checks and after a restart or flush, rises by one at
each passed end of line of the last exposure and holds its value between
frames, so it never moves by more than one line at a time. The index of the
last exposure is taken at the frame SOF, so a new ``E`` at the grant does not
move the count between frames.

Known-answer test frame
-----------------------

A ``seq.test_start`` pulse replaces the sensor by the generator for a test
sequence of one frame, or of two frames when ``cfg.test_pair`` is set. The
sequencer gives the pulse only while no frame is in flight and
the pipeline is idle. As on a restart, the pulse clears the buffer, the read
pipeline and a pending grant, so buffered sensor beats and the beat in the
input register in that cycle are discarded uncounted. The checker state, the line counter and the frame
counter are kept. The input gate closes.

The sequencer loads the committed set into the shadow registers at the pulse,
and the new values reach ``geom`` and ``cfg`` one cycle later. The generator
therefore latches ``geom``, ``cfg.test_pattern``, ``cfg.exposures`` and
``cfg.test_pair`` in the cycle after the pulse and writes one frame of ``E``
exposures of ``W`` x ``H`` pixels with the pattern given in the interface
specification's "Known-answer test frame". With the pulse in cycle ``T``, the
SOF beat is written in cycle ``T + 3``. Each line is ``W/2`` beats in
consecutive cycles, ``eol`` set on the last, followed by 16 idle cycles. Lane
0 holds the left pixel. The pixel values need no multiplier. The ramp adds
constants per pair and per line, the bar index advances on a pair counter that
is compared with ``W/16``, the LFSR steps twice per beat and the checker reads
bit 2 of the pair index and bit 3 of the row. Test beats pass through the
buffer, the grant and the frame checks exactly as sensor beats do.

The generator steps through slots ``t = 0, 1, ...`` and in each slot sends
line ``t - 2e`` of every exposure ``e`` in index order, where that line
exists. A slot position without a line is skipped in the idle cycles after
the previous line, so every line is still followed by exactly 16 idle
cycles. The frame ends with line ``H`` of the last exposure, in slot ``H - 1
+ 2 (E - 1)``. With ``E`` = 1 this is the frame described above.

With the pair flag latched, the generator does not stop at the end of the
first frame. It returns to slot 0 and row 0 and restarts the pattern, so
the second frame is identical to the first, with the same settings and
stagger. Its SOF beat is written after the 16 idle cycles that follow the
first frame's last line, in the first cycle in which the buffer-full pause
allows it. Each frame's SOF waits at the buffer head for its own grant.

Exposure ``e`` repeats the row of exposure 0 shifted right by ``e`` pixels.
The generator forms the pair of exposure 0 at the same position and keeps
the pair before it, so pair ``c`` of exposure 1 is lane 1 of pair ``c - 1``
and lane 0 of pair ``c``, and pair ``c`` of exposure 2 is pair ``c - 1``.
The pixels that wrap around into pair 0 are the last pair of the same row,
and the LFSR of a row has to start from the state of that row. Both come
from a history of the last four rows of exposure 0 (their first LFSR state
and last pair, 40 bits a row), read two rows back for exposure 1 and four
rows back for exposure 2. The ramp of row ``t - 2e`` starts at the ramp of
slot ``t`` less ``262 e``.

``seq.test_running`` is high from the cycle after ``test_start`` until the
test window ends. In the window every sensor beat is dropped without a fault
and counted in ``seq.test_dropped``. The sequencer pulses ``seq.test_end``
when the test sequence has ended in the pipeline, that is when the status
record of its last frame is pushed, whether it was aborted or not. The window
therefore covers both frames of a pair. The window ends at the first sensor
frame SOF that arrives on ``s_axis`` in or after the cycle of ``seq.test_end``
and after the last test beat has been written into the buffer. That SOF is not
counted. As after a restart, it opens the gate when ``seq.run`` is high, and
``test_running`` falls two cycles after it arrives. A SOF of a later exposure
does not end the window and is counted as a dropped beat. ``s_axis_tready``
stays high throughout. Because the window lasts until the test frame has
drained, the sensor frame that follows meets an idle pipeline and never waits
at the buffer head for the drain, which at 3,840 pixels a line would overflow
the buffer.

==================  ===================================================
signal              behaviour
==================  ===================================================
``test_running``    set in the cycle after ``test_start``, cleared by
                    the SOF that ends the window, reset, ``seq.restart``
                    and ``frame.flush``
``test_dropped``    32-bit count of dropped sensor beats, saturates at
                    ``2^32 - 1``, cleared only by reset
==================  ===================================================

A ``test_start`` while ``test_running`` is still high (the previous test
frame has ended and no sensor SOF has come yet) starts another test frame
and the window goes on until a SOF after the ``seq.test_end`` of the new
sequence. ``seq.restart`` or ``frame.flush`` during a test sequence,
between the two frames of a pair included, stops the generator, ends the
window and has its usual effect, so no further test frame is sent and the
next frame is the first sensor SOF after it. A sensor beat that arrived
in the cycle before the pulse is still counted. ``seq.drop`` during a test
frame drops the remaining test beats at the buffer head while the generator
runs on.

Buffer occupancy
~~~~~~~~~~~~~~~~

A test frame cannot overflow the buffer. The pipeline is idle at
``test_start``, and the test SOF waits at the head (``seq.sof_waiting``)
from cycle ``T + 7``. The conditions under which the sequencer gave the
pulse still hold, so it grants the SOF at once. From the grant on the buffer
drains one pair per cycle while ``out.ready`` is high, and the generator
writes at most one pair per cycle, so the buffer holds only the few pairs
written before the grant.

The second frame of a pair is written while the first drains, and its SOF
waits at the head until the first frame has ended and the sequencer grants
it. This is the case of a late grant below.

A late grant or a stalled pipeline is covered as well. The generator forms
no beat while 1,023 or more pairs are held. A formed beat is written in the
next cycle, so the count reaches at most 1,024, which is legal, and no test
beat is lost. The hold only delays the frame and leaves its data unchanged,
with any exposure count.

Errors
------

The buffer word is decoded inside the FIFO. The unit keeps the FIFO's report
with the word and raises it when the word moves into the head, one cycle
later on ``fault``. A single-bit error is corrected and counted on
``fault.corrected``. A double-bit error raises ``FLT_ECC_DATA`` for one cycle
and the word is used as received. The recovery that follows restarts the
unit. Each word is decoded and counted once, however long it waits.

Fault injection
~~~~~~~~~~~~~~~

The elastic buffer is injection target ``INJ_ELASTIC`` (3), with a codeword
of 37 bits. While
``inj.arm`` is high for this target, the flip from ``klt_inj_mask`` is XORed
into the codeword at the encoder output on the next write into the buffer
(sensor or test beat), and ``inj_done`` pulses in that cycle. Beats
that are dropped at the gate are not written and do not take the flip. The
flipped word is decoded as above when it reaches the head, so a single flip
is corrected and counted and a double flip raises ``FLT_ECC_DATA``. A word
that is discarded by a restart or a ``test_start`` before it reaches the
head raises nothing.
