Timing
======

Kloten-ISP runs on one clock, ``clk``, at 333 MHz (3.0 ns), which drives the
pipeline, the DMA and the APB port. The target is the requirement's 3.0 ns at
the slow corner of ASAP7, with every path of the design timed against it.
The constraints are in ``syn/klt_isp.sdc``, and the same file serves
synthesis and the router. The synthesis commands are kept with the other
tool bindings in ``tools/``.

Constraints
-----------

Times in the constraint file are in picoseconds and loads in femtofarads,
the units of the ASAP7 cell libraries.

=====================  ================================  =====================================
constraint             value                             applies to
=====================  ================================  =====================================
clock                  3000 ps period, 50% duty          ``clk``
input delay, maximum   900 ps                            every input but ``clk``
input delay, minimum   50 ps                             every input but ``clk``
output delay, maximum  900 ps                            every output
output delay, minimum  -50 ps                            every output
input drive            ``BUFx2_ASAP7_75t_R``             every input but ``clk``
output load            4 fF                              every output
false path             from ``rst_n``                    reset synchronizer input
=====================  ================================  =====================================

The block sits between registered neighbours on the same clock: the CSI-2
receiver, the memory interconnect and the host bus. The maximum delays give
30% of the period on each side to logic outside the block, which is the
clock-to-output of the neighbour's flop and the wire across the SoC for an
input, and the wire and setup of the receiving flop for an output. That
leaves 2.1 ns for a path from a port to a register or from a register to a
port, and 1.2 ns for a path from port to port (``pready`` from ``psel`` and
``penable``, for example). The minimum input delay is the earliest that a
neighbour's flop can change after the edge, and the minimum output delay
asks every output to hold 50 ps after the edge for the receiving flop. The
minimum delays serve the hold checks of the router, because synthesis times
setup only.

``rst_n`` is asynchronous at the pin and reaches only the two stages of the
reset synchronizer, which settle it before the internal reset is used. No
timing path can start there, so it is the one false path. There is no other
exception and no multicycle path.

The requirements give no figure for clock jitter, so no clock uncertainty is
set. Clocks are ideal in synthesis, and the router propagates them.

Running synthesis
-----------------

You synthesize the full-size design with ``make synth``, which reads
``rtl/klt_isp.f`` (top ``klt_isp``) and these constraints. It takes the
slow-corner NLDM Liberty files of the platform's RVT cells (SS) and the
Liberty models of the two RAM macros, ``fakeram7_2048x39`` and
``fakeregfile_128x64``, which stay black boxes. The macro models have one
corner only (0.7 V, 25 C), so paths into and out of the macros are timed
with their typical figures beside slow-corner cells. Cells that the platform keeps out of synthesis are not used, and every
register keeps the polarity of its RTL value. Synthesis builds arrays of
flops up to 8,192 bits, above its default of 4,096, because the four register
sets of the host block are flop arrays of 121 words of 39 bits (4,719 bits
each).

The run writes its netlist, log and reports into ``build/synth/`` and prints
a summary: area, cells, registers, worst and total negative setup slack, the
slack by the layout estimate of synthesis, the ten worst endpoints with their
start points, and every failing endpoint grouped by start and end register.
The worst path of each group is written in full to
``failing_group_paths.rpt``. The run fails when synthesis does not complete,
a constraint does not apply, a report is missing or cannot be read, or
either slack is negative.

Two slacks are given. The first comes from timing the netlist with an ideal
clock and wires estimated from fan-out alone, before any buffering. The
second is the estimate of synthesis itself, with wires, a clock tree and port
buffers, and is closer to what the router will see. Neither replaces timing
after routing.

Measured results
----------------

These figures come from ``make synth`` on the RTL of this tree, at the slow
corner and the 3.0 ns target. The second column is one run at the highest
synthesis effort, made by hand with the same inputs, which is not part of
``make synth``.

