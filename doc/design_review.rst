Design review
=============

The plan was reviewed before design work against the requirements alone,
by working concrete cases through it, and each fault that could be shown
was reported. A second review of the plan added six
cases, a third review of the statistics unit, the test frame and fault
injection added eight, and a fourth review of the register storage, the RAM
map and record attribution added ten. The plan of the staggered HDR merge
had a review of its own, with five findings (H1 to H5), and so did the plan
of local tone mapping (T1 to T5) and the plan of temporal noise reduction
(N1 to N4). Each row gives the failing case, its
severity, the fix now in the design or the reason for none, and the test
or run that covers it. A covering test marked *known* is in the suite but
does not pass yet; it is listed in :doc:`known_issues`.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - Tables copied from master to active after the grant, one entry a
       cycle, let entries staged right after the grant reach the running
       frame, and recovery re-copied uncommitted staging.
     - high
     - Staging, committed set and backup. A commit is taken only with the
       pipeline idle, staging writes during a commit end in PSLVERR, and
       recovery repairs only from the backup.
     - ``top_staging_rewrite``, ``regs_directed`` (writes during a commit), ``fault_staging_ecc``
   * - 2
     - A double-bit error in a master word found halfway through the copy
       left the active table half new and half old.
     - high
     - Staging is copied into the backup first and checked word by word. A
       double-bit error cancels the commit. No copy writes both holders of
       the committed content in one pass.
     - ``fault_staging_ecc`` (grid and gamma staging), ``regs_directed`` (double-bit errors in a working register and in table staging, backup upsets during the apply pass)
   * - 3
     - Line-buffer RAMs never written since power-up decoded as double-bit
       errors in the first frame, and again after each recovery. The
       scrubber met unwritten table words the same way.
     - high
     - A per-RAM flag marks rows of the current frame; unflagged RAMs are
       never decoded. A hardware pass writes every table RAM after reset.
     - ``common_linebuf_rand_init``, every unit's ``*_rand_init`` test, ``top_reset_midframe`` (random start state of the whole block)
   * - 4
     - No stopped state: the first SOF after reset ran with reset-value
       addresses, and a held SOF overflowed the buffer while the host was
       still programming.
     - high
     - Reset leaves the block stopped. Input is dropped without faults until
       the host commits and starts, then the next SOF at the input is taken.
     - ``top_reset_midframe``, ``ingress_checks`` (stopped state), ``safety_directed`` (stopped state)
   * - 5
     - A line one pixel short followed at once by SOF: recovery discarded
       input after the early SOF was buffered, so the truncated next frame
       entered and a second fault followed.
     - high
     - Malformed frames take a frame abort checked in stream order at the
       buffer output, dropping beats only up to the next buffered SOF.
     - ``top_short_line_sof``, ``ingress_checks``
   * - 6
     - The metadata record could be issued before earlier bursts of the
       frame were answered, so an error on the last burst left a clean
       record.
     - high
     - The record is issued only after every earlier burst of the frame has
       been answered, and its status comes from those responses.
     - ``top_slverr_last_burst``, ``dma_errors`` (an error on every burst position, the record included)
   * - 7
     - With short blanking the DMA tail overlaps the next grant, and the
       record took the next frame's count and flags.
     - medium
     - Frame count, corrected-error count, fault flags and status are
       captured per frame into a two-entry queue read by the DMA.
     - ``top_minimum_blanking``, ``dma_aborts``
   * - 8
     - The histogram needs a data-dependent read-modify-write of two bins
       every cycle, which one port of a single-port macro cannot give.
     - high
     - The histogram is counted in one bank of flops with two parity bits a
       bin and moves into a SECDED RAM bank at the end of the frame; zone
       sums for the current zone row are in flops, written once per zone row.
     - ``stats_noise_full_rate``, ``stats_hist_forward``,
       ``stats_hist_parity_update``, ``top_stats_nv12``
   * - 9
     - A withheld BVALID stopped the DMA abort forever, so the recovery
       bound had a trivial counterexample.
     - medium
     - A response overdue past a programmed limit raises its own bus fault;
       the recovery bound excludes the DMA abort and the proofs assume the
       limit.
     - ``top_bvalid_withheld``, ``dma_timeout``; the ``safety_recovery`` proof states the response limit as an assumption
   * - 10
     - With short blanking a new frame could swap statistics into the bank
       the DMA was still reading.
     - medium
     - The grant also waits until the DMA has read out the bank the new
       frame will fill.
     - ``stats_slow_reader``, ``stats_release_unread``,
       ``top_stats_back_to_back``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 11
     - A double-bit error in a backup word between a passed commit and the
       grant was repaired from the old committed set, so the grant loaded
       one old word among new ones with no error left. A commit cancelled
       before the grant did the same.
     - high
     - A fourth copy, the reserve, is written only after the whole staging
       set has passed its check. A cancelled commit or a backup repair
       restores from it, and the grant loads the shadow from it. A backup
       word that fails during the copy takes the unchanged staging word.
     - ``fault_backup_double``, ``regs_directed`` (backup repair and
       cancelled commit before the grant), the ``regs_atomic`` proof
   * - 12
     - With two frame counters, one flipped bit repeats the mismatch and
       the recovery forever, and neither copy can be trusted.
     - high
     - Three copies; recovery loads the majority into all three.
       Injection flips a stored counter bit.
     - ``fault_counter_upset``, ``safety_directed`` (frame counter upset in
       each copy)
   * - 13
     - A double-bit error in a locked working register could be cleared
       only by reset: the host cannot rewrite it and every commit was
       cancelled.
     - high
     - The lock acts only once committed. A locked working register is
       repaired from the committed set.
     - ``fault_locked_double``, ``regs_directed`` (lock)
   * - 14
     - A frame aborted in its first rows never reached the DMA, which then
       wrote its record with the previous frame's addresses or shifted
       every later record by one frame.
     - high
     - A descriptor is queued to the DMA at each grant, aborts go by tag,
       and every descriptor gets exactly one record.
     - ``top_abort_early``, ``dma_aborts``
   * - 15
     - The table pass after reset could overwrite a table word the host
       had already written.
     - medium
     - Table accesses and START or COMMIT wait with ``pready`` low until
       the pass ends.
     - ``regs_directed`` (table writes during the hardware pass)
   * - 16
     - A commit pending when a frame is aborted runs while the next SOF is
       held; unbanked table passes took longer than the elastic buffer
       can hold.
     - high
     - Staging and backup are banked, and the stage pass runs as soon as
       ``COMMIT`` is written, so only the apply pass holds the SOF: at
       most 300 cycles (279 to 291 measured), with the gamma copy in 256
       transfers of two lanes. At most about 300 pairs arrive meanwhile,
       against 1,024.
     - ``safety_directed`` (pending commit after an aborted frame),
       ``top_wide_short_line_commit`` (at full width, peak 285 pairs),
       ``top_commit_every_frame`` (a commit at every frame end at the
       minimum blanking)

