Internal interfaces
===================

The units of Kloten-ISP form one chain of stall pipelines. This document
gives the interfaces between them, so that each unit can be built and tested
alone. Types and widths come from ``klt_pkg``.

Units and their ports
---------------------

Every unit has ``clk`` and the active-high synchronous ``rst`` that the reset
synchronizer derives from ``rst_n``. Configuration arrives as the decoded
committed set: ``geom`` (``geom_cfg_t``) for every pixel unit and the DMA,
and the unit's own ``cfg`` struct. Both change only at a frame grant, while
the unit is idle.

==============  ==================================================================
module          ports beyond clk, rst, geom and cfg
==============  ==================================================================
klt_ingress     flat s_axis_* ports (``s_axis_tdest`` included), ``seq``
                (klt_seq_if.ingress), ``frame`` (klt_frame_if.unit), ``out``
                (klt_exp_if.src, 12-bit lanes and exposure index), ``fault``
                (klt_fault_if.src)
klt_hdr         ``frame``, ``in`` (klt_exp_if.snk, 12-bit lanes and exposure
                index), ``out`` (20-bit lanes), ``lines`` (klt_lines_if.src),
                ``fault``
klt_frontend    ``frame``, ``in`` (20-bit lanes), ``out`` (20-bit lanes),
                ``fault``
klt_shading     ``frame``, ``tbl`` (klt_tbl_if.slave, 8 lanes, 9-bit address,
                30-bit words), ``in`` (20-bit), ``out`` (20-bit), ``fault``
klt_tone        ``frame``, ``seq`` (klt_tone_if.unit), ``in`` (20-bit), ``out``
                (14-bit), ``fault``
klt_green       ``frame``, ``in`` (14-bit), ``out`` (28-bit lanes: [13:0]
                sample, [27:14] green), ``fault``
klt_cdiff       ``frame``, ``in`` (28-bit), ``out`` (42-bit lanes: [13:0] R,
                [27:14] G, [41:28] B), ``fault``
klt_color       ``frame``, ``tbl`` (klt_tbl_if.slave, 2 lanes, 8-bit address,
                24-bit words), ``in`` (42-bit), ``y_out`` (10-bit lanes, two
                lumas), ``uv_out`` (10-bit lanes, [0] Cb, [1] Cr), ``fault``
klt_stats       ``frame``, ``in`` (klt_pix_if.mon on the 42-bit stream from
                cdiff to colour), ``frame_done`` (in), ``rd``
                (klt_stats_if.stats), ``fault``
klt_dma         ``frame``, ``desc`` (klt_desc_if.dma), ``y_in``, ``uv_in``,
                ``stats`` (klt_stats_if.dma), flat m_axi_* ports, ``fault``
klt_regs        flat APB ports, ``cfg_out`` (cfg_t), ``shd_tbl`` and
                ``gam_tbl`` (klt_tbl_if.master), ``ctl`` (klt_ctl_if.regs),
                ``fault``, ``inj`` (``inj_req_t`` out), ``inj_done`` (in)
klt_safety      ``seq`` (klt_seq_if.ctrl), ``desc`` (klt_desc_if.ctrl),
                ``ctl`` (klt_ctl_if.safety), ``lines`` (klt_lines_if.mon),
                ``flush``, ``unit_idle``
                ([PIPE_UNITS-1:0]), ``unit_fault``
                ([FAULT_UNITS-1:0][FAULT_W-1:0]), ``unit_corrected``
                ([FAULT_UNITS-1:0][CORR_W-1:0]), ``frame_done`` (out),
                ``fault_p``, ``fault_n``, ``irq``
==============  ==================================================================

Every unit that holds a protected RAM (ingress, merge unit, frontend,
shading, tone, green, cdiff, colour, statistics and DMA) also has ``inj`` (``inj_req_t`` in) and
``inj_done`` (out), see `Fault injection`_.

``flush`` of ``klt_safety`` goes to the pixel units behind the ingress and to
the statistics unit only.
The ingress takes ``seq.drop`` and ``seq.restart`` and the DMA takes
``desc.abort``, so the ``flush`` of their ``frame`` ports is tied low; a
flush there would empty the elastic buffer or lose the record of an aborted
frame. ``klt_ctl_if`` between the register block and the safety manager is
described in :doc:`regs`.

Pixel stream
------------

