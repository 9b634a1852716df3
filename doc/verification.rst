Verification
============

Kloten-ISP is checked against one transaction-level reference model written
in Python from the specification. The model gives the expected memory
contents of every frame: the Y and UV planes, the metadata record and the
addresses they go to. The unit testbenches take their vectors from the same
model, one function per unit, and the top-level testbench compares the
memory image of each frame with it. A floating-point model of the demosaic
and the bilinear and ECI interpolators of the thesis "Effective
color-difference-based interpolation algorithm for CFA images demosaicking"
(Sections 2.1 and 2.3) run beside the bit-exact model on a synthetic image
set, and the CPSNR table below comes from them.

Reference model
---------------

The model lives in ``dv/model/klt_model``. It uses NumPy and the standard
library only, has no state between calls and needs no seed. Each unit has
one module with a ``run`` function that takes whole frames as integer
arrays and its configuration as a dict keyed by the field names of the
unit's struct in ``klt_pkg`` (for example ``cfg["green"]["t1"]``).
``regs.decode`` builds these dicts from a register image, so a test can
program the model exactly as it programs the block.

============  ==================================  ==================================================
module        function                            result
============  ==================================  ==================================================
regs          ``decode(image)``                   committed configuration, one dict per struct, from
                                                  a register image (offset to value)
regs          ``image(writes)``                   reset values with the given writes applied
ingress       ``split(beats, W, H)``              granted frames in stream order, each well formed
                                                  with its pixels or malformed with its reason
frontend      ``run(raw, cfg, geom)``             20-bit linear frame from 12-bit codes
shading       ``run(linear, cfg, geom, grid)``    20-bit frame, shaded and white-balanced
green         ``run(raw, cfg, geom)``             green plane, the sample at green sites
cdiff         ``run(raw, green, cfg, geom)``      R, G and B, shape (H, W, 3)
color         ``run(rgb, cfg, lut)``              luma (H, W) and chroma (H/2, W/2, 2), 10 bits
stats         ``block(rgb, cfg)``                 the 4,096-byte statistics block
testframe     ``pattern(kind, W, H, bayer)``      the 12-bit test frame of a ``TEST_FRAME`` pattern
dma           ``run(luma, chroma, cfg, n)``       plane rows, CRCs, record and the list of writes
check         ``check_record(memory, cfg, a)``    mismatches between a record and the planes read
                                                  back from a memory image
top           ``run(segments)``                   one result per granted frame
top           ``run_block(writes, frames)``       the same for one configuration and a list of
                                                  frames
ecc           ``owner(store, ...)``               frame count of the record that counts one
                                                  corrected error
ecc           ``record_counts(events, frames)``   least and most corrections of each record
ecc           ``dma_double(store)``               record fields of a frame whose DMA FIFO word took a
                                                  double-bit error
ecc           ``highest_bit(target, double)``     highest ``INJ_CTRL.BIT`` accepted for a target
ecc           ``highest_counter_bit(target)``     highest ``BIT`` accepted for a counter upset
ecc           ``queue_double(held)``              record fields of the frames held in the DMA when a
                                                  queue entry takes a double-bit error
ecc           ``histogram_flip(found_at)``        record fields of a frame whose histogram bin fails
                                                  its parity check at an update or at the readout
============  ==================================  ==================================================

``green`` and ``cdiff`` also have ``run_float``, the floating-point form of
the same equations, and ``cases``, which returns the case chosen at every
pixel for coverage. ``cdiff.differences`` returns the R-G and B-G planes
after both passes. ``pwl.evaluate`` is the shared PWL evaluator and
``recip.lookup`` the reciprocal behind every demosaic weight.

Arrays are ``int64``. Shifts of negative values round towards minus
infinity, as in the hardware. Frame edges are mirrored about the edge pixel
in every windowed unit, which keeps the Bayer phase.

A unit vector generator puts ``dv/model`` on its path and calls its unit's
function with the configuration decoded from the same register writes that
its testbench applies:

.. code-block:: python

   sys.path.insert(0, os.path.join(REPO, "dv", "model"))
   from klt_model import green, regs

   cfg = regs.decode(regs.image({0x100: 16 << 16 | 64, 0x104: 1}))
   expected = green.run(raw, cfg["green"], cfg["geom"])

The testbenches of the front end, shading, green, colour difference and
colour drive their unit's injection request from one model of the register
block's handshake, ``dv/tb/klt_tb_injection.sv``. It holds the request armed
until the cycle after ``inj_done``, counts the reports and flags a report
that comes while nothing is armed. A test checks with ``check`` that a flip
was reported exactly once and dropped ``ARM``, or that a request for another
store was never reported and is still armed.

Whole block
~~~~~~~~~~~

``top.run`` takes a list of segments. A segment holds a list of sensor beats
(``ingress.Beat``: two pixels, ``tkeep``, SOF and end of line) and
optionally the register writes, shading grid and gamma LUT that are
committed for the frames granted from it. Table words among the register
writes (offsets from 0x4000) are written into the tables, so the register
sequence that a testbench sends over APB can be given as it is. ``ingress``
has helpers that turn an image into beats and make a line short, a line
long, or a frame end early. The beats of a segment are checked in stream
order as the input checker does, every SOF is granted, and frame counts
start at 1.

