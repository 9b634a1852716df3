# Kloten-ISP

Kloten-ISP is an image signal processor for the front camera of an ADAS SoC,
delivered as a SystemVerilog IP block. It takes 12-bit companded Bayer
pixels from a CSI-2 receiver at two pixels per clock, reconstructs colour
with an edge-directed, colour-difference demosaic, and writes NV12 or P010
planes, a statistics block and a per-frame metadata record to memory over
AXI4. Everything runs
on one 333 MHz clock. Every line buffer, FIFO, table and configuration
register carries SECDED, faults are reported on a dual-rail pair, and the
block recovers at frame level without a reset.

Release 1.1, the staggered multi-exposure HDR merge on top of release 1.0,
is commit `557dad7`. Release 1.2 adds the second feature of the later work,
local tone mapping, built, wired in and tested at the top level, and is
commit `d1e3e7c`. Its closure checks pass: the full-rate runs, the precision
target, the proofs, coverage, the mutants, synthesis, the layout of every
unit and the gate-level run, as the rows below give. The runs of synthesis,
the layout, the gate-level run and the full-rate runs were made on the
design files of commit `0efc0c7`, which are those of release 1.2 but for two
fault-bit and four injection-target names that the package gained for the
noise filter and that no unit of the block uses. The continuous-integration
run of release 1.2 passed on a clean clone in 15 min 7 s (906 s) on 8 cores
and in 57 min 19 s (3,438 s) on two cores.

This tree adds the third feature of the later work, temporal noise
reduction, built, wired in between the colour unit and the DMA, specified
and tested at the top level. Every unit of this tree is laid out with
positive slack at both corners, each routed netlist is proved equal to its
RTL, synthesis of the whole block meets the clock, and the netlist of the
whole block passes the gate-level run. It is not a release, because no
full-rate run sends frames with the filter on. The weaknesses that remain, and what is
not yet built, are in `doc/known_issues.rst`. None of them is a known data
corruption, hang or record that describes a damaged frame as good.

```
 s_axis ──> ingress ──> hdr ──> frontend ──> shading ──> tone ──> green ──> cdiff ──┬──> color ──> tnr ──> dma ──> m_axi (AW, W, B)
 (tdest)    (elastic    (stagger (decompand,  (lens grid,  (zone    (edge-    (R-G, B-G │   (CCM,      (motion,  (NV12/P010,
             buffer,     store,   black level, white       grid,    directed  two-pass  │    gamma,     weights,  CRC-32,
             checks per  exposure defects)     balance)    quad     green)    rebuild)  │    BT.709,    blend)    statistics
             exposure,   merge)                            gains,                       │    4:2:0)     ^         block,
             test frame)                                   compress)                    │               │         records)
                                                                                        │     fetch <── m_axi (AR, R)
                                                                                        └──> stats ──> dma
                                                                                           (zones, histogram,
                                                                                            flop and RAM banks)
 APB ──> regs (working, backup, reserve and shadow sets, tables, scrub, lock, injection)
         safety (sequencer, frame abort, recovery, fault collector, watchdog,
                 progress timeout, triple frame counter) ──> fault_p/fault_n, irq
```

## Features

* Input: AXI4-Stream at two 12-bit pixels a beat, a 1,024-pair elastic
  buffer with SECDED, checks of line length, line count and SOF and end of
  line order at the buffer output, frame abort of malformed frames, a
  stopped state after reset, and a known-answer test frame (colour bars,
  ramp, LFSR or checker) generated on a host command in place of the
  sensor.
* Staggered HDR merge: two or three exposures of one frame, interleaved
  line by line on `s_axis_tdest`, checked per exposure and against the
  stagger rules per word at the buffer output, held in a stagger store of
  four 16,384-word SECDED banks (exposure 0 up to 32 lines ahead of the last
  exposure with two exposures and 14 with three at 3,840 pixels), and merged
  in line into one 20-bit linear frame: per-exposure black level, exposure
  ratios up to 256, a blend weight from the quad's level so the four
  colours of a quad share one mix, and a clipped longer sample as a lower
  bound. Only an exposure-0 SOF starts a frame, the record states the
  exposure count, and the test frame sends staggered exposures too.