===================================  ====================  ====================
figure                               ``make synth``        highest effort
===================================  ====================  ====================
cells                                401,582               388,905
registers                            85,801                85,801
area                                 323,342 um2           323,151 um2
worst setup slack (ideal clock)      -361.5 ps             -213.4 ps
total negative slack (ideal clock)   -280,464 ps           -44,001 ps
worst setup slack (layout estimate)  -231 ps               -15 ps
failing endpoints                    4,061 in 13 groups    1,446 in 6 groups
run time (8 threads)                 92 to 114 s           281 s
peak memory                          2.0 GB                2.8 GB
===================================  ====================  ====================

The target is not met. By the layout estimate the latest path runs from
``paddr`` to ``prdata`` in both runs. More effort shortens the misses but
does not close the clock, so the failing paths must be fixed in the RTL.

Known issues
------------

Each line below is one group of failing endpoints in the ``make synth`` run,
with the worst slack of the group at the ideal clock. The cases that follow
give the RTL behind each group, by file and line in this tree, and the fix
that is proposed to its unit.

=====  ========  =========  ====  ========================================================
case   unit      slack ps   ends  start and end
=====  ========  =========  ====  ========================================================
1      regs      -361.5     112   ``u_regs.u_file.walk_q`` to ``u_regs.u_file.shadow_dbl_q``
1      regs      -244.7     1754  ``u_regs.u_file.walk_q`` to ``u_regs.u_file.shadow``
2      regs      -202.5     32    ``paddr`` to ``prdata``
3      regs      -172.3     1308  ``paddr`` to ``u_regs.u_file.working``
3      regs      -107.0     743   ``paddr`` to the gamma staging arrays
                                  (``u_regs.u_gamma.g_bank[*].u_staging``)
3      regs      -16.2      3     ``paddr`` to the gamma staging read registers
4      dma       -138.9     32    ``u_dma.u_y.u_skid.out_data`` to
                                  ``u_dma.u_y.u_crc.s1_contribution``
4      dma       -51.2      24    ``u_dma.u_uv.u_skid.out_data`` to
                                  ``u_dma.u_uv.u_crc.s1_contribution``
5      common    -70.7      22    ``u_dma.u_y.u_crc.s1_start`` to ``u_dma.u_y.u_crc.state``
6      cdiff     -116.4     9     ``u_cdiff.u_pass1.u_estimate.s4_shift`` to ``s5_weight``
6      cdiff     -79.0      9     ``u_cdiff.u_pass2.u_blue.s4_shift`` to ``s5_weight``
6      cdiff     -15.4      8     ``u_cdiff.u_pass2.u_red.s4_shift`` to ``s5_weight``
7      shading   -66.3      5     ``u_shading.g_engine[*].u_rows.paired`` to ``product``
=====  ========  =========  ====  ========================================================

1. Register scrub (``rtl/regs/klt_regs_file.sv``, lines 88 to 183 and 325
   to 370). In one cycle the walked slot is chosen out of 121 words, SECDED
   decoded, re-encoded, chosen into the next shadow word and decoded again
   for every slot. Decode the shadow words from the registered
   ``shadow_code`` instead of ``shadow_next``, so that ``shadow`` and
   ``shadow_dbl_q`` follow one cycle later, which the grant at an idle frame
   boundary allows. Register the walked words before their decoders, and
   drop a scrub write back when a host write, grant or repair reaches the
   same slot in the cycle between.

2. APB read (``rtl/regs/klt_regs.sv``, lines 125 to 219 and 268 to 279, and
   ``rtl/regs/klt_regs_file.sv``, lines 88 to 109 and 201 to 209). In the
   access phase ``paddr`` is compared with every slot offset, priority
   encoded, used to choose one of 121 working words, SECDED decoded and
   selected by kind and error into ``prdata``, which then has its 900 ps
   output budget. Decode the address in the setup phase (``psel`` high,
   ``penable`` low) and register the slot, the kind, the error terms and the
   decoded read word. APB holds ``paddr``, ``pwrite`` and ``pwdata`` from
   setup to access, so the access phase then needs only registers and the
   transfer keeps zero wait states.

3. APB register and table writes (``rtl/regs/klt_regs.sv``, lines 125 to
   224 and 330, ``rtl/regs/klt_regs_file.sv``, lines 318 to 321,
   ``rtl/regs/klt_regs_table.sv``, lines 246 to 251, and the flop arrays of
   ``rtl/common/klt_ram_sp.sv``). The same address decode, error check and
   ``accept`` drive ``file_we`` and ``gam_req``, which fan out to the write
   enables of 121 working words and of the 64-word gamma staging arrays. The
   registered setup-phase decode of case 2 removes ``paddr`` from these
   paths as well.

