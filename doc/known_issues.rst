Known issues
============

Each line names a test that is marked ``known`` in its list, a target that
is not met, or a weakness found while building and checking the block, with
the reason. Every feature of the requirements' three releases is built, and
so are the first three features of the later work: the staggered HDR merge,
local tone mapping and temporal noise reduction. The noise filter does not
yet close as a release (see `Features not yet built`_).

Tests marked known
------------------

* ``top_sustained_minimum_blanking`` sends 48 frames of 64x16 with 2 idle
  cycles after each line and 12 line times between frames, which was the
  minimum blanking that the interface specification first gave. With the
  tone unit's row the block needs about 200 cycles a frame more than the 950
  that this timing gives, so each grant comes about 200 cycles later than
  the one before. From frame 6 each grant falls behind the next SOF, the
  elastic buffer overflows in frame 10, and the run ends on the watchdog
  after 39 records. The specification now asks for at least 3
  idle cycles a line and ``10 (W/2 + 3) + 600`` clocks between frames (the
  tone unit added a row and its last zone-row build), and
  ``top_sustained_spec_blanking`` runs 48 frames at that minimum, 950
  clocks at ``W`` = 64.

Targets
-------

* The change to the scrub walk of the register file, which holds the words
  of the walked slot in registers loaded a cycle ahead, was not proved
  equal to the earlier text (the check gave no answer in 20 minutes). The
  register, fault, first-commit and gate-level tests pass on it. The same
  holds for two later changes of the register block made for the clock:
  the reserve word of the walk held decoded in flops, and the table write
  codewords built beside the decoders. Neither was run through an
  equivalence or formal check, and they rest on the register and fault
  tests.
* The top level's own logic, the reset synchronizer and the joins of the
  units' injection, idle and fault flags, belongs to no unit. It is
  synthesized and timed in ``make synth`` and runs in the gate-level test,
  but it is not laid out, and no equivalence check covers it.
* Every unit but the register block keeps paths from an input port to an
  output port with no register between them, each kind with its reason in
  the timing document. In a unit's layout such a path is timed against both
  port budgets at once. The smallest routed slacks of ``make pnr`` are
  +106.8 ps of setup at WC on such a path of the tone unit and +6.0 ps of
  hold at BC in the noise filter.
* ``make synth`` meets the 3.0 ns clock with +449.4 ps (+647 ps by the
  layout estimate) because synthesis aims at 80% of the period. Built with
  the aim at the full period, the same tree meets it by +50.5 ps and +3 ps
  by the layout estimate, and its worst paths move between units with any
  change of the text. The margin of the block therefore rests on that
  setting as much as on the RTL.
* The port delays of a unit's layout refer to a virtual clock that takes
  the latency of the unit's clock tree, but with one latency for both
  corners (the router warns of it). A hold check at BC then compares a
  launch on the fast tree with a capture on the slow one, about 180 ps
  later in the register block, so every flop output at a unit port is
  padded with hold buffers that the whole block does not need. The
  register block's 4,000 and more ``cfg_out`` flop outputs take tens of
  thousands of them, and its layout meets hold only after the repair on
  routed wires. A mode for each corner would remove this pessimism and has
  not been built into the flow.
* The layout is made unit by unit, so a path that crosses two units (for
  example the gamma word from the register block into the macros of the
  colour unit) is timed whole only in ``make synth``, and in each unit's
  layout only against the port budget of the constraint file.
* Each unit's equivalence proof lets an x of the RTL take any value that
  serves, because the reference of every unit holds the x defaults of
  multiplexers that synthesis draws from case statements without a default
  arm. The routed netlist is not checked in the cases that those defaults
  cover. Ten of the thirteen units run with this setting.
* The layout checks look at setup and hold. Recovery and removal of the
  synchronous reset are ordinary setup and hold paths, and no check was
  made that a new timing exception carries its reason, which is left to
  review of the constraint file.
* A commit holds the next frame for at most 300 cycles after the drain
  only when its ``COMMIT`` write completes at least 300 cycles before the
  frame's last beat, because its stage pass starts at the write. A commit
  written later adds the rest of its stage pass, up to 600 cycles in all,
  so a host that commits that late in every frame at the minimum blanking
  can still build up a backlog in the elastic buffer. The interface
  specification states this condition. A commit written after the grant,
  as in ``top_commit_every_frame``, always meets it.