* Front end: 16-knee PWL decompanding to 20 bits, per-phase black level,
  defect correction from the eight same-colour neighbours of a 5x5 window.
* Shading and gain: a 33x33 lens-shading grid per Bayer channel, bilinear at
  two pixels per clock, and white balance, out at 20 bits.
* Local tone mapping: each 2x2 quad gets its own gain from a grid of up to
  32 x 18 zones built from the previous frame. The quad's luma and its
  logarithm to 1/16,384 stop, zone means from host-programmed reciprocals,
  a 33-node target curve with boost and cut limits and a temporal blend
  held to 1/4,096 stop, two SECDED grid banks swapped by the unit's own
  pass, and a joint bilateral interpolation of the four surrounding nodes
  (bilinear spatial weights, an interpolated 17-entry range table, a
  reciprocal refined by a Newton-Raphson step, no divide). The gain, from
  1/16 to 16, multiplies the quad's pixels behind a one-row SECDED line
  buffer, and the 16-knee PWL compression to 14 bits follows. At strength
  0 every gain is exactly 1.0. Each record names the frame whose pass
  built the grid that mapped it, and the test-frame sequence sends a
  second frame mapped with the first one's grid.
* Demosaic after the thesis "Effective color-difference-based interpolation
  algorithm for CFA images demosaicking", Chapter 3: edge-directed green
  with the five cases and run-time R, T1, T2 and De, then the diagonal and
  the axial colour-difference passes and the R and B rebuild. Weights use a
  pipelined 10-bit reciprocal; nothing divides. The reconstructed equations
  and every decision on the garbled thesis text are in `doc/demosaic.rst`.
* Colour: signed 3x3 matrix with saturation, a 1,024-entry interpolated
  gamma LUT held in six active copies, BT.709 at 10 bits in full or limited
  range, 4:2:0 chroma.
* Statistics: a 16x12 grid of zone sums of R, G and B with clipped-pixel
  counts and a 256-bin luma histogram, at two pixels per clock without
  stalling the stream. Zone rows go into two SECDED RAM banks. The histogram
  is counted in one bank of flops with two parity bits a bin, checked at
  each update and at the end of the frame, when it moves into a SECDED RAM
  bank that the DMA writes out with the zones.
* DMA: NV12 or P010 per frame, zlib-compatible CRC-32 of each plane and of
  the statistics block, a hardware check of a test frame's CRCs against
  expected values, bursts
  of at most 16 beats that never cross 4 KB or a row end, at most 16
  outstanding, a descriptor per granted frame and exactly one metadata
  record per frame, issued after every earlier response, with a clean abort
  on SLVERR or DECERR and a response timeout. Every corrected error is
  counted once, in the record of the frame whose data it was, and a
  double-bit error in a DMA FIFO aborts the frame that owns the word. A
  damaged burst, W order or response order queue entry aborts every frame
  held in the DMA, and every burst already issued still gets exactly its
  beats, taken from a SECDED ledger of the issued bursts.
* Registers: APB4 with registered read data, response and control
  outputs; working and backup sets in SECDED single-port RAM, reserve and
  shadow sets in flops, an all-or-nothing commit whose stage pass runs at
  once and whose apply pass waits for a frame boundary, table
  staging and backup copies in RAM banks, continuous scrubbing with repair
  from the other copy, and a lock that acts once committed.