Each result holds the frame count, the checker's verdict, and for a
well-formed frame the plane rows, their writes (address and bytes, with the
strides applied) and the record with its address. ``top.memory_image``
merges the writes of a run into a sparse byte memory. ``check.check_record``
reads a record back from such a memory (the model's or a dump of the
testbench's), recomputes the CRC-32 of both planes over the rows it finds
and lists every mismatch. A missing byte or an aborted record is listed as
a mismatch, because its CRCs cannot be checked.

The model leaves out everything that depends on timing. It has no elastic
buffer overflow, stopped state, commit, ECC error, recovery or progress
timeout, and the corrected-error count of every record is 0. The ``ecc``
module adds the rules for the records that a generator needs around an
upset: which record counts a correction, and how a frame is recorded whose
DMA FIFO word, DMA queue entry or histogram bin took an error that cannot be
corrected. An aborted
frame gets its record fields (count, status, fault flags and geometry) but
no CRCs and no plane writes, because how much of it reached memory depends
on when the abort came. A segment ``{"test": True}`` of ``top.run`` is a
test frame. The model generates it from the committed geometry, Bayer phase
and pattern, runs it like a sensor frame, sets status bit 5 and compares its
CRCs with the ``EXPECT`` registers for status bit 6. The statistics block is
computed for every frame and written when ``DMA_CTRL.STATS`` is set, and
record word 0x1C holds its CRC-32.

Staggered HDR input
~~~~~~~~~~~~~~~~~~~

``hdr.merge`` takes the ``E`` raw exposures of one frame as ``(H, W)``
arrays and ``cfg["hdr"]``, and returns the 20-bit merged frame of
:doc:`hdr`, step by step as written there: black level per exposure and
phase, ratio with rounding and the clamp at 2\ :sup:`20` - 1, the quad
level over the 2x2 quad of the longer exposure, the blend weight, the signed
blend with its arithmetic shift, and the clip bound. With ``E`` = 1 it
returns the frame unchanged. ``regs.decode`` reads the 14 HDR registers
into ``cfg["hdr"]`` (``exposures``, ``black[e][phase]``, ``ratio``,
``low``, ``high``, ``slope`` and ``saturation``, each step's own), counts
an ``EXPOSURES`` field of 0 as 1, copies ``E`` into the ingress and DMA
sections and sets ``cfg["frontend"]["linear_input"]`` when ``E`` is
above 1. ``regs.hdr_writes`` gives the register writes of a setting, with
each slope rounded from its thresholds as a host would compute it.

``ingress.Beat`` carries ``tdest`` as ``dest`` (0 by default), and
``ingress.split`` takes the exposure count. It waits for a SOF with index
0 at every ``E``, applies the line rules to each exposure on its own and
checks every malformation of the input specification in stream order: an
index of ``E`` or more, an index change inside a line, exposure SOFs out of
order or repeated, beats of an exposure that has not started or has
ended, and both stagger rules with the pool sizes of 32,768 and 16,384
words. A malformed frame names its reason and the index of the beat that
showed it. ``ingress.staggered_lines`` interleaves the lines of ``E``
images with a delay in line slots for each exposure, and
``ingress.most_lines_ahead`` gives the largest offset that the rules allow.

``top.run`` merges each staggered frame before the front end, whose model
then takes the merged value as its linear input and runs only defect
correction. Record word 0x18 holds the exposure count in [29:28], so every
record of a single-exposure frame now has bit 28 set and nothing else of
it changes. A test frame with ``E`` above 1 is the pattern shifted right by
``e`` in exposure ``e`` and merged with the committed HDR registers.

Synthetic image set
-------------------

``dv/gen/klt_images.py`` draws the test images. Every image is full RGB
ground truth with 14-bit linear samples. They are drawn from formulas,
with 4 or 8 samples a pixel in each direction where an edge or a wave would
otherwise alias in the truth itself, and the only random image uses the
fixed seed 0x4B4C, which the scripts print. No outside image is used.

==============  ===========================================================
image           content
==============  ===========================================================
zone_grey       grey circular zone plate, 0.45 cycles a pixel at the
                corners
zone_colour     zone plate with a different phase in R, G and B, 0.3
                cycles a pixel at the corners
fence_v8        light vertical pickets on a dark ground, pitch 8 pixels
fence_v5        the same, pitch 5
fence_v3p5      the same, pitch 3.5
fence_v2p5      the same, pitch 2.5, near the Nyquist limit of green
fence_h3        horizontal pickets, pitch 3
fence_d4        diagonal pickets, pitch 4
edges           tiles of saturated colours with a disk and a diagonal band,
                hard edges
noise           smooth colour ramp with Gaussian noise of 2.5% of full scale
==============  ===========================================================

``cfa.mosaic`` samples an image in any of the four Bayer phases. For the
sensor stream the 14-bit samples are scaled by 16 and companded to 12 bits
through the inverse of the test decompanding curve, which maps code ``c`` to
about ``c * c / 64`` with 16 knees at every 256 codes. The matching
compression curve has one slope of 1/16. Both are in
``klt_model/curves.py`` with the register writes that program them. A
sample goes through companding, decompanding and compression within half a
companding step (at most 4 codes), and samples above 16,376 saturate at code
4095.

Run ``python3 dv/gen/klt_images.py DIR`` to write each image as a NumPy
archive with its truth, the four mosaics and the four companded mosaics.
The default size is 256 x 192, and ``--width`` and ``--height`` change it.
A 64 x 32 set is kept in ``dv/tests/cases``, and the test ``model_cases``
checks that the generator still writes it byte for byte.

HDR scenes
~~~~~~~~~~

``dv/gen/klt_hdr_scenes.py`` draws five radiance maps that span 2\ :sup:`-10`
to 2\ :sup:`6` of the level that nearly fills exposure 0, a range of
2\ :sup:`16`: a zone plate whose brightness sweeps the whole range, fences
of pitch 2.5 to 8 pixels getting brighter to the right, hard-edged patches
of saturated colour at levels from deep shadow to highlight, log-normal
noise, and a dim ramp with a lamp that pulses during exposure 0 only. Each
map is mosaiced by ``cfa.mosaic`` and exposed ``E`` times, with exposure
ratios of 32 (two exposures) or 8 and 64 (three), a black level of about 64
that differs by exposure and phase, shot and read noise, rounding and
clipping at 4095. The noise is seeded from the scene, the size, the
exposure count and the Bayer phase. The 64 x 16 exposures of every scene
with two and three exposures are kept in ``dv/tests/cases`` as
``hdr_*.npz``, and ``model_hdr_cases`` checks them. The top-level
generator draws its larger scenes at test time.

Tone model and precision
~~~~~~~~~~~~~~~~~~~~~~~~

``tone.py`` models the tone unit bit-exact from :doc:`tone`, with its
``LOG`` and ``EXP`` tables computed from their formulas, never read from
the generated ROM. ``tone_float.py`` runs the same algorithm in floating
point: exact ``log2`` of the quad luma, exact zone means and target-curve
interpolation, no rounding of the limits or of the blend, the same
interpolated range kernel with exact weights, an exact divide and an exact
``2^x``. ``top.run`` carries the grid from frame to frame: each frame is
mapped with the grid that the frame before built, or with none after a
start, a zone-grid change or a test sequence. For runs with faults,
``top.lineage`` takes the records read back and returns every record whose
grid the swap rule does not allow, and ``top.lineage_grids`` and
``top.remap`` rebuild the grids that the records name and map a frame with
them. Note that ``top.lineage`` accepts more than the rule allows in two
cases (see :doc:`known_issues`), so the fault tests narrow it further.

``dv/gen/klt_tone_scenes.py`` draws two scenes: a bright window beside a
dark wall and a static scene for long runs. Their 64x16 versions are kept
in ``dv/tests/cases`` as ``tone_*.npz``, and ``model_tone_cases`` checks
them.

``make precision`` (``dv/model/precision.py``, also the test
``model_tone_precision``) compares the quad log gains ``lg`` before the
strength of the two models. The HDR scenes and the window scene are mapped
with the grid of a first frame of the same scene, and the static scene is
held for 120 frames at alpha 1 and compared after the last. The target
curve is ``T = 0.55 L + 4.5`` stops with a range kernel of about 1.5
stops, so the window scene drives its gains to the 4-stop limit. The
targets are a mean within 1/256 stop and a worst within 1/32 stop. Figures
in 1/256 stop, as ``make precision`` printed them on this tree:

======================================  ======  =======  ===============
scene                                   mean    worst    largest gain
======================================  ======  =======  ===============
hdr_edges_e2, _e3 (64x16)               0.049,  0.285,   1.12, 1.13
                                        0.055   0.348    stops
hdr_fences_e2, _e3                      0.036,  0.255,   2.62, 2.68
                                        0.034   0.211
hdr_noise_e2, _e3                       0.028,  0.293,   1.55, 1.56
                                        0.032   0.292
hdr_pulsed_light_e2, _e3                0.022,  0.084,   1.18, 1.19
                                        0.022   0.076
hdr_zone_plate_e2, _e3                  0.039,  0.380,   1.94, 2.04
                                        0.043   0.431
window, 640x360                         0.037   1.733    4.00
static, 256x128, 120 frames at alpha 1  0.349   0.568    2.53
======================================  ======  =======  ===============

Every scene is within both targets, the worst by a factor of 4.6.

CPSNR
-----

CPSNR compares a demosaiced image with its ground truth over all three
colour planes at once:

.. code-block:: text

   CPSNR = 10 log10(16383^2 / MSE)

MSE is the mean squared error over the R, G and B samples of every pixel
except a border of 8 pixels on each side. The border is excluded because the
reference interpolators and the project's demosaic treat the frame edge
differently, and 8 pixels is more than the reach of the demosaic cascade.
The edges are checked bit-exactly by the unit tests instead. For each image
the errors of all four Bayer phases are pooled into one MSE, and the average
row is the mean of the per-image values in dB. Bilinear and ECI outputs are
clipped to 0 to 16,383 before the comparison. The floating-point demosaic
runs green and colour-difference reconstruction in double precision, the
second on the real-valued greens of the first.

``make cpsnr`` prints the table for the full set at 256 x 192 and fails if
the fixed-point demosaic is not within 0.1 dB of the floating-point model on
the average. The demosaic thresholds are the reset values.

Results
~~~~~~~

``make cpsnr`` on the full set at 256 x 192 gave:

==============  =======  =======  =======  =======
image           BI       ECI      float    fixed
==============  =======  =======  =======  =======
zone_grey       16.39    30.73    32.40    32.40
zone_colour     24.42    22.29    25.06    25.06
fence_v8        22.57    29.18    47.95    47.94
fence_v5        16.55    25.11    42.19    42.19
fence_v3p5      13.70    28.75    39.34    39.34
fence_v2p5      11.43    15.35    37.07    37.07
fence_h3        11.79    20.90    37.43    37.43
fence_d4        16.31    24.09    25.48    25.47
edges           24.33    21.57    21.67    21.67
noise           32.40    31.44    31.15    31.15
average         18.99    24.94    33.97    33.97
==============  =======  =======  =======  =======

The fixed-point demosaic is 0.001 dB below the floating-point model on the
average and at most 0.009 dB below it on one image (fence_v8), so the target
of 0.1 dB is met. Note that on the hard colour edges both colour-difference
methods (ECI and the project's demosaic) score below bilinear interpolation
in R and B, because a difference plane is not smooth across an edge between
saturated colours. Green alone is within 0.5 dB of bilinear there.

Self-tests
----------

The model's own tests are listed in ``dv/lists/model.tests`` and run with
``make test``. Each prints its progress and any seed it uses.

====================  ======================================================
test                  checks
====================  ======================================================
model_crc             the bitwise CRC-32 and the plane CRCs against zlib on
                      random buffers, and the record check on NV12 and P010
                      memory images, with a corrupted byte caught,
                      padding ignored, and a missing byte or an aborted
                      record reported
model_pwl             the PWL evaluator against a plain loop on random
                      curves, the reset curves, and the companding round
                      trip of the test curves
model_mosaic          the site colours of all four phases, their shifts,
                      phase-keeping mirroring and the determinism of the
                      image set
model_images          the image set generator writes a reduced set
model_units           the front end, shading and colour models against
                      pixel-at-a-time forms of their equations, with random
                      curves, black levels, defects, grid, gains, a signed
                      matrix and a gamma curve, in both ranges and gamma
                      modes
model_demosaic        the reciprocal's error bound over every 24-bit
                      input, flat frames exact in
                      every model, linear ramps exact in bilinear and ECI,
                      known samples passed through,
                      the phases agreeing after a shift, every case of
                      green and of both cdiff passes reached, the
                      vectorized fixed-point model equal to a
                      pixel-at-a-time one written from the equations, and
                      the fixed-point demosaic close to the floating-point
                      one
model_top             records and CRCs of clean frames in NV12 and P010,
                      neutral chroma on grey, a line one pixel short
                      followed at once by SOF, a long line, an early SOF,
                      stray beats, record slots wrapping after 16 frames,
                      tables given as host words, and a change from RGGB
                      to GRBG between frames
model_cpsnr_reduced   the CPSNR table and its target on the set at 64 x 48
model_hdr             the HDR register decode (reset values, field widths,
                      ``EXPOSURES`` of 0 to 3), one exposure passed through,
                      hand-worked blends on both sides of 0, the clip bound,
                      the ratio clamp, one bright pixel switching its whole
                      quad, and the merge against a pixel-at-a-time form of
                      the equations on random frames and settings with two
                      and three exposures
model_stagger         the pool limits of the input specification's table at
                      every width, offsets of 1, mid-range and the limit
                      accepted, one line past it and an offset of 0
                      rejected, each exposure malformation followed by a
                      good frame, beats of other exposures dropped while
                      waiting, the merge in ``top.run`` and the exposure
                      count in record word 0x18, and the staggered test
                      frame accepted at every width
model_hdr_cases       the HDR scene generator still writes the committed
                      scenes byte for byte
====================  ======================================================

Top-level testbench
-------------------

Both top-level testbenches, ``dv/top/klt_top_tb.sv`` and
``dv/fault/klt_fault_tb.sv``, instantiate one harness,
``dv/tb/klt_tb_harness.sv``, and keep only their own test procedures. The
harness connects ``klt_isp`` by its flat ports to four models of its
surroundings and a scoreboard, all in ``dv/tb``, and holds what every test
shares: the clock, the reset and port checks, the cycle watchdog, the
plusargs, the verdict, and the steps that program and commit a register
set, start the block, send a frame, wait for records, the fault pair or a
grant, and read and clear the fault status. A testbench reaches these as
``h.send(0)`` or ``h.apb.write(...)``, and the design as ``h.dut``. Its own
detections for the fault pair timing go in on the harness port
``extra_detect``. The campaign, review and record testbenches
(``dv/fault/klt_campaign_tb.sv``, ``klt_review_tb.sv`` and
``klt_record_tb.sv``) use the same harness. For them it also counts the
sensor beats at the port (SOF number, line and pair, with the cycle of each
SOF and of each frame's last beat), logs the cycle of every rise of the
fault pair, reads the parameter file that their vector generator writes next
to the vectors, and holds their shared register steps: programming without
START, arming ``INJ_CTRL``, and checking ``FAULT_STATUS``, ``TEST_DROPPED``
and a test frame's record.

A testbench that sets ``h.watch_writes`` also gets the harness's watch of
the write channel. The harness pairs the W beats with their addresses,
keeps the cycles in which each address and beat was first shown and taken,
stores every record by its frame number, and hands each paired burst to
the testbench through ``h.written_q`` and the event ``h.written``.
``h.check_bursts_complete`` fails a test in which an address taken on AW
still waits for a beat or a response, or a beat for its address. The
event fires in the cycle of the last beat, so a testbench can copy a field
that it checks itself into the expected record (``h.patch_record``) before
the response reaches the scoreboard. One build serves every test of a testbench. You choose
the test with ``+TEST``, its vector folder with ``+VEC`` and its seed with
``+SEED``. The testbench runs in the simulator and also builds in Verilator
5.052 (``--binary --timing``), which measures line and branch coverage. It
uses no UVM, no sequence operators and no ``randomize()``.

Every random choice (valid gaps, ready drops, response jitter) is drawn from
a xorshift generator of its own model, seeded from ``+SEED``, so a run gives
the same traffic in both simulators. Each test prints its seed and its
progress, and a cycle watchdog (``+WATCHDOG``, 4,000,000 cycles by default)
ends a hung test with ``$fatal``. A test prints ``PASS`` only when no check
has failed.

Models
~~~~~~

=================  ==========================================================
model              behaviour
=================  ==========================================================
klt_tb_sensor      Plays a frame file as the CSI-2 receiver, two pixels a
                   beat, with programmable line and frame blanking and random
                   valid gaps. It can make the next frame malformed: a line
                   one pixel short (last beat with ``tkeep`` 4'b0011) or
                   short by whole beats, a line one beat long, no SOF, a
                   frame cut after a given line with the next SOF at once,
                   and a stall in mid-line. ``send_stream`` plays a beat
                   file instead, which sets ``tdest`` on each beat
                   (see `HDR tests`_). Every other beat carries index 0. It never
                   waits for ``s_axis_tready``, but checks that it is low in
                   reset and high in every cycle after it.
klt_tb_axi_mem     Sparse byte memory behind the AXI4 write port. It drops
                   ``awready`` and ``wready`` each cycle with a set
                   probability, answers in order after a set latency (300
                   cycles in the tests, any value allowed) plus optional
                   jitter, answers SLVERR or DECERR on the burst that covers
                   a chosen address, and can withhold ``bvalid``. With
                   ``keep_bytes`` clear it stores no bytes, for runs of
                   full-size frames.
klt_tb_apb_host    Runs register sequences with ``write``, ``read``,
                   ``read_check`` and ``expect_error``. A write or read that
                   ends in PSLVERR is an error, and ``expect_error`` fails
                   when PSLVERR is missing. It checks that ``prdata`` is 0 on
                   writes and errors, and stops the test when ``pready``
                   stays low for 20,000 cycles.
klt_tb_safety_mon  Watches the fault pair as the safety controller does. It
                   flags equal or unknown rails out of reset, checks (1, 0)
                   in reset and (0, 1) in the first cycle after it, and
                   counts the cycles from a detection to the first edge at
                   which the pair shows fault. A detection that has not
                   reached the pair after 100,000 cycles is an error. After
                   ``expect_low``, which a campaign test calls when it
                   arms a flip that raises no fault, the pair must show (0, 1) in every
                   cycle to the end of the test, and no detection is timed.
klt_tb_scoreboard  Takes every answered burst from the memory model and
                   checks the planes, statistics blocks, records and CRCs of
                   each frame against the expected files.
=================  ==========================================================

The memory model checks the AXI rules of the interface specification on
every burst: ``awid`` 0, ``awsize`` 4, INCR, ``awcache`` 4'b0011,
``awprot`` 0, 16-byte aligned addresses, at most 16 beats, no burst across
a 4 KB boundary, ``wlast`` on exactly the last beat, ``wstrb`` all ones,
``awvalid`` and ``wvalid`` with their payloads stable until accepted, no
``wvalid`` gap inside a burst and at most 16 bursts outstanding. The top
also checks ``pready``, ``awvalid``, ``wvalid``, ``bready`` and ``irq``
against the reset table, and ``bready`` high in every cycle out of reset.

The single-flip tests of the injection campaign hold the pair low from the
arming of the flip. ``campaign_inject_05_single_long`` (seed 540) flips one
bit of a green line-buffer word in the second frame, runs the third frame,
idles for 120,000 cycles and then runs a fourth, so the pair is checked low
well past the monitor's detection limit (138,450 cycles after the flip in its run).
Every frame must match the model, and ``CORR_COUNT`` must count the
corrections.

Expected data
~~~~~~~~~~~~~

``dv/top/gen_vectors.py`` runs as the ``gen`` step of ``dv/lists/top.tests``
and writes one folder a test under ``build/vectors/top``. It draws the input
frames from the project's image set (``dv/gen/klt_images.py``), mosaics and
compands them with the model's test curves, and runs ``top.run`` of the
reference model on the same register writes and beats that the testbench
sends. A frame that the testbench aborts with a bus error is marked aborted
with status bits 0 and 1 and fault bit ``BUS_ERROR``, because the model has
no bus. The same holds for SLVERR on the last burst of a statistics block,
where the whole block is still expected in memory but the record is aborted,
with status bit 4 and word 0x1C clear. A block is expected only for a frame
that completes with ``DMA_CTRL.STATS`` set, and the generator stops with an
error if the model gives none for such a frame or if the model's word 0x1C
is not the CRC of its own block. ``dv/fault/gen_vectors.py`` writes its
expectations through the same function. Every vector generator takes its
command line and its loop over the tests from ``dv/gen/vector_tests.py``.
It empties each test's folder before writing it, so no stale expectation
survives a failure, and ``--only NAME`` writes one test.

====================  ======================================================
file                  content
====================  ======================================================
regs_N.txt            register set N as APB writes (offset and value in
                      hex), every register that any set of the test writes,
                      and the gamma words where the set has its own curve
frames.txt            input frame number, width and height
frame_N.hex           input frame N, one 12-bit code a line in raster order
expect.txt            one line a granted frame in grant order: slot, frame
                      count, aborted, format, W, H, Y base, Y stride, UV
                      base, UV stride, record address, statistics block
                      (0 none, 1 written, 2 cut short) and statistics base
y_N.hex, uv_N.hex     rows of each plane without padding, one byte a line,
                      for frames that complete
stats_N.hex           the 4,096 bytes of the statistics block, for frames
                      that write one or may write part of one
rec_N.hex             the 32 record bytes
====================  ======================================================

``gen_vectors.py --full-rate`` writes the two full-rate runs instead (see
`Full-rate runs`_). Their input frames come from the noisy ramp and the
colour tiles of the image set, which are drawn without oversampling, and
their plane bytes are not written, because those runs check the record's
CRCs only.

The noise filter runs (``tnr_streams``) take the folder of the tone runs and
a file ``pokes.txt`` whose lines give a record count, an address and a byte:
once that many records have been written, the memory model changes that
byte. The memory keeps every byte the block writes, because the filter
reads it back.

The read side of the memory model takes these plusargs beside the write
side's ``+DROP`` and ``+LATENCY``: ``+READ_LATENCY`` and ``+READ_JITTER``
(cycles from the AR handshake to the first beat), ``+AR_DROP`` and
``+R_DROP`` (percent of cycles with ``arready`` or ``rvalid`` low),
``+AR_HOLD`` (cycles that ``arready`` stays low), ``+READ_EXOKAY``, and
``+READ_SLVERR``, ``+READ_DECERR``, ``+RLAST_EARLY``, ``+RLAST_LATE`` and
``+READ_HANG``, each with the ordinal of a burst since reset or, in the
``_AT`` form, its address. ``+READ_HANG_CYCLES`` answers a withheld burst
late, ``+READ_STRAY`` sends a stray beat at a given cycle and
``+TRACE_READS`` prints every read. A beat with an error response or a
misplaced ``rlast`` starts the fault-pair timer of the harness unless
``+READ_MARK=0``.

Scoreboard
~~~~~~~~~~

The scoreboard sorts bursts by address. A burst at the base of a plane
starts that plane of the next expected frame, and the bursts after it belong
to the same frame until the next one starts. A burst must lie inside one
row, never in the padding between row and stride, and no byte may be
written twice in a frame. A burst that hits no plane row and no record slot
is an error.

A record burst (two beats at ``META_BASE + 32 x (count mod 16)``) is
matched with the expected frame of the same count. It claims the oldest
planes issued before it and must be issued after every response of those
planes. The testbench then checks:

* exactly one record for every expected frame, at the expected address;
* every record byte against the model, except the CRC words of an aborted
  frame;
* for a frame that completes, both CRC words against a CRC-32 that the
  testbench computes in SystemVerilog over the bytes it saw written, in
  address order and without padding (the CRC words of an aborted record are
  not defined);
* for a frame that completes, every byte of both planes against the model
  and exactly one write of each byte, so a well-formed frame gives exactly
  one output pixel per input pixel.

The zlib check therefore runs in the testbench, not on a dump.

A burst at the statistics base starts the block of the next expected frame
that writes one, and the bursts after it inside 4,096 bytes belong to it.
At the record the testbench checks that the block of a frame that must
write one is complete, was answered before the record was issued and
matches the model byte for byte, and that word 0x1C, when status bit 4 is
set, equals the CRC-32 of the bytes written. A block written for a frame
that must not write one shows up as a burst outside every plane and record,
or as bytes written twice.

A block marked cut short belongs to a frame whose readout ends at a
double-bit error. It may be missing, so a burst at a later frame's base
still starts that frame's block, and once its record is in no burst is
taken for it. When it is there, it must start at its base without a gap,
end before 4,096 bytes and differ from the model in at most the two bits of
the injected flip. The campaign also gives such a frame a statistics base
of its own, so that its bursts cannot be mistaken for the next frame's.

With ``light`` set the scoreboard keeps no plane bytes. It requires the
bursts of each plane in address order, row after row, folds them into a
running CRC-32 and checks the record against it and against the model.
Plane bytes are then not compared one by one.

Tests
~~~~~

=========================  ==================================================
test                       stimulus and checks
=========================  ==================================================
top_frames_nv12,           Four frames of 64x16, 128x32, 256x16 and 96x24,
top_frames_p010            one in each Bayer phase, full and limited range
                           alternating, each after its own commit. 25%
                           ``awready`` and ``wready`` drops, 300-cycle
                           responses, 5% valid gaps. Strides are the row size
                           plus 32 bytes, so 4 KB boundaries fall inside
                           rows.
top_back_to_back_commit    Two 64x16 frames back to back. While the first
                           runs, BAYER is changed from RGGB to GRBG and
                           COMMIT is written (``STATUS.BUSY`` read back). The
                           first frame must show RGGB and the second GRBG.
top_minimum_blanking       Six different 64x16 frames with 2 cycles of line
                           blanking and 12 line times of frame blanking,
                           with the bus load above. Records checked against
                           the model.
top_reset_midframe         From a random start of every flop and RAM model
                           of ``klt_isp``. The sensor streams through reset,
                           which ends in mid-frame. An ID read starts in the
                           first cycle after reset. For two more frames the
                           block must raise no fault and write nothing, and
                           after a commit and START in mid-frame the first
                           full frame must match the model. Reset is then
                           asserted again while the next frame is being
                           written, ID and ``FRAME_COUNT`` (0) are read in
                           the first cycle after it, nothing may be written
                           before the next START, and the next frame must
                           match the model with frame count 1.
top_short_line_sof         Line 5 one pixel short, followed at once by the
                           SOF of a good frame. The first frame gets an
                           aborted, malformed record, the second matches the
                           model, and ``FAULT_STATUS.MALFORMED``,
                           ``FRAME_ABORTED`` and ``FRAME_DONE`` are set.
top_slverr_last_burst      SLVERR on the last burst of the Y plane, a good
                           frame, SLVERR on the last burst of the UV plane,
                           a good frame. One record for each, issued after
                           every response of its frame, with the aborted and
                           bus error bits where the error hit.
top_staging_rewrite        As soon as ``FRAME_COUNT`` shows the grant of
                           frame 1, a new set with a gamma curve is written
                           and committed. Writes to BAYER, FRAME_SIZE,
                           Y_BASE_LO and a gamma word must end in PSLVERR
                           while ``STATUS.BUSY`` is set. A third set written
                           after the commit is never committed. Frame 1 must
                           match set 0 and frames 2 and 3 set 1.
top_abort_early            A good frame, a frame whose line 3 is one pixel
                           short followed at once by SOF, and a good frame.
                           Each gets its own correct record.
top_fault_latency          SLVERR on the first Y burst, a good frame, a frame
                           with line 6 one beat long, a good frame. Prints
                           the cycles from the SLVERR response and from the
                           malformed beat at the input to the fault pair,
                           checks both against 16 (see `Top-level
                           results`_), and checks that the pair clears after
                           each good frame.
top_bvalid_withheld        ``RESP_LIMIT`` of 2,000 cycles. Responses are
                           withheld from the first burst on for 4,000 cycles:
                           ``FAULT_STATUS.BUS_TIMEOUT`` must be set and no
                           record written meanwhile. After the release the
                           frame must match the model, with ``BUS_TIMEOUT``
                           in its fault word, and the pair must clear after a
                           second good frame.
top_midline_stall          ``PROGRESS`` of 4,000 cycles and a stall of
                           10,000 cycles in line 6. The frame must be
                           recorded as aborted through recovery with fault
                           bit ``PROGRESS``, and the next two frames must
                           match the model, with the pair clear after them.
top_stats_nv12,            The four frames of ``top_frames_nv12`` with
top_stats_p010             ``DMA_CTRL.STATS`` set and zones of 4x1, 8x2, 0x4
                           (no zone) and 5x3 pixels, so that the zones cover
                           part of a frame, all of its width or none of it,
                           and clip levels of 0x3000, 0x3FFF, 0 and 0x2000.
                           Every block, word 0x1C and status bit 4 against
                           the model.
top_stats_phase_change     As ``top_back_to_back_commit`` with statistics
                           on: the blocks of the RGGB and the GRBG frame.
top_stats_back_to_back     Six 64x16 frames at minimum blanking with
                           statistics and the bus load above. Prints the
                           pairs held behind each SOF at its grant, and
                           ``FAULT_STATUS`` must be clear at the end.
top_sustained_minimum\_    The same with 48 frames, so that a backlog at the
blanking                   grant that grows from frame to frame reaches the
                           buffer size. It runs 2 idle cycles a line and 12
                           line times between frames, below the minimum of
                           the interface specification, and is a known
                           failure.
top_sustained_spec\_       The same 48 frames at the minimum blanking of the
blanking                   interface specification (3 idle cycles a line,
                           515 clocks between frames at 64 pixels).
top_stats_abort            As ``top_abort_early`` with statistics on. The
                           aborted frame writes no block and has bit 4 and
                           word 0x1C clear.
top_stats_slverr           SLVERR on the last statistics burst of a 128x16
                           frame, then a good frame. The first record is
                           aborted with the bus error bit, bit 4 and word
                           0x1C clear, and its block still matches the
                           model.
top_wide_nv12,             Two frames of 3840x32 (GRBG in full range, then
top_wide_p010              BGGR in limited range with the square-root gamma
                           curve, each after its own commit) in 4,400-pixel
                           line timing: 1,920 beats, then 280 idle cycles.
                           Bit-exact against the model, with the bus load
                           above.
top_wide_short_line\_      3840x32 frames in the same timing. A new set
commit                     (P010, limited range, gamma) is committed in line
                           2 of the first frame, whose line 10 is one pixel
                           short and followed at once by the SOF of the
                           second. The first frame must be aborted as
                           malformed, the next two must match the new set,
                           and ``FAULT_STATUS`` must hold ``MALFORMED``
                           alone. Prints the pairs held behind the second
                           SOF at its grant.
=========================  ==================================================

The full-width frames have 32 rows because the cascade reaches 9 rows (2 in
the front end, 3 in green, 3 and 1 in the two colour-difference passes).
Every line buffer is then filled at full length, the bottom rows are
mirrored, and rows between the mirrored ones at the top and the bottom are
checked as well.

The pairs held at a grant are taken at the ports. The SOF of a frame stays
at the head of the elastic buffer until its grant, so every beat of the
frame that arrived before the grant is still in the buffer. The testbench
polls ``FRAME_COUNT`` from the SOF on and counts the beats sent by then,
which overstates the figure by the few cycles of an APB read. It is a lower
bound of the peak occupancy, because the buffer can still grow after the
grant while the units start.

Top-level results
~~~~~~~~~~~~~~~~~

The top-level tests were run in the simulator on the top level as it stood
when this section was written, with the statistics unit and its DMA path in
place. Every test passes at its listed seed except
``top_sustained_minimum_blanking``, which is marked ``known``. The
statistics and full-width tests also passed at seeds 311 and 312.
On release 1.1, with the merge unit in the path, the tests were run again
at their listed seeds in ``make check``, and the full-width short-line
figure below was measured again. The other figures of the table are those
of the earlier run. On this tree the tests pass again in ``make check``.

================================  ===============================================
figure                            measured
================================  ===============================================
elastic buffer peak, full-width   285 of 1,024 pairs
short line with a pending commit
elastic buffer peak, six frames   312 of 1,024 pairs
at minimum blanking with
statistics
elastic buffer peak, full-width   45 of 1,024 pairs
frames
pairs held at the grant, frames   6, 58, 108, 178, 226 and 278
1 to 6 at minimum blanking
================================  ===============================================

At 64x16 with 2 cycles of line blanking and 12 line times of frame
blanking, each grant came about 52 cycles later after its SOF than the one
before on release 1.1. With the tone unit's row on this tree it comes about
200 cycles later (8, 212, 412, 612 and 812 cycles for frames 1 to 5). The
backlog therefore grows by that much every frame, and
``top_sustained_minimum_blanking`` overflows the elastic buffer in its
10th frame (a record with ``EB_OVERFLOW`` and the recovery bit) and ends on
the watchdog after 39 records. The later frames of that test then differ from the model,
which has no overflow.

=======================================  =========  ======
fault pair latency                       measured   target
=======================================  =========  ======
SLVERR response to fault pair            3 cycles   16
malformed beat at the input to fault     21 cycles  16
pair (``top_fault_latency``, line 6)
the same, less the 6-cycle transit of    15 cycles  16
the empty elastic buffer
=======================================  =========  ======

The malformed-frame check of ``top_fault_latency`` takes the transit from
:doc:`ingress` and assumes that the buffer is empty at line 6, which holds
while the pipeline keeps up with the input. The same figure was seen with a
short line at line 6. Where the buffer still holds beats, the figure from
the input grows by their number: a short line in the first frame after START
(``top_short_line_sof``) gave 28 cycles, and one in a frame that waited for
its grant (``top_abort_early``) gave 42. The harness also builds in Verilator
5.052 (with the options of ``make coverage``), and ``top_wide_p010`` passes
there.

HDR tests
~~~~~~~~~

``dv/top/gen_hdr_vectors.py`` runs as the ``gen`` step of
``dv/lists/hdr_top.tests`` and writes one folder a test under
``build/vectors/top_hdr``. Each test is a list of sends, either a sensor
frame drawn from the HDR scenes or a test frame request. A sensor frame is
sent staggered: the last exposure a chosen offset of line slots behind the
longer ones, which share a slot in index order, 8 idle cycles after every
line and twice the minimum frame gap of the interface specification after
the frame. A send can be damaged before it is written, and the beat at
which the model finds the malformation is marked, so the safety monitor
times the fault pair from it. Every register set programs the scenes'
exposure ratios and black levels, a blend band from 2,800 to 3,600 and a
saturation level of 4,000, so the bright scenes have pixels in the band and
clipped pixels. The generator prints both counts for every frame. The folder holds the files of ``gen_vectors.py`` except the
frame files, and:

====================  ======================================================
file                  content
====================  ======================================================
sends.txt             one line a send: index, register set, records it
                      completes, and 1 for a test frame
stream_N.hex          the beats of send N, one hex word a line: [11:0] and
                      [23:12] the pixels, [24] SOF, [25] ``tlast``, [26]
                      lane 0 only, [28:27] ``tdest``, [29] marked, or with
                      [31] set an idle run of [30:0] cycles
params.txt            ``faults``, the expected ``FAULT_STATUS`` at the end
====================  ======================================================

The test procedure ``hdr_streams`` brings the block up with set 0 and plays
the sends in order. Where the set changes it waits for the records so far,
then loads and commits the new set. A test frame request writes
``CTRL.TEST`` and waits for the test frame's record, which must have status
bit 5 set and bit 6 clear. At the end every record must be in, every burst
complete and ``FAULT_STATUS`` equal to the expected value. The scoreboard
checks every record, plane and CRC as for the other top-level tests.

=========================  ==================================================
test                       stimulus and checks
=========================  ==================================================
top_hdr_e2_w64,            Three frames at 64 pixels wide with two or three
top_hdr_e3_w64             exposures, the last exposure 1 line, half the
                           limit and the limit behind (2,046 and 1,022
                           lines). Each frame has 2 lines more than its
                           offset, at least 16, so the last exposure meets
                           the store's edge. Bit-exact against the model.
top_hdr_e2_w3840,          The same at 3,840 pixels wide (limits of 32 and
top_hdr_e3_w3840           14 lines), 16 to 34 lines a frame.
top_hdr_past_limit_e2,     At 3,840 wide, a frame one line past the limit
top_hdr_past_limit_e3      (36 and 18 lines, so that the overrun comes on
                           line 34 or 16 of exposure 0), then one at an
                           offset of 1. The first is aborted as malformed,
                           with exactly one record, and the second is
                           bit-exact.
top_hdr_offset_zero_e2,    A good frame, one at an offset of 0, which breaks
top_hdr_offset_zero_e3     the rule for the last exposure's first line, and
                           a good frame.
top_hdr_tdest_change       The second half of exposure 0's line 4 carries
                           index 1.
top_hdr_tdest_range_e2,    Exposure 0's line 5 carries index ``E``.
top_hdr_tdest_range_e3
top_hdr_tdest_single       With ``E`` = 1, line 5 carries index 1.
top_hdr_sof_order          Three exposures, with exposure 2's first line sent
                           before exposure 1's.
top_hdr_early_sof_e2,      The last two lines of the last exposure are
top_hdr_early_sof_e3       missing, so exposure 0's next SOF comes before
                           the end of the frame and starts the next frame.
top_hdr_short_line_sof     Two exposures at an offset of 2. Exposure 0's
                           line 2 is one pixel short and followed at once by
                           exposure 1's SOF. The frame is aborted, the rest
                           of it is dropped and the next frame is bit-exact.
top_hdr_midline_stall      A 10,000-cycle stall in the middle of stream line
                           9 with ``PROGRESS`` at 4,000. The frame is
                           aborted with the recovery bit and ``PROGRESS``,
                           and the next two frames are bit-exact.
top_hdr_exposure_changes   Four frames with 1, 2, 3 and 1 exposures, each
                           after its own commit, in four Bayer phases.
top_hdr_test_frame         A test frame with two exposures (ramp), a sensor
                           frame, then a commit and a test frame with three
                           (LFSR, GBRG) and a sensor frame. The ``EXPECT``
                           registers hold the model's CRCs, and both test
                           frames must pass their check.
=========================  ==================================================

Each malformed case is followed by a good frame of the same set, and
``FAULT_STATUS`` must hold ``MALFORMED`` alone at the end (``PROGRESS``
alone for the stall).
``make test T=top_hdr_`` runs the list.

All 19 tests pass at their listed seeds on the block with the merge unit in
place. Every malformed frame gives exactly one aborted record, and the
frame after it is bit-exact. The block finds each malformation at the beat
at which the model finds it.

=====================================  ==========================
figure                                 measured
=====================================  ==========================
marked malformed beat to fault pair,   8 cycles
two or three exposures
the same, index 1 with one exposure    27 cycles
(``top_hdr_tdest_single``)
elastic buffer peak, 64 wide           31 of 1,024 pairs
elastic buffer peak, 3,840 wide        45 of 1,024 pairs
longest run (``top_hdr_e3_w3840``)     386,886 cycles, 429 s
=====================================  ==========================

The single-exposure figure is measured from the port, like
``top_short_line_sof`` above, in the first frame after START, whose beats
wait in the elastic buffer.

Random HDR tests
^^^^^^^^^^^^^^^^

``dv/top/gen_hdr_random.py`` is the ``gen`` step of
``dv/lists/hdr_random.tests``. It writes one folder a seed under
``build/vectors/top_hdr_random``, in the files of the HDR tests above, and
``hdr_streams`` plays them. Each seed draws 6 to 10 sensor frames. A frame
takes a new register set, committed after the records so far, with a chance
of one half, and a frame after one that was cut short keeps the set. A set
draws ``W`` from 64 to 256 (a multiple of 16), ``H`` from 16 to 40 (even),
``E`` from 1 to 3 (``EXPOSURES`` written as 0 in some sets of one exposure),
the Bayer phase, format, range and statistics zoning, and every HDR
register: black levels, ratios from 1 to 256, thresholds with a blend band
or with low equal to high, slopes of the host rule or random ones, and
saturation levels. The exposures are an HDR scene taken with the set's
ratios and black levels, or uniform codes with runs of 0 and 4,095. The last
exposure is a random offset from 1 to the store limit behind exposure 0, and
with three exposures exposure 1 is a second random offset, at most the
first, ahead of the last. Every line is followed by 3 to 300 idle cycles,
three lines in ten hold idle runs of up to 64 cycles, and a frame is
followed by at least ``max(9 (W/2 + 3) + 200, 1200)`` cycles for the wider
of it and the next frame. The 1,200 cycles are the statistics spacing of the
interface specification for responses of up to 400 cycles.

About one frame in four, never the last and never two in a row, carries one
malformation at a random place:

==============  ==============================================================
malformation    damage
==============  ==============================================================
short line      the last beat of a line carries lane 0 only
long line       a lane-0-only beat with ``tlast`` follows the last full beat
index           a line carries an index of ``E`` or more from a random beat
index change    a line changes to another exposure's index at a random beat
SOF order       a second SOF of exposure 1 or 2, exposure 1 or 2 without its
                SOF, or exposure 2's first line before exposure 1's
early SOF       the frame is cut at a random beat, and the next SOF follows
                after the frame gap or at once
stagger         a longer exposure's lines from row ``N + 1`` on are held back
                behind even line ``N`` of the last exposure, which then misses
                exactly one line
offset 0        every exposure, or exposure 1 alone, at offset 0 from the last
==============  ==============================================================

A frame of one exposure takes a short line, a long line, an index or an
early SOF. A damaged frame is kept only when the model's checker finds a
malformation of its kind in it. No stream of these sizes can overrun the
store (that needs more than 254 lines at 256 pixels), so
``top_hdr_past_limit_e2`` and ``top_hdr_past_limit_e3`` remain the tests of
that rule. Expected data comes from the model only, and the generator fails
if an aborted frame is not followed by a good one, so the scoreboard checks
that every malformed frame gives exactly one aborted record and that the
next frame is bit-exact.

Each test runs under its own memory load (``+DROP`` and ``+LATENCY``). The
expected data does not depend on the bus, so a pass under every load shows
that backpressure changes nothing. The eight seeds were picked from the
first 320 so that together they hold every malformation at every ``E`` it
applies to. ``--only`` writes one listed seed and ``--seeds`` draws others.

==================  ===========  =======  ===========  ====================================
test                frames       ``E``    drops,       malformations
                    (sets)                latency
==================  ===========  =======  ===========  ====================================
top_hdr_random_16   8 (4)        1, 2, 3  25%, 300     early SOF at once (``E`` = 3), index
                                                       (``E`` = 2)
top_hdr_random_26   10 (5)       2, 3     0%, 1        offset 0 (``E`` = 2), index change
                                                       (``E`` = 3), stagger (``E`` = 2)
top_hdr_random_73   10 (5)       1, 2, 3  50%, 50      short line (``E`` = 2), long line and
                                                       short line (``E`` = 1)
top_hdr_random_119  8 (4)        1, 2     10%, 400     long line, exposure 1 without SOF
                                                       (``E`` = 2)
top_hdr_random_130  9 (4)        2, 3     40%, 200     index change (``E`` = 2), long line
                                                       (``E`` = 3)
top_hdr_random_156  10 (4)       1, 2, 3  0%, 400      short line (``E`` = 3), early SOF at
                                                       once and index (``E`` = 1), early SOF
                                                       (``E`` = 2)
top_hdr_random_193  9 (3)        1, 2, 3  50%, 400     second SOF (``E`` = 2), stagger and
                                                       index (``E`` = 3)
top_hdr_random_209  9 (3)        1, 3     30%, 1       exposure 2 before exposure 1, exposure
                                                       1 at offset 0 (``E`` = 3)
==================  ===========  =======  ===========  ====================================

All eight pass, with 21 malformed frames among 73. Seeds 601 to 620, drawn
with ``--seeds`` and run under ten other memory loads, pass as well (36
malformed frames among 159), and so do the vectors of ``top_hdr_random_26``
and ``top_hdr_random_193`` with their loads exchanged. The longest run,
``top_hdr_random_26``, takes 100,369 cycles, which the simulator ran in 124 s
beside other jobs. ``make test T=top_hdr_random`` runs the list.

Tone mapping tests
~~~~~~~~~~~~~~~~~~

``dv/top/gen_tone_vectors.py`` runs as the ``gen`` step of
``dv/lists/tone_top.tests`` and writes one folder a test under
``build/vectors/tone_top``, in the format of the HDR tests. In
``sends.txt`` the last field is the kind of send (0 a sensor frame, 1 a
test request, 2 a stop and start) and the third the records it completes,
two for a test sequence at non-zero strength. ``params.txt`` also holds
``light``, which selects the CRC-only scoreboard. The tone setting is a
target curve that pivots at 12 stops with slope 0.6, a range kernel of
about 1.5 stops, boost 2.5 and cut 2 stops, and luma weights 54, 92 and 19.
The generator checks the model's record bits 7 and [31:8] against the swap
rule of :doc:`tone` and fails when a frame mapped at non-zero strength
keeps every gain at 1.0. The procedure ``tone_streams`` plays the sends as
``hdr_streams`` does, and at the end it also requires the fault pair to be
clear, because every test ends with a clean sensor frame. The scoreboard
compares every record byte, so the grid bits are checked in every test.

==================================  ===========================================================
test                                content
==================================  ===========================================================
``tone_top_e1``                     one exposure on the tone scenes, 6 frames: NV12 at alpha 16,
                                    then a commit to P010 at alpha 1 on a held scene (the grid
                                    survives the commit)
``tone_top_hdr``                    6 frames of HDR cases: two exposures in P010 at alpha 8,
                                    then three in NV12 at alpha 16 with statistics
``tone_top_zones``                  64x16 with 4-quad zones (8 x 2), zone-grid changes by
                                    commit (one in the zone width alone), a last column
                                    narrower and wider than the others, a row remainder, a stop
                                    and start
``tone_top_minimum_blanking``       6 back-to-back 64x16 frames with no idle cycle between lines
                                    and 950 cycles from the last beat to the next SOF
``tone_top_test_sequence``          test sequences with one exposure (ramp) and three (LFSR),
                                    both expected sets from the model, statistics on, live
                                    frames before and after; a third sequence with
                                    ``EXPECT_UV2`` one bit off fails only its second record
``tone_top_most_zones``             32 x 18 zones: two 3840x144 frames (build, then map) and one
                                    3840x2160 frame, CRC-only scoreboard
``tone_top_strength_zero``          the release ``minimum_blanking`` frames at strength 0 with
                                    every other tone field set
``tone_top_strength_zero_model``    five release tests regenerated with the tone registers at
                                    reset and at strength 0, their plane and statistics CRCs
                                    compared with the release values kept in the generator
==================================  ===========================================================

The 3840x2160 frame is a single frame, so it is mapped with gain 1.0 and
checks the full-size build, the record bits and the absence of faults;
mapping with a 32 x 18 grid is checked at 3840x144. The list takes about 5
minutes of simulator time on one core.

Full-rate runs
~~~~~~~~~~~~~~

Two runs check the requirements' full rate: 3840x2160 frames in 4400x2250
timing (1,920 beats and 280 idle cycles a line, 90 idle line times between
frames), two pixels a clock, ``awready`` and ``wready`` each dropped on 25%
of cycles from the fixed seed of the run, and every response 300 cycles
after the last beat of its burst. Statistics are on. The second frame is
committed in the vertical blanking after the first (limited range, gamma,
other zones and clip level), and the commit must end before the second SOF.
A run passes when ``FAULT_STATUS`` is clear at the end (so no
``EB_OVERFLOW``) and both records, their plane CRCs and their statistics
CRCs equal the model's. The scoreboard runs light, and the memory model
keeps no bytes.

They are not part of ``make test``. ``make perf`` runs ``scripts/perf.sh``,
which reads ``dv/lists/perf.list`` (the format of the test lists), writes the
vectors into ``build/perf/vectors``, runs both frames side by side in the
simulator from ``dv/top/klt_top_full_rate.f`` (which sizes the sensor model
for a full frame) and prints the figures. The outstanding bursts are counted
by the memory model at the AXI ports and at ``u_dma.outstanding``. The FIFO
peaks are read at ``u_dma.data_count`` (Y, UV and statistics FIFO), the
paths given in :doc:`dma`, and a run fails if one of them never rises above
0.

================================  ===========  ===========
figure                            P010         NV12
================================  ===========  ===========
result                            pass         pass
cycles, both frames               9,900,819    9,900,819
bursts                            200,104      102,550
outstanding bursts, peak          16 of 16     15 of 16
(ports and inside the DMA)
elastic buffer peak               45 of 1,024  45 of 1,024
pairs held at the grants          8 and 8      8 and 8
commit in the blanking            19,735       19,735
(cycles from the first register
write to its end)
Y FIFO peak                       26 of 256    21 of 256
UV FIFO peak                      26 of 256    20 of 256
statistics FIFO peak              32 of 32     32 of 32
run time                          206 s        194 s
================================  ===========  ===========

The figures of this section and of the two that follow are from one
``make perf`` on this tree with ``PERF_JOBS=3``, three runs at a time at low
priority on 8 cores, shared with a layout run and coverage runs. It passed
all seven runs in 1,030 s, of which the vectors took 239 s, and every record
CRC equalled the model's. The noise filter is in the block with its enable
clear, and no run sends frames with the filter on.

The plane FIFOs stay below 11% of their depth. The statistics FIFO does
fill up, and its reader then waits for room, which :doc:`dma` allows.

Full-rate HDR runs
~~~~~~~~~~~~~~~~~~

Two more runs of ``make perf`` send staggered frames at full rate, one with
two exposures and one with three. Every exposure is a 3840x2160 frame in
the line timing of the single-exposure runs, so each exposure line has its
own line slot of 2,200 cycles (1,920 beats and 280 idle cycles), and the
exposures take their slots in index order, as a staggered sensor sends
them. The last exposure is at the store's limit: 32 line slots behind
exposure 0 with two exposures, and 14 behind exposure 0 and 7 behind
exposure 1 with three. A slot stays idle where its exposure has no line at
the start or the end of the frame. A frame lasts 2,250 slots of every
exposure (9,900,000 cycles with two exposures, 14,850,000 with three), which
is more than the 30 and 20 frames a second of the targets ask for. The
memory load, the statistics, the commit of the second set in the blanking
and the pass criteria are those of the single-exposure runs, and both
frames are in P010.

``gen_hdr_vectors.py --full-rate`` writes the runs into ``build/perf/vectors``
(``full_rate_hdr_e2`` and ``full_rate_hdr_e3``). The frames are the zone
plate and fences scenes with two exposures and the edges and noise scenes
with three, drawn at full size, and the generator fails if a merge step has
no pixel in the blend band or none at saturation. The model's checker must
pass each stream as one good frame. ``--height`` writes shorter frames with
the same line timing, which checks the flow in a few minutes. The test
procedure ``hdr_full_rate`` starts each stream one frame period after the
last.

================================  ===========  ===========
figure                            E = 2        E = 3
================================  ===========  ===========
result                            pass         pass
cycles, both frames               19,566,368   29,219,975
bursts                            200,104      200,104
outstanding bursts, peak          16 of 16     16 of 16
(ports and inside the DMA)
elastic buffer peak               45 of 1,024  45 of 1,024
pairs held at the grants          8 and 8      8 and 8
commit in the blanking (cycles)   19,737       19,737
Y FIFO peak                       27 of 256    27 of 256
UV FIFO peak                      25 of 256    25 of 256
statistics FIFO peak              32 of 32     31 of 32
run time                          292 s        424 s
================================  ===========  ===========

The two runs are part of the same ``make perf`` as the single-exposure
runs. The buffer and FIFO peaks are within one word of those of the
single-exposure P010 run, because each merged line reaches the front end at
one pair a clock, like a sensor line. The generator models each frame on
its own and gives every later frame the grid of the frame before it in its
record, which is exact because tone mapping stays at strength 0 in these
runs.

Full-rate tone mapping runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three more runs of ``make perf`` map full-size frames at full strength
(``STRENGTH`` 256, ``ALPHA`` 16) with the tone settings of the top-level
tone tests and 32 x 18 zones of 60 x 60 quads. Each run sends two frames in
the line slots of the HDR runs, with one, two and three exposures, so the
one-exposure run has the 4400x2250 timing of the single-exposure runs. The
second set changes the range, gamma and statistics zones as in the other
runs and keeps the tone setting, so the commit keeps the grid and the second
frame is mapped with the grid that the first frame built. Both frames are
in P010, and the memory load and pass criteria are those of the other
full-rate runs. ``gen_tone_vectors.py --full-rate`` writes the runs into
``build/perf/vectors`` (``full_rate_tone_e1``, ``_e2`` and ``_e3``) from
the window and static tone scenes with one exposure and the scenes of the
HDR runs with two and three. The model runs both frames of a run in one
sequence, and the generator fails unless the second record names the first
frame's grid and some quad gains of the second frame differ from 1.0.

================================  ===========  ===========  ===========
figure                            E = 1        E = 2        E = 3
================================  ===========  ===========  ===========
result                            pass         pass         pass
cycles, both frames               9,723,739    19,566,512   29,220,144
bursts                            200,104      200,104      200,104
outstanding bursts, peak          16 of 16     16 of 16     16 of 16
elastic buffer peak               45 of 1,024  45 of 1,024  45 of 1,024
pairs held at the grants          8 and 8      8 and 8      8 and 8
commit in the blanking (cycles)   19,737       19,737       19,737
Y FIFO peak                       26 of 256    27 of 256    26 of 256
UV FIFO peak                      25 of 256    25 of 256    25 of 256
statistics FIFO peak              32 of 32     32 of 32     32 of 32
second frame's log gains (stops)  -2.00 to     -1.10 to     -2.00 to
                                  +2.50        +0.82        +2.50
run time                          184 s        281 s        401 s
================================  ===========  ===========  ===========

The three runs are part of the same ``make perf`` as the other four. In
each of them the second record names the first frame's grid (status
``0x190``). The log gains are the smallest and largest over the second
frame's quads, as the generator prints them from the model.

Running
~~~~~~~

``make test T=top_`` runs the list. Each test writes its log to
``build/test``. The harness reads the elastic buffer occupancy at
``u_ingress.held`` (given in :doc:`ingress`), and every test prints its peak
in the summary, or prints it as not measured when that signal stays unknown,
as it does in the netlist (see :doc:`timing`). To build the testbench in
Verilator, give it ``dv/top/klt_top_tb.f`` with ``--binary --timing
-Wno-TIMESCALEMOD``, because the testbench sets a time unit and the design
files do not, and run it with ``+verilator+error+limit+1000`` so that a
failed check does not end the run.
The memory model's knobs (drop rates, latency, jitter, errors, withheld
responses) and the sensor's (blanking, gaps, malformations) are variables
and tasks of the models, set by the test procedures in ``klt_top_tb.sv``.
You can override the bus load of a run with ``+DROP`` (percent) and
``+LATENCY`` (cycles) to narrow down a failure.

Settled questions
-----------------

Four questions came up while the model was written from the specification.
Each has been settled in the specification, and the model follows it.

* The CRC words of an aborted record are not defined, so the model gives
  none and the scoreboard skips them (:doc:`interface`, metadata record).
* A lane-0-only beat makes its frame malformed wherever it stands in a line
  (:doc:`interface`, sensor input). The model marks the line at its
  ``tlast`` beat, the input checker at the lane-0-only beat itself; both
  abort the frame, and nothing of an aborted frame is compared.
* No statistics block is written and status bit 4 stays 0 until the
  statistics unit exists (:doc:`interface`, statistics block).
* The record of a malformed frame holds the committed ``FRAME_SIZE``
  (:doc:`interface`, metadata record).

Fault and recovery tests
------------------------

A second top-level testbench, ``dv/fault/klt_fault_tb.sv``, checks how the
block detects and recovers from upsets in its own storage. It instantiates
the same harness as ``klt_top_tb``, so every frame is still compared byte
for byte with the model, and it adds the reports of the green line-buffer
decoder and the shadow decoder to the fault pair timing through
``extra_detect``. The upsets are made in the testbench by flipping bits of the RAM and
register models through hierarchical paths, or by ``INJ_CTRL`` where the
block offers an injection.

=========================  ==================================================
upset target               path under ``dut``
=========================  ==================================================
green line-buffer word     ``u_green.u_linebuf.g_slot[s].u_ram`` macro model
                           ``mem``, flipped between edges just before a read
                           of that word
working and backup words   ``u_regs.u_file.u_working`` and ``u_backup``
                           macro models ``mem``
reserve and shadow words   ``u_regs.u_file.reserve`` and ``shadow_code``
frame counter copy B       ``u_safety.frame_b_q``
=========================  ==================================================

Expected data
~~~~~~~~~~~~~

``dv/fault/gen_vectors.py`` writes the vectors into ``build/vectors/fault``
with the model and the helpers of ``dv/top/gen_vectors.py``. The model has
no ECC and no recovery, so the generator adds what the specification
requires. A frame that a recovery aborts gets the status aborted and
recovery, and the fault bit that started the recovery. A good frame gets the
fault bits raised while it was in flight and the single-bit corrections read
in it. One figure comes from the line-buffer schedule and not from the
model. A green line-buffer word upset at a read in line 8 of a 64x16 frame is read
four times before it is overwritten. Behind the tone unit's row of delay,
the first window that reads stored rows (output row 0) comes in line 8,
the testbench flips the word of row 0 that this window reads, and row 0 is
read by the windows of output rows 0 to 3. The testbench counts these
reads itself and checks ``CORR_COUNT`` against its count.

Tests
~~~~~

Every test runs a 64x16 frame first, with 25% ready drops and 300-cycle
responses, and checks the fault pair with the safety controller model.

=========================  ==================================================
test                       stimulus and checks
=========================  ==================================================
fault_staging_ecc          A new set (other gamma curve, shading grid that
                           lifts the corners, limited range) is written.
                           A double flip is armed through ``INJ_CTRL`` for
                           shading word 300 and the commit is written. The
                           commit must end with ``STATUS.COMMIT_FAILED``,
                           ``IRQ_STATUS.COMMIT_FAILED`` and
                           ``FAULT_STATUS.ECC_STAGING`` set and the pair at
                           fault. The word is rewritten and the next frame
                           must match the old set, with the pair clear. The
                           same is done for gamma word 200. A clean commit
                           then brings the new set into the last frame.
fault_linebuf_double       Two data bits of a green line-buffer word are
                           flipped just before it is read in line 8 of the
                           second frame. The cycles from the decoder's
                           uncorrectable report to the pair must be at most
                           16. The frame is recorded as aborted by recovery
                           with ``ECC_DATA``, and the next two frames must
                           match the model, with the pair clear.
fault_shadow_double        A commit of the same set marks the shadow set for
                           loading. In the cycle of the grant that loads it,
                           two data bits of the reserve word of BAYER (or of
                           COLOR_CTRL when the scrubber is less than 24
                           slots from BAYER) are flipped, so the shadow takes
                           a double-bit error. The frame is recorded as
                           aborted by recovery with ``ECC_CONFIG``. The
                           shadow word must equal its backup one cycle after
                           the repair starts, and the next two frames must
                           match the model.
fault_shadow_load_double   As ``fault_shadow_double``, with the two bits
                           flipped in the shadow word in the cycle after the
                           grant loads it (``+UPSET=shadow``).
fault_counter_upset        ``INJ_CTRL`` kind 2 flips bit 1 of frame counter
                           copy A in line 6 of the second frame, and later
                           bit 2 of copy B is flipped directly in line 6 of
                           the fifth. Each frame is recorded as aborted by
                           recovery with ``COUNTER``, and every later record
                           must hold the model's frame count. At the end
                           ``FRAME_COUNT`` and both copies must be 7, and no
                           fault may appear in the next 2,000 cycles.
fault_locked_double        The set carries ``LOCK``. Two data bits of the
                           working ``PAIR_MASK`` word are flipped in line 3
                           of the second frame. The pair must rise within
                           395 cycles of the flip (the register scrubber's
                           bound of 379 cycles for a quiet RAM, plus 16), the
                           word must equal its reserve again, the frame's record
                           must hold ``ECC_STAGING``, and the pair must drop
                           after the next clean frame without a reset and
                           never rise again.
fault_backup_double        A new set (GRBG, limited range, gamma) is
                           committed, and two data bits of the backup word
                           of BAYER are flipped at once. Within 400 cycles
                           ``ECC_BACKUP`` must be set and the word rewritten
                           from the reserve. The next two frames must match
                           the whole new set, and the pair must clear.
fault_linebuf_single       One bit of a green line-buffer word is flipped
                           just before it is read in line 8. The frame must
                           match the model, ``CORR_COUNT`` and the record
                           must hold the reads of that word, and no fault
                           may be raised.
=========================  ==================================================

Results
~~~~~~~

The tests were run again on the shared harness, at the seeds of the list,
on the top level as it stood when this section was written. All eight pass,
``fault_shadow_double`` included.

=======================================  =========  ======
fault pair latency                       measured   target
=======================================  =========  ======
green line-buffer uncorrectable report   2 cycles   16
shadow decoder report (``ECC_CONFIG``)   3 cycles   16
=======================================  =========  ======

The counter upsets are not timed, because the comparison of the counters is
internal to the safety manager. The fault testbench was not built in
Verilator and no coverage was measured for it.

You run the list with ``make test T=fault_``. The fault tests depend on the
hierarchical paths in the table above, so a change of those names in the
RTL must be followed in the testbench.

Test frame and injection campaign
---------------------------------

The campaign testbench, ``dv/fault/klt_campaign_tb.sv``, runs the
known-answer test frame and one injection into every store that
``INJ_CTRL`` reaches. It uses the shared harness and sees the block only at
its ports. ``dv/fault/campaign_vectors.py`` writes the vectors into
``build/campaign/vectors`` from the model, with the ``ecc`` rules for the
records of a faulted frame. The frames are 64x16 images of the project's set
with 209 idle cycles after each line, so that every unit has finished its
row before the next line arrives, and with a dark top-left corner, so that
gamma entry 0 is read by the first pair. Statistics are on. The frame that
takes a flip in a DMA store, a DMA queue or a statistics bank writes its
block at a base of its own, so that a block cut short stands apart from the
others.

Test frame tests
~~~~~~~~~~~~~~~~

Each test frame set holds the model's CRCs of its own test frame in the
``EXPECT`` registers, so a record is checked against the model and against
the block's own comparison at once.

===========================  ================================================
test                         stimulus and checks
===========================  ================================================
campaign_kat_startup         START and TEST in one write. The test frame comes
                             first with its status bits, then two sensor
                             frames, with no fault and ``TEST_DROPPED`` 0.
campaign_kat_wrong_expect    ``EXPECT_Y`` one bit off. The record has status
                             bit 6, ``TEST_FRAME`` is raised and the pair
                             rises, and the next clean frame clears the pair.
campaign_kat_streaming       TEST in line 4 of a streamed frame. The test frame
                             replaces the next sensor frame, whose 512 beats
                             are counted in ``TEST_DROPPED``, and sensor frames
                             resume at the SOF after it.
campaign_kat_bars, _ramp,    A sensor frame, then the test frame of each
_lfsr, _checker              pattern, in several sizes, phases, formats and
                             statistics settings.
campaign_kat_request_rules   TEST before any commit ends in PSLVERR, STOP
                             cancels a pending request, and no test frame
                             follows the next START.
===========================  ================================================

Injection tests
~~~~~~~~~~~~~~~

Each injection test runs a clean frame 1 and arms the flip (bit 0, and bit 1
for a double flip) in frame 2. A flip that raises no fault holds the fault
pair low from the arming to the end of the test. A flip that raises one must
abort the frames the interface specification names, with the recovery bit
and the fault bit of the target in their records. The frame behind the
second SOF after the fault must then match the model with no reset, the
pair must rise exactly once and clear after the next clean frame, and
``FAULT_STATUS`` must hold that one fault bit.

================================  =================================================
test                              stimulus and checks
================================  =================================================
campaign_inject_NN_single,        Targets 3 to 14 and 21. The flip is armed in the
campaign_inject_NN_double         line blanking, 184 cycles after the line's last
                                  beat, just before the target's first word of the
                                  next row is written (the active tables at the
                                  next commit, the statistics stores before the
                                  readout, the histogram RAM bank at the frame's
                                  histogram move, in word 0). A single flip must be
                                  counted in ``CORR_COUNT`` and in frame 2's
                                  record. A double flip aborts frame 2, and frames
                                  3 and 4 must match the model.
campaign_inject_00_*,             Targets 0 to 2. A word of the next set is
campaign_inject_01_*,             rewritten with its own value behind the arming.
campaign_inject_02_*              A single flip must be counted exactly once by the
                                  scrubber's bound (see below) and the set committed.
                                  A double flip must raise ``ECC_STAGING`` within the
                                  bound and cancel the next commit, and a clean
                                  commit must bring the set in after the word is
                                  rewritten.
campaign_inject_05_single_long    A green line-buffer flip, then 120,000 idle
                                  cycles and one more frame, so that the pair is
                                  checked low well past the monitor's detection
                                  limit.
campaign_inject_NN_single,        Targets 15 to 18 and 20 with frame 2 in flight.
campaign_inject_NN_double         The flip is armed 184 cycles into the blanking
                                  after line 11 and lands in the next burst closed
                                  for the plane (15, 16) or issued (17, 18, 20). A
                                  single flip must be counted once, in frame 2's
                                  record. A double flip aborts frame 2, and frames
                                  3 and 4 must match the model.
campaign_inject_NN_single_held,   Targets 15 to 18 and 20 with two frames held in
campaign_inject_NN_double_held    the DMA. The bus is held from the grant of frame
                                  2, so that all of frame 2 waits in the DMA, and
                                  frame 3 is sent behind it. Once frame 3 is
                                  granted the flip is armed, and the bus is
                                  released at line 13 of frame 3. A burst queue
                                  flip lands in the first burst of frame 3 and must
                                  be counted in frame 3's record, an order queue or
                                  ledger flip in the first burst issued after the
                                  release, which is one of frame 2. A double flip
                                  must abort both frames, and frames 4 and 5 must
                                  match the model.
campaign_inject_19_*_update       The histogram bank. The flip is armed with the
                                  block idle, so it lands in the bin of frame 2's
                                  first pixel. The frame's top-left block is dark,
                                  so that bin 0 holds 240 pixels and the second
                                  pair updates it again. A single and a double flip
                                  must each abort frame 2, and no block may be
                                  written for it.
campaign_inject_19_*_move         As above, with the first pair of frame 2 at full
                                  scale, so that both of its pixels fall in bin 251,
                                  which no other pixel reaches. The bin is found
                                  only when the histogram moves into the RAM bank.
                                  Frame 2 must be aborted with the recovery bit and
                                  ``ECC_DATA``, and no block may be written for it.
================================  =================================================

Every test of targets 15 to 20 also checks at its end that every address
taken on AW got exactly ``AWLEN + 1`` beats and a response
(``check_bursts_complete`` of the harness), on top of the memory model's
checks of ``wlast`` and of every burst. After the pair rises, at most two
bursts other than records may still be shown on AW, because the DMA
specification's AW slice holds two granted bursts. Nothing else of an
aborted frame may follow.

Bounds
~~~~~~

The pair must rise within 16 cycles of the detection. The detection is
inside the block, so each test bounds it from the earliest port event
after which the flipped word can be read, and prints the figure in the
form that ``campaign_vectors.py --summary`` reads from the logs. A pair
that rises before that reference fails the test as well, because the
reference is then no bound. A grant into the AW slice is bounded from
below by the address taken two bursts earlier, since the slice holds two
granted bursts (see :doc:`dma`).

=======================  ========================================================
store                    reference for the pair latency
=======================  ========================================================
pipeline stores (3 to    the sensor beat that carries the word's pixels, plus
14)                      the documented transit of each unit up to the read
                         (the merge unit's 15 cycles included, and for the units
                         behind the tone unit its row of delay and 49 cycles),
                         16 cycles for a stage that no document times. A
                         statistics bank is complete 73 cycles after the
                         frame's last pair reaches the statistics unit, because
                         its histogram moves first
working register and     the completing cycle of the APB write, plus the bound of
table staging (0 to 2)   the interface specification's "Scrub laps" for a write
                         that is the only access to the RAM: 379 cycles for the
                         register scrubber, 274 for shading and 257 for gamma
response order queue     the response of the first burst shown on AW after the
(18)                     arming (in flight), or of the third burst taken after
                         the bus was held (held), because the two ahead of it
                         were granted into the AW slice before the arming
W order queue (17) and   the earliest grant of that same burst: the latest of the
issued burst ledger      arming, one cycle after the address taken two bursts
(20)                     before it, and the closing of its data (the last beat
                         of its colour row's sensor line plus the documented
                         transit through the colour unit)
burst queues (15, 16)    the later of the earliest grant of the plane's last burst
                         shown ahead of the rise, which is the entry ahead of the
                         flipped one, and the closing of the flipped burst's data
histogram bin, update    colour row 0, pair 1 (sensor line 10), plus the
                         documented transit to the colour unit and the 5 cycles
                         to the histogram counters
histogram bin, move      the frame's last sensor beat, plus the documented tail
                         to the statistics unit (483 cycles at 64x16) and the
                         9 + k cycles after which the move raises the fault for
                         bins 4k to 4k + 3 (k = 62 for bin 251)
histogram RAM bank (21)  block word 160 taken on W, because the DMA reads block
                         word 192 only once the word 32 ahead of it has left the
                         32-word statistics FIFO
=======================  ========================================================

The single flips of targets 0 to 2 read ``CORR_COUNT`` as soon as the same
bound has passed after the write, so a test fails when the scrubber has not
found the word by then. The testbench makes no access to a configuration
register or a table in that time. The three figures are the constants
``REGISTER_SCRUB_FOUND``, ``SHADING_SCRUB_FOUND`` and ``GAMMA_SCRUB_FOUND``
of ``campaign_vectors.py``, which the record generator also passes on.

Results
~~~~~~~

Every test of the list was run at its listed seed, and all 69 pass. The
testbench was also read by Verilator 5.052 with ``--lint-only --timing``,
which reported only width warnings in it. The table names the tests without
their ``campaign_inject_`` prefix.

=====================================  ==================  =========  ======
fault pair latency, bound from the     tests               measured   target
ports
=====================================  ==================  =========  ======
pipeline stores, from the latest       03_double to        -45 to 5   16
documented read                        14_double
Y burst queue, in flight and held      15_double(_held)    9, 14      16
UV burst queue, in flight and held     16_double(_held)    9, 3       16
W order queue, in flight and held      17_double(_held)    12, 6      16
response order queue, in flight and    18_double(_held)    3, 3       16
held
issued burst ledger, in flight and     20_double(_held)    11, 6      16
held
histogram bin at its update            19_single_update,   5 to 10    16
                                       19_double_update
histogram bin at the move              19_single_move,     14, 14     16
                                       19_double_move
histogram RAM word at the readout      21_double           5          16
working register, from the APB write   00_double           7          395
shading staging, from the APB write    01_double           109        290
gamma staging, from the APB write      02_double           70         273
=====================================  ==================  =========  ======

The pipeline figures are counted from the latest documented read of the
flipped word, so a negative figure is a pair that rose before it. The
staging targets are bounded by the scrubber's figure plus 16 cycles,
counted from the write. For the histogram update the figure is given from
the earliest and the latest documented arrival of the second pair at the
counters. The move figure is taken from the documented arrival of the
frame's last pair, so any cycle by which the tail runs longer counts against
it. No test showed a data burst on AW after the pair rose, every address
taken got its beats and its response, and no block was written for a frame
whose bin failed its check. A double flip in the histogram RAM bank ended
the block of frame 2 after 3,072 of its 4,096 bytes, at the burst boundary
ahead of block word 192.

You run the list with ``make test T=campaign_``. An injection test of
targets 15 to 21 took 12 to 46 s, depending on the load of the machine.

HDR merge fault tests
---------------------

The HDR fault testbench, ``dv/fault/klt_hdr_fault_tb.sv``, checks the
stagger store, the exposure line counter copies and the frame control with
staggered input. It uses the shared harness, sees the block only at its
ports and drives the sensor from beat stream files. Flips and upsets are
armed through ``INJ_CTRL``. ``dv/fault/hdr_fault_vectors.py`` writes the
vectors into ``build/vectors/hdr_fault`` from the model and the HDR scenes.
The frames are 64x16 with 160 idle cycles after each line, so that a flip
armed 60 cycles into the blanking lands in the first word of the next line
written into the bank. The last exposure runs two line slots behind
exposure 0 with two exposures, and exposures 1 and 2 run one and three
slots behind with three. Statistics are on except in the bus error test.
The model runs every frame to its end, so the generator writes the record
of an aborted frame from the interface specification: the aborted bit and
its cause in the status, the fault in the flags, no corrections, no
statistics block and the frame's exposure count in word ``0x18``.

A flip goes into one word of a longer exposure, and the stream marks the
first beat of the last exposure that reads it. The pair latency is measured
from that beat, less the six cycles that the ingress specification gives
from the port to the merge unit and one cycle of RAM read, and must be at
most 16 cycles. A single flip is read by the two lines of the last
exposure that share its quad, so ``CORR_COUNT`` must rise by exactly 2 and
the record of the frame with the flip must count 2. A double flip, an upset
or a forced timeout must abort the frame in flight with the recovery bit,
the pair must rise once and clear after the next clean frame, and the
frames after it must match the model with no reset. Every bank and counter
test also checks that ``INJ_CTRL`` refuses a ``BIT`` past the codeword or
the counter width and leaves nothing armed.

=====================================  ==================================================
test                                   stimulus and checks
=====================================  ==================================================
hdr_fault_bank_22_single, _double,     A flip in word 64 of each bank: row 4 (banks 0
hdr_fault_bank_23_single, _double,     and 2) or row 5 (banks 1 and 3), column 0. Banks
hdr_fault_bank_24_single, _double,     0 and 1 hold exposure 0 of a two-exposure frame,
hdr_fault_bank_25_single, _double      banks 2 and 3 exposure 1 of a three-exposure
                                       frame. Four frames, the flip in the second.
hdr_fault_bank_24_double_e2,           Two exposures at 3840x18, so that row 16, column
hdr_fault_bank_25_single_e2            1024 has pool index 16,384 and lands in word 0
                                       of bank 2 (row 17 in bank 3). Two frames, the
                                       flip in the first.
hdr_fault_bank_23_single_last_word,    A flip in the last word of the frame (row 15,
hdr_fault_bank_23_double_last_word     column 31), armed while the sensor pauses before
                                       that beat and read by the last beats of the last
                                       exposure. The correction still counts in the
                                       frame's own record.
hdr_fault_counter_04 to _09            An upset of copy A (4 to 6) or copy B (7 to 9) of
                                       each exposure line counter in the middle of a
                                       three-exposure frame: ``COUNTER`` within 16
                                       cycles of the ``INJ_CTRL`` write, recovery, an
                                       aborted record and two clean frames.
hdr_fault_counter_06_e2, _09_e2,       Upsets of copies whose counter lies beyond the
hdr_fault_counter_04_e1, _08_e1        frame's exposure count (and exposure 0's copy A
                                       with one exposure). The counter stays 0, so the
                                       upset copy differs from it and raises
                                       ``COUNTER`` as in any other frame.
hdr_fault_start_mid_stagger            START after line 1 of exposure 0 of a
                                       two-exposure frame whose exposure 1 starts after
                                       line 4. The rest of that frame is dropped with
                                       no fault, the next two frames are the first two
                                       records and match the model, and
                                       ``FRAME_COUNT`` ends at 2.
hdr_fault_start_mid_stagger_e3         As above with three exposures, START in the
                                       middle of line 1 of exposure 1, before the SOF of
                                       exposure 2.
hdr_fault_recovery_mid_stagger         A forced timeout (``KIND`` 3) in frame 2 while
                                       only exposure 0 has started: ``PROGRESS``,
                                       recovery and an aborted record. The SOF of
                                       exposure 1 that follows starts no frame and
                                       raises nothing, and frames 3 and 4 match the
                                       model.
hdr_fault_recovery_mid_stagger_e3      An upset of copy A of exposure 1's counter in a
                                       three-exposure frame while exposures 0 and 1
                                       have started and exposure 2 has not.
hdr_fault_reset_mid_stagger            Reset in the middle of line 2 of exposure 2 of
                                       frame 2, and an ID read in the first cycle after
                                       reset. The block is programmed and started while
                                       the rest of that frame streams, writes nothing
                                       before START, and the next two frames match the
                                       model with frame counts 1 and 2.
hdr_fault_slverr_last_burst            Two exposures, statistics off. SLVERR on the last
                                       burst of the Y plane of frame 1 and of the UV
                                       plane of frame 3: each record has the aborted and
                                       bus error bits and ``BUS_ERROR`` in its flags,
                                       the pair clears after the next frame, and frames
                                       2 and 4 match the model.
=====================================  ==================================================

The pair rose 4 to 5 cycles after the read of a double-flipped word in every
bank, 4 cycles after the ``INJ_CTRL`` write of a counter upset, 3 cycles
after a forced timeout and 3 cycles after the SLVERR response. You run the
list with ``make test T=hdr_fault``. The two tests at 3840x18 take one and a
half to eight minutes each, depending on the load, and the others one to
four.

Tone mapping fault tests
------------------------

The tone fault testbench, ``dv/fault/klt_tone_fault_tb.sv``, checks the
grid lineage through faults and the tone unit's stores. It uses the shared
harness and sees the block only at its ports. ``dv/fault/tone_fault_vectors.py``
writes the vectors into ``build/vectors/tone_fault``. Every test uses
64x16 frames at full strength, alpha 8, 4 x 2 zones, limits of 2 stops, a
compressive target curve and falling range weights. Where the swap rule
leaves a choice, because a flush may come before or after a pass has become
eligible, the generator writes every grid lineage that the rule allows as a
path of its own, with the expected planes, statistics and records of every
frame (built with ``top.lineage_grids`` and ``top.remap``). As each record
is written, the testbench drops the paths that disagree with its grid bits,
and a record that no path allows fails the test. The generator narrows the
choices by what each test knows, for example that a flush in mid-frame
always discards the pass.

===============================  ==============================================  ===============================================
test                             stimulus                                        observed
===============================  ==============================================  ===============================================
``tone_fault_slverr_y_fast``     SLVERR on the last Y burst of frame 2,          frame 3 mapped with frame 2's grid, frames 3
                                 1-cycle responses, minimum blanking, then six   to 8 bit-exact
                                 frames
``tone_fault_slverr_uv_slow``    the same on the last UV burst with 300-cycle    the same outcome
                                 responses
``tone_fault_slverr_uv_late``    the same with 1,000-cycle responses, so the     the error comes after frame 3's SOF and frame
                                 error comes after the next grant                3 carries ``BUS_ERROR``; lineage as above
``tone_fault_downstream``        double flip in the green line buffer in the     green: frame 3 keeps frame 1's grid (pass
                                 last rows of frame 2, and in the chroma row     discarded); chroma: frame 5 takes frame 4's
                                 250 cycles after frame 4's last beat            grid (pass already eligible)
``tone_fault_control``           a short line followed at once by SOF in         grids by frame 1: none, 2: 1, 3: 1, 4: 3,
                                 frame 2, a forced timeout in frame 4, then      5: 3, 6: none, 7: 6
                                 STOP and START
``tone_fault_kat``               START and TEST with tone mapping on             both test frames pass ``EXPECT_*`` and
                                                                                 ``EXPECT_*2``, no grid on the first test frame
                                                                                 or the first sensor frame after
===============================  ==============================================  ===============================================

The campaign covers targets 26 to 29 with ``campaign_inject_26`` to
``_29``: a single flip in frame 2 and a double flip in frame 4. A
line-buffer single flip is counted once, and the pair rises 48 (target 26)
and 82 (target 27) cycles after the reference beat, 5 to 6 cycles after the read windows that ``L`` = 34 gives. A grid-bank single flip is counted twice, in the
frame after the pass that built the node, and a double flip raises the pair
11 cycles after the SOF of the frame that loads the node (which reads it
within 22 cycles of that SOF), after which the
next frame is mapped with no grid. The grid-bank tests read from
``INJ_CTRL`` which pass took each flip. The ten tests take about 400 s of
simulator time.

Record attribution tests
------------------------

A third top-level testbench, ``dv/fault/klt_record_tb.sv``, checks which
record counts each corrected error and which frame a double-bit error in a
DMA FIFO belongs to, and that ``INJ_CTRL`` refuses a ``BIT`` past the
codeword of its target or past the width of a counter. It uses the shared harness and sees the block only
at its ports. Flips are armed through ``INJ_CTRL``. To keep a frame's words
in the DMA while later frames run, the testbench sets the ready drop rate of
the memory model to 100%, which holds ``awready`` and ``wready`` low, and
releases the bus later at 0% or 25%. It takes the paired bursts from the
harness's write channel watch, checks each record's corrected count as it
is written, and compares the beats of a faulted frame with the model's
bytes to find the flipped word. It also counts the faulted frame's bursts
as they are first shown on AW.

Expected data
~~~~~~~~~~~~~

``dv/fault/record_vectors.py`` writes the vectors into
``build/record/vectors`` with the model and the helpers of the campaign
generator (64x16 frames of the campaign set, statistics on, a dark top-left
corner so that gamma entry 0 is read). The records of a test come from the
model with the ``ecc`` rules applied. ``corrections.txt`` lists the least and
most corrections of each record. A word that is read once (a FIFO word, an
elastic buffer word, a working or staging word written back by the
scrubber) gives exactly one. A line-buffer, chroma row, zone or active
table word may be read several times, and how often is not specified, so it
gives at least one. The testbench checks each record against its bounds and
copies a count that is only bounded into the expected record, so that the
scoreboard compares every other byte exactly. Every test also checks that
the counts of all records add up to the rise of ``CORR_COUNT``.
``record_model_ecc`` runs ``dv/model/tests/test_ecc.py``, the self-test of
the ``ecc`` rules. The generator also passes on the scrubbers' bounds of the
campaign generator, and a test that rewrites a staging word reads
``CORR_COUNT`` as soon as the bound has passed after the write.

Tests
~~~~~

==========================  =================================================
test                        stimulus and checks
==========================  =================================================
record_fifo_double_y,       Frame 1 runs clean. The bus is held from the
record_fifo_double_uv       grant of frame 2 on, so that all of frame 2
                            waits in the DMA. 100 (Y) or 125 (UV) cycles
                            after its last beat a double flip (bits 20 and
                            21) is armed for the Y or UV FIFO and lands a
                            few rows into the frame, inside a burst and
                            behind other words. 1,500 cycles after
                            the last beat, when the last pixel has left the
                            pixel units, the bus is released at 0% drops.
                            Frame 2 must be recorded aborted with the
                            recovery bit and ``ECC_DATA`` alone, no burst of
                            frame 2 may be shown on AW after the pair rises,
                            and frames 3 and 4, sent after the recovery,
                            must match the model. ``FAULT_STATUS`` must hold
                            ``ECC_DATA`` alone and the pair must rise once.
record_fifo_double_stats    The same, with the flip armed for the statistics
                            FIFO after frame 2 has drained, so that it lands
                            in block word 0 of frame 2's readout. The block
                            may be cut short.
record_corrections          Eight frames. A working register corrected by
                            the scrubber between frames 1 and 2 must be in
                            record 2 and in ``CORR_COUNT`` before frame 2 is
                            granted. Frame 3 waits in the DMA with a Y and a
                            UV FIFO flip while frame 4 runs with an elastic
                            buffer, a green line buffer, a zone and a chroma
                            row flip, and the bus is released during frame
                            4. Frame 5 waits in the DMA and its readout takes
                            a statistics FIFO flip while frame 6 runs with an
                            elastic buffer flip. An active gamma word is
                            flipped by a commit before frame 7, and a clean
                            commit rewrites it before frame 8. Records 2, 3,
                            5, 6 and 8 must count exactly 1, 2, 1, 1 and 0,
                            records 4 and 7 at least 4 and 1.
record_inject_range         For every target and kinds 0 and 1, with the
                            block idle: an armed write with ``BIT`` one past
                            the highest accepted value must end in PSLVERR
                            and leave ``INJ_CTRL`` as it was, and one at the
                            highest value must be taken and read back. A
                            frame then must count no correction and raise no
                            fault. Next, a single flip at the highest ``BIT``
                            of each of the 15 targets, one frame each, must
                            be applied and counted in ``CORR_COUNT`` and in
                            the record the rules name. Double flips at the
                            two highest bits are applied for targets 3 to 8
                            and 11 to 14, each of which must abort its frame
                            with the recovery bit and ``ECC_DATA`` and be
                            followed by a clean frame.
record_counter_range        For each of the four counter targets, with the
                            block idle: an armed counter upset (``KIND`` 2)
                            with every ``BIT`` from the counter's width (32
                            for the frame counter copies, 12 for the line
                            counter copies) to 255 must end in PSLVERR and
                            leave ``INJ_CTRL`` as it was, 936 writes in all.
                            A frame then must raise no fault. Next, the
                            highest accepted ``BIT`` of each counter (31 or
                            11) is armed in line 6 of a frame. It must be
                            applied, raise ``COUNTER`` and the pair once,
                            abort the frame with the recovery bit and
                            ``COUNTER``, and the next frame must match the
                            model. ``FRAME_COUNT`` must end at 9.