Third review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 17
     - A frame aborted after its statistics bank was complete but before
       the colour unit had drained kept the complete bank, which no rule
       released, so every later frame wrote the statistics of the frame
       before it.
     - high
     - A bank is handed to the DMA only after the sequencer ends its
       frame normally (``frame_done``). A flush discards every bank whose
       frame has not ended, complete or not.
     - ``review_stats_abort_slverr``, ``review_stats_abort_upset``
   * - 18
     - A flush cleared the histogram of the bank that the DMA was still
       reading, because the fill pointer had already moved to it.
     - medium
     - A flush clears only a bank that has taken a frame's first pair and
       whose frame has not ended.
     - ``review_stats_readout_flush``
   * - 19
     - The test frame was generated with the geometry and pattern of the
       previous grant, because the shadow set loads only at a grant, so the
       start-up test after a first commit always failed.
     - high
     - The committed set is loaded into the shadow at the test start, and
       the generator latches it one cycle later.
     - ``review_test_first_commit``
   * - 20
     - A commit could start between the test start and the test frame's
       grant and change the geometry of a frame already generated.
     - medium
     - Commits are held from the test start to the test frame's grant.
     - ``review_test_commit_hold``
   * - 21
     - Sensor frames resumed right after the test frame's last beat, so at
       3840 pixels the sensor SOF waited behind the test frame's drain and
       the elastic buffer overflowed.
     - high
     - The drop window ends at the first sensor SOF after the test frame
       has ended in the pipeline (``test_end``).
     - ``review_test_wide_resume``
   * - 22
     - A fault during a test frame kept the fault pair up through the next
       clean frame: the aborted test frame's late ``TEST_FRAME`` fault
       cleared the next frame's tag bit.
     - medium
     - An aborted test frame raises no ``TEST_FRAME`` fault, and a
       ``TEST_FRAME`` detection clears only the test frame's own tag bit.
     - ``review_test_fault_pair``
   * - 23
     - An ``INJ_CTRL`` write in the cycle in which an applied injection
       cleared ``ARM`` had no specified outcome, and the units' spent flags
       could keep the new request from ever being applied.
     - low
     - The write wins, and the request to the units drops for a cycle
       after every ``INJ_CTRL`` write, so the spent flags clear.
     - ``review_inject_rearm``
   * - 24
     - The histogram banks were not cleared after reset, so the first
       frame after a random power-up state had wrong bins.
     - low
     - None needed in the design: reset clears every histogram counter.
       The specification now says so.
     - ``review_stats_random_start``, ``stats_rand_init``, ``top_reset_midframe``