* The rules of the window in which the backups hold a staged set and the
  committed set the old one are documented for double faults (a backup and
  its working word both bad, a shadow and its reserve word both bad) but
  not tested, and no unit test starts a test sequence during a stage pass.

* ``make check`` was not run on two cores on this tree. A clean
  ``.ci/run`` with an empty HOME passed every stage in 16 min 1 s on 8
  cores (961 s for ``make check`` and 7,091 s of processor time, against
  906 s and 6,883 s for release 1.2, which took 3,438 s pinned to two
  cores). At the same processor time this tree would take about an hour
  on two cores, twice the half-hour aim but well inside the three hours
  that a continuous-integration run is given.
* The tests that the coverage runs leave out were chosen on this tree from
  a coverage run of the 157 tests that the earlier list kept, and not from
  a run of every test (``COV_ALL=1 make coverage``), which would take
  longer than the time of this work allowed. The 70 tests kept reach every
  line, branch and cover point that the 157 reached. The 259 tests left out
  before were not run, so one of them may reach a point that no kept test
  reaches (see :doc:`coverage`).

Features not yet built
----------------------

* The noise filter is wired in, specified and tested at the top level, and
  every unit of this tree, the noise filter among them, is laid out with
  positive slack at both corners and passes the gate-level run. The
  release is not closed, because no full-rate run sends frames with the
  filter on (``make perf`` has runs without it only).
* The second-camera contexts are not built.
* The RGB-IR 4x4 CFA support is not built.
* The dewarp for fisheye lenses is not built.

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
  working-register or table staging flip it bounds the latency only by the
  scrub lap of the interface specification plus the pair's 16 cycles, and
  for the colour-difference pass-2 buffer to 30 cycles, because the depth of
  pass 1 is not documented to the cycle.
* The register block registers its address decode in the APB setup phase,
  so a master that skips the setup phase would get the decode of the
  previous address. APB4 always has a setup phase.
* ``tb_regs`` and the fault testbench reach the register RAM contents by
  the generate paths of the RAM wrapper's macros for the wrapper's present
  tiling of the working and backup sets (three rows and two columns of
  ``fakeram7_64x21``), kept in one shared include,
  ``dv/tb/klt_tb_regs_ram.svh``. ``tb_regs`` stops
  with an error if the wrapper tiles the arrays differently, and then the
  paths must be changed.
* ``tb_regs`` finds a path from an input to an output of the register block
  only for inputs that it changes between clock edges (the APB signals,
  ``grant``, ``repair``, ``commit_allow`` and ``inj_done``). The table port
  handshakes change at the edge and are not covered.
* A stage pass write-back that meets a host read, where the pass must read
  a slot again, is checked in one case only.
* The frame in flight is lost with an abort. Only the frame behind the
  second SOF after a fault is checked bit-exact.
* The pipeline takes a frame only after the previous one has drained, and
  the grant also waits for a free DMA descriptor slot, although the DMA
  needs the slot only when the frame's first pixels reach it. Shading
  prepares its first row gains only when the SOF reaches it (41 cycles),
  and the row gap of the front end and the row end of green do not
  overlap, so a line takes ``W/2 + 3`` clocks through the chain. The tone
  unit adds a row of delay and the build of the last zone row at the end of
  the frame. These set the minimum blanking of the interface specification. None of them limits
  the 4400x2250 timing (elastic-buffer peak 45 of 1,024 pairs, ``make
  perf``).
* The histogram is counted in one bank of flops, the stated exception of
  the architecture, because a read-modify-write of two data-dependent bins
  every cycle cannot be served by a single-port RAM. Each bin there carries
  two parity bits instead of SECDED, so every flip is found and none is
  corrected: a single upset in a bin costs the frame through a recovery. The
  counts move into a SECDED RAM bank at the end of the frame, which the DMA
  reads out. The rework took the statistics unit from 141,653 to 68,534
  cells (``make size U=stats``). The move takes 64 cycles after the previous
  bank's release, which brings the shortest sustained blanking at ``W`` = 64
  with 300-cycle responses to about 505 clocks, inside the 950 that the
  specification now gives at that width.