==========================  =================================================

The pair latency of a DMA FIFO word is bounded from the ports. A plane FIFO
word can be read at the earliest when the word ahead of it in the same FIFO
has left on W, so the latency is at most the cycles from that beat's
acceptance to the rise of the pair. A statistics word is read only after the
frame's last plane burst has been granted, which is at the latest one cycle
before that burst is shown on AW. Each bound must be at most 16 cycles.

Results
~~~~~~~

The list was run with ``make test``, three tests at a time, on the working
tree as it stood when this section was written, in 47 to 84 s on a loaded
machine. All seven tests pass, ``record_counter_range`` included. The
counter upsets are not timed, because the comparison of the counters is
internal to the safety manager.

========================================  =========  ======
fault pair latency, bound from the ports  measured   target
========================================  =========  ======
Y FIFO word (``record_fifo_double_y``)    2 cycles   16
UV FIFO word (``record_fifo_double_uv``)  2 cycles   16
statistics FIFO word                      10 cycles  16
========================================  =========  ======

You run the list with ``JOBS=2 make test T=record``. The testbench prints the
fill of the three DMA FIFOs at ``u_dma.data_count`` (the paths given in
:doc:`dma`) when it arms a plane FIFO flip, so that you can see that the
flip lands behind other words. The checks do not use these paths.