Fourth review
-------------

The fourth review took the change that moves the working and backup
register sets into single-port RAM, re-banks the gamma staging, registers
the outputs of the register block, lets the RAM wrapper choose among the
platform's single-port macros, builds every large FIFO on one single-port
RAM, and attributes corrections and DMA FIFO errors to the frame that owns
the word.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 25
     - A read of a configuration register in the first cycle after reset,
       or the scrubber at slot 0, met the random contents of the new
       register RAMs. The scrubber raised ``ECC_STAGING`` and
       ``ECC_BACKUP`` across its walk and a commit copied garbage.
     - high
     - A hardware pass writes the encoded reset values into both RAMs after
       reset. Configuration-register accesses and the scrubber wait for it.
     - ``regs_directed`` (access in the first cycle after reset and of the
       hardware pass), ``regs_rand_init``
   * - 26
     - The scrubber read a backup word with a single-bit error, a commit
       started in the next cycle, and the deferred write-back landed after
       the stage pass, so the reserve and then the shadow took a value that
       was never committed. The stage pass and the write-back also counted
       one correction twice.
     - high
     - A commit or repair starts only between scrub steps. A write-back is
       dropped when another writer has written the word since the scrub
       read. Each correction is counted by the one writer that repairs it.
     - ``regs_directed`` (host write against a scrub step, host accesses
       against the stage pass)
   * - 27
     - A FIFO on one single-port RAM with one read-ahead register lost a
       pair, or fell to half an entry a cycle, when a pop stalled while a
       pair read was in flight and a pair write was due. The elastic buffer
       would overflow at full rate.
     - high
     - A pending-pair register at the input and a six-entry head queue at
       the output. A pair is read only when the queue has room for it, and
       count and full include every entry held in a register.
     - ``common_fifo``, ``common_fifo_rand_init``, ``ingress_checks``,
       ``make perf``
   * - 28
     - A double-bit error in a W-order or B-order queue entry left the
       burst length, source or frame tag untrusted, and a correction in the
       record burst's own entries came after the record was fixed.
     - high
     - An entry that fails its check names no frame, so every frame held in
       the DMA whose record burst has not been issued is aborted with the
       recovery bit and ``ECC_DATA``. The W engine and the response side
       take the source, length and slot of every issued burst from a
       ledger with its own SECDED, so each issued burst still gets exactly
       its beats. A correction in the response-order entry of a record
       burst counts in the next frame's record, and an error there leaves
       that record as written and aborts the frames behind it. The four
       queues are injection targets.
     - ``dma_queue_y_burst``, ``dma_queue_uv_burst``,
       ``dma_queue_w_order``, ``dma_queue_b_order``, ``dma_ecc_owner``,
       ``dma_ecc_split``, ``campaign_inject_15`` to ``_18`` (single and
       double, in flight and with two frames held), the DMA proofs
   * - 29
     - A correction in the statistics readout reached the frame in flight
       through the fault collector and the owning frame's record through
       the DMA, so one correction was counted in two records.
     - medium
     - The statistics unit and the DMA report their corrections to
       ``CORR_COUNT`` only. The DMA counts them in the owning frame's
       record, and the safety manager counts every other unit's corrections
       for the frame in flight or, between frames, for the next frame
       granted.
     - ``record_corrections``, ``dma_ecc_split``, ``safety_directed``
   * - 30
     - The apply pass's rewrite of a backup word with a double-bit error,
       and the stage pass's repair of a locked working word, had no port
       cycle.
     - medium
     - Both are stalls of their pass. Each pass still ends within 300
       cycles (279 to 291 measured).
     - ``regs_directed`` (double-bit errors during the stage and apply
       passes, lock)
   * - 31
     - With the clear pulses of ``FAULT_STATUS`` registered, a fault
       detected in the cycle that completes a W1C write was set and then
       erased in the next cycle, leaving the pair at fault with no status
       bit.
     - medium
     - The registered pulse acts in the cycle in which the write completes,
       so a clear and a new fault in one cycle still leave the bit set.
     - ``regs_directed`` (wait states), ``review_stats_abort_upset``
   * - 32
     - A later frame whose SOF was already in the elastic buffer was said to
       be unaffected by the recovery that follows a DMA FIFO error, but the
       recovery empties the buffer and that frame gets no grant and no
       record.
     - medium
     - The specification says that such a frame is dropped, as for any
       recovery.
     - ``record_fifo_double_y``, ``record_fifo_double_uv``,
       ``record_fifo_double_stats``
   * - 33
     - The statistics FIFO (32 words of 144 bits) exceeds 4,096 bits as one
       array and would take many small macros.
     - low
     - None needed: the paired organization splits it into halves of
       2,304 bits, which stay in flops, as the memory map shows.
     - memory map in :doc:`internal`
   * - 34
     - A shadow word repaired from the reserve between the end of a commit
       and the next grant takes the new value while its neighbours keep the
       old one, so ``WDG_OPEN`` and ``WDG_CLOSE`` could come from two sets.
     - low
     - None in the design: no frame is in flight then, and the grant
       reloads every shadow word. The register block specification states
       the outcome.
     - ``regs_shadow_window`` (a double-bit error repaired by the scrubber
       and by a recovery repair, and a single-bit error, each between a
       commit and its grant)

