Timing
======

Kloten-ISP runs on one clock, ``clk``, at 333 MHz (3.0 ns), which drives the
pipeline, the DMA and the APB port. The target is the requirement's 3.0 ns at
the slow corner of ASAP7, with every path of the design timed against it.
The constraints are in ``syn/klt_isp.sdc``, and the same file serves
synthesis of the whole block and the layout of each unit. The commands of
synthesis, the router and the equivalence checker are kept with the other
tool bindings in ``tools/``.

Constraints
-----------

Times in the constraint file are in picoseconds and loads in femtofarads,
the units of the ASAP7 cell libraries.

=====================  ================================  =====================================
constraint             value                             applies to
=====================  ================================  =====================================
clock                  3000 ps period, 50% duty          ``clk``
virtual clock          3000 ps period, ``clk_io``        reference of the port delays
input delay, maximum   900 ps                            every input but ``clk``
input delay, minimum   50 ps                             every input but ``clk``
output delay, maximum  900 ps                            every output
output delay, minimum  -50 ps                            every output
input drive            ``BUFx2_ASAP7_75t_R``             every input but ``clk``
output load            4 fF                              every output
false path             from ``rst_n``                    asynchronous reset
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

The port delays refer to the virtual clock ``clk_io`` and not to ``clk``,
because they are budgets counted from the neighbour's register, whose clock
comes through a tree like the one of this block. Synthesis counts a delay on
a virtual clock from the clock edge at the registers. From clock tree
synthesis on, the router gives ``clk_io`` the arrival of ``clk`` at the
registers as its latency, the earliest arrival as the early latency and the
latest as the late one. Port delays on ``clk`` itself would count from the
clock source instead, and every input would then lose the latency of the
tree (about 450 ps at the slow corner in the colour unit) to hold, and every
output the same to setup.

``rst_n`` is the asynchronous reset. Its assertion reaches the internal
reset, and through it ``s_axis_tready``, ``m_axi_bready``, ``m_axi_rready``
and the fault pair, without a clock, and its release is synchronized by the
two stages of the reset synchronizer. Neither needs a timed path, so it is
the one false path. There is no other exception and no multicycle path. A unit laid out on its own has the
synchronized reset ``rst`` as an input instead, and it is timed like any
other input, with one exception during the floorplan (see Running the
layout).

The requirements give no figure for clock jitter, so no clock uncertainty is
set. Clocks are ideal in synthesis, and the router propagates them.

Both ``make synth`` and ``make pnr`` check the constraints as they apply.
Every input but ``clk`` and every output must have both a minimum and a
maximum delay, and every endpoint must have a timing check. A port or
endpoint that does not fails the run.

Running synthesis
-----------------

You synthesize the full-size design with ``make synth``, which reads
``rtl/klt_isp.f`` (top ``klt_isp``) and these constraints. It takes the
slow-corner NLDM Liberty files of the platform's RVT cells (SS) and the
Liberty models of the RAM macros that the RAM wrapper can choose, which stay
black boxes. These are the single-port ``fakeram7`` macros of 64x21, 64x25,
64x28, 128x64, 256x32, 256x34, 64x256, 256x256 and 2048x39 words and bits.
The macro models have one corner only (0.7 V, 25 C), so paths into and out
of the macros are timed with their typical figures beside slow-corner cells.
Cells that the platform keeps out of synthesis are not used, and every
register keeps the polarity of its RTL value. Synthesis builds arrays of
flops up to 8,192 bits, above its default of 4,096, because the reserve and
shadow sets of the register block are flop arrays of 212 words of 39 bits
(8,268 bits each).

Synthesis also builds what the layout would otherwise add before timing:
buffer trees on every net of more than 24 loads (a fan-out limit of the
synthesis run, not of the constraint file) and on every signal that reaches
four or more data pins of registers and macros, and a copy of each register
that more than 32 pins read. Without them the ideal-clock timing takes such
a net unbuffered, which made a single cell of a SECDED encoder drive the
write data of twelve gamma macros. None of them changes the clock or a
constraint.