Noise filter tests
------------------

The noise filter (:doc:`tnr`) is tested in its unit testbenches and in the
block. The model ``dv/model/klt_model/tnr.py`` holds the filter to the bit:
unpacking and packing of NV12 and P010, the difference, the mirrored 3x3
motion, the chroma motion, the table weight with its clamp at 256, the
blend, a whole frame filtered or passed through, and the reference plane
bytes with their CRC-32 as the fetch engine reads them.
``dv/model/tests/test_tnr.py`` checks it against hand-worked cases (``k`` of
256 and 0, each mirrored edge, interpolation between entries, the NV12 dead
zone, P010 passed through) and against a pixel-at-a-time version on 24
random frames. In the block model (``top.py``, ``regs.py``, ``dma.py``) each
frame writes the set of its frame count's parity, the reference rule of the
interface specification decides at each grant with a reason for each
outcome, and a filtered frame reads its reference from the model's memory
image, so a byte changed between frames changes the frame and fails the
reference CRC as it does in the block. ``dv/model/tests/test_tnr_top.py``
(``model_tnr_top``) checks every condition of the rule false on its own,
the switch-on at an even and at an odd frame, reads from both sets and a
changed byte in NV12 and P010.

``tb_tnr`` drives the whole unit, filter and fetch engine, as the colour
unit and the DMA would: each odd row's luma beat with its chroma beat, held
until taken, random gaps, random backpressure on both outputs, and the
reference planes in the read channel of the block's memory model
(``dv/tb/klt_tb_axi_mem.sv``, its write channel idle) with latency and
random ``arready`` and ``rvalid`` drops. Every output beat, ``ref_done``,
``ref_fail``, ``read_error`` and the fault report are compared with the
model. ``tb_tnr_fetch`` drives the fetch engine alone on the same memory
model, which can also answer SLVERR, DECERR or EXOKAY, move ``rlast`` a beat
early or late, send a stray beat, withhold a burst, hold ``arready`` low for
a given time, change a byte between frames and keep answering across a
reset, and it checks every AXI rule of the read port. The same memory model
serves the block in every top-level testbench, with a read-after-write
check: a read whose bytes overlap a write that was taken on AW and not yet
answered is an error, and the model counts the reads that came within 32
cycles of the write answer of their bytes.

