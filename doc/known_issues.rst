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

* The change to the scrub walk of the register file, which holds the words
  of the walked slot in registers loaded a cycle ahead, was not proved
  equal to the earlier text (the check gave no answer in 20 minutes). The
  register, fault, first-commit and gate-level tests pass on it.
* Place and route passes for all ten units (``make pnr``), with every net
  routed, no DRC violation, positive slack at both corners and each routed
  netlist proved equal to its RTL. Nine units keep paths from an input port
  to an output port, each kind with its reason in the timing document.
* The layout is made unit by unit, so a path that crosses two units (for
  example the gamma word from the register block into the macros of the
  colour unit) is timed whole only in ``make synth``, and in each unit's
  layout only against the port budget of the constraint file.
* Each unit's equivalence proof lets an x of the RTL take any value that
  serves, because the reference of every unit holds the x defaults of
  multiplexers that synthesis draws from case statements without a default
  arm. The routed netlist is not checked in the cases that those defaults
  cover.
* A commit takes up to 800 cycles (793 measured by ``regs_directed``), not
  the 600 that the second review suggested, because the gamma LUT reaches
  its unit through one lane of 512 words after the staging check. At full
  width a line one pixel short followed at once by SOF, with a commit
  pending, held at most 797 pairs in the 1,024-pair buffer
  (``top_wide_short_line_commit``).

* ``make check`` took 31 minutes 4 seconds in the last clean ``.ci/run`` on
  8 cores (33 minutes 44 seconds in the one before), above the half-hour
  aim. It took 36 to 38 minutes while its stages ran one after another. They
  now run side by side (see Tool bindings, Continuous-integration run): lint
  578 s, tests 570 s, proofs 979 s and mutants 420 s all ended inside the
  1,795 s of coverage. The run is bound by its processor time, about
  19,600 s in all, of which coverage takes 13,500 s (its five builds of the
  whole design while the tests share the cores, and the 209 runs of models
  built without optimization).
  Cutting it further needs less work in coverage, not a new schedule.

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
  the generate path of the RAM wrapper's macro
  (``g_macros.g_row[0].g_column[0].u_macro.mem``), kept in one macro at the
  top of each file. A wrapper that tiles the arrays differently needs those
  paths changed.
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
  overlap, so a line takes ``W/2 + 3`` clocks through the chain. These set
  the minimum blanking of the interface specification. None of them limits
  the 4400x2250 timing (elastic-buffer peak 45 of 1,024 pairs, ``make
  perf``).
* The histogram banks are held in flops, the stated exception of the
  architecture, because a read-modify-write of two data-dependent bins every
  cycle cannot be served by a single-port RAM. Each bin carries two parity
  bits instead of SECDED, so every flip is found and none is corrected: a
  single upset in a bin costs the frame through a recovery. The parity and
  its injection grew the statistics unit from 98,151 to 141,653 cells
  (``make size U=stats``).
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
* The parity of the DMA's issued burst ledger is not an injection target,
  so no simulation takes its error path. The DMA proofs leave its flag free.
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
  data bits.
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
