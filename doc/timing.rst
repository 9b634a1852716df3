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
registers as its latency. Port delays on ``clk`` itself would count from the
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
or endpoint, or either slack is negative.

Two slacks are given. The first comes from timing the netlist with an ideal
clock and wires estimated from fan-out alone, before any buffering. The
second is the estimate of synthesis itself, with wires, a clock tree and port
buffers, and is closer to what the router will see. Neither replaces timing
after routing.

Measured results
----------------

These figures come from ``make synth`` at the slow corner and the 3.0 ns
target. The first column is the first run on the complete design. Its
failing paths were then fixed in the RTL (register block address decode and
scrub, CRC-32 matrices, demosaic weight rounding, shading and colour
multiplies, front-end compare tree, a register slice on AW and registered
colour fault outputs). The second column is the first run on the design
with the statistics unit and the test frame. The third is the last run
before the arrays moved into the area-chosen RAM macros, after two more
fixes described below. The fourth is the run after the arrays moved into
the macros, with eight threads, after the two RTL fixes and with the
buffering described below. The fifth is the run on release 1.0, which adds
the DMA's issued burst ledger and the parity of the histogram bins, after
one more fix described below. The sixth is the run on release 1.1 (commit
557dad7), which adds the HDR merge unit, the larger register set, the
histogram RAM bank and the ledger's SECDED, after three fixes described
below. The seventh is the run on release 1.2 (commit 0efc0c7), which adds
the local tone mapping unit, after the changes to it described below. The
eighth is the run on this tree, which adds the noise filter with the read
port and tells the tone unit whether a frame is in flight.

===================================  ==================  ================  =================  =================  =================  =================  =================  =================
figure                               first run           statistics added  before the macros  macros             release 1.0        release 1.1        release 1.2  this tree
===================================  ==================  ================  =================  =================  =================  =================  =================  =================
cells                                401,582             519,306           519,086            398,826            431,647            390,695            491,792  536,386
registers                            85,801              115,101           115,195            75,723             77,225             72,972             92,822  100,627
area                                 323,342 um2         368,532 um2       368,534 um2        210,078 um2        214,835 um2        \-                 344,670 um2  384,669 um2
worst setup slack (ideal clock)      -361.5 ps           -141.7 ps         +78.5 ps           +39.3 ps           +67.2 ps           +15.4 ps           +31.5 ps  -19.7 ps
total negative slack (ideal clock)   -280,464 ps         -660.8 ps         0 ps               0 ps               0 ps               0 ps               0 ps  -19.7 ps
worst setup slack (layout estimate)  -231 ps             +3 ps             +5 ps              +14 ps             +57 ps             +7 ps              +14 ps  +5 ps
failing endpoints                    4,061 in 13 groups  12 in 6 groups    none               none               none               none               none  1 in 1 group
run time                             92 to 114 s         94 s (2 threads)  74 s (4 threads)   115 s (8 threads)  280 s (8 threads)  242 s (8 threads)  147 s (8 threads)  148 s (2 threads)
===================================  ==================  ================  =================  =================  =================  =================  =================  =================

With synthesis aiming at 80% of the period (see Running synthesis), the
same design files meet the clock with a worst setup slack of 337.0 ps with
an ideal clock and 621 ps by the layout estimate, in 536,760 cells, 100,628
registers and 384,649 um2. The worst endpoint is the ratio multiply of the
red estimate of the colour-difference unit's pass 2 (``cfg_q`` into
``s1_product_a``), and the tone unit's path from ``r5_inverse`` into
``r6_middle`` has 366.3 ps. The run took 266 s with three threads. Every
port has both delays and every endpoint is timed. The other figures of
this section come from runs that aimed at the full period.

The run on this tree that aimed at the full period missed the clock by
19.7 ps at 1 endpoint in the tone unit's gain weighting, from the
reciprocal of the weight sum (``r5_inverse``) into the middle half of its
refining product (``r6_middle``), a path that this tree did not change. The
layout estimate gave +5 ps, and the tone unit laid out alone meets the clock with
+189.1 ps at WC (see Routed results). No output port is reached from an
input port without a register. Synthesis took 148 s with two threads, and
a second run with five threads gave the same netlist in 99 s. The last run
before the tone unit was told whether a frame is in flight missed by
54.0 ps at 3 endpoints of the same path (``r6_middle`` and ``r6_low``,
+39 ps by the layout estimate). Two earlier runs missed too: the first by
130 ps on the fetch engine's next-row base behind the late burst grant,
which the RTL now advances a cycle after the grant, and the second by
133.3 ps on 47 endpoints of the statistics unit's histogram counting bank
and by 57.2 ps on 2 endpoints of the merge unit, neither of which changed
(+2 and +3 ps by the layout estimate). Each run puts its worst endpoints in
a unit whose RTL did not change between the runs. The misses are listed in
:doc:`known_issues`.