======================  ==================================================
list                    what it covers
======================  ==================================================
``tnr.tests``           static noisy scenes, a moving edge and a moving
                        fence in NV12 and P010, 64 and 128 pixels and
                        3840 x 4, every shift, tables at both ends and
                        entries above 256, chroma enable clear, pass-through
                        frames, answered rows held back, flushes at 10% to
                        95% of a frame, a changed reference byte, SLVERR,
                        DECERR, a withheld burst and an early ``rlast``,
                        single and double flips in targets 30 to 33, full
                        rate, a slow bus (300 cycles, half the beats
                        dropped) and a random start state
``tnr_fetch.tests``     reference beats against the model with random
                        backpressure, rows read only once answered (shown
                        row by row), CRCs taken from the link only at the
                        end of each plane, burst split at 4 KB and row ends,
                        16 outstanding, CRC pass and fail, SLVERR and
                        DECERR on each plane's first and last burst, an
                        overdue burst, an overdue burst while the next
                        address waits for ``arready`` past the response
                        limit (``tnr_fetch_held_address``), ``rlast`` early
                        and late and a stray beat with the quiet wait, stray beats after reset
                        and a start in the first cycle after it, a flush
                        with bursts outstanding and with an address
                        waiting, every bit of both FIFO codewords flipped
                        once and twice, 3840-pixel rows at 300-cycle
                        latency and 25% drops with the FIFOs never empty in
                        mid-row, random runs of 60 to 80 frames and a
                        random start state