Synthesis aims at 80% of the period (2.4 ns). It trades any time it has to
spare for area, so a build that aims at the full period makes every path
just fast enough by its own layout estimate, and the ideal-clock timing,
whose wires differ from the estimate's, then finds some of those paths a
few tens of picoseconds short. The aim changes neither the clock nor a
constraint, and both slacks of the summary are still measured against
3.0 ns. The paths in ``estimate.rpt`` are timed against the aim, so their
slack is 600 ps less than against the clock.

The run writes its netlist, log and reports into ``build/synth/`` and prints
a summary: area, cells, registers, worst and total negative setup slack, the
slack by the layout estimate of synthesis, the ten worst endpoints with their
start points, and every failing endpoint grouped by start and end register.
The worst path of each group is written in full to
``failing_group_paths.rpt``. The summary also counts the output ports that
an input port reaches with no register between them, and lists them by bus
with the input of the worst path and its slack. The unit of each endpoint
is named from the instances of ``rtl/klt_isp.sv``.

After synthesis the router's timer reads the netlist with these constraints
and writes to ``constraints.rpt`` every port that lacks a minimum or a
maximum delay and every endpoint without a timing check. Synthesis cannot
make this check itself, because it times no hold and so never reads a
minimum delay.

The run fails when synthesis does not complete, a constraint does not
apply, a report is missing or cannot be read, an endpoint lies in an
instance that the top level does not hold, ``constraints.rpt`` lists a port
or endpoint, a clock of the constraints has another period than 3.0 ns, or
either slack is negative.

Two slacks are given. The first comes from timing the netlist with an ideal
clock and wires estimated from fan-out alone, before any buffering. The
second is the estimate of synthesis itself, with wires, a clock tree and port
buffers, and is closer to what the router will see. Neither replaces timing
after routing.

Measured results
----------------

These figures come from ``make synth`` on a clean clone of this tree at the
slow corner and the 3.0 ns clock, with 8 threads, beside a layout run.

=====================================  ==============================
figure                                 this tree
=====================================  ==============================
cells                                  544,537
registers                              101,750
area                                   385,905 um2
worst setup slack (ideal clock)        +449.4 ps
total negative slack (ideal clock)     0 ps
worst setup slack (layout estimate)    +647 ps
failing endpoints                      none
ports without both delays              none
unconstrained endpoints                none
port-to-port paths                     none, apart from the untimed
                                       assertion of ``rst_n``
run time                               73 s, and 11 s for the
                                       constraint check
=====================================  ==============================

The ten worst endpoints lie in the tone unit's grid builder (``b_pick_diff``
into ``b_product``, +449.4 ps), the green interpolation (``s6_weight`` into
``s7_weighted``, +474.4 ps), the tone unit's gain apply (``s4_gain`` into
``s5_high``, +475.6 ps) and the DMA's record write (``record_slot`` into
``m_axi_wdata``, +476.8 ps). The worst path by the layout estimate runs in
the tone unit's grid builder, from ``a_pick_mid`` into the level sum
``a_acc``.

The margin comes from the aim of 80%. The same tree synthesized with the
aim at the full period (a copy of the synthesis script changed in that
setting alone) also meets the clock, but only by +50.5 ps with an ideal
clock, from ``u_dma.u_stats.granted_count`` into the DMA's burst ledger, and
by +3 ps by the layout estimate, in 540,761 cells. Such a build spends the
rest of the period on area, so its worst paths move between units whenever
any text changes.

The paths that once limited the block are cut so that each stage holds one
product or one add of the widths in the timing budget, with the same
latency at every unit port:

* The tone unit forms its wide products as partial products that the next
  stage adds: the refining products of the gain weighting in 16 x 8 pieces,
  the reciprocal refinement in two pieces, the weighted node gains by byte
  and each luma product by weight nibble. The luma weights of the four
  Bayer sites are held in the unit's own registers, each zone statistic
  carries the sum of its zone in a register of its own (``add_base``), and
  the grid builder takes its operands from single registers.
* The merge unit forms each blend as four partial products and each ratio
  product as two, and the sum stage adds them.