* Zone words are not scrubbed, so a zone word with a double-bit error
  reports it at every read until the bank is written again.
* After a W order entry that fails its check is skipped for a burst that
  was dropped and never issued, the later bursts of the aborted frames may
  carry data shifted by that burst's words, with exact beat counts. Those
  frames' records are aborted, so no record describes that data as good.
* A queue entry that fails its check between the two beats of a record
  leaves beat 0 (with the status word) as sent and adds ``ECC_DATA`` to
  beat 1, as the interface specification allows. That frame's planes and
  block were all written and answered before its record was issued.
* A flip that lands in a
  line buffer just before a flush, or in a shading grid word on a row that
  the frame never reaches, is never read through the pixel path.
* The DMA proofs are bounded (beat counts at depth 30, data at depth 20,
  and the counts with a 2-word statistics block at depth 33). Only the
  short-block job counts statistics and record beats on W, and it runs at
  16x2 frames with fixed addresses, so a full 256-word block and the page
  cuts of a free base are checked by simulation and the concurrent checks
  only. The W engine's beat counts are taken as it starts each burst, from
  the W order entry or from the ledger, so the queues themselves are covered
  by the FIFO checks and the SECDED proofs, the latter only at 32 and 56
  data bits. The ledger's 12-bit SECDED and the stagger store's 24-bit
  SECDED use the same encoder and decoder modules, which are proved at
  those two widths only. The DMA proofs leave the ledger's error flags
  free.
* The gate-level run cannot measure the elastic-buffer peak, because the
  flat netlist has no ``u_ingress.held`` and the occupancy is not visible at
  the ports, so it prints the peak as not measured, as seen on the netlist
  of this tree.
* The record tests bound the fault pair latency of a plane FIFO word from
  the acceptance on W of the word ahead of it, which assumes that the DMA
  reads a FIFO word no earlier than when the word ahead of it has left. A
  DMA that reads further ahead would be timed short. The statistics FIFO
  bound starts one cycle before the last plane burst is shown on AW and so
  includes the bank read and the FIFO transit.
* The record tests check that no burst of a faulted frame is shown on AW
  after the pair has risen. A burst granted in the up to 16 cycles between
  the detection and the rise of the pair is not caught.
* The plane FIFO flips of ``record_fifo_double_y`` and ``_uv`` are armed a
  fixed number of cycles after the frame's last beat, chosen so that with
  today's pipeline timing they land a few rows into the frame and inside a
  burst. If the colour unit's output moves, the flip may land elsewhere. The
  test prints the FIFO fill at the arming and the address of the flipped
  beat, so you can see where it landed.
* A line-buffer, chroma row, zone or active table word may be read several
  times and the number of reads is not specified, so the records that count
  such flips (records 4 and 7 of ``record_corrections``, and most single
  flips of ``record_inject_range``) are checked only for at least one
  correction. Their attribution is exact only in the records whose flips are
  read once.
* ``record_inject_range`` applies double flips at the highest ``BIT`` for
  targets 3 to 8 and 11 to 14 only. For the staging and active table
  targets (0 to 2, 9 and 10), whose double flips need a rewrite or a
  cancelled commit to recover, it checks only that the write is taken and
  read back, and then clears ``ARM``. Refused writes are tried only at
  ``BIT`` one past the highest accepted value.
* The stagger store rule of the input checker (a pool word index at or past
  ``P + Q``) cannot fail at the sizes of the proofs ``ingress_malformed``
  (2 to 4 lines) and the random HDR tests (at most 256 pixels and 40
  lines), so it is checked at its limit by ``top_hdr_past_limit_e2`` and
  ``_e3``, the ingress unit tests at 64 pixels and offsets up to 2,047
  lines, and the proofs ``hdr_rules`` and ``hdr_store`` at 64-pixel lines.
  The HDR proofs fix the width at 64 pixels, hold the exposure count and
  height within a run, cut the RAMs and read internal signal names of the
  input checker and the merge unit, so a rename there breaks them.