``tnr_top.tests``       the block against the model, each run six to
                        twelve frames with alternation, 300-cycle reads
                        and 25% ``arready`` and ``rvalid`` drops: a static
                        noisy ramp, a moving colour edge and a moving
                        fence, each in NV12 and P010 with a format change;
                        a geometry change; an enable change; alternation
                        and the enable switched on in one commit at an
                        even and an odd frame (finding N1); back-to-back
                        64x16 frames at the specification's minimum
                        blanking with the filter on; the same frames with
                        1,000-cycle write responses, in which reference
                        reads wait for write answers (81 reads, counted by
                        the memory model); two test sequences with the
                        filter on, whose second frames are filtered
                        against the first
``tnr_fault.tests``     SLVERR and DECERR on the first and last reference
                        burst of each plane; SLVERR on the reference
                        frame's last plane burst after the next frame
                        started, with fast and 300-cycle write responses
                        (finding N3); ``rlast`` early and late, a stray
                        beat, a reset and a recovery with reads
                        outstanding (finding N4); an overdue read; the
                        overdue read with an address held past the
                        response limit; a changed reference byte in each
                        plane; a stray beat taken in the first cycle after
                        reset. Each checks records, fault bits and the
                        pair, and the frames behind the second SOF
                        bit-exact
``campaign.tests``      ``campaign_inject_30`` to ``_33``: single and
                        double flips in the noise filter's line buffer,
                        chroma row and reference FIFOs with the filter
                        running, in the noise filter fault testbench