* The colour unit forms each matrix product from four partial products.
* The shading unit selects the row gains by row parity last, picks the
  white-balance gain a stage ahead of its multiply, forms the row fraction
  over two cycles and counts the cell and offset per lane.
* The green and colour-difference units form each ratio product as partial
  products of four ratio bits and add them in the stage that compares.
* The noise filter's fetch engine loads the next-row base with the plane
  base alone and adds the first stride in the cycle after.
* The register block builds the write codewords of its table banks beside
  the decoders rather than encoding the decoder output, takes each bank's
  scrub write-back decision from the bank's own checks, registers the
  correction counts of the sets and tables apart, holds the walked reserve
  word decoded in flops, and drives the double-flip flag of the injection
  port from a flop of its own.

Each unit document gives its stages.

Unit size
---------

You count the cells and registers of one unit with ``make size U=<unit>``
(``make size U=regs``, for example). It synthesizes the unit's layout
wrapper from ``syn/pnr/`` with the settings of ``make synth`` but without
constraints, so the netlist is built for area, and it keeps every module of
the hierarchy. It prints one line a module, with the variants that
synthesis makes of a module by parameters merged: the number of instances,
and the cells, registers (flops and latches) and RAM macros of the module
itself, summed over its instances and without its submodules. The run fails
if synthesis does not complete, a report is missing, a line of it cannot be
read, or the modules do not add up to the totals of synthesis. Its reports
are in ``build/size/<unit>/``.

The figures are smaller than those of a timed run, because nothing is
buffered or sized for the clock. They serve to compare two states of the
RTL.

Statistics unit size
~~~~~~~~~~~~~~~~~~~~

The statistics unit before and after its histogram moved from two banks of
flops with an incrementer per bin into one counting bank with two
read-modify-write ports and a RAM bank (``make size U=stats`` on each tree):

===============  =========  =======  =========  ======  =========  =======  =========  ======
module           before                                 after
---------------  -------------------------------------  -------------------------------------
\                instances  cells    registers  macros  instances  cells    registers  macros
===============  =========  =======  =========  ======  =========  =======  =========  ======
klt_stats_hist   1          120,728  18,068     0       1          46,685   9,231      0
klt_stats_zone   1          18,801   4,438      0       1          18,812   4,438      0
klt_secded_dec   2          590      0          0       4          1,197    0          0
klt_stats        1          1,093    286        0       1          1,058    278        0
klt_inj_mask     2          229      2          0       3          390      3          0
klt_secded_enc   2          182      0          0       4          355      0          0
klt_stats_pnr    1          20       0          0       1          20       0          0
klt_ram_sp       2          10       0          10      3          17       0          17
total                       141,653  22,794     10                 68,534   13,950     17
===============  =========  =======  =========  ======  =========  =======  =========  ======

The 8,704 flops of the counting bank and the two 256-to-1 read multiplexers
of its ports hold most of ``klt_stats_hist``. The read of four bins a cycle
for the move adds about 4,500 cells over a move through the two ports
(63,951 cells in total), and halves the move to 64 cycles, which keeps the
move inside the blanking that the interface specification requires. One
bank with an incrementer per bin, the other choice, synthesizes to 80,512
cells for ``klt_stats_hist`` alone without the RAM bank and its move. The
seven new macros are the ``fakeram7_64x21`` tiles of the histogram RAM.

Every unit on this tree (``make size U=<unit>``):

=========  =======  =========  ======
unit       cells    registers  macros
=========  =======  =========  ======
ingress    5,840    1,117      6
hdr        15,646   2,483      32
frontend   14,030   1,857      75
shading    33,188   6,116      80
tone       74,063   15,111     40
green      14,370   2,889      7
cdiff      51,434   10,576     114
color      25,085   3,704      25
tnr        29,678   5,085      96
stats      68,534   13,950     17
dma        65,361   14,658     12
regs       159,151  23,186     168
safety     4,753    804        0
total      561,133  101,536    672
=========  =======  =========  ======

The register block holds 212 register slots and the two-lane gamma copy.
The noise filter's largest part is its two reference FIFOs.

Running the layout
------------------