* The full-rate HDR runs give each exposure line a slot of 2,200 cycles,
  as the single-exposure runs do, which is more load than the 30 and 20
  frames a second of the targets. The model takes about 3.5 minutes to
  write their vectors.
* The top-level tests write their vectors into shared folders under
  ``build/vectors``. Two ``make test`` runs started at once whose subsets
  both include a generator can rewrite a folder under the other's running
  tests.
* ``top.lineage`` of the model accepts more grids than the swap rule
  allows in two cases: it accepts a record with no grid after any recovery
  for ``ECC_DATA``, although only a node error clears the grid, and it
  treats the pass of every aborted frame as possibly complete, so it accepts
  naming a frame whose pass a flush in mid-frame discarded. The tone fault
  tests narrow the allowed grids by what each test knows, and the existing
  fault tests accept no grid loss on an ``ECC_DATA`` recovery, because none
  of them flips a node.
* ``tone_top_most_zones`` maps its 3840x2160 frame with gain 1.0, because
  the commit of the full-size set before it changes the zone grid, which
  leaves no valid grid. Mapping with a 32 x 18 grid is
  checked at 3840x144 in the same test, and at full size only by the
  full-rate runs of ``make perf``.
* The precision figures of the HDR scenes come from their 64x16 cases.
* One stage of the tone unit's Newton-Raphson step multiplies 10 by 27 bits
  (``q x c``). It has fewer partial-product rows than a 16x16 multiply but
  is wider than the budget's wording, and it meets timing in ``make
  synth``.
* The safety manager gives the tone unit ``test_start`` and ``test_end`` one
  cycle late, which breaks a combinational loop through the idle signals.
  No grant can follow either edge within four cycles. A single test frame
  cancelled by a restart before its grant now also gets a ``test_end``.
* Whether a frame aborted near its end leaves a grid depends on whether its
  tone pass had become eligible when the flush came, which the ports do not
  show. Each record states the grid that mapped its frame, and the tests
  check it against the rule instead of one fixed outcome.
* The fetch engine proof ``tnr_fetch`` runs at 64-pixel lines with 16-beat
  FIFOs and a ledger of 4 bursts. With 8 bursts it passed once in 644 s
  outside ``make formal``, and with the real 16 it did not finish in 25
  minutes, so the full ledger is checked by the unit tests and the bound
  checker only.
* The read port is registered (see :doc:`tnr`), but the fetch engine's
  reference stream data still come from the FIFO head through the SECDED
  decoder, which met the clock with about 100 ps to spare in a synthesis of
  the engine alone before the change, and the filter's ``y_out.ready``
  reaches ``inj_done`` and the line-buffer write without a register, as in
  the colour unit. Neither has been timed in the block.
* The reference rule is checked in simulation only (the safety manager's
  bound checker asserts its outcome with a reason at every start, and
  ``safety_directed`` and the top-level runs exercise it); no proof covers
  it. An overdue write response carries no frame tag, so every
  ``BUS_TIMEOUT`` of the DMA takes the reference from the frame after the
  latest start, which can be a frame other than the one whose write was
  late. A ``START`` written while running, and a ``STOP`` that a ``START``
  cancels, also take the next frame's reference away.
* The DMA selects its answered-row counts and kept CRCs for the link in the
  cycle of a descriptor take, through the descriptor handshake, which
  includes the burst queue's check. After a failed queue entry it stops
  every count until the slot takes a new descriptor, which the link
  contract does not state and no model checks (the recovery that follows
  ends the frame). The DMA proofs tie the link to 0 and prove nothing about
  the counts, which the DMA unit tests and the bound checker check.
* The minimum blanking of the interface specification gives the effect of
  slow write responses and of the quiet wait after reset or a read-order
  fault in words and measured figures (write responses of 1,000 cycles
  pass at 64x16 and 1,500 overflow the elastic buffer), not as a bound
  derived to the cycle. ``tnr_top_minimum_blanking`` at that gap with
  300-cycle write responses shows no read that waited, because every row
  was answered in time, so the waits are shown by ``tnr_top_reads_wait``
  with 1,000-cycle responses. The memory model counts a read as one that
  waited when it comes within 32 cycles of the write answer of its bytes,
  which is a heuristic.