The run on release 1.2 met the clock. Its worst endpoint was in the DMA,
from the response head of the issued burst ledger (``b_code``) through its
SECDED decoder into the correction count of a record slot
(``placed_fixed``), at +31.5 ps. The worst endpoint of the tone unit
(+67.6 ps) was in its gain weighting, where the reciprocal of the weight sum
was refined by one multiply (``r3_mantissa`` into ``r4_estimate``). The
worst path by the layout estimate (+14 ps) ran from a shadow word of the
register block (``shadow``) to the shadow double-error flags
(``shadow_dbl_q``), as in release 1.1. No output port was reached from an
input port without a register. Synthesis took 147 s with eight threads, on
a machine shared with a layout run and a continuous-integration run.

The first three runs on the tree of release 1.2 missed by 323.8 ps, 43.6 ps and
215.9 ps, the worst slack of each run, all in the tone unit. The RTL of the
tone unit was then changed in four places, which Zone sums, Builder and
Banks and arbitration in Local tone mapping describe:

* The level step of the grid builder takes each multiplier factor from the
  low 16 bits of the zone sum, which it shifts down 16 bits after each
  partial product, and the gain step takes its operands through selects
  that flops set a cycle ahead. No state decode lies in front of either
  multiply.
* The level step starts its sum from the rounding term and adds each
  partial product as two 32-bit halves. The carry of the low half enters
  the high half in the next cycle, and the alignment of each product is
  chosen by flops set a cycle ahead.
* The zone sums register the zone column of each statistic one-hot, so only
  the selection of the sum lies in front of the 40-bit add.
* The grid reports corrected and uncorrectable node reads from flops, one
  cycle later than before, and the grid still goes invalid in the cycle
  after the read. The unit stays busy until the report has left.

The run on release 1.1 met the clock. Its worst endpoint was in the merge
unit, from the carried blend weight of the second step to one of its
partial products (+15.4 ps). The worst by the layout estimate (+7 ps) ran
from the SOF flag at the ingress buffer head through the grant decode to the
shadow double-error flags of the register block (+18.5 ps ideal). The area
of that run was not taken from its report.

The first run on the tree of release 1.1 missed by 181.6 ps, in the blend
of the merge unit's second step, from the carried weight into its 21 x
14-bit product, and by 26.1 ps in the colour-difference unit, where
synthesis had merged the threshold registers of the red and blue estimates
of pass 2 again. Each blend now forms two partial products, of the low 7
and the high 6 weight bits, and the next stage adds them to the rounding
half and the longer input in one sum, at the same latency. Each estimate
now loads its copy under a load condition of its own, and the blue estimate
of pass 2 loads only while neither of the last two stages of pass 2 holds a
pair. The second run then missed by 22.6 ps from ``pwdata`` through the
injection range check, the host's claim on the working RAM and the start of
a recovery repair into the shadow double-error flags of all 138 register
slots, a path that grew with the HDR registers. A register pass now starts
only when the scrubber is idle in its read step, built from flops, and the
scrubber holds off while a pass waits (see Register RAM ports in Register
block).

The first run on release 1.0 missed by 249.5 ps at 16 endpoints, all in the
colour-difference unit, from the registered thresholds ``cfg_q`` of the
estimate into the ratio multiplies (``s1_product_a`` and ``s1_product_b``).
Each of the three estimates (one in pass 1, two in pass 2) registered the
same committed thresholds, and synthesis merged the three copies into one
register that drove all six multiplies. Each estimate now loads its copy
only in cycles in which no pair enters it, which gives the same thresholds
for every pair, because they change only at a grant, and keeps the copies
apart. The colour-difference tests pass on the change, and the unit was laid
out again (see Routed results).

The first runs on an earlier tree, before synthesis buffered nets of many loads,
missed by up to 926.8 ps:

===========  =====  =======================================================================
worst slack  ends   start and end
===========  =====  =======================================================================
-926.8 ps    60     ``u_regs.u_gamma.fifo_head_q`` to the write data of the odd gamma
                    macros of the colour unit
-382.5 ps    110    ``pwdata`` to the write data of the shading staging macros
-375.3 ps    14     ``u_regs.u_gamma.fifo_head_q`` to the write data of the even gamma
                    macros of the colour unit
-219.8 ps    15     row select ``read_row`` of a shading backup bank to the write data
                    of the backup macros
-77.4 ps     480    ``read_row`` of a shading backup bank to the address of the staging
                    macros
-68.2 ps     35     ``read_row`` of a shading staging bank to the write data of the
                    backup macros
-40.7 ps     11     ``read_row`` of a shading backup bank to the row selects of the
                    backup banks
-36.8 ps     4      ``read_row`` of a shading backup bank to the row selects of the
                    staging banks
===========  =====  =======================================================================

Every one of these paths ends in, or passes, one net that drives the same
pin of many macros: the odd gamma word goes to the 12 macros of six copies,
``pwdata`` and the shading words to every row macro of their banks, and a
row select of a stacked bank to the read multiplexer of all its rows. The
layout buffers these nets, and every unit meets the clock after routing
(see Routed results). With buffer trees on
nets that reach four or more data pins and register copies, one endpoint
still missed by 12.8 ps, from the statistics address of the DMA through its
burst arbitration into the count of the UV burst queue, where nets of 54 to
71 loads were left unbuffered. The fan-out limit of 24 closed it.

Two paths were fixed in the RTL on an earlier tree, each without a change of
function at the ports of its unit:

* The compression curve of the shading unit (``klt_pwl``, from the knee
  comparisons ``s1_above`` to the segment offset ``s2_delta``) missed by
  193.6 ps in the first run on that tree. That stage picked the segment
  from the 16 comparisons, selected its knee and then subtracted it in a
  carry chain of 20 bits. It now subtracts every knee in parallel with the
  pick and selects the offset of the picked knee, which gives the same
  offset in the same cycle. Both parameter sets of the curve (the
  decompanding of the front end and the compression of the shading unit)
  were proved equal to the earlier text, and the curve, front-end and
  shading tests pass. The same curve had missed by 11.7 ps once before.
* The scrub walk of the register file missed by 53.7 ps in the second run
  (268.7 ps in the trial run with buffered nets). It selected one of 124
  shadow and reserve words by the one-hot ``walk_hot_q``, decoded them and
  fanned the result out to every slot within one cycle. The words of the
  walked slot are now held in registers (``resv_code``, ``shad_code`` and
  ``reset_walk``), loaded one cycle ahead with the words that the slot of
  the walk's next move will hold, including a write of this cycle to the
  walked slot. The register, fault and first-commit tests pass, and the
  register block meets the clock after routing (+394.0 ps setup at WC). An
  equivalence check of the synthesized block against the earlier text gave
  no answer in 20 minutes, because it found no partner for the new
  registers, so this change rests on the tests alone.

The first run on that tree missed by 904.5 ps at 877 endpoints in 12
groups, the second, after the fix of the curve, by 904.8 ps at 382
endpoints in 6 groups, and the third, after the fix of the scrub walk, by
926.8 ps at 729 endpoints in 8 groups. Synthesis draws its cells anew when
the text changes, so the paths into many macros differ in slack and count
between runs.

With the statistics unit added, twelve endpoints missed the clock, all in
the colour-difference unit. Each ran from a committed configuration
register of the register block (``u_regs.u_file.shadow``) through its
decoder and a fan-out of up to 68 loads into the first multiply of the
ratio test, ``cfg.ratio`` times a strength. The estimate now registers its
thresholds once (``cfg_q``), which costs nothing in function because the
configuration changes only at a grant, long before the first pair. The next
run then missed by 8.7 ps from the shading grid's decoder through the sum of
every unit's corrected count into the frame's corrected-error counter of
the safety manager. That sum is now registered before the counters, and the
record still takes the reports of its last cycle.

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

The register block before and after its working and backup sets moved into
single-port RAM, its gamma banks were re-banked and its APB and control
outputs were registered (``make size U=regs`` on each tree):