The block is placed and routed unit by unit, because the whole design (some
545,000 cells) is far larger than one run of the router should take. You run
it with ``make pnr``, which takes the thirteen units in turn: ``ingress``,
``hdr``, ``frontend``, ``shading``, ``tone``, ``green``, ``cdiff``,
``color``, ``tnr``, ``stats``, ``dma``, ``regs`` and ``safety``. The run
stops before the first unit if ``rtl/klt_isp.sv`` instantiates a unit that
has no wrapper in ``syn/pnr/`` or is missing from this list.
``PNR_UNITS="color dma" make pnr`` runs a subset, and ``NUM_CORES`` (4 by
default) sets the threads. Each unit goes through four steps:

#. Synthesis of the unit alone, with the libraries, cell rules and
   constraints of ``make synth`` but without its buffering, register copies
   and aim, which the layout's own repair takes the place of. The run keeps
   a copy of the sources it read.
#. Place and route with OpenROAD-flow-scripts on the ASAP7 platform, from
   the unit's netlist, with the settings of ``syn/pnr/config.mk``. After
   detailed routing, the router repairs setup and hold once more on
   parasitics extracted from the routed wires, aiming at 5 ps of hold slack,
   and routes the changed nets again. The stock flow's last repair works on
   global routes, and the detailed wires of the register block's 4,000 and
   more flop outputs at ``cfg_out`` took a few picoseconds of hold back.
#. An equivalence check of the routed netlist against the unit's RTL.
#. A summary read from the reports of the flow.

A unit is the top of its own run through a thin wrapper in ``syn/pnr/``
(``klt_<unit>_pnr``). The wrapper gives the stream and table interfaces,
whose widths are parameters, one flat port for each member, at the width
that the top level builds. Synthesis splits the other interface ports,
whose widths are fixed, into one port for each member of their modport
(``frame.idle``, for example). The wrapper of the safety unit sets the unit
counts of the top level. A run stops before synthesis if a wrapper leaves a
port of its unit open, and the equivalence check refuses an undriven net, so
a wrapper that falls behind its unit fails instead of laying out less logic.

The same configuration and constraints serve every unit:

=========================  ==================================================
setting                    value
=========================  ==================================================
platform                   ASAP7, RVT cells
corners                    WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V,
                           25 C), each timed for setup and hold
RAM macros                 the nine ``fakeram7`` macros named in Running
                           synthesis, LEF and Liberty as shipped with the
                           platform, placed with a 2 um halo. Their Liberty
                           models have one corner, which serves both.
macros placed              672 in all on this tree, the same choice as
                           in ``make synth``: 247 ``fakeram7_64x21``, 296
                           ``fakeram7_128x64``, 80 ``fakeram7_256x32`` and
                           49 ``fakeram7_2048x39``
core utilization           45%, aspect ratio 1, 2 um margin
placement density          0.60
clock                      3.0 ns, as constrained above
=========================  ==================================================

The RTL of each unit has a synchronous reset, ``rst``, which reaches every
control register through one net that synthesis leaves unbuffered. During
the floorplan, before placement has buffered that net, the paths from
``rst`` are left untimed, so that the timing repair of the floorplan does
not act on one net of thousands of loads (``syn/pnr/reset_untimed.tcl``).
They are timed again at the end of the floorplan
(``syn/pnr/reset_timed.tcl``), and placement, every later step and every
report time them.

A unit passes when every net is routed and its wires reach all its pins
with no open, dead end or ring, the router leaves no DRC violation, every
clock has the 3.0 ns period (see Constraints), no setup or hold slack is
negative at either corner, every port but ``clk`` has a minimum and a
maximum delay and every endpoint a timing check, and the routed netlist is
proved equal to the RTL. The ports and endpoints are
checked with ``check_setup`` on the constraints of the routed unit, and
those that miss are written to ``6_unit.rpt`` and named in the summary.
The flow's own ``check_setup`` at the floorplan does not serve, because it
runs while ``rst`` is untimed and gives counts alone.