======================  ==================================================

At the specification's minimum blanking with 300-cycle write responses
every reference row of a 64x16 frame is answered before the next frame
reads it, so ``tnr_top_minimum_blanking`` shows no read that waited, and
the waits are shown by ``tnr_top_reads_wait`` with 1,000-cycle responses.
With the filter's enable clear every earlier test gives its earlier frames
and records, and the model's earlier vectors are unchanged byte for byte.


The proof ``tnr_fetch`` (see `Formal proofs`_) covers the fetch engine's
read order and its R beats, and ``tnr_lines`` the order of the filter's
line buffer at 64-pixel lines.

Frame control tests
-------------------

These tests send cases where a host write, an abort, a detection or an
upset meets a grant or a frame's start, and cases at the edge of the
progress limit and the minimum blanking. Each top-level test is written
from the interface specification and checks records, fault bits and the
pair against the model. Each unit test drives the same meeting at the
unit's ports.

``top_commit_every_frame`` (``top.tests``)
    Twelve frames from 1,008 down to 512 pixels wide, 16 lines and 48 for
    the last two, with 3 idle cycles after each line and exactly ``10 (W/2
    + 3) + 600`` clocks between frames, statistics on and 300-cycle write
    responses. After each grant the host changes one configuration
    register and writes ``COMMIT``, so a commit is pending at every frame
    end. No fault may be raised, and every frame must be bit-exact with
    the set committed during the frame before it. ``_gamma`` also changes
    one gamma word with each commit.
``tnr_fault_abort_at_start`` (``tnr_fault.tests``)
    With the noise filter and ``ALTERNATE`` on, the write response of
    frame n-1's last Y row burst is held and returned as SLVERR, one step
    a cycle from the cycle before frame n's grant to 11 cycles after it.
    Frames n-1 and n must be aborted with the bus error bit (frame n may
    instead be clean without reference when the error comes before its
    grant), no checker may fire, and the frames that follow must be
    granted and bit-exact.
``fault_pair_grant_at_detect`` (``fault.tests``)
    Seven malformed frames (a last beat of lane 0 only with ``tlast``
    followed at once by SOF, ``tlast`` missing on the last beat, and a
    frame one line short at several blankings, 64 to 160 pixels and 16 to
    24 lines), each followed by a clean frame. The pair must return to no
    fault two cycles after that frame's record response.
``fault_progress_line_gap``, ``fault_progress_gap_sweep`` (``fault.tests``)
    A 160x16 frame with ``PROGRESS`` at 740 and line ends 720 cycles apart
    must end clean and bit-exact. Widths of 64 to 640 with limits of 200
    to 1,000 and line periods 6 to 40 cycles under the limit must not
    fault, and a mid-line stall 10 cycles longer than the limit must still
    raise ``PROGRESS`` and a recovery.
``campaign_counter_upset_at_grant`` (``campaign.tests``)
    Upsets of each frame counter copy in bits 0, 1 and 3, timed from the
    ports to meet the grants that move the count from 1 to 2, 3 to 4 and
    7 to 8. Each must raise ``COUNTER`` and a recovery and clear ``ARM``,
    and the later frames must be bit-exact.
``campaign_counter_a_at_grant_tone`` (``campaign.tests``)
    Copy A upsets at a grant with tone strength 128 and statistics on must
    raise ``COUNTER`` and a recovery with every bound checker holding.
``tone_fault_start_live``, ``tone_fault_start_test`` (``tone_fault.tests``)
    ``START`` written in lines 4, 12, 20 and 29 of live 112x30 frames at
    strength 64, and in lines 0 and 1 as controls. The next frame must be
    mapped with the grid of the frame that the ``START`` met and be
    bit-exact, and a ``START`` between frames must drop the waiting pass.
    In the second test, ``START`` in line 6 of the first frame of a test
    pair (96x20, strength 128) must leave the second frame mapped with the
    first one's grid, matching ``EXPECT_*2`` with no ``TEST_FRAME``.
``tone_fault_start_drain_live``, ``tone_fault_start_drain_test`` (``tone_fault.tests``)
    ``START`` written 0, 100, 215, 235, 397, 476, 589, 780 and 300 cycles
    after the last beat of live 112x28 frames at strength 247 with one
    zone of 56 x 14 quads and 3,000 idle cycles between frames. Such a
    frame ends about 811 cycles after its last beat, so these ``START``
    writes span the tone pass being built, the pass complete and the drain
    behind the tone unit. Before and after each write, ``FRAME_ACTIVE``
    must read 1, ``FRAME_COUNT`` must give that frame and its record must
    not yet be written, or the test fails. The next frame must be mapped
    with the grid of that frame and be bit-exact. ``START`` written at once
    when ``FRAME_ACTIVE`` reads 0 after a frame, and 1,000 cycles later,
    must leave the next frame mapped with gain 1.0. In the second test,
    ``START`` written about 190 cycles after the last line of the first
    frame of a test pair (80x24, strength 192), while that frame is in
    flight, must leave both test records good, the second mapped with the
    first one's grid, with no ``TEST_FRAME`` and no rise of the pair.
``tone_top_zone_grid_larger`` (``_b``, ``_x``, ``_strength``) and ``tone_fault_zone_grid_larger``
    Zone grids whose rows run past the frame (1 x 18 zones of 241 quad
    rows, 4 x 10 of 8, 8 x 18 of 4) at strength 0 and 128, from random
    and unknown RAM contents. Every frame must be clean and bit-exact,
    with no fault and no correction in the records or ``CORR_COUNT``.