===============  =========  =======  =========  =========  =======  =========  ======
module           before                         after
---------------  -----------------------------  -------------------------------------
\                instances  cells    registers  instances  cells    registers  macros
===============  =========  =======  =========  =========  =======  =========  ======
klt_regs_file    1          89,690   22,189     1          49,421   12,619     0
klt_secded_dec   162        23,663   0          149        21,725   0          0
klt_regs_table   2          8,261    1,269      2          7,308    1,271      0
klt_ram_sp       32         124,608  33,280     22         1,828    48         166
klt_regs_apb     1          1,184    109        1          1,270    140        0
klt_secded_enc   37         1,498    0          25         1,065    0          0
klt_regs         1          143      21         1          136      21         0
klt_regs_pnr     1          136      0          1          136      0          0
total                       249,183  56,868                82,889   14,099     166
===============  =========  =======  =========  =========  =======  =========  ======

Before, 16 of the 32 RAM wrappers held a ``fakeram7_2048x39`` macro each,
and the others were arrays of at most 4,096 bits built from flops, which
held the 33,280 registers of ``klt_ram_sp``. Now each of the 22 wrappers
holds macros: the working and backup sets one ``fakeram7_128x64`` each, the
four gamma banks one ``fakeram7_256x32`` each, and the 16 shading banks ten
``fakeram7_64x21`` each. The reserve and shadow sets stay in flops inside
``klt_regs_file``. The later change to the scrub walk (see Measured
results) brings ``klt_regs_file`` to 54,193 cells and 12,721 registers, and
the block to 88,228 cells and 14,201 registers. The counter upset range
check and the table correction count of release 1.0 bring the block to
87,821 cells, and the 14 HDR registers of release 1.1, which take the working
and backup sets to 138 words in six ``fakeram7_64x21`` each, to 97,163 cells,
15,619 registers and 176 macros.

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

Every unit of release 1.0 (``make size U=<unit>``), with the register block
and the statistics unit also measured on release 1.1. The merge unit was not
measured, nor the other units as release 1.1 changed them, and this tree
adds the tone unit and register block below:

=========  =======  =========  ======
unit       cells    registers  macros
=========  =======  =========  ======
ingress    3,828    736        6
frontend   13,302   1,625      75
shading    37,706   6,358      80
green      14,103   2,813      7
cdiff      50,591   10,356     114
color      23,083   3,432      25
stats      141,653  22,794     10
dma        63,483   14,341     12
regs       87,821   14,201     166
safety     2,858    437        0
total      438,428  77,093     495
=========  =======  =========  ======

On release 1.1 the statistics unit takes 68,534 cells, 13,950 registers and
17 macros, and the register block 97,163 cells, 15,619 registers and 176
macros. On release 1.2 the register block, with the 51 tone slots and the
second set of expected test-frame CRCs (189 slots), takes 126,497 cells,
20,818 registers and 176 macros (``make size U=regs``). On this tree, with
the 23 slots of the noise filter (212 slots) and the two-lane gamma copy, it
takes 156,325 cells, 23,141 registers and 168 macros.

The noise filter on this tree takes 29,855 cells, 5,085 registers and 96
macros (``make size U=tnr``), the largest part in its two reference FIFOs
(``klt_fifo_pair``, 10,363 cells and 2,696 registers).

The tone unit on release 1.2 took 72,951 cells, 14,825 registers and 40
macros, and on this tree 73,331 cells, 14,836 registers and 40 macros
(``make size U=tone``). Its largest modules on release 1.2:

===================  =========  ======  =========  ======
module               instances  cells   registers  macros
===================  =========  ======  =========  ======
klt_tone_cache       1          17,898  4,000      0
klt_tone_weight      1          13,941  2,234      0
klt_tone             1          9,884   3,674      0
klt_tone_zones       1          9,024   2,652      0
klt_pwl              2          5,092   386        0
klt_tone_build       1          4,650   463        0
klt_tone_luma        1          2,790   371        0
klt_tone_apply       1          2,703   390        0
klt_ram_sp           4          1,496   14         40
klt_tone_grid        1          1,413   317        0
===================  =========  ======  =========  ======

Running the layout
------------------

The block is placed and routed unit by unit, because the whole design (some
490,000 cells) is far larger than one run of the router should take. You run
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
   the unit's netlist, with the settings of ``syn/pnr/config.mk``.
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
macros placed              584 in all on this tree, the same choice as
                           in ``make synth``: 259 ``fakeram7_64x21``, 232
                           ``fakeram7_128x64``, 44 ``fakeram7_256x32`` and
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