The summary prints one line a unit: cells (logic cells and macros, without
taps, fillers and decaps), RAM macros (counted in the routed netlist), worst
setup slack at WC, worst hold slack at BC, DRC violations, unrouted nets,
wiring faults (opens, dead ends, rings and joints of the routed wires,
counted by the router on the finished layout), the run time of the layout,
and the result of the equivalence check. A missing report, a missing
section or a line that cannot be read fails the unit.

After the table, the summary gives the number of units with a path from an
input port to an output port that passes no register, and lists each such
unit with its paths, grouped by input and output bus, with the number of
port pairs and the worst setup slack at WC and hold slack at BC of each
group. The routed design is searched from every input port on its own, so
every pair of ports is found, and each pair is written to
``6_unit.rpt`` of the unit. Such a path is timed against both port budgets
at once, and a unit is not failed for having one.
After the units, ``make pnr`` runs the gate-level checks of ``make
gatesim`` on the netlist of the whole block that ``make synth`` wrote, so
you run ``make synth`` first. A missing netlist, or one older than any
design source, fails that step. ``make pnr`` fails if any unit or the
gate-level run fails. The netlists, layouts and reports stay in
``build/pnr/<unit>/``, about 21 GB for the thirteen units, so make room for
them before you start.

The equivalence checker compares the RAM macros at their pins. Where
synthesis finds a value that the RTL leaves open (an x), the check lets it
take any value that serves, and the run says so.

Paths between two units are timed in each unit against the port budget
only, so a path that passes logic in both units is timed whole only in
synthesis of the whole block.

Routed results
--------------

These figures come from one plain ``make pnr`` on a clean clone of this
tree, after ``make synth`` on the same clone, with four threads a unit on
8 cores shared with another layout run. Slacks are in picoseconds against
the 3.0 ns clock, setup at WC and hold at BC. Cells count logic cells and
RAM macros, and the macro column counts the RAM macros alone. The wiring
column counts opens, dead ends, rings and joints of the routed wires. The
run time is that of the layout, without the equivalence check. The whole
run took 1,300 s with the gate-level run at its end.

========  =======  ======  ========  =======  ===  ========  ======  ===========  ========
unit      cells    macros  setup WC  hold BC  DRC  unrouted  wiring  equivalence  run time
========  =======  ======  ========  =======  ===  ========  ======  ===========  ========
ingress   7,029    6       +696.0    +14.2    0    0         0       proved       35 s
hdr       21,373   32      +115.6    +31.8    0    0         0       proved       62 s
frontend  19,564   75      +484.3    +31.1    0    0         0       proved       57 s
shading   38,626   80      +603.2    +24.6    0    0         0       proved       58 s
tone      82,041   40      +106.8    +12.2    0    0         0       proved       128 s
green     15,672   7       +649.3    +24.5    0    0         0       proved       41 s
cdiff     56,407   114     +179.3    +16.1    0    0         0       proved       100 s
color     28,476   25      +525.5    +20.8    0    0         0       proved       51 s
tnr       37,193   96      +214.5    +6.0     0    0         0       proved       73 s
stats     76,657   17      +242.2    +11.8    0    0         0       proved       99 s
dma       66,454   12      +338.9    +14.6    0    0         0       proved       87 s
regs      207,183  168     +702.2    +22.7    0    0         0       proved       229 s
safety    7,325    0       +238.0    +29.7    0    0         0       proved       31 s
========  =======  ======  ========  =======  ===  ========  ======  ===========  ========

All thirteen units pass. The tone unit has the least setup slack (+106.8 ps,
from ``cfg`` to the output ``frame.idle``, a path from an input port to an
output port), and the noise filter the least hold slack (+6.0 ps, into the
write data of a reference FIFO macro). The register block meets hold at BC
with +22.7 ps only after the repair on routed wires (see Running the
layout).

Paths from an input port to an output port
------------------------------------------

Every unit but the register block has paths from an input port to an output
port that pass no register. The summary of ``make pnr`` lists them, and the
pairs of each unit are in ``6_unit.rpt``. The figures below come from the
run of Routed results, and the slacks are the worst over the pairs of
the unit.