``klt_pix_if`` carries one pixel pair per transfer (``valid`` and ``ready``
both high). ``data[0]`` is the left pixel. ``sof`` marks the first pair of a
frame and ``eol`` the last pair of a line. A producer holds ``valid``,
``sof``, ``eol`` and ``data`` stable until ``ready``. A consumer may drop
``ready`` at any time; each unit places a skid buffer at its input so that
``ready`` comes from a register.

Every unit produces exactly one output pair per input pair of a well-formed
frame, in raster order, with the same ``sof`` and ``eol`` positions. A unit
with a window of horizontal reach ``r`` pixels emits the last pairs of a line
in at most two cycles after it has taken ``eol``, from mirrored columns. A
unit with a vertical reach of ``v`` rows emits its last ``v`` rows after the
frame's last input row from its own mirrored rows, without further input.
Units count rows and columns from ``sof``, ``eol`` and ``geom``.

Mirroring reflects about the edge pixel: column -1 is column 1, column W is
column W-2, row -1 is row 1 and row H is row H-2, so the Bayer phase is kept.

Frame control
-------------

``klt_frame_if`` connects the sequencer with every pixel unit and the DMA.
``flush`` is a one-cycle pulse. It returns the unit to its state after reset
except for configuration: every valid bit, counter and line-buffer flag is
cleared and the unit's ``in.ready`` may be high in the next cycle. ``idle``
is high while the unit holds no pair of a frame and will emit none, that is
after it has emitted the last pair of the frame or after a flush.
The merge unit's ``idle`` is high whenever no accepted beat is in its skid
buffer or pipeline, so it can be high between lines of a frame while the
stagger store holds lines of the longer exposures. The input checker keeps
its own ``idle`` low until the frame's last exposure has ended, so the grant
still waits for the whole frame.

Faults
------

``klt_fault_if`` reports in every cycle ``corrected``, the number of
single-bit errors corrected in that cycle (saturating at 15), and ``fault``,
a vector of one-cycle pulses at the bit positions of ``fault_e``. A unit
raises ``FLT_ECC_DATA`` for a double-bit error in its line buffers or FIFOs
and ``FLT_ECC_CONFIG`` for one in its active table. A double-bit error never
changes the unit's data path beyond the frame in flight: the recovery that
follows flushes it.

Fault injection
---------------

The register block drives ``inj`` (``inj_req_t``: ``arm``, ``double_flip``,
``target``, ``bit_index``) to every unit from ``INJ_CTRL`` while an
injection of kind 0 or 1 is armed for a target above 2, and clears ``arm``
in the cycle after any unit pulses ``inj_done`` (the pulses are ORed in
``klt_isp``). A unit compares ``target`` with the ``inj_target_e`` values of
its stores. On the next write into a matching store it XORs the flip into
the codeword at the encoder output (the ``inject`` port of ``klt_linebuf``
and ``klt_fifo``) and pulses ``inj_done`` for one cycle. A unit flips at most
one word per arming: it keeps a spent flag from its flip until ``arm`` falls,
so a request that stays high for a few cycles after the flip is not applied
twice. The shared logic is ``klt_inj_mask``.

Table port
----------

``klt_tbl_if`` is driven by the register block. It writes and reads the
active copy of a table held in a unit, one word per lane per transfer, at the
same word address in every lane. A transfer happens in a cycle with
``valid`` and ``ready`` high. Reads return ``rdata`` (decoded) with
``rvalid`` exactly two cycles after the transfer, with ``rerror`` set for a
lane whose word had a double-bit error. The register block drives the port
only while the unit is idle (during the apply pass of a commit, the
hardware pass after reset and recovery). ``table_ready`` is high while the active copy holds a
complete, committed table; while it is low the unit holds the first pair of a
frame at its input.

Shading grid words are 30 bits (two 15-bit gains, the lower address in
[14:0]). Lane ``2c + h`` holds channel ``c`` (R, Gr, Gb, B) words ``273h +
a``: address ``a`` of lane ``2c`` is host word ``w = a`` and of lane
``2c + 1`` is ``w = 273 + a``, for ``w`` up to 544. Gamma words are 24 bits
(two 12-bit entries, the lower entry in [11:0]); lane ``l`` carries word
``w = 2a + l`` for addresses 0 to 255 in ascending order during a copy.

Sequencer and ingress
---------------------

``klt_seq_if`` gates frames into the pipeline.

===============  =========  ========================================================
signal           direction  meaning
===============  =========  ========================================================
run              to unit    high while started; when low the ingress drops input
                            at its input without faults
grant            to unit    one-cycle pulse: the SOF waiting at the buffer head may
                            enter the pipeline