A unit passes when every net is routed, the router leaves no DRC violation,
no setup or hold slack is negative at either corner, every port but ``clk``
has a minimum and a maximum delay and every endpoint a timing check, and
the routed netlist is proved equal to the RTL. The ports and endpoints are
checked with ``check_setup`` on the constraints of the routed unit, and
those that miss are written to ``6_unit.rpt`` and named in the summary.
The flow's own ``check_setup`` at the floorplan does not serve, because it
runs while ``rst`` is untimed and gives counts alone.

The summary prints one line a unit: cells (logic cells and macros, without
taps, fillers and decaps), RAM macros (counted in the routed netlist), worst
setup slack at WC, worst hold slack at BC, DRC violations, unrouted nets,
the run time of the layout, and the result of the equivalence check. A
missing report, a missing section or a line that cannot be read fails the
unit.

After the table, the summary gives the number of units with a path from an
input port to an output port that passes no register, and lists each such
unit with its paths, grouped by input and output bus, with the number of
port pairs and the worst setup slack at WC and hold slack at BC of each
group. The routed design is searched from every input port on its own, so
every pair of ports is found, and each pair is written to
``6_unit.rpt`` of the unit. Such a path is timed against both port budgets
at once, and a unit is not failed for having one.
``make pnr`` fails if any unit fails. The netlists, layouts and reports stay
in ``build/pnr/<unit>/``.

The equivalence checker compares the RAM macros at their pins. Where
synthesis finds a value that the RTL leaves open (an x), the check lets it
take any value that serves, and the run says so.

Paths between two units are timed in each unit against the port budget
only, so a path that passes logic in both units is timed whole only in
synthesis of the whole block.

Routed results
--------------

These figures come from ``make pnr`` on this tree. The tone unit and the
safety manager were laid out again after the tone unit was told whether a
frame is in flight, in two runs side by side (``PNR_UNITS=tone make pnr``
with three threads and ``PNR_UNITS=safety make pnr`` with two). The other
eleven units keep the layout of their design files at commit ``92c6ba4``,
which this tree has not changed. They were laid out in three runs side by
side, ``PNR_UNITS="regs tone shading ingress dma hdr" make pnr``,
``PNR_UNITS="stats cdiff frontend green color tnr" make pnr`` and
``PNR_UNITS=safety make pnr``, with four threads a unit at low priority on a
machine shared with a synthesis run and simulations, so their run times are
longer than those of a unit alone. Slacks are in picoseconds
against the 3.0 ns clock, setup at WC and hold at BC. Cells count logic
cells and RAM macros, and the macro column counts the RAM macros alone. The
run time is that of the layout, without the equivalence check.

========  =======  ======  ========  =======  ===  ========  ===========  ========
unit      cells    macros  setup WC  hold BC  DRC  unrouted  equivalence  run time
========  =======  ======  ========  =======  ===  ========  ===========  ========
ingress   6,907    6       +704.8    +14.4    0    0         proved       39 s
hdr       18,858   32      +166.2    +25.8    0    0         proved       74 s
frontend  19,497   75      +414.1    +23.1    0    0         proved       79 s
shading   37,089   80      +313.6    +23.5    0    0         proved       70 s
tone      82,617   40      +189.1    +17.1    0    0         proved       205 s
green     15,574   7       +494.2    +29.0    0    0         proved       64 s
cdiff     57,211   114     +275.8    +22.8    0    0         proved       128 s
color     26,539   25      +521.4    +15.5    0    0         proved       75 s
tnr       37,281   96      +431.1    +15.1    0    0         proved       88 s
stats     76,660   17      +269.5    +12.2    0    0         proved       138 s
dma       66,426   12      +379.5    +14.2    0    0         proved       129 s
regs      200,816  168     +539.5    +7.5     0    0         proved       337 s
safety    6,989    0       +213.6    +7.0     0    0         proved       42 s
========  =======  ======  ========  =======  ===  ========  ===========  ========

All thirteen units pass. The merge unit has the least setup slack
(+166.2 ps), and the safety manager the least hold slack (+7.0 ps, from
``seq.test_dropped`` to ``ctl.test_dropped``). Before the tone unit was
told whether a frame is in flight, the tone unit had +137.2 ps and the
safety manager +195.7 ps and +9.8 ps. The
colour unit's gamma copies now sit in 24 macros of 256 words in place of 12
arrays of two, with the same macro count, and the register block has 168
macros against 176 on release 1.2.