========  ==========  ======  ========  =======  ==============================================
unit      port pairs  groups  setup WC  hold BC  inputs and outputs
========  ==========  ======  ========  =======  ==============================================
ingress   15          7       +696.0    +42.9    ``inj``, ``out_ready``, ``frame.flush`` and
                                                 ``seq`` controls to ``inj_done``, ``rst`` to
                                                 ``s_axis_tready``
hdr       13          4       +176.9    +89.0    ``cfg``, ``inj``, ``frame.flush`` and
                                                 ``out_ready`` to ``inj_done``
frontend  10          2       +484.3    +44.5    ``inj``, ``out_ready`` to ``inj_done``
shading   15          7       +621.7    +33.9    ``inj``, ``rst`` and the table handshake to
                                                 ``inj_done``, ``rst`` and ``tbl_table_ready``
                                                 to ``tbl_ready``
tone      1,414       17      +106.8    +56.1    ``cfg``, ``geom``, ``rst``,
                                                 ``seq_test_start`` and ``seq_test_end`` to
                                                 ``frame.idle``, ``seq_grid_valid`` and
                                                 ``seq_grid_frame``, ``inj`` and ``out_ready``
                                                 to ``inj_done``
green     12          4       +649.3    +42.4    ``inj``, ``out_ready`` to ``inj_done``,
                                                 ``rst`` to ``in_ready`` and ``out_valid``
cdiff     11          3       +179.3    +37.4    ``inj`` to ``inj_done``, ``rst`` to
                                                 ``in_ready`` and ``out_valid``
color     13          5       +546.6    +69.3    ``inj``, the table handshake and both
                                                 ``out_ready`` to ``inj_done``
stats     38          4       +242.2    +41.8    ``cfg``, ``geom``, ``inj`` and ``frame.flush``
                                                 to ``inj_done``
dma       104         9       +338.9    +50.4    ``inj`` and ``stats.rd_error`` to
                                                 ``inj_done``, ``desc.desc_valid`` and
                                                 ``desc.status_tag`` to ``desc.status_ready``,
                                                 ``rst`` to ``m_axi_bready``,
                                                 ``desc.desc_valid`` to the reference CRCs
                                                 and answered-row counts of ``tnr``
tnr       20          7       +214.6    +36.4    ``inj`` and both ``out_ready`` to
                                                 ``inj_done``, ``frame.flush`` to both
                                                 ``in_ready``, ``rst`` to ``m_axi_arvalid``
                                                 and ``m_axi_rready``
regs      0           0       \-        \-
safety    1,529       72      +238.0    +29.9    unit idle flags, ``ctl.hold``,
                                                 ``desc.desc_ready``, ``seq`` and descriptor
                                                 errors to the grant, commit, abort, flush,
                                                 drop, frame-done and test outputs
                                                 (``tone.grant`` among them), ``ctl.start`` to
                                                 ``tone.start``, ``seq.restart`` and
                                                 ``seq.test_end``, the injection request to
                                                 ``ctl.inj_done``, ``seq`` test status to
                                                 ``ctl``, the frame counter to
                                                 ``seq.count_value``, ``rst`` to ``fault_p``
                                                 and ``fault_n``, and the noise filter's
                                                 configuration (``dma_cfg``, ``geom``,
                                                 ``tnr_enable``) and ``tnr.read_error`` to
                                                 the abort, flush, drop, frame-done and
                                                 test-end outputs, ``tnr.use_ref`` and the
                                                 reference bases
========  ==========  ======  ========  =======  ==============================================

Each kind has a reason in the design:

* ``inj_done`` is asserted in the cycle of the store write that takes the
  armed flip, so that the register block clears ``ARM`` on exactly that
  write. The write strobe depends on the unit's handshake and
  configuration inputs. The safety manager asserts ``ctl.inj_done`` in the
  cycle in which it applies an armed injection to a frame counter or to
  the progress timer.
* ``s_axis_tready``, ``in_ready``, ``out_valid``, ``tbl_ready`` and
  ``m_axi_bready`` are held low while ``rst`` is asserted, so that no beat
  moves during reset. The shading grid also refuses the table port in the
  cycle in which an engine starts on ``tbl_table_ready``, so that the host
  and an engine never share a cycle at the single-port lane RAMs.