* In the noise filter fault runs at 64x16 the whole reference fits in the
  FIFOs, so the read errors on a plane's last burst land before the
  frame's pixels reach the filter. Only the write-error, overdue-read and
  injection runs hit a frame while the filter works, only
  ``tnr_fault_forgotten_address`` grants a filtered frame inside the quiet
  wait, and the quiet wait after reset is run with ``RESP_LIMIT`` at 2,000
  only. For targets 30 and 31 the campaign checks only that the pair did
  not rise before the beat that reads the word, because the cycles of the
  line-buffer and chroma-row reads are not specified. The fault runs keep
  the tone strength at 0.
* The model's ``top.remap`` keeps the reference that a frame read and does
  not follow a reference frame that is itself remapped, which matters only
  in a fault run that combines tone mapping and the filter.
* ``tnr_lines`` assumes that a frame starts only while the filter is idle,
  which is the sequencer's contract.
* Synthesis warns that the weight lookup's upper entry index of the noise
  filter could pass the end of its 17-entry table. The index is at most 16
  by construction (``x >> 4`` of an 8-bit ``x``, plus one).
* With the filter on, the chroma PSNR of the moving colour edge scene falls
  by about 1 dB (``make tnr-psnr``), because a chroma sample takes the
  largest luma motion of its 2x2 block and the edge's chroma moves with a
  luma step that the 3x3 sum sees only partly. These are figures, not
  targets.
* The register block's size without timing grew from 126,497 to 156,325
  cells with the 23 new slots and the two-lane gamma copy, most of it in
  the mapping of its SECDED decoders (``make size U=regs``).
* The noise filter unit tests run frames of 64 and 128 pixels, one of
  3840 x 4 and fetch frames of up to 40 rows, arm every injection before a
  frame starts, and check the arbiter's choice only as the first burst of
  a frame.
* While the sensor keeps sending, its line ends restart the progress count,
  so a pipeline that stops inside a frame is found by ``EB_OVERFLOW`` once
  the elastic buffer fills, not by ``PROGRESS``. The progress tests run
  line periods 6 to 40 cycles under the limit and a stall 10 cycles past
  it.
* No top-level test writes ``START`` in the cycle of a grant or the cycle
  right after it, between the two frames of a test sequence, or during a
  frame that is then aborted, and the model has no notion of a ``START``
  inside a frame. It gives the expected frames of the ``START`` tests
  because their outcome is the same as with no ``START``. The tone grid
  unit tests (``tone_grid_start_in_flight``) write ``START`` in the grant
  cycle, in the cycle after it, between the frames of a test sequence and
  0 to 12 cycles after a pass has become eligible, with the frame end at
  least 16 cycles after the pass. They do not write it in the grant cycle
  of a test sequence's second frame, in the cycle of the pass's last node
  write or in the cycle in which ``in_flight`` falls.
* The safety manager's ``in_flight`` flag to the tone unit is checked in
  simulation only (``a_tone_in_flight`` and ``safety_directed``). No safety
  proof covers it, and the tone grid proof leaves it free, which holds for
  every timing of the flag but does not use the manager's own.
* ``tone_fault_start_drain_live`` times its ``START`` writes from the last
  beat of a frame, with the last at 780 cycles where the frame ends 811 to
  814 cycles after it under that seed's memory load. The bench checks
  ``FRAME_ACTIVE`` and the record before and after each write, so a change
  of the drain time makes the test fail rather than pass without reaching
  the window.
* The gains of a zone grid that reaches below the frame, with zones of 4
  quads or more, are checked against the model at two top-level grids and
  two unit configurations. A pass whose zone row ends before the row above
  is built, which only zones under 4 quads can bring, is discarded, and the
  model cannot predict when, so no test compares such frames.
* The ingress drop of a granted SOF that cannot leave the buffer head in
  the abort cycle happens only when the output is stalled, which the block
  never does at that point. The ingress proof reaches it, and only the unit
  testbench drives it.
* The top-level tests of a meeting with a grant place the grant one cycle
  before ``FRAME_COUNT`` first reads the new count, calibrated over four
  read phases, because the grant itself is not seen at the ports.
