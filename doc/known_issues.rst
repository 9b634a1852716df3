Known issues
============

Each line names a test that is marked ``known`` in its list, a target that
is not met, a feature that is not built, or a weakness found while building
and checking the block, with the reason.

Features not built
------------------

* The statistics unit (zone sums, clipped counts, luma histogram) is not
  built. No statistics block is written, ``DMA_CTRL.STATS`` has no effect
  and status bit 4 of the record stays 0. Findings 8 and 10 of the design
  review wait for it.
* The known-answer test frame of the input checker is not built;
  ``TEST_FRAME`` is stored but has no effect.
* Fault injection into the line buffers, FIFOs and active tables of the
  pixel units is not built. ``INJ_CTRL`` reaches the working registers, the
  table staging, the frame and line counters and the timeouts only.

Targets
-------

* Timing is met in synthesis only (``make synth``: +26.1 ps worst setup
  slack at the slow corner, +20 ps by the layout estimate). The design has
  not been placed and routed (``make pnr`` does not exist yet), hold has not
  been timed, and no routed netlist has been checked for equivalence or
  simulated.

* The elastic-buffer target at full rate (3840x2160 in 4400x2250 timing,
  25% ready drops, 300-cycle responses) is measured only at the DMA's own
  testbench, over 64 lines (``dma_measure``: 25 of 256 FIFO words used, no
  backpressure). No full frame has been run at the top level.
* A commit takes up to 800 cycles (792 measured by ``regs_directed``),
  not the 600 that the second review suggested, because the gamma LUT
  reaches its unit through one lane of 512 words after the staging check.
  The elastic buffer still holds the input of a pending commit (at most
  about 810 pairs against 1,024), but this has not been run at the top
  level at full width.

Weaknesses
----------

* The input skid buffer of the DMA is not flushed when the colour unit is,
  because it may still hold the last beats of the previous frame. If a
  flush meets a cycle in which the DMA holds ``ready`` low, the skid
  checker's stability assertion would fire although no data of a good
  frame is lost. No test has met this case.
* ``top_fault_latency`` cannot see the detection point of a malformed frame
  at the ports. It subtracts the transit of an empty buffer (6 cycles) from
  the time seen at the input, which left 15 cycles against the 16-cycle
  target. The fault tests measure 2 to 3 cycles from the decoder report to
  the pair inside the block.
* The register block registers its address decode in the APB setup phase,
  so a master that skips the setup phase would get the decode of the
  previous address. APB4 always has a setup phase.
* The frame in flight is lost with the abort; only the frame behind the
  second SOF after a fault is checked bit-exact.