Unit tests
    ``ingress_checks`` drops a frame in the cycle after its grant, as a
    beat leaves and with the output stalled. ``tnr_fetch_flush_start`` and
    ``tnr_flush_start`` give a start and a flush in one cycle, idle and
    behind outstanding bursts. ``safety_pair_grant_at_detect``,
    ``safety_counter_upset_at_advance``, ``safety_tone_grant_upset`` and
    ``safety_progress_line_gap`` drive the safety manager's four cases.
    ``tone_grid_start_during``, ``tone_grid_below`` and
    ``tone_grid_below_rand_init`` give a start inside a frame and grids
    below the frame to the tone grid store. The tone grid testbench holds
    ``in_flight`` high from the cycle after each grant to the frame's end,
    at least 16 cycles after the pass unless the frame is aborted, and
    through a test sequence. At the frame's end the grid outputs must still
    hold their values of the grant. ``tone_grid_start_in_flight`` and
    ``tone_grid_start_in_flight_rand_init`` give a start after the pass is
    complete while the frame drains, after the frame's end, in the cycle
    of a grant and in the cycle after one, and between the two frames of a
    test sequence. The next frame must be mapped with the pass's grid when
    ``in_flight`` was high and with no grid when it was low. The tone unit
    testbench (``tone_vectors``) raises ``in_flight`` from the cycle after
    each grant to the frame's end and, under its heaviest backpressure,
    writes ``START`` after each frame whose pass has become eligible, with
    the next frame's expected grid unchanged. ``safety_directed`` checks
    ``in_flight`` during a frame, between the two frames of a test pair and
    at a ``START`` in the cycle of a grant.
    ``regs_directed`` measures the commit passes of the register block
    (see :doc:`regs`).

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to its own
copy of the RTL and runs the row's test there, which must then fail. The
rows are deliberate test bugs and never reach the product.
``scripts/draw_mutants.sh`` draws each unit's share of the lines with a
fixed seed and picks each fault from a fixed list of operators. The tone
unit's share is three rows (M40 to M42). M43 is not drawn: it is the
planted fault in the gain path that the start-up check must catch. The
noise filter unit's share is three rows (M44 to M46), drawn once its unit
tests passed.

=====  ========================  ==========================================  =========================
row    file                      fault                                       killed by
=====  ========================  ==========================================  =========================
M40    ``klt_tone_build.sv``     the last zone row's area class inverted,    ``tone_grid_remainder``
                                 so the wrong reciprocal forms ``Lz``
M41    ``klt_tone_cache.sv``     the valid flag of a returning node read     ``tone_vectors``
                                 cleared in every cycle outside reset
M42    ``klt_tone_weight.sv``    the lower and upper sums of the quotient's  ``tone_vectors``
                                 partial products subtracted instead of
                                 added
M43    ``klt_tone_apply.sv``     planted: the ``EXP`` interpolation shifts   ``tone_fault_kat``
                                 by 7 instead of 6
M44    ``klt_tnr_filter.sv``     the frame path reset to filtered, so beats  ``tnr_reset_pass``
                                 before the first ``start`` wait for
                                 references
M45    ``klt_tnr_fetch.sv``      the engine's reset inverted                 ``tnr_vectors``
M46    ``klt_tnr_fetch_ledger``  the ledger's write pointer counts down      ``tnr_vectors``
=====  ========================  ==========================================  =========================

M40 survived the unit's own test, ``tone_vectors``, whose zones all share
one reciprocal, and is killed by ``tone_grid_remainder``, whose last column
and row take a remainder. M43 leaves a gain of exactly 1.0 unchanged, so
the first frame of the test-frame sequence still passes its check. The
second frame, mapped with the grid of the first, fails it: its record has
status bit 6 and ``TEST_FRAME`` is raised, which the product does not do.
The four rows were run with ``MUTANT_IDS``, each against its test. M44
survived ``tnr_vectors``, whose every frame starts with ``start``, and is
killed by ``tnr_reset_pass``, which sends a frame before the first
``start`` after reset, as the specification now states.

Formal proofs
-------------

``make formal`` runs every SymbiYosys job of ``formal/proofs.list``, several
at a time. Each property is also written as a concurrent assertion in the
unit's bound checker, so the unit and top-level tests check it in
simulation. The times are those of the proof stage of one ``make check``
on commit ``760f1ce``, from the first to the last line of each job's log.
That stage ran eight jobs at a time on 8 cores beside the lint, tests and
coverage of the same check, so the times are those of a loaded machine,
not of ``make formal`` alone. The stage took 1,106 s, which
``dma_beats_block`` sets.

=================  =========================================  ==============================  ========
job                property                                   method and size                 time
=================  =========================================  ==============================  ========
secded_32_7        every single flip of a 32-bit word with 7  complete at depth 1 (no state)  39 s
                   check bits is corrected, every double
                   flip flagged
secded_56_8        the same for 56 data bits and 8 check      complete at depth 1             94 s
                   bits
linebuf_order      no line-buffer row is read before it is    k-induction at depth 4, 4 rows  7 s
                   written or overwritten before it is read   of 64-pixel lines, free
                                                              stalls, clears and aborts
regs_atomic        the pipeline sees the whole old or the     k-induction at depth 4, a       76 s
                   whole new shadow set within a frame        four-word register file, no
                                                              upsets assumed
safety_recovery    recovery returns to run within a bound     k-induction at depth 20,        4 s
                   (9 cycles plus the repair)                 repair answered within 8
                                                              cycles (assumed)
dma_beats          the DMA loses and duplicates no beats of   bounded: depth 30 (count) and   512 s
                   the planes and the statistics block        20 (data, four parallel tasks
                   (count), and a chosen word leaves on W     by plane and format), 64-pixel
                   unchanged and in its place (data)          and 16x2 frames, small FIFOs,
                                                              free ECC flags
dma_beats_block    the same counts with a 2-word statistics   bounded: depth 33, 16x2 frames  1,106 s
                   block, where statistics beats (from step   at fixed addresses, smaller
                   32) and record beats (from step 14) reach  FIFOs, free ECC flags; cover
                   W within the bound                         of both beats
dma_beats_burst    every burst sent on AW gets its AWLEN + 1  bounded: depth 24 with the      942 s
                   beats and one WLAST, and the DMA's ledger  sizes of dma_beats, depth 27
                   names every intact W order entry of a      with those of dma_beats_block
                   sent burst
ingress_malformed  every malformed frame of one, two or       k-induction at depth 20,        139 s
                   three exposures is flagged at its          64-pixel lines, 2 to 4 lines;
                   deciding beat, no well-formed frame is,    cover at depth 48 of the
                   and a beat with an index of E or more      staggered malformations
                   never passes
safety_watchdog    a service inside the window never faults,  k-induction at depth 20, small  6 s
                   one outside always does                    and full 24-bit windows
hdr_rules          every beat that the input checker offers   k-induction at depth 3,         88 s
                   to the merge unit keeps the exposure and   64-pixel lines, heights 16 to
                   stagger rules                              2160, two and three exposures,
                                                              buffer RAM cut, free
                                                              sequencer; cover of a frame
                                                              end
hdr_store          every stagger store access follows the     k-induction at depth 3, sizes   59 s
                   pool map, a read finds the word its beat   of hdr_rules, one symbolic
                   needs, written in this frame, no word is   word, RAMs cut, input held to
                   overwritten before both rows of its quad   the rules of hdr_rules
                   have read it, and every word of a frame    (assumed); cover of both reads
                   is read by its end                         and a frame end
hdr_lines          without an upset both copies of each       k-induction at depth 4, free    4 s
                   exposure line counter equal the merge      merge unit input with no SOF
                   unit's counter of the cycle before, and    that ends a line (assumed),
                   an upset of one copy outside recovery      free safety manager inputs
                   raises COUNTER in the next cycle
tone_grid          cache loads and the builder's reads of     k-induction at depth 16, 64x16  5 s,
                   ``gp`` come only from the valid bank in    frames, 2 x 2 and 3 x 3 zones   788 s
                   use, the builder writes only the other     of 4 x 4 quads, RAMs and node   (cover)
                   bank (the one its pass took at its         selection cut, grants only to
                   start), and the banks swap only at a       an idle module between frames
                   grant after an eligible pass               (assumed); cover of both
                                                              swaps, a spoiled pass, a
                                                              grid fault, a ``start`` on
                                                              an eligible pass with
                                                              ``in_flight`` high and low
                                                              and the swap of a pass so
                                                              kept, at 8x4 frames
tone_lines         each line-buffer RAM is accessed by the    k-induction at depth 4, 64-     855 s
                   beat at its stage in that beat's column,   pixel lines, heights 2 to 30,
                   no word is read before the row above has   one symbolic address a RAM,
                   written it in the same frame, and none is  arithmetic, grid and RAMs cut,
                   written again before it is read            free input, stalls and
                                                              flushes, and back-to-back
                                                              lines; cover at 4-pixel lines
tnr_fetch          each reference row's beats are granted     order: k-induction at depth 4;  157 s
                   once, in address order, cut at 16 beats,   beats: k-induction at depth 2,  (alone)
                   4 KB and the row end, never before the     a 4-burst ledger; reach: cover
                   row is answered, and leave on AR as        at depth 40; 64-pixel lines,
                   granted; every R beat taken lands in the   16-beat FIFOs, free starts,
                   FIFO of its burst's plane, never a full    flushes, resets, rows answered
                   one, unless the specification drops it     and R inputs behind the port
                                                              register
tnr_lines          no row of the noise filter's line buffer   k-induction at depth 4, 64-     22 s
                   is read before it is written in the frame  pixel lines; cover at depth     (alone)
                   or written again before it is read, and    40 at 4-pixel lines
                   the last row is emitted from stored rows
=================  =========================================  ==============================  ========

The job ``tnr_fetch`` runs the noise filter's fetch engine alone, with its
FIFOs at 16 beats and its ledger at 4 bursts (parameters that only the proof
changes). A beat may be dropped only in the quiet wait, when it breaks its
burst's length, when no address was taken before it, when it answers an
error or when its burst was granted before a flush, a frame start or an
error response, and the harness models the faults, the quiet wait and the
grants to check exactly that. The quiet wait counts only cycles with no
address on AR, and R reaches the engine through the port register, as in
the RTL. The times of ``tnr_fetch`` and ``tnr_lines`` are the processor
times of each job run alone on this tree (15 s, 97 s and 45 s for the three
tasks of ``tnr_fetch``; 9 s and 13 s for ``tnr_lines``). Defining
``LEDGER_8`` runs ``beats`` with a ledger of 8 bursts, which passed in
644 s outside ``make formal`` before the port register was added. The
same properties are concurrent assertions in ``klt_tnr_fetch_chk``.

A proof that does not finish, or ends in anything but a pass, fails the
run.

The jobs ``hdr_rules`` and ``hdr_store`` split one argument. ``hdr_rules``
proves that the input checker passes only beats that keep the stagger
rules, and ``hdr_store`` proves the store order for any input that keeps
them, so together they cover the two units as the block connects them.
Both harnesses state the rules alike and measure them from the beats taken
since the last flush, and the skid buffer between the units loses beats
only at a flush. The last pair of a line that runs past ``W`` arrives
without ``eol``, and only a frame SOF or a flush may follow it. The jobs
fix the width at 64 pixels and hold the height and exposure count, cut the
RAMs so that no data is checked, and leave the order of the read words in
the merge stages to simulation. ``hdr_lines`` drives the flush of the merge
unit freely and does not check what it counts, which the unit tests compare
with a model. The merge unit's checker states the same rules and properties
in every simulation, and ``klt_hdr_lines_chk``, bound into the safety
manager, states those of ``hdr_lines``.

The jobs ``tone_grid`` and ``tone_lines`` cover the two stores of the tone
unit. ``tone_grid`` runs the grid module with its bank RAMs and node
selection cut, so read data, corrections, double-bit errors and the rows of
a lookup are free. Its harness keeps a reference of the swap rule: a pass
starts at the first pair of a frame, is spoiled by a flush, ``test_start``,
``test_end``, a zone-grid change or a double-bit error in a read of the bank
in use, and becomes eligible at the write of the node of the frame's last
zone row and column. A ``start`` with ``in_flight`` low discards an eligible
pass, and ``in_flight`` is left free. The harness assumes the contract that
the block keeps: grants come only while the module is idle, each frame start
follows its own grant, statistics come in quad order at up to one a cycle,
and the zone grid changes only between frames. It leaves out the node data,
the node selection and whether the cache holds the rows a lookup needs
(``a_cache_holds_rows`` in simulation), the record outputs and the build
time. ``tone_lines`` runs the tone unit with its RAMs, arithmetic, zone
sums, grid and curve cut, counts the beats with its own feed state and
carries each beat's frame parity, row and column beside the pipeline to
stage 34, where RAM 1 is accessed. Task ``gaps`` leaves the input, flags,
flushes, output stalls and injections free, and task ``full`` offers a pair
in every cycle with no stall, so lines and frames follow back to back. The
data, the correction reports and the output order are left to the unit
tests. The code of the node and line-buffer words is the one
``secded_56_8`` proves (``klt_secded_enc`` and ``klt_secded_dec`` with
``DATA_W`` 56 and ``CHECK_W`` 8). The same properties are concurrent
assertions in ``klt_tone_grid_chk`` and ``klt_tone_chk``.

The three safety jobs (``safety_recovery``, ``safety_watchdog`` and
``hdr_lines``) read the sources they share (the package, the
interfaces, the safety manager and ``formal/klt_safety_hookup.sv``) from
one list, ``formal/klt_safety_hookup.f``, and add their own harness. The
list is read by path from the repository root, so you must start SymbiYosys
there, as ``make formal`` does.

Coverage
--------

Line, branch and cover-point coverage is measured by ``make coverage`` and
described in :doc:`coverage`. The conditions that this plan asks the tests
to reach are written as ``cover property`` statements in the bound
checkers, one for each condition or one for each pass of a generate loop.
The simulator counts them with every test, and the coverage run fails when
one of them is not hit and not excluded with a reason.

==========================  ==================================================
checker                     conditions
==========================  ==================================================
input checker               each kind of malformed frame (early SOF, line too
                            long, a lane-0-only beat, end of line short), a
                            beat past the last line, the elastic buffer full
                            and an overflow
FIFO checker                every FIFO full, counted per instance
safety manager              every ``FAULT_STATUS`` bit raised, a counter
                            upset of each copy, a forced timeout, the
                            watchdog serviced early, late and inside its
                            window, a recovery from each run state, and the
                            requests that meet in one cycle at the fault
                            collector, the sequencer and the correction count
register block              the requests that meet at the working RAM, the
                            shadow set and the table RAMs, a repair and a
                            commit that meet, and an ``INJ_CTRL`` write that
                            meets an applied flip
whole block                 a single and a double flip applied in each
                            injection target, each Bayer phase granted in
                            NV12 and in P010, a commit taken at once, after a
                            drain and cancelled, a write refused by the lock,
                            ``START`` refused before the first commit,
                            ``COMMIT`` with ``START`` in one write, and a
                            reset that meets a sensor beat, an APB access or
                            an outstanding burst, with an access right after
                            it
DMA and statistics          the points of their own checkers
==========================  ==================================================

The test ``top_reset_access`` pulses ``rst_n`` for one cycle while a sensor
beat is valid, bursts are outstanding and an APB read of ``ID`` is in its
setup phase. The read must complete after the reset with the ID value, the
block must write nothing until it is started again, and the next frame must
match the model.

The test ``top_requests_meet`` writes ``COMMIT`` with ``START`` before the
first commit (refused as a whole) and after it (both act), requests a commit
while a frame is in flight, writes ``START`` and ``TEST`` each together
with ``STOP``, and commits ``LOCK``, after which a write to ``FRAME_SIZE``
must end in PSLVERR. The frames sent around these steps must match the
model.
