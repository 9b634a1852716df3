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

These figures come from ``make synth`` at the slow corner and the 3.0 ns
target. The first column is the first run on the complete design; its
failing paths were then fixed in the RTL (register block address decode and
scrub, CRC-32 matrices, demosaic weight rounding, shading and colour
multiplies, front-end compare tree, a register slice on AW and registered
colour fault outputs). The second column is the run on this tree.

===================================  ====================  ====================
figure                               first run             this tree
===================================  ====================  ====================
cells                                401,582               395,809
registers                            85,801                87,092
area                                 323,342 um2           322,839 um2
worst setup slack (ideal clock)      -361.5 ps             +26.1 ps
total negative slack (ideal clock)   -280,464 ps           0 ps
worst setup slack (layout estimate)  -231 ps               +20 ps
failing endpoints                    4,061 in 13 groups    none
run time (8 threads)                 92 to 114 s           62 s
===================================  ====================  ====================

Every path meets the 3.0 ns clock in synthesis. The margin is small: the
closest paths are inside the compression curve of the shading unit
(``klt_pwl``, +26.1 ps) and from the committed registers into the first
multiply of the colour-difference estimates (+38.5 ps). The design has not
been placed and routed, so these figures carry no wire or clock-tree delay
beyond the layout estimate of synthesis, and hold has not been timed.