restart          to unit    one-cycle pulse (recovery): empty the elastic buffer and
                            wait for the first SOF that arrives at the input after
                            it
test_end         to unit    one-cycle pulse: the test frame has ended in the
                            pipeline (status record pushed, aborted or not);
                            the ingress may then take the next sensor SOF
drop             to unit    one-cycle pulse (frame abort from outside the ingress):
                            drop beats of the frame in flight up to the next SOF in
                            the buffer
count_load       to unit    one-cycle pulse: load ``count_value`` into the primary
                            frame counter
test_start       to unit    one-cycle pulse: empty the elastic buffer and feed it
                            with one test frame in place of the sensor
sof_waiting      from unit  a SOF is held at the buffer head
frame_start      from unit  pulse when the granted SOF leaves the buffer
frame_end        from unit  pulse when the last beat of a well-formed frame has
                            passed the checks
frame_abort      from unit  pulse when the ingress aborts a malformed frame
frame_count      from unit  primary frame counter, advanced in the cycle
                            after each grant pulse and loaded from
                            ``count_value`` in the cycle after ``count_load``
line_count       from unit  primary line counter of the frame in flight
test_running     from unit  high from the cycle after ``test_start`` until the
                            first sensor SOF after ``test_end`` (or after a
                            ``restart``)
test_dropped     from unit  ``TEST_DROPPED``, sensor beats dropped for test
                            frames
===============  =========  ========================================================

Descriptors and records
-----------------------

``klt_desc_if`` connects the sequencer with the DMA. ``desc_valid`` is raised
in the cycle after a grant, when ``cfg`` already shows the frame's committed
values; the DMA latches ``cfg.dma`` and ``geom`` with the descriptor (tag,
frame count and ``desc_test``, which marks a test frame) when ``desc_valid`` and ``desc_ready`` are high. The DMA keeps
up to two descriptors. ``abort`` with ``abort_tag`` aborts the frame of that
tag, whether its data is arriving, queued or not yet started. The status
record of a frame (``status_*``) is pushed when the frame has drained from
the pixel units or was aborted; the DMA queues up to two. The DMA pulses
``done`` when a frame's metadata record has been answered, and
``bus_error`` with ``error_tag`` on a SLVERR or DECERR response. ``idle`` is
high when the DMA holds no descriptor, no data and no outstanding burst.

Statistics readout
------------------

``klt_stats_if`` lets the DMA read a completed statistics bank. The
statistics unit raises its ``frame.idle`` for a frame once the frame's bank
is complete. It hands the bank over (``bank_valid`` with ``bank``) only
after the sequencer has ended that frame normally, which it learns from
``frame_done``, a one-cycle pulse of ``klt_safety`` in the cycle in which the
status record is pushed with ``status_aborted`` low. A bank therefore exists
exactly for each frame whose status record is pushed with ``status_aborted``
low, and ``bank_valid`` rises at most two cycles after that push. The DMA reads words 0 to 255 (192 zone records, then
64 words of four histogram bins, bin ``4k`` in bits [31:0] of word ``192 +
k``) with ``rd_en`` and ``rd_addr`` and gets ``rd_data`` two cycles later,
with ``rd_error`` set when the word had a double-bit error and
``rd_corrected`` (0 to 2) giving the single-bit errors corrected in it. It then pulses
``release_bank``, which ends ``bank_valid``. The DMA releases the bank
without reading it when the frame's ``DMA_CTRL.STATS`` is clear or the frame
was aborted after its pixels had passed. Every frame rewrites all zone
records and histogram words of its bank, so a released bank is ready for
reuse at once. The statistics unit holds its
``frame.idle`` low while the bank that the next frame will fill has not been
released, so the grant waits for the readout. A flush discards every bank
whose frame has not been ended by ``frame_done``, complete or not, and never
touches a bank that has been handed over. Reset discards both banks.

A record word is a 128-bit value with R in [31:0], G in [63:32], B in
[95:64] and the clipped count in [127:96]. The DMA adds ``rd_corrected`` to
the record's corrected-error count. ``rd_error`` on a word makes the DMA
stop the block, write no further statistics burst, and mark the record
aborted with the recovery bit and ``ECC_DATA`` in its fault flags.

Memory map
----------

Every array of the design is listed below with what the RAM wrapper makes of
it (see the single-port RAM wrapper in the common modules specification for
the rule). Depth and width are those of one array as the wrapper sees it,
check bits included. Fill is the share of the macro bits that hold array
bits. Arrays of 4,096 bits or less are flops.