Release 1.2 (commit 0efc0c7) was laid out in full too. Its worst setup
slack was +149.2 ps (tone unit) and its worst hold slack +1.3 ps (register
block), and every unit passed. Every unit of releases 1.1 and 1.0 passed as
well.

Paths from an input port to an output port
------------------------------------------

Every unit but the register block has paths from an input port to an output
port that pass no register. The summary of ``make pnr`` lists them, and the
pairs of each unit are in ``6_unit.rpt``. The figures below come from the
runs of Routed results, and the slacks are the worst over the pairs of
the unit.

========  ==========  ======  ========  =======  ==============================================
unit      port pairs  groups  setup WC  hold BC  inputs and outputs
========  ==========  ======  ========  =======  ==============================================
ingress   15          7       +704.8    +40.6    ``inj``, ``out_ready``, ``frame.flush`` and
                                                 ``seq`` controls to ``inj_done``, ``rst`` to
                                                 ``s_axis_tready``
hdr       13          4       +166.2    +77.9    ``cfg``, ``inj``, ``frame.flush`` and
                                                 ``out_ready`` to ``inj_done``
frontend  10          2       +414.1    +92.2    ``inj``, ``out_ready`` to ``inj_done``
shading   15          7       +400.4    +46.4    ``inj``, ``rst`` and the table handshake to
                                                 ``inj_done``, ``rst`` and ``tbl_table_ready``
                                                 to ``tbl_ready``
tone      1,414       17      +225.0    +52.9    ``cfg``, ``geom``, ``rst``,
                                                 ``seq_test_start`` and ``seq_test_end`` to
                                                 ``frame.idle``, ``seq_grid_valid`` and
                                                 ``seq_grid_frame``, ``inj`` and ``out_ready``
                                                 to ``inj_done``
green     12          4       +582.3    +48.9    ``inj``, ``out_ready`` to ``inj_done``,
                                                 ``rst`` to ``in_ready`` and ``out_valid``
cdiff     11          3       +275.8    +77.9    ``inj`` to ``inj_done``, ``rst`` to
                                                 ``in_ready`` and ``out_valid``
color     13          5       +521.4    +57.3    ``inj``, the table handshake and both
                                                 ``out_ready`` to ``inj_done``
stats     38          4       +269.5    +48.9    ``cfg``, ``geom``, ``inj`` and ``frame.flush``
                                                 to ``inj_done``
dma       104         9       +403.7    +61.7    ``inj`` and ``stats.rd_error`` to
                                                 ``inj_done``, ``desc.desc_valid`` and
                                                 ``desc.status_tag`` to ``desc.status_ready``,
                                                 ``rst`` to ``m_axi_bready``,
                                                 ``desc.desc_valid`` to the reference CRCs
                                                 and answered-row counts of ``tnr``
tnr       20          7       +431.1    +37.0    ``inj`` and both ``out_ready`` to
                                                 ``inj_done``, ``frame.flush`` to both
                                                 ``in_ready``, ``rst`` to ``m_axi_arvalid``
                                                 and ``m_axi_rready``
regs      0           0       \-        \-
safety    1,529       72      +213.6    +7.0     unit idle flags, ``ctl.hold``,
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

``make gatesim`` on the netlist of the synthesis run on this tree (see
Measured results, whose 19.7 ps miss does not bear on a run without cell
delays) passed both testbenches. The times are those of the simulator with
five threads:

================================  ===================================================
testbench                         result
================================  ===================================================
``klt_gate_reset_tb``             pass in 2 s, every control output known in the
                                  8 cycles after release, and already at the end
                                  of the 16 reset cycles
``top_frames_nv12``               pass in 40 s, 4 records good and none aborted, 138
                                  bursts with at most 15 outstanding, 16,700 cycles,
                                  no check failed
================================  ===================================================

The netlist of the run that aims at 80% of the period passed both as well,
``top_frames_nv12`` in 74 s with the default two threads, with the same
4 good records, 138 bursts and 16,700 cycles.

On release 1.0 the same run passed both, ``top_frames_nv12`` in 38 s with
at most 14 bursts outstanding and 17,364 cycles, and on releases 1.1
(commit 557dad7) and 1.2 (commit 0efc0c7, 17,873 cycles) it passed both as
well.

The simulator runs the netlist without cell delays, so this shows the
function of the netlist and says nothing about its timing.