Review of the HDR merge
-----------------------

The plan of the staggered multi-exposure HDR merge was reviewed against
the requirements alone, by working concrete cases through it and
recomputing its budgets. The input rate, the single access
per bank and cycle, the 20-bit range and the multiply stages held.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - H1
     - Two exposures at 3,840 pixels with exposure 0 a full 32 lines ahead:
       long line N+32 starts before short line N while lines N to N+31 are
       still needed, so a 32-line store overruns at its own target, and
       three exposures fail the same way.
     - high
     - The stagger rule is stated per word, the store is four banks of
       16,384 words, and the limits are 32 lines ahead with two exposures
       and 14 with three, counted with the quad's partner row.
     - ``top_hdr_e2_w3840``, ``top_hdr_e3_w3840`` (at the limit),
       ``top_hdr_past_limit_e2``, ``top_hdr_past_limit_e3``,
       ``hdr_wide_e2_limit``, ``hdr_wide_e3_limit``, and the full-rate
       HDR runs of ``make perf``
   * - H2
     - A pulsed light that the long exposure catches and clips and the
       short exposure misses takes the scaled short value above the high
       threshold and turns dark.
     - high
     - A clipped longer-exposure sample is a lower bound: the lane's merged
       value is the larger of the blend and the clipped value.
     - ``top_hdr_e2_w64``, ``top_hdr_e3_w64`` (pulsed light scene),
       ``hdr_small`` (clip bound cover point)
   * - H3
     - One weight per pixel pair lets the two greens of a quad come from
       different exposures, which green reconstruction turns into a maze.
     - medium
     - The level is taken over the whole 2x2 quad of the longer exposure and
       used for both rows, whose words sit in separate banks at one address.
     - ``hdr_small`` and the ``top_hdr_`` frames with the blend band present,
       bit-exact against the model, which takes one weight per quad
   * - H4
     - A short line of exposure 0 followed at once by exposure 1's SOF: the
       drop after the abort ended at that SOF, which started a frame without
       exposure 0, so one sensor frame gave two or three aborted records.
       Recovery and start inside the stagger window failed the same way.
     - medium
     - Only a SOF with index 0 starts a frame, and the drop and the waits
       end only there. Beats of other exposures ahead of it are dropped
       without a fault.
     - ``top_hdr_short_line_sof``, ``hdr_fault_start_mid_stagger``,
       ``hdr_fault_recovery_mid_stagger``, ``hdr_fault_reset_mid_stagger``
   * - H5
     - A tdest change in mid-line passed every per-exposure check, and the
       short line read words not yet written in the frame.
     - medium
     - An index change on a beat that does not follow ``tlast`` is a
       malformation, the last exposure starts line N only after the longer
       exposures have ended both rows of its quad, and the store rule is
       stated per word.
     - ``top_hdr_tdest_change``, ``top_hdr_offset_zero_e2``,
       ``top_hdr_offset_zero_e3``, the proofs ``hdr_rules`` and
       ``hdr_store``