========= ======================================== ====== ===== ===== ================= ============ ======== ======
Unit      Instance                                 Arrays Depth Width Maps to           Tiling       Macros   Fill
========= ======================================== ====== ===== ===== ================= ============ ======== ======
ingress   ``u_buffer`` (1,024 x 37, paired)        1      512   74    fakeram7_256x32   2 x 3        6        77.1%
frontend  ``u_linebuf.g_slot[0..4].u_ram``         5      1920  48    fakeram7_128x64   15 x 1       75       75.0%
hdr       ``u_store.g_bank[0..3].u_ram``           4      16384 32    fakeram7_2048x39  8 x 1        32       82.1%
green     ``u_linebuf.g_slot[0..6].u_ram``         7      1920  36    fakeram7_2048x39  1 x 1        7        86.5%
cdiff     ``u_linebuf1.g_slot[0..6].u_ram``        7      1920  64    fakeram7_128x64   15 x 1       105      100.0%
cdiff     ``u_linebuf2.g_slot[0..2].u_ram``        3      1920  96    fakeram7_2048x39  1 x 3        9        76.9%
color     ``u_row`` (chroma row)                   1      1920  30    fakeram7_2048x39  1 x 1        1        72.1%
color     ``u_gamma.g_copy[0..5].g_half[0..1]``    24     256   32    fakeram7_256x32   1 x 1        24       100.0%
          ``.u_even, u_odd``
tnr       ``u_filter.u_lines.g_slot[0..2].u_ram``  3      1920  48    fakeram7_128x64   15 x 1       45       75.0%
tnr       ``u_filter.u_chroma.u_ram`` (chroma row) 1      1920  62    fakeram7_128x64   15 x 1       15       96.9%
tnr       ``u_fetch.u_y, u_uv .u_fifo.u_ram``      2      512   288   fakeram7_256x32   2 x 9        36       100.0%
          (1,024 x 144 each, paired)
shading   ``u_grid.g_lane[0..7].u_ram``            8      273   38    fakeram7_64x21    5 x 2        80       77.2%
tone      ``u_lines.g_ram[0..1].u_ram``            2      1920  64    fakeram7_128x64   15 x 1       30       100.0%
tone      ``u_grid.g_bank[0..1].u_ram``            2      576   64    fakeram7_128x64   5 x 1        10       90.0%
stats     ``u_zone.g_bank[0..1].u_ram``            2      192   144   fakeram7_256x32   1 x 5        10       67.5%
stats     ``u_hist.u_ram`` (histogram RAM)         1      64    144   fakeram7_64x21    1 x 7        7        98.0%
dma       ``u_y, u_uv .g_half[0..1].u_data``       4      128   144   fakeram7_128x64   1 x 3        12       75.0%
          (256 x 72 each, paired)
regs      working and backup sets                  2      212   39    fakeram7_128x64   2 x 1        4        50.5%
regs      gamma staging and backup banks           4      256   32    fakeram7_256x32   1 x 1        4        100.0%
regs      shading staging and backup banks         16     273   38    fakeram7_64x21    5 x 2        160      77.2%
dma       statistics FIFO halves                   2      32    72    flops             \-           \-       \-
dma       burst queues ``u_burst``                 2      32    49    flops             \-           \-       \-
dma       W order queue                            1      32    16    flops             \-           \-       \-
dma       B order queue                            1      16    11    flops             \-           \-       \-
dma       issued burst ledger                      1      16    20    flops             \-           \-       \-
regs      reserve and shadow sets                  2      212   39    flops             \-           \-       \-
stats     histogram counting bank                  1      256   34    flops             \-           \-       \-
========= ======================================== ====== ===== ===== ================= ============ ======== ======

The design places 672 macros: 247 ``fakeram7_64x21``, 296
``fakeram7_128x64``, 80 ``fakeram7_256x32`` and 49 ``fakeram7_2048x39``.
The register block's rows follow its own specification (working and backup
sets in single-port RAM, gamma tables re-banked as 2 banks of 256 words).

Three kinds of flop storage are kept on purpose although they exceed
4,096 bits. The histogram counting bank (8,704 bits, every bin with two
parity bits) is updated at two data-dependent bins in one cycle and read four
bins a cycle by the move, which no single-port macro can serve. The
reserve and shadow register sets (8,268 bits each) are copied whole in one
cycle at a grant, and every shadow word is decoded in every cycle. Each
paired FIFO also keeps its assembly, pending and head-queue registers in
flops (11 entries).