4. Plane CRC data term (``rtl/dma/klt_dma_plane.sv``, lines 88 to 117 and
   313 to 321, and ``rtl/common/klt_crc32.sv``, lines 33 to 62). The byte
   rounding add, the format select and the lane placement feed the 128-bit
   absorb loop, which synthesis builds as a chain about 45 XOR gates deep.
   Feed the CRC from the registered ``pack`` word one cycle later, and write
   the absorb as a constant 32 by 128 matrix whose rows are reduction XORs of
   the masked word (``^(word & DATA_MASK[bit])``, masks from a constant
   function). That is about seven XOR levels.

5. CRC state advance (``rtl/common/klt_crc32.sv``, lines 25 to 31 and 64 to
   78). The select of the initial value and 128 single-bit steps of
   ``shift_zeros`` form the same kind of chain before the XOR with the data
   term. Write the advance over 128 zero bits as a constant 32 by 32 matrix
   in the same way. Both DMA planes pass 16 bytes on every word, so the
   shorter byte steps are not needed on this path.

6. Weight rounding (``rtl/cdiff/klt_cdiff_estimate.sv``, lines 316 to 334,
   instanced as ``u_estimate`` in ``klt_cdiff_pass1.sv`` and as ``u_red``
   and ``u_blue`` in ``klt_cdiff_pass2.sv``). One stage shifts a rounding
   constant by ``s4_shift``, adds it over the full quotient width, shifts
   right by ``s4_shift``, compares with ``WEIGHT_ONE`` and clamps. Shift
   right by ``s4_shift - 1`` first and then add one and drop a bit, which
   puts a narrow add after the shifter, and move the compare and clamp into
   the next stage with the case and zero-denominator flags. The green
   interpolator has the same weight stage (``u_green.u_interp.s5_shift`` to
   ``s6_weight``), which passed by only 4.6 ps in an earlier run.

7. Gain interpolation (``rtl/shading/klt_shading_rows.sv``, lines 214 to
   236, and ``rtl/shading/klt_shading.sv``, lines 293 to 304). The gain
   difference and the multiply by the 16-bit fraction share one stage, and
   both operands are widened to the 33-bit product width. Register the
   17-bit signed difference first, and multiply in the next stage with
   operands of 17 bits.

Paths close to the clock
------------------------

The groups and their slacks move from run to run as the RTL changes,
because synthesis trades time for area up to the clock, so a path that
passes with a few picoseconds to spare can fail after an unrelated edit.
The paths below pass in the run above but failed in earlier runs on slightly
older RTL of this tree, by the slack given. Treat them as failing.

=========  =========  ========================================================
unit       slack ps   start and end
=========  =========  ========================================================
dma        -57.9      ``m_axi_awready`` to ``u_dma.u_uv.u_burst.ram_count``
frontend   -39.1      ``u_frontend.win_near`` to ``u_frontend.range_low``
shading    -35.4      ``u_shading.s2_left`` to ``u_shading.s3_mix``
=========  =========  ========================================================

* AW issue (``rtl/dma/klt_dma.sv``, lines 287 to 352, and
  ``rtl/common/klt_fifo.sv``, lines 47 and 103). After its 900 ps input
  budget, ``m_axi_awready`` passes through ``aw_free``, ``issue_room``, the
  round-robin grant and the burst queue pop into the queue counters. Put a
  two-entry register slice (``klt_skid``) on the AW channel and take
  ``issue_room`` from the slice's registered space instead of
  ``m_axi_awready``.
* Defect range (``rtl/frontend/klt_frontend.sv``, lines 352 to 374). The
  minimum and maximum of eight 20-bit neighbours are found in three levels of
  compare and select in one stage. Register the four values left after the
  second level, finish the third level in the next stage, and delay
  ``range_centre`` and the frame flags with them.
* Column interpolation (``rtl/shading/klt_shading.sv``, lines 293 to 304)
  has the structure of case 7 and takes the same fix.