* The DMA takes a new descriptor status only when its slot is free, which it
  decides from ``desc.desc_valid`` and the status tag in the same cycle. It
  switches the answered-row counts and the kept plane CRCs that the noise
  filter reads to the new frame in the cycle of the descriptor take.
* The noise filter refuses its inputs in the cycle of a flush, and holds
  ``m_axi_arvalid`` and ``m_axi_rready`` low while ``rst`` is asserted.
* The tone unit discards its grids in the cycle of a test start or a test
  end from the safety manager (``seq_test_start`` and ``seq_test_end``),
  and in the cycle in which the zone grid changes. A
  change is found by comparing the zone counts and sizes of ``cfg`` and the
  frame size of ``geom`` with their values of the cycle before, outside
  reset, so ``rst`` takes part as well. The grid of a grant is reported in
  the next cycle (``seq_grid_valid`` and ``seq_grid_frame``), and a discard
  in that cycle cancels the report at once, because the configuration
  loaded at the grant reaches the unit only then. In the same cycle the
  unit counts the load of its first node rows as busy only when no discard
  stops the load, so ``frame.idle`` follows the discard too.
* The safety manager grants, aborts and flushes a frame in the cycle in
  which the unit idle flags and the descriptor status allow it, and gives
  the grant to the tone unit in the same cycle as to the sequencer
  (``tone.grant``). It passes the start command of the register block on
  to the tone unit unregistered (``tone.start``), so that an eligible pass
  is dropped in the cycle of the start. It votes the frame count of three
  counters of which one is the input, and passes the test status from the
  sequencer to the register block. The fault pair shows a fault while
  ``rst`` is asserted. The test start and end reach the tone unit through
  flops, because they depend on the idle flags and the tone unit's idle
  follows them, which would otherwise close a loop without a register in
  the whole block.

In the whole block, ``rst`` comes from the register of the reset
synchronizer and the other ports of a unit connect to its neighbours, so
each such path is timed whole, with the logic on both sides, by ``make
synth``, which finds no path from an input port of the block to an output
port apart from the asynchronous assertion of ``rst_n``, which is not timed
(see Constraints). In the layout of a unit such a path is timed against both port
budgets at once. The register block, whose APB and control outputs come
from flops, has none.

Gate-level simulation
---------------------

``make gatesim`` runs the netlist of ``make synth`` (``build/synth/klt_isp.v``)
in the simulator with the platform's cell models, without cell delays and
from an unknown state, and the models of the RAM macros beside it. Two
testbenches run:

* ``klt_gate_reset_tb`` holds ``rst_n`` low for 16 cycles with every input
  idle and checks, in each of the 8 cycles after release, that the control
  outputs ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
  ``m_axi_arvalid``, ``m_axi_rready``, ``s_axis_tready``, ``pready``,
  ``pslverr``, ``irq``, ``fault_p`` and ``fault_n`` are known.
* The top-level test ``top_frames_nv12`` with the top-level testbench and
  vectors from the reference model.

The harness of the top-level testbench reads the occupancy of the elastic
buffer inside the ingress, which the flat netlist does not keep. A probe is
bound into the netlist (``dv/gate/``) that leaves the occupancy unknown, so
the test prints the elastic-buffer peak as not measured there
(``elastic buffer peak not measured, occupancy unknown``). The peak cannot
be taken from the ports instead, because the pairs that leave the buffer
for the front end are not visible at them.

``make gatesim`` on the netlist of ``make synth`` on this tree (see
Measured results) passed both testbenches, with two threads of the
simulator:

================================  ===================================================
testbench                         result
================================  ===================================================
``klt_gate_reset_tb``             pass in 1 s, every control output known in the
                                  8 cycles after release
``top_frames_nv12``               pass in 28 s, 4 records good and none aborted, 138
                                  bursts with at most 15 outstanding, 16,700 cycles,
                                  no check failed
================================  ===================================================

The simulator runs the netlist without cell delays, so this shows the
function of the netlist and says nothing about its timing.

