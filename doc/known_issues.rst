Known issues
============

Each line names a test that is marked ``known`` in its list, a target that
is not met, or a weakness found while building and checking the block, with
the reason. Every feature of the requirements' three releases is built.

Tests marked known
------------------

* ``top_sustained_minimum_blanking`` sends 48 frames of 64x16 with 2 idle
  cycles after each line and 12 line times between frames, which was the
  minimum blanking that the interface specification first gave. The block
  needs 1,003 cycles a frame against the 950 that this timing gives, so each
  grant comes about 52 cycles later than the one before and the elastic
  buffer overflows at frame 36. The specification now asks for at least 3
  idle cycles a line and ``9 (W/2 + 3) + 200`` clocks between frames, and
  ``top_sustained_spec_blanking`` runs 48 frames at that minimum with at
  most 6 pairs held at a grant.

Targets
-------

* Place and route passes for seven of the ten units (``make pnr``). The
  ingress and the DMA, the only units that place ``fakeregfile_128x64``, do
  not route: in the platform's abstract of that macro half of its signal
  pins end 24 nm from a supply stripe on the same M4 track, and the router
  leaves 1,552 (ingress) and 1,006 (DMA) violations, at 45% and at 30%
  utilization alike. With a copy of the abstract whose stripes stop 0.24 um
  from the pins both route cleanly (ingress +583.8 ps setup, +15.5 ps hold;
  DMA +600.7 ps, +10.3 ps), but ``make pnr`` keeps the platform's abstract.
  The register block misses hold by 167.1 ps at the fast corner on paths
  from an input port to an output port with no register between them (a
  ``klt_ctl_if`` status count through the APB read multiplexer to
  ``prdata``), because the virtual port clock takes one latency window for
  both corners. An earlier run on an earlier state of its RTL met both
  corners. These three stand after two attempts each.
* The layout is made unit by unit, so a path that crosses two units (for
  example a decoder's corrected count into the safety manager's counters)
  is timed whole only in ``make synth``, and in each unit's layout only
  against the port budget of the constraint file. ``make synth`` meets
  3.0 ns with +78.5 ps, +5 ps by its layout estimate.
* The gate-level run (``make gatesim``) reads the elastic-buffer occupancy
  through a probe of its own, because the flat netlist has no
  ``u_ingress.held``, and prints its peak as 0.

* A commit takes up to 800 cycles (792 measured by ``regs_directed``), not
  the 600 that the second review suggested, because the gamma LUT reaches
  its unit through one lane of 512 words after the staging check. At full
  width a line one pixel short followed at once by SOF, with a commit
  pending, held at most 797 pairs in the 1,024-pair buffer
  (``top_wide_short_line_commit``).

Weaknesses
----------

* ``top_fault_latency`` cannot see the detection point of a malformed frame
  at the ports. It subtracts the transit of an empty buffer (6 cycles) from
  the time seen at the input, which left 15 cycles against the 16-cycle
  target. The fault tests measure 2 to 3 cycles from the decoder report to
  the pair inside the block, and the injection campaign bounds each store
  from a port-visible reference (worst 5 cycles after the latest documented
  read, for the chroma row).
* The injection campaign cannot place the scrubber from the ports, so for a
  working-register flip it bounds the latency only to 119 cycles after the
  APB write, and for the colour-difference pass-2 buffer to 30 cycles,
  because the depth of pass 1 is not documented to the cycle.
* The register block registers its address decode in the APB setup phase,
  so a master that skips the setup phase would get the decode of the
  previous address. APB4 always has a setup phase.
* The frame in flight is lost with an abort. Only the frame behind the
  second SOF after a fault is checked bit-exact.
* The pipeline takes a frame only after the previous one has drained, and
  the grant also waits for a free DMA descriptor slot, although the DMA
  needs the slot only when the frame's first pixels reach it. Shading
  prepares its first row gains only when the SOF reaches it (41 cycles),
  and the row gap of the front end and the row end of green do not
  overlap, so a line takes ``W/2 + 3`` clocks through the chain. These set
  the minimum blanking of the interface specification. None of them limits
  the 4400x2250 timing (elastic-buffer peak 45 of 1,024 pairs, ``make
  perf``).
* The histogram banks are held in flops without ECC, the stated exception
  of the architecture, because a read-modify-write of two data-dependent
  bins every cycle cannot be served by a single-port RAM.
* Each 192-word zone bank is mapped by the RAM wrapper onto four macros
  that are about 91% empty, because the wrapper maps every array over
  4,096 bits to whole macros.
* Zone words are not scrubbed, so a zone word with a double-bit error
  reports it at every read until the bank is written again.
* A double-bit error in a burst queue, W order or response order entry is
  given to the frame named by the entry's slot field as read. A double flip
  in that field marks the other frame, and one in the source or length
  field sends a wrong burst on W before the recovery. The unit tests flip
  only check bits of these entries.
* The response-order entry of a record burst is read after that record has
  been written. Its correction is counted in the next frame's record, and
  its double-bit error marks no record, although the recovery follows.
* No injection target reaches the burst queues or the W order and response
  order queues, so only the DMA unit testbench flips their entries (by
  forcing the queues' ``inject`` ports), and the injection campaign does
  not cover them.
* A flip armed with a ``BIT`` beyond the target's codeword is reported as
  applied and clears ``ARM``, but flips nothing. A flip that lands in a
  line buffer just before a flush, or in a shading grid word on a row that
  the frame never reaches, is never read through the pixel path.
* The DMA proofs are bounded (beat counts at depth 30, data at depth 20,
  and the counts with a 2-word statistics block at depth 33). Only the
  short-block job counts statistics and record beats on W, and it runs at
  16x2 frames with fixed addresses, so a full 256-word block and the page
  cuts of a free base are checked by simulation and the concurrent checks
  only. The W engine's beat counts start at the W order queue's output, so
  the queue itself is covered by the FIFO checks and the SECDED proofs, the
  latter only at 32 and 56 data bits.
* In the single-flip tests of the injection campaign the safety monitor of
  the testbench opens a detection at the reference mark although the pair
  must stay low. The tests pass because they end well before the monitor's
  limit of 100,000 cycles, so a longer single-flip test would fail falsely.
* Some testbench code is still repeated: the model of the register block's
  injection handshake in the five pixel-unit testbenches, the set-up of the
  campaign and review testbenches, and the input lists of the two safety
  proof harnesses around their shared hookup.