* Temporal noise reduction between the colour unit and the DMA: the DMA
  alternates between two sets of plane bases by frame count parity, and a
  fetch engine reads the previous output frame back over the AXI4 read
  channels of the memory port (a registered R port, bursts of at most 16
  beats cut at 4 KB and row ends, at most 16 outstanding, room reserved so
  that RREADY stays high, each reference row read only once the DMA counts
  it as answered OKAY, SECDED reference FIFOs, the CRC-32 of each reference
  plane checked against the CRC the DMA computed when it wrote it, a quiet
  wait after reset and after a misplaced RLAST). The filter blends every Y,
  Cb and Cr sample with its reference by a weight from two interpolated
  17-entry tables over the 3x3 motion, behind a one-row SECDED line buffer,
  two pairs a clock. The sequencer decides at each grant whether the
  previous frame is a usable reference, the record states whether a
  reference was used and whether it failed its CRC, read errors abort the
  frame, and a test sequence with the filter on filters its second frame
  against the first. With the enable clear, or without a usable reference,
  frames pass through bit for bit (`doc/tnr.rst`, and the interface
  specification's section on temporal noise reduction).
* Memories: every array over 4,096 bits sits in the platform's single-port
  RAM macro and tiling of least area (halo included), and every FIFO above
  that size, the elastic buffer included, runs one push and one pop a cycle
  on one single-port RAM with two entries a word. The memory map of every
  array is in `doc/internal.rst`.
* Safety: run-state sequencer and grant, frame abort, recovery without
  reset, a fault collector with masks to the dual-rail pair and to the
  interrupt, a window watchdog, a frame-progress timeout, triple frame
  counters with a majority vote, duplicated line counters and exposure line
  counters, and fault injection into every checked store (registers, table
  staging and active copies, the elastic buffer, the stagger store banks,
  every line buffer, the tone grid banks, the chroma row, the DMA FIFOs, queues and issued burst
  ledger, the statistics zone, histogram and histogram RAM banks, and the
  noise filter's line buffer, chroma row and reference FIFOs), the
  counters and the timeouts. An injection armed past the target's codeword
  or past the counter's width ends in PSLVERR.

## Running the checks

The project needs the simulator, synthesis, the router, the equivalence
checker, Verilator 5.052, slang, Verible, SymbiYosys with Yosys and eqy,
Python 3.11 with NumPy, and GNU make. The commands that name the commercial tools are
in `tools/` (see `tools/README.rst`).

| command | what it does |
|---|---|
| `make check` | the continuous-integration set: `lint`, `test`, `elab`, `formal`, `cpsnr`, `mutants` and `coverage`, side by side (`scripts/check.sh`); `.ci/run` runs this. On a clean clone of this tree with an empty HOME, `.ci/run` took 16 min 1 s on 8 cores (961 s for `make check`), inside the half-hour aim; it was not run on two cores (see `doc/known_issues.rst`); release 1.2 took 15 min 7 s on 8 cores and 57 min 19 s pinned to two cores; the stage table is below |
| `make full` | the tests of full-size frames, outside CI (`dv/lists/*.full`): `tone_top_most_zones`, 3840x144 and 3840x2160 tone frames with 32 x 18 zones (98 s on this tree, one run on one core) |
| `make lint` | Verilator `-Wall` and slang on the shipped design, waivers with reasons in `rtl/lint_waivers.vlt`, and a Verible format check of every tracked SystemVerilog file |
| `make test` | every unit and top-level test of `dv/lists/*.tests` in the simulator, assertions on; `make test T=regex` runs a subset |
| `make elab` | synthesis reads the whole design and refuses latches, loops, undriven and multiply driven nets |
| `make formal` | the SymbiYosys proofs of `formal/proofs.list` |
| `make mutants` | the drawn one-line faults of `dv/mutants/mutants.tsv` (deliberate test bugs), each applied to a copy and run against its test |
| `make cpsnr` | the CPSNR table of the demosaic on the synthetic image set |
| `make coverage` | line and branch coverage with Verilator, over every test but those that `dv/coverage/left_out.txt` names because the others reach all their points; `COV_ALL=1` runs every test, and `scripts/coverage_pick.py` then chooses that list again (`doc/coverage.rst`) |
| `make tnr-psnr` | the noise filter's luma and chroma PSNR against the clean scene with the filter on and off, and the mean luma level, per scene in NV12 and P010 (figures, not targets; 5 s) |
| `make perf` | full-rate 3840x2160 runs in 4400x2250 timing: two frames in P010 and two in NV12, two frames each with two and with three staggered exposures, and two frames each with tone mapping at full strength with one, two and three exposures (outside CI; on this tree 239 s of vectors, then the seven runs three at a time in 791 s) |
| `make synth` | full-size synthesis and timing at the slow corner, and a check that every port has a minimum and a maximum delay and every endpoint is timed (outside CI; 84 s on 8 threads) |
| `make pnr` | place and route of each unit on ASAP7 at the slow and fast corners, the same check of each unit's port delays and endpoints, an equivalence check of each routed netlist against its RTL, and then the checks of `make gatesim` on the netlist of `make synth`, which you run first (outside CI; a run leaves about 21 GB in `build/pnr/`) |
| `make size U=unit` | cells, registers and RAM macros by module of one unit, synthesized without timing (outside CI) |
| `make gatesim` | the netlist of `make synth` in the simulator: reset from an unknown state and one top-level test (outside CI) |

Place and route runs unit by unit: each of the thirteen units (the noise
filter included) is synthesized, placed and routed on its own from one configuration and one constraint file
(`syn/pnr/`), and paths between units are timed only against the port
budget of each side. The whole block is timed in `make synth` (see
`doc/timing.rst`).

## Measured results

Each figure names the make target that measured it. The targets are the
requirements' figures and those of the architecture's feature sections. The
rows of `make perf`, `make full`, `make synth`, `make pnr`, `make size`
and `make gatesim` were measured on the design files of this tree, where
the noise filter is in the block with its enable clear in the full-rate
runs, which send no frame with the filter on (see `doc/known_issues.rst`).
`make precision` and `make tnr-psnr` run the model alone.

| figure | measured | target | make target |
|---|---|---|---|
| unit, model, top-level, HDR, tone, noise filter, fault, campaign, review and record tests | 445 of 446 pass; `top_sustained_minimum_blanking` fails as listed, below the specification's minimum blanking; `tone_top_most_zones` runs in `make full` | all pass | `make test` |
| staggered HDR frames against the model | bit-exact with two and three exposures at 64 and 3,840 pixels, at offsets of one line, mid-range and the store's limit, with the blend band and clipped areas; each HDR malformation flagged with exactly one aborted record and the next frame bit-exact; 8 random seeds of 6 to 10 frames with random malformations | bit-exact | `make test` (`top_hdr_*`, `hdr_fault_*`) |
| full rate, 3840x2160 in 4400x2250 timing, AWREADY and WREADY low on 25% of cycles, BRESP 300 cycles after the last beat, statistics on, a commit between the frames | no input overflow and record CRCs equal to the model's, in P010 and in NV12; elastic buffer peak 45 of 1,024 pairs, Y FIFO 26 and UV FIFO 26 of 256 words (P010), 16 of 16 bursts outstanding | no input overflow | `make perf` |
| full rate with staggered HDR, every 3840x2160 exposure in the same line timing, two exposures 32 lines apart and three 7 and 14 lines apart, memory load, statistics and commit as above | no input overflow and record CRCs equal to the model's, with two and with three exposures; elastic buffer peak 45 of 1,024 pairs, Y FIFO 27 and UV FIFO 25 of 256 words (two exposures), 16 of 16 bursts outstanding | no input overflow | `make perf` |
| full rate with tone mapping at full strength, 32 x 18 zones of 60 x 60 quads, one, two and three 3840x2160 exposures in the line timing above, memory load, statistics and commit as above | no input overflow and record CRCs equal to the model's with one, two and three exposures, the second frame mapped with the first one's grid (log gains from -2.0 to +2.5 stops); elastic buffer peak 45 of 1,024 pairs, Y FIFO 26 and UV FIFO 25 of 256 words (one exposure), 16 of 16 bursts outstanding | no input overflow | `make perf` |
| tone-mapped frames against the model | bit-exact over runs of six frames at full strength with one, two and three exposures, NV12 and P010, alpha 1, 8 and 16, on the tone and HDR scenes; zone grids from 64x16 with 4-quad zones to 32 x 18 zones at 3,840 pixels, with remainders and changes by commit; back-to-back 64x16 frames at the new minimum blanking with no idle cycles between lines; the two-frame test sequence; strength 0 giving the release frames; every record's grid checked against the swap rule | bit-exact | `make test` (`tone_top_*`, `tone_*`) |
| tone grid lineage through faults | SLVERR on a plane's last burst with 1-, 300- and 1,000-cycle responses, downstream double-bit errors near a frame's end, a malformed frame, a forced timeout, stop and start, `START` written from a frame's last beat to its end while it drains, with nothing in flight, and in the drain of a test pair's first frame: every record names a grid that the swap rule allows and every later frame is bit-exact | bit-exact | `make test` (`tone_fault_*`) |
| quad log gains, fixed point against floating point | mean at most 0.349/256 stop and worst at most 1.733/256 stop over the HDR scenes, a window scene at the 4-stop limit and a static scene after 120 frames at alpha 1 | mean within 1/256, worst within 1/32 stop | `make precision` |
| line one pixel short followed at once by SOF, 3840 wide, commit pending | only the malformed frame lost, elastic buffer peak 285 of 1,024 pairs | no overflow | `make test` (`top_wide_short_line_commit`) |
| a commit at every frame end, minimum blanking, 1,008 to 512 pixels, with one register and with a gamma word changed per commit | no overflow, every grant 8 cycles after its SOF, every frame bit-exact, elastic buffer peak 45 of 1,024 pairs | no overflow | `make test` (`top_commit_every_frame`, `_gamma`) |
| pixel pairs per clock | 1, with at most 2 bubble cycles a line in each unit and 41 cycles at the start of a frame in shading | 1 | `make test` (unit tests) |
| fixed-point against floating-point demosaic, CPSNR | -0.001 dB on average, -0.009 dB worst image | within 0.1 dB | `make cpsnr` |
| demosaic CPSNR on the synthetic set (average) | BI 18.99 dB, ECI 24.94 dB, this design 33.97 dB | none | `make cpsnr` |
| noise filter frames against the model | bit-exact over runs of six to twelve frames with alternation, 300-cycle reads and 25% ARREADY and RVALID drops: a static noisy ramp, a moving colour edge and a moving fence, each in NV12 and P010 with a format change; a geometry change and an enable change inside a run; alternation and the enable switched on in one commit at an even and an odd frame; 64x16 frames at the minimum blanking; reads that wait for write answers (81 reads with 1,000-cycle write responses); two test sequences whose second frames are filtered against the first; with the enable clear every earlier test gives its earlier frames | bit-exact | `make test` (`tnr_top_*`) |
| noise filter faults, frame behind the second SOF | SLVERR and DECERR on the first and last reference burst of each plane, a write error on the reference frame's last burst after the next frame started with fast and 300-cycle responses, RLAST early and late, a stray beat, a reset and a recovery with reads outstanding, an overdue read, an address held past the response limit, a changed reference byte in each plane (REF_CRC, reference failed, next frame without reference), a stray beat in the first cycle after reset, and single and double flips in targets 30 to 33: each with its record and fault, and the later frames bit-exact | bit-exact | `make test` (`tnr_fault_*`, `campaign_inject_3*`) |
| noise filter PSNR, 128x32, frames 2 to 8 | luma PSNR with the filter off and on: static 39.26 / 42.75 dB (NV12), 39.36 / 43.38 dB (P010); moving edge 38.25 / 38.78 dB, 38.38 / 39.10 dB; moving fence 39.07 / 39.58 dB, 39.16 / 39.70 dB. Mean luma of the static scene: 512.28 clean, 513.35 with the filter in NV12 (the dead zone's bias), 511.67 in P010 | none (figures) | `make tnr-psnr` |
| uncorrectable error to fault pair | 2 cycles from a line-buffer decoder report; 5 cycles after the R beat of a flipped noise filter reference FIFO entry (checked within 8 cycles of it); at most 5 cycles after the latest documented read of the flipped word over every pipeline injection target, the stagger store banks included; 11 cycles after the SOF of the frame that loads a flipped tone grid node, which it reads within 22 cycles of that SOF (design: 4 cycles after the read); 2 cycles after the word ahead of a flipped Y or UV FIFO word leaves on W; at most 14 cycles for a DMA queue or ledger entry and for a histogram bin, each after the earliest port event at which the entry or bin can be read | 16 | `make test` (`fault_linebuf_double`, `campaign_inject_*`, `hdr_fault_bank_*`, `record_fifo_double_*`) |
| SLVERR to fault pair | 3 cycles | 16 | `make test` (`top_fault_latency`) |
| second SOF after a single fault bit-exact, no reset | a single and a double flip in each of the 34 injection targets (the DMA queues and ledger also with two frames held in the DMA, the stagger store banks with staggered frames, the tone grid banks with the grid lost after a double flip), an upset of each of the six exposure line counter copies, and a double flip in the Y, UV and statistics FIFOs of a frame that has left the pixel units, recovery without reset | bit-exact | `make test` (`campaign_inject_*`, `hdr_fault_*`, `record_fifo_double_*`) |
| corrections counted once, in the owning frame's record | records add up to `CORR_COUNT`, each correction in the record that the interface specification names | exact | `make test` (`record_corrections`, `dma_ecc_split`) |
| commit passes (212 register slots) | stage pass 279 to 280 cycles from `COMMIT`; apply pass 279 cycles from the idle pipeline, 288 to 291 with back-to-back host reads | none (elastic buffer budget) | `make test` (`regs_directed`) |
| proofs | 17 of 17 pass in `make formal` beside other runs, among them the stagger store order, the input checker's stagger rules, the exposure counter copies, the tone grid's bank ownership and swap rule, the tone line buffer's order at 64-pixel lines, the noise filter fetch engine's read order and read beats and the noise filter line buffer's order by k-induction at 64-pixel lines; the DMA's bounded at the depths its document states | all pass | `make formal` |
| mutants | 40 rows, all run on this tree, 39 drawn (3 of them in the merge unit, 3 in the tone unit and 3 in the noise filter unit) and one planted fault in the tone unit's gain path: 37 killed, 1 proved equivalent by eqy, 2 waived with reasons | all killed or proved equivalent, at most two waived | `make mutants` |
| line and branch coverage of the RTL, the noise filter included | 99.7% of lines (3,592 of 3,602), 98.9% of branches (2,117 of 2,140), every cover point hit (292 of 292, counted per instance where a checker is bound several times, one FIFO instance excluded with its reason), over the 70 runs that `dv/coverage/left_out.txt` leaves; the list was chosen on this tree from a run of the 157 tests that the earlier list kept, which reached the same points (see the known issues) | 90% | `make coverage` |
| continuous-integration run on a clean clone with an empty HOME | 16 min 1 s on 8 cores (`make check` 961 s, 7,091 s of processor time), every stage passed, not run on two cores; release 1.2: 15 min 7 s (906 s) on 8 cores, 57 min 19 s (3,438 s) pinned to two cores; per stage below | 30 min (aim) | `.ci/run` (`make check`) |
| register block size, synthesized alone without timing | 159,151 cells and 23,186 registers with 168 RAM macros (212 register slots) | none | `make size U=regs` |
| noise filter size, synthesized alone without timing | 29,678 cells, 5,085 registers and 96 RAM macros | none | `make size U=tnr` |
| tone unit size, synthesized alone without timing | 74,063 cells, 15,111 registers and 40 RAM macros | none | `make size U=tone` |
| statistics unit size, synthesized alone without timing | 68,534 cells, 13,950 registers and 17 RAM macros, with the histogram counted in one bank of flops and moved into a RAM bank | none | `make size U=stats` |
| worst setup slack, slow corner, 3.0 ns | +449.4 ps with an ideal clock and +647 ps by the layout estimate, 544,537 cells, with synthesis aiming at 80% of the period; every port with both delays and every endpoint timed; no port-to-port path apart from the untimed assertion of `rst_n`; the same tree aimed at the full period: +50.5 ps and +3 ps (see `doc/known_issues.rst`) | no negative slack | `make synth` |
| routed units, setup at WC and hold at BC, 3.0 ns | all thirteen units in one plain run on a clean clone: every net routed with no open, no DRC violation, positive slack at both corners (worst +106.8 ps setup in the tone unit, +6.0 ps hold in the noise filter), every port with both delays, every endpoint timed and the 3.0 ns clock checked, each routed netlist proved equal to its RTL, then the gate-level checks; 1,300 s with four threads a unit on 8 cores | all pass | `make pnr` |
| gate-level top-level test and reset from X | pass on the netlist of `make synth` of this tree: every control output known in reset and in the 8 cycles after it, and `top_frames_nv12` with 4 good records, 138 bursts and 16,700 cycles | pass | `make gatesim` |

The stages of `make check` in the runs above, each timed in a subshell of
its own (wall and processor time in seconds, the processor time being user
and system time):

| stage | this tree, 8 cores, wall | this tree, 8 cores, CPU | release 1.2, 8 cores, wall | release 1.2, 8 cores, CPU | release 1.2, two cores, wall | release 1.2, two cores, CPU |
|---|---|---|---|---|---|---|
| generate | 55 | 53 | 40 | 44 | 161 | 44 |
| lint | 246 | 60 | 253 | 63 | 360 | 63 |
| test | 415 | 2,375 | 406 | 1,711 | 1,674 | 1,663 |
| elab | 3 | 1 | 1 | 1 | 5 | 1 |
| formal | 433 | 1,091 | 534 | 1,682 | 1,859 | 1,571 |
| cpsnr | 14 | 4 | 16 | 4 | 31 | 6 |
| mutants | 128 | 246 | 167 | 270 | 191 | 255 |
| coverage | 906 | 3,261 | 866 | 3,107 | 3,277 | 3,030 |
| `make check` | 961 | 7,091 | 906 | 6,883 | 3,438 | 6,632 |

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one folder a unit, `klt_isp.sv` the top; `klt_isp.f` is the shipped file list, `klt_isp_sim.f` adds the RAM macro models, `klt_isp_chk.f` the bound checkers |
| `dv/` | reference model (`model/`), image and HDR scene generators (`gen/`) and their committed small cases (`tests/cases/`), top-level harness and testbenches (`tb/`, `top/`, `fault/`), unit testbenches (`unit/`), gate-level runs (`gate/`), test lists (`lists/`), mutant table (`mutants/`) |
| `formal/` | proof harnesses and SymbiYosys jobs |
| `doc/` | the specification: `interface.rst` (ports and registers), `internal.rst`, one document a unit, `design_review.rst`, `verification.rst`, `coverage.rst`, `timing.rst`, `known_issues.rst` |
| `syn/` | timing constraints, and the layout configuration and unit wrappers (`pnr/`) |
| `sw/` | the C register header |
| `tools/` | the bindings of the simulator, synthesis, the router and the equivalence checker |

## Known issues

See `doc/known_issues.rst`.