Review of local tone mapping
----------------------------

The plan of local tone mapping was reviewed against the requirements
alone, by working frames of 3840x2160 and 64x16 and the
HDR cases through it and recomputing its precision and budgets. The node
count, the reads of the bank in use, the prefetch and mean-forming windows,
the build before the swap, the value ranges, the multiply stages, the rate
and the extra drain held.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - T1
     - Range weights that step every quarter stop: a quad at 8.2499 stops
       takes weight 255 in the floating-point model and 128 in fixed point,
       and the log gains differ by 18/256 stop, against a 1/32 stop target.
     - high
     - A 17-entry range table interpolated between entries, ``lq`` and
       ``Lz`` carried to 1/16,384 stop in that path, and the luma's fraction
       kept into the logarithm. The floating-point model uses the same
       interpolated kernel.
     - ``make precision`` (``model_tone_precision``) on the HDR scenes and
       the window scene
   * - T2
     - A static scene at alpha 1: a blend held at 1/256 stop stops moving
       once the gap is under 8 steps, and a 10-bit reciprocal alone costs up
       to 2.75/256 stop at 4-stop gains.
     - high
     - Gains and the blend held to 1/4,096 stop with rounding, and the
       normalizing reciprocal refined by one Newton-Raphson step with a
       rounded quotient.
     - ``make precision``, static scene held for 120 frames at alpha 1
   * - T3
     - SLVERR on the last UV burst of a frame with 300-cycle responses: the
       next grant comes before the error, so a swap rule based on the
       frame's outcome swaps with slow responses and not with fast ones.
     - high
     - The swap follows the tone unit's own pass (eligible when its last
       zone row is built with no flush), and every record states the frame
       whose pass built the grid that mapped it, which the model follows
       and checks.
     - ``tone_fault_slverr_y_fast``, ``tone_fault_slverr_uv_slow``,
       ``tone_fault_slverr_uv_late``, ``tone_fault_downstream``,
       ``tone_fault_control``
   * - T4
     - Back-to-back 64-pixel lines: the odd row's word can be written only
       when its gain exists, while the same RAM is read at that column to
       emit the row, so one single-port RAM needs a read and a write in
       the same cycle.
     - medium
     - Each line-buffer RAM is accessed at one fixed stage: RAM 0 (even
       rows) at the input beat and RAM 1 (odd rows with their gains)
       ``L`` = 34 stages later, so a write and a read of one RAM are a row
       apart at any line gap.
     - ``tone_top_minimum_blanking`` (back-to-back 64x16 frames with no
       idle cycles between lines), ``tone_vectors`` (full rate), the
       checker's order assertions, the proof ``tone_lines``
   * - T5
     - The start-up test frame runs right after a start, with no valid
       grid, so the gain path is never exercised before live frames.
     - medium
     - With the strength above 0 the test-frame sequence sends two frames:
       the first builds a grid, the second is mapped with it and checked
       against its own expected CRCs, and the grid is made not valid at the
       end of the sequence.
     - ``tone_fault_kat``, ``tone_top_test_sequence``,
       ``tone_fault_start_drain_test`` (``START`` while the first frame
       drains), and the planted gain-path fault M43 of ``make mutants``

Review of temporal noise reduction
----------------------------------

The reviewer worked switch-on, back-to-back frames, read errors, misplaced
``rlast`` and resets through the plan and recomputed the read load (0.29
beats a clock, 0.39 on rows with chroma, against about 0.75 with 16
bursts outstanding under 25% drops and 300-cycle latency), the 2,467-clock
line and the FIFO refill within the line blanking, which held.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - N1
     - Alternation and the enable switched on in one commit at an even
       frame: the frame reads the other set, which holds an old run or
       nothing, so its CRC check fails and a good frame is faulted. The
       same rule let a frame use a previous frame whose write error was
       known before the grant.
     - high
     - A reference is usable only if the previous frame was granted with
       alternation on and no abort of it is known at the grant. The unit
       filters only when the link gives ``use_ref`` with ``start``.
     - ``tnr_top_switch_on`` (alternation and the enable switched on in
       one commit at an even and at an odd frame, frames bit-exact with no
       reference for the switch-on frame), ``tnr_fault_late_write_y_fast``
       and ``_uv_fast`` (the error known before the grant: no reference),
       ``safety_directed`` (each condition of the rule on its own),
       ``model_tnr_top``.
   * - N2
     - NV12 reference on a static area with ``k`` = 32: a difference of up
       to 11 ten-bit steps never reaches the 8-bit reference, and rounding
       half up settles the level high.
     - low
     - :doc:`tnr` states the band (``-640/k <= cur - 4b < 384/k``) and its
       bias, and the PSNR target prints the mean level.
     - ``model_tnr`` (the band's edges at ``k`` = 32), ``make tnr-psnr``
       (the mean level beside the PSNR, NV12 and P010).
   * - N3
     - SLVERR on the reference frame's last Y burst at 64x16 with 300-cycle
       responses: the frame is still in the pixel units when the error
       comes, and which record it gets depended on a race.
     - medium
     - The DMA counts only rows answered OKAY, and the fetch engine issues
       the first burst of a reference row only once the row is counted, so
       a frame that could use a damaged row is still waiting when the
       error comes. The sequencer then aborts that frame as well, with the
       bus error bit in its record, because the block flushes the pixel
       units only for a bus error of the frame in flight.
     - ``tnr_fault_late_write_y_slow`` and ``_uv_slow`` (the frame filtered
       against the failed frame is aborted), ``_fast`` (no reference),
       ``tnr_top_reads_wait`` (reads that waited for write answers),
       ``dma_rows`` and ``dma_rows_late``, ``tnr_fetch_rows``, the proof
       ``tnr_fetch`` (never before the row is answered).
   * - N4
     - ``rlast`` after 8 of 16 beats with 16 reads outstanding: a drain
       that counts ``arlen`` takes beats of the next burst and every later
       burst fails until reset. A reset with reads outstanding meets up to
       256 stray beats the same way.
     - high
     - A misplaced ``rlast`` or a beat with nothing outstanding raises
       ``FLT_READ_ORDER``, and the engine issues nothing until R has been
       quiet for the response limit, dropping every beat until then. After
       reset it waits the same way without a fault.
     - Unit: ``tnr_fetch_order`` (``rlast`` early and late, stray beats in
       and between frames), ``tnr_fetch_reset`` (stray beats after reset,
       a start in the first cycle after it, a reset in mid-frame),
       ``tnr_vectors`` (an early ``rlast`` in the whole unit), the proof
       ``tnr_fetch``; at the top level ``tnr_fault_rlast_early``,
       ``_rlast_late``, ``_stray_beat``, ``_reset_reads`` and
       ``_recovery_reads``, each with the frame behind the second SOF
       bit-exact, and ``tnr_fault_forgotten_address`` (an address held
       past the response limit falls inside the quiet wait).
