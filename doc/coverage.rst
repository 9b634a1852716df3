Coverage
========

The simulator that runs ``make test`` counts no line or branch coverage, so
the same testbenches are built a second time with Verilator 5.052 and run
with the same file lists, tops, seeds and plusargs. ``make coverage`` does
this for every ``sv`` test whose list marks it ``pass``, merges the results
and compares them with the target of 90% of the RTL's lines and 90% of its
branches.

What is counted
---------------

Each testbench is compiled with ``--coverage-line``, ``--coverage-user``
and ``--coverage-per-instance``. Verilator then counts three kinds of
point:

=========  ===========================================================================
kind       what Verilator counts
=========  ===========================================================================
line       each block of statements: the body of a process, of every ``if``,
           ``else if`` and ``else`` arm and of every ``case`` item. A source
           line is covered when every block that contains it ran at least once
branch     both arms of every ``if`` and of every ``?:`` operator
cover      every ``cover property`` in a testbench or a bound checker, once
           for each instance of the checker and each pass of a generate loop
=========  ===========================================================================

Note that Verilator gives ``case`` items line points only, so a ``case``
arm is counted under lines and not under branches. Toggle, expression and
FSM coverage are not collected.

Only the files of the shipped design list (``rtl/klt_isp.f``) are counted.
Testbenches, the bound checkers and their bind files, and the RAM macro
models in ``rtl/common/models`` are left out. A module that is built with
several parameter sets, or instantiated several times, counts each point
once, summed over every instance. The points of the whole design with its
checkers are added with a count of zero (see `Running it`_), so that a unit
that no test reaches still appears in the figures with nothing covered.

A test counts only when it passes in Verilator: it exits with status 0,
prints ``PASS`` on its own line and writes its coverage file.

Running it
----------

Run it from the repository root:

.. code-block:: sh

   make coverage

The script ``scripts/coverage.sh`` reads ``dv/lists/*.tests``, runs the
vector generators of the lists, builds one model per pair of file list and
top in ``build/cov/build``, and runs the tests in ``build/cov/run``, all on
as many jobs as ``nproc`` gives (set ``JOBS`` to change it). Every model is
compiled without optimization, because each is built once a run and most of
its runs are short. Each run gets ``+verilator+seed+N`` with the test's seed. A test
that starts from ``x`` gets ``+verilator+rand+reset+0``, so every flop and
RAM starts at zero, because Verilator has no unknown value. A test that
starts from ``rand:MODULE`` gets ``+verilator+rand+reset+2`` and starts
with random values in every flop and RAM of the whole model, not only under
the named module. The tests start longest first across all models, by the
size of their vectors, each as soon as its model is built, and each test
has a time limit of 5,400 s (``COV_TIME_LIMIT``). The result line of each
build and run gives its wall and processor time, and the script prints the
processor time of all builds and of all runs.

The points of the whole design and its checkers, with a count of zero, are
taken from the coverage file of the first passing top-level run, because the
top-level model holds every instance of the design. A subset run with no
top-level test builds the whole design on its own for that list.

Set ``COV_TESTS`` to a regular expression to build and run only the tests
whose names match it. A subset run writes into ``build/cov-subset``, or into
``COV_OUT`` if that is set, and a cover point that it misses does not fail
it.

The coverage files of the passing tests are merged with
``verilator_coverage`` into ``build/cov/merged.dat``, and
``scripts/coverage_report.py`` prints the figures per unit folder and in
total and the state of every cover point. It also writes:

=============================  ===============================================
file                           contents
=============================  ===============================================
``build/cov/summary.txt``      the printed figures
``build/cov/missed.txt``       every missed line and branch, by file and line
``build/cov/annotate/``        each source file annotated by
                               ``verilator_coverage``
=============================  ===============================================

The target exits with an error if the total misses 90% for lines or for
branches, if a cover point is not hit and not excluded, if a testbench does
not build, if a generator or a test fails, or if an exclusion cannot be
read, no longer holds its text or matches no point. Every failure is printed by name at the end. A test that passes in
the simulator and fails in Verilator is a failure of the coverage run,
never a skip.

Tests left out of the coverage runs
-----------------------------------

The coverage runs of ``make coverage`` leave out the tests named in
``dv/coverage/left_out.txt``. Every test there still runs in ``make test``.
The list is written by ``scripts/coverage_pick.py`` from the coverage files
of a coverage run, normally a run of every test made with ``COV_ALL=1 make
coverage``. It reads the points that each test reached, takes the tests
that add most points for their processor time (counting the build of a
model once) until every point that any test of the run reached is reached,
and then drops any taken test whose points the others reach. A point of a
checker bound once inside the block is counted once, and one bound several
times once for each instance, as the report counts them. The tests that the
run itself left out are named first in the list, because the script has no
coverage of them. A test named in the list that no test list holds fails
the run.

The list of this tree was chosen from a ``make coverage`` run of the 157
tests that the earlier list kept, not from a run of every test. The 259
tests that the earlier list named were not run, so one of them may reach a
point that no kept test reaches. The choice keeps 70 of the 157 tests, on
20 of the 23 models, and every line, branch and cover point that the 157
reached. It leaves out 87 more, so the list names 346 of the 416 tests that
their lists mark ``pass``. Every test of ``tb_color``, ``tb_klt_green`` and
``tb_tnr_fetch`` is now left out, so those three models are no longer built.

After you add a test, it runs in the coverage runs until the list is chosen
again. After you change the RTL or a test, run ``COV_ALL=1 make coverage``
and then ``scripts/coverage_pick.py`` to choose the list again, because a
kept test may no longer reach what a left-out test reaches. No run of every
test was made on this tree.

.. literalinclude:: ../dv/coverage/left_out.txt
   :language: text

Exclusions
----------

Lines that no input can reach, and lines that Verilator cannot measure, are
listed in ``dv/coverage/exclusions.txt``, one to a line: the file, a line or
a range of lines, the text of the first line in double quotes, and the
reason. The script checks that the first line still holds the quoted text
before it applies an exclusion, so an exclusion fails when its file changes
instead of moving onto another line. Update the line numbers whenever you
edit a file above an excluded line. An excluded line is taken out of both
the line and the branch figures, and the script prints each exclusion it
applied.

===============================  ========  ============================================
file                             lines     reason
===============================  ========  ============================================
rtl/cdiff/klt_cdiff.sv           159       default arm of the frame state case
rtl/common/klt_recip_rom.sv      522       default arm of the reciprocal table, whose
                                           case lists all 512 addresses
rtl/regs/klt_regs.sv             303       default arm of the commit state case
rtl/safety/klt_safety.sv         193       default arm of the run state case
rtl/common/klt_crc32.sv          31-66     functions that build the ``ABSORB`` and
                                           ``SHIFT`` parameters, which run only at
                                           elaboration
rtl/common/klt_ram_sp.sv         42-63     function that picks the RAM macro and its
                                           tiling, which runs only at elaboration
rtl/cdiff/klt_cdiff_window1.sv   111-114   ``if`` arms whose body is a ``return``
rtl/cdiff/klt_cdiff_pass2.sv     220-221   ``if`` arms whose body is a ``return``
rtl/regs/klt_regs_table.sv       123       ``if`` arm whose body is a ``return``
rtl/tone/klt_tone_rom.sv         78, 148   default arms of the ``LOG`` and ``EXP``
                                           tables, whose cases list all 64 addresses
===============================  ========  ============================================

Each state register above is reset and is only ever loaded with a named
state, so its default arm cannot be taken. Verilator 5.052 never counts the
taken arm of an ``if`` whose body is a ``return``. A small function with
``if (x < 0) return -x;``, called with negative values, showed a count of
zero for that arm. Those arms are therefore not measured at all, and their
lines are left out rather than counted as missed.

Cover points
------------

The conditions of the test plan are written as ``cover property``
statements in the bound checkers, so every test that runs a checker counts
them, in the simulator as well as in Verilator. A point is named by its
checker file and its label, with the generate scope in front of the label
where a loop writes one point per target, phase or fault bit (for example
``rtl/klt_isp_chk.sv:g_target[11].c_inj_double``). The report prints every
point with its count summed over the tests and over the instances of its
checker. For a checker bound to several instances inside the block, such as
the FIFO checker, it also prints the count of each instance, with the
top-level harness shown as ``klt_isp``. The instances of a unit testbench
count towards the point but are not listed.

A point that no test hits fails ``make coverage``, and so does an instance
of the FIFO checker inside the block that no test fills, unless it is listed
in ``dv/coverage/cover_exclusions.txt`` with its reason. Each line of that
file holds a point, or a point and an instance joined by ``@``, and the
reason. An exclusion that matches no point fails the run, and so does one
whose point was hit, so you must delete an exclusion once a test reaches its
point. The report also fails if the models were built without
``--coverage-per-instance``, because the points of a generate loop and of
the instances of a checker are then merged into one.

Most points are boolean conditions on the checker's inputs. A few need a
little state in the checker. The safety checker keeps the run state at the
start of each recovery, so that a recovery is counted by the state it
started from when it ends. The block checker counts the bursts between
address and response, and keeps whether a pending commit met a frame in
flight before it started.

The points of the design's own checkers are listed below. Where a loop
writes one point per index, the row stands for every index, and the test
column names a test for each. Every test named was read from the coverage
file of that test in a coverage run of every test, so a test named here may
be one that the coverage runs leave out. The DMA
and statistics checkers add their own points, which the report lists in the
same way.

==============================  ====================  ========================================  ========================================
point                           checker               condition                                 test that hits it
==============================  ====================  ========================================  ========================================
``c_early_sof``                 ``klt_ingress_chk``   SOF at the buffer head inside a granted   ingress_checks_seed2
                                                      frame (too few lines or pixels)
``c_line_long``                 ``klt_ingress_chk``   beat after W pixels of its line (line     ingress_checks_seed2
                                                      too long)
``c_lane0_beat``                ``klt_ingress_chk``   lane-0-only beat (line one pixel short)   ingress_random_init
``c_short_eol``                 ``klt_ingress_chk``   end of line before W pixels (line too     ingress_checks
                                                      short)
``c_stray_beat``                ``klt_ingress_chk``   beat past the last line, dropped while    ingress_random_init
                                                      waiting for SOF (too many lines)
``c_buffer_full``               ``klt_ingress_chk``   elastic buffer holds 1,024 pairs          ingress_random_init
``c_overflow``                  ``klt_ingress_chk``   beat refused by the full elastic buffer   ingress_random_init
``c_full``                      ``klt_fifo_chk``      FIFO full, counted per instance           common_fifo, review_stats_readout_flush
``g_fault[i].c_fault_raised``   ``klt_safety_chk``    ``FAULT_STATUS`` bit i raised, i from 0   safety_rand_init (0, 1, 6 to 9, 11),
                                                      to 11                                     record_inject_range (2),
                                                                                                fault_shadow_double (3, 10),
                                                                                                campaign_inject_02_double (4),
                                                                                                top_slverr_last_burst (5)
g_counter[i].c_counter_upset    ``klt_safety_chk``    counter upset of target i, i from 0 to 9  safety_rand_init, safety_directed
                                                      (frame, line and exposure line counter
                                                      copies)
``c_forced_timeout``            ``klt_safety_chk``    forced timeout applied                    safety_rand_init
``c_wdg_early``                 ``klt_safety_chk``    watchdog serviced before ``WDG_OPEN``     safety_rand_init
``c_wdg_late``                  ``klt_safety_chk``    watchdog not serviced by ``WDG_CLOSE``    safety_rand_init
``c_wdg_inside``                ``klt_safety_chk``    watchdog serviced inside its window       safety_rand_init
``c_recovery_stopped``          ``klt_safety_chk``    recovery started while stopped, and       safety_rand_init
                                                      ended
``c_recovery_running``          ``klt_safety_chk``    recovery started while running, and       safety_rand_init
                                                      ended
``c_recovery_stopping``         ``klt_safety_chk``    recovery started while stopping, and      safety_directed
                                                      ended
``c_fault_clear_meets_fault``   ``klt_safety_chk``    ``FAULT_STATUS`` clear in the cycle of a  safety_rand_init
                                                      new fault on that bit
``c_irq_clear_meets_set``       ``klt_safety_chk``    ``IRQ_STATUS`` clear in the cycle of a    safety_directed
                                                      new event on that bit
``c_two_faults``                ``klt_safety_chk``    two faults in one cycle                   fault_shadow_double
``c_start_with_stop``           ``klt_isp_chk``       ``START`` and ``STOP`` in one write       top_requests_meet
``c_test_with_stop``            ``klt_isp_chk``       ``TEST`` and ``STOP`` in one write        top_requests_meet
``c_correction_at_grant``       ``klt_safety_chk``    correction outside the DMA in the cycle   record_corrections
                                                      of a grant
``c_correction_at_frame_end``   ``klt_safety_chk``    correction outside the DMA in the cycle   safety_rand_init
                                                      of a frame end
``c_host_write_walked``         ``klt_regs_chk``      APB write on a working word that the      regs_random
                                                      scrubber has read and not written back
``c_write_back_stalled``        ``klt_regs_chk``      APB access in the cycle of a scrub or     regs_scrub_laps
                                                      pass write-back
``c_host_meets_pass``           ``klt_regs_chk``      APB access during a commit pass on the    regs_random
                                                      working RAM
``c_pass_waits_step``           ``klt_regs_chk``      commit or repair requested during a       regs_random
                                                      scrub step
``c_grant_meets_scrub``         ``klt_regs_chk``      grant shadow load meets a scrub write of  regs_requests_meet
                                                      a shadow word
``c_repair_meets_scrub``        ``klt_regs_chk``      recovery repair meets a scrub write of a  fault_shadow_double
                                                      shadow word
``c_host_meets_table_scrub``    ``klt_regs_chk``      APB table access meets the table          regs_scrub_laps
                                                      scrubber
c_host_write_table_scrubbed     ``klt_regs_chk``      APB table write on the word being         regs_scrub_laps
                                                      scrubbed
``c_host_waits_table_pass``     ``klt_regs_chk``      APB table access waits for a table pass   regs_random
``c_repair_during_commit``      ``klt_regs_chk``      recovery repair requested during the      regs_requests_meet
                                                      stage or apply pass of a commit
``c_commit_during_repair``      ``klt_regs_chk``      commit pending during a repair            regs_requests_meet
``c_inj_write_meets_apply``     ``klt_regs_chk``      ``INJ_CTRL`` write completes in the       regs_directed (unit acknowledge),
                                                      cycle of an applied flip                  regs_requests_meet (safety manager
                                                                                                acknowledge)
``g_target[t].c_inj_single``    ``klt_isp_chk``       single flip applied in injection target   campaign_inject_NN_single for 0 to 18,
                                                      t, t from 0 to 29                         20 and 21,
                                                                                                campaign_inject_19_single_update (19),
                                                                                                hdr_fault_bank_NN_single for 22 to 25,
                                                                                                campaign_inject_NN for 26 to 29
``g_target[t].c_inj_double``    ``klt_isp_chk``       double flip applied in injection target   campaign_inject_NN_double for 0 to 18,
                                                      t, t from 0 to 29                         20 and 21,
                                                                                                campaign_inject_19_double_update (19),
                                                                                                hdr_fault_bank_NN_double for 22 to 25,
                                                                                                campaign_inject_NN for 26 to 29
``g_phase[p].c_phase_nv12``     ``klt_isp_chk``       frame granted in NV12 with Bayer phase p  record_inject_range (0),
                                                                                                review_stats_abort_upset (1),
                                                                                                fault_locked_double (2),
                                                                                                top_slverr_last_burst (3)
``g_phase[p].c_phase_p010``     ``klt_isp_chk``       frame granted in P010 with Bayer phase p  top_frames_p010 (0, 2),
                                                                                                campaign_kat_ramp (1),
                                                                                                review_stats_readout_flush (3)
``c_commit_at_once``            ``klt_isp_chk``       commit taken with no frame in flight      record_inject_range
``c_commit_after_drain``        ``klt_isp_chk``       commit taken after the drain of the       review_test_commit_hold
                                                      frame in flight
``c_commit_cancelled``          ``klt_isp_chk``       commit cancelled by a staging double-bit  fault_staging_ecc
                                                      error
``c_lock_refused``              ``klt_isp_chk``       write to a locked register refused        top_requests_meet
``c_start_refused``             ``klt_isp_chk``       ``START`` refused before the first        campaign_kat_request_rules
                                                      commit
``c_commit_with_start``         ``klt_isp_chk``       ``COMMIT`` and ``START`` in one write,    top_requests_meet
                                                      accepted
c_commit_with_start_refused     ``klt_isp_chk``       ``COMMIT`` and ``START`` in one write     top_requests_meet
                                                      before the first commit, refused
``c_reset_sensor_beat``         ``klt_isp_chk``       ``rst_n`` asserted while a sensor beat    top_reset_access
                                                      is valid
``c_reset_apb_access``          ``klt_isp_chk``       ``rst_n`` asserted during an APB access   top_reset_access
``c_reset_burst_outstanding``   ``klt_isp_chk``       ``rst_n`` asserted with a burst           top_reset_midframe
                                                      outstanding on AXI
``c_sensor_after_reset``        ``klt_isp_chk``       sensor beat in the first cycle after      top_reset_midframe
                                                      reset
``c_apb_after_reset``           ``klt_isp_chk``       APB access in the first cycle after       top_slverr_last_burst
                                                      reset
``c_two``                       ``klt_hdr_chk``       merged pair leaves with E = 2             hdr_small, top_hdr_e2_w64
``c_three``                     ``klt_hdr_chk``       merged pair leaves with E = 3             hdr_small, top_hdr_e3_w64
``c_band_first``                ``klt_hdr_chk``       weight of step 0 strictly inside the      hdr_small, top_hdr_e2_w64
                                                      blend band
``c_band_second``               ``klt_hdr_chk``       weight of step 1 strictly inside the      hdr_small, top_hdr_e3_w64
                                                      blend band
``c_clip_first``                ``klt_hdr_chk``       clip bound taken in step 0                hdr_small, top_hdr_e2_w64
``c_clip_second``               ``klt_hdr_chk``       clip bound taken in step 1                hdr_small, top_hdr_e3_w64
``c_corrected``                 ``klt_hdr_chk``       single-bit store error corrected          hdr_fault_bank_22_single
``c_uncorrectable``             ``klt_hdr_chk``       double-bit store error                    hdr_fault_bank_22_double
``c_write_bankN``               ``klt_hdr_chk``       store bank N written, N from 0 to 3       hdr_small (0, 1), top_hdr_e3_w64
                                                                                                (2, 3)
``c_read_bankN``                ``klt_hdr_chk``       store bank N read, N from 0 to 3          hdr_small (0, 1), top_hdr_e3_w64
                                                                                                (2, 3)
``c_store_overwrite``           ``klt_hdr_chk``       store word read in the cycle before it    hdr_wide_e2_limit, hdr_wide_e3_limit
                                                      is overwritten (pool full)
``c_upset``                     klt_hdr_lines_chk     exposure line counter copy flipped        hdr_fault_counter_04 to _09
``c_frame_two``                 ``klt_ingress_chk``   staggered frame of two exposures ends     top_hdr_e2_w64
``c_frame_three``               ``klt_ingress_chk``   staggered frame of three exposures ends   top_hdr_e3_w64
``c_limit_two``                 ``klt_ingress_chk``   exposure 0 at the store limit with E = 2  top_hdr_e2_w64, top_hdr_past_limit_e2
``c_limit_three``               ``klt_ingress_chk``   exposure 0 at the store limit with E = 3  top_hdr_e3_w64, top_hdr_past_limit_e3
``c_hdr_early_sof``             ``klt_ingress_chk``   early SOF inside a staggered frame        top_hdr_early_sof_e2,
                                                                                                top_hdr_early_sof_e3
``c_index``                     ``klt_ingress_chk``   exposure index at or above E              top_hdr_random_16
``c_switch``                    ``klt_ingress_chk``   index change on a beat that does not      top_hdr_tdest_change
                                                      follow ``tlast``
``c_sof_order``                 ``klt_ingress_chk``   SOF of exposure e before that of e - 1    top_hdr_sof_order
``c_second_sof``                ``klt_ingress_chk``   second SOF of one exposure in a frame     top_hdr_random_193
``c_before_sof``                ``klt_ingress_chk``   beat of an exposure before its SOF        top_hdr_random_119
``c_after_end``                 ``klt_ingress_chk``   beat of an exposure after its line H - 1  top_hdr_random_26
``c_room``                      ``klt_ingress_chk``   stagger rule broken: pool room            top_hdr_past_limit_e2,
                                                                                                top_hdr_past_limit_e3
``c_quad``                      ``klt_ingress_chk``   stagger rule broken: quad partner row     top_hdr_offset_zero_e2,
                                                      not ended                                 top_hdr_offset_zero_e3
g_exposures[e].c_exposures      ``klt_isp_chk``       frame granted with E = e, e from 1 to 3   top_frames_nv12 (1),
                                                                                                top_hdr_e2_w64 (2), top_hdr_e3_w64
                                                                                                (3)
``c_linear_frame``              ``klt_frontend_chk``  frame with the linear bypass (E > 1)      top_hdr_e2_w64
``c_companded_frame``           ``klt_frontend_chk``  frame with decompanding (E = 1)           top_frames_nv12
``c_swap``                      klt_tone_grid_chk     grant after an eligible pass, which       tone_top_e1
                                                      swaps the banks
``c_no_swap_flushed``           klt_tone_grid_chk     grant after a pass spoiled by a flush,    tone_vectors, top_abort_early
                                                      with no swap
``c_kept_flush``                klt_tone_grid_chk     flush with a valid grid, which stays      tone_fault_downstream,
                                                      valid                                     tone_fault_control, top_abort_early
``c_invalid_start``             klt_tone_grid_chk     ``START`` with a valid grid or an         tone_top_zones
                                                      eligible pass
``c_start_eligible_kept``       klt_tone_grid_chk     ``START`` on an eligible pass while a      tone_fault_start_drain_live
                                                      frame or test sequence is in flight,
                                                      which keeps the pass
``c_start_eligible_dropped``    klt_tone_grid_chk     ``START`` on an eligible pass with         tone_fault_start_drain_live
                                                      nothing in flight, which discards it
``c_invalid_zone_change``       klt_tone_grid_chk     zone grid change with a valid grid or an  tone_top_zones
                                                      eligible pass
``c_invalid_test_start``        klt_tone_grid_chk     test sequence start with a valid grid or  tone_grid_events
                                                      an eligible pass
``c_invalid_test_end``          klt_tone_grid_chk     test sequence end with a valid grid or    tone_fault_kat
                                                      an eligible pass
``c_invalid_fault``             klt_tone_grid_chk     double-bit error read from the grid in    campaign_inject_28, campaign_inject_29
                                                      use
``c_zone_remainder``            klt_tone_grid_chk     pass ends on a grid whose last zone       tone_top_zones, top_wide_nv12
                                                      column and last zone row are both
                                                      partial
``c_zones_full``                klt_tone_grid_chk     pass of 32 x 18 zones ends                tone_grid_full
``c_gain_high``                 klt_tone_grid_chk     node gain of 16 (boost limit) written     tone_grid_limits
``c_gain_low``                  klt_tone_grid_chk     node gain of 1/16 (cut limit) written     tone_grid_limits
``g_bank[b].c_corrected``       klt_tone_grid_chk     single-bit error corrected in grid bank   campaign_inject_28 (0),
                                                      b, b from 0 to 1                          campaign_inject_29 (1)
``g_bank[b].c_uncorrectable``   klt_tone_grid_chk     double-bit error read from grid bank b    campaign_inject_28 (0),
                                                                                                campaign_inject_29 (1)
``g_ram[r].c_corrected``        ``klt_tone_chk``      single-bit error corrected in             campaign_inject_26 (0),
                                                      line-buffer RAM r, r from 0 to 1          campaign_inject_27 (1)
``g_ram[r].c_uncorrectable``    ``klt_tone_chk``      double-bit error read from line-buffer    campaign_inject_26 (0),
                                                      RAM r                                     campaign_inject_27 (1)
``c_range_first``               ``klt_tone_chk``      range distance of node 0 or 3 below a     tone_top_e1
                                                      quarter stop
``c_range_last``                ``klt_tone_chk``      range distance of node 0 or 3 of four     tone_top_e1
                                                      stops or more (last table entry)
``c_boost_limit``               ``klt_tone_chk``      quad gain of 16 (boost limit)             tone_vectors
``c_cut_limit``                 ``klt_tone_chk``      quad gain of 1/16 (cut limit)             tone_vectors
``c_clipped``                   ``klt_tone_chk``      pixel clipped after the gain multiply     tone_vectors
``c_back_to_back``              ``klt_tone_chk``      beat taken in the cycle after the end of  tone_vectors
                                                      a line
==============================  ====================  ========================================  ========================================

Results
-------

On this tree, ``make coverage`` with ``JOBS=3`` and ``COV_BUILD_NICE=19`` ran
the 70 tests that ``dv/coverage/left_out.txt`` does not name, on 20 models,
and every one passed. Its figures equal those of the run of 157 tests that
the list was chosen from, made the same way, down to the same missed lines
and branches in ``build/cov/missed.txt``. The machine was shared with other
work during both runs, so the wall times are only a guide.

========================  ===========  ==========
figure                    157 tests    70 tests
========================  ===========  ==========
models built              23           20
wall time                 2,047 s      1,145 s
build processor time      1,806 s      1,717 s
run processor time        4,003 s      1,506 s
========================  ===========  ==========

=========  ===============  ========  ===============  ==========
unit       lines            line %    branches         branch %
=========  ===============  ========  ===============  ==========
cdiff      230 of 230       100.0     179 of 180       99.4
color      137 of 137       100.0     71 of 72         98.6
common     651 of 651       100.0     183 of 184       99.5
dma        324 of 325       99.7      293 of 296       99.0
frontend   104 of 104       100.0     72 of 72         100.0
green      142 of 142       100.0     80 of 80         100.0
hdr        103 of 103       100.0     88 of 90         97.8
ingress    162 of 165       98.2      124 of 124       100.0
regs       552 of 552       100.0     261 of 266       98.1
safety     108 of 110       98.2      100 of 104       96.2
shading    146 of 146       100.0     109 of 110       99.1
stats      173 of 173       100.0     108 of 110       98.2
tnr        196 of 200       98.0      163 of 164       99.4
tone       564 of 564       100.0     286 of 288       99.3
total      3592 of 3602     99.7      2117 of 2140     98.9
=========  ===============  ========  ===============  ==========

The eleven exclusions were applied. All 292 cover points were hit, among
them the injection points of targets 30 to 33, the DMA's alternation into
each set and its counts held by an error, the safety manager's reference
outcomes (used, and none for each reason), the aborts by a read error and
by the reference frame's write error, and the noise filter's points.
Whether one of the 259 tests that neither run included would reach a missed
line or branch is not known.

The figures below were measured by ``make coverage`` inside clean
``.ci/run`` runs of release 1.2 (commit ``d1e3e7c``), on two cores and on 8,
which gave the same figures. The coverage stage ran the 84 tests that
``dv/coverage/left_out.txt`` does not name, 63 of the block and 21 of the
noise filter unit, on 22 models, and every one passed. On two cores its
builds took 1,693 s of processor time and its runs 1,322 s.
``top_sustained_minimum_blanking`` is left out, because its list marks it
``known``. The figures equal those of the earlier run of every test then listed (its
322 runs), so the tests left out add nothing to them.

=========  ===============  ========  ===============  ==========
unit       lines            line %    branches         branch %
=========  ===============  ========  ===============  ==========
cdiff      220 of 220       100.0     177 of 178       99.4
color      127 of 127       100.0     71 of 72         98.6
common     651 of 651       100.0     183 of 184       99.5
dma        279 of 280       99.6      277 of 280       98.9
frontend   104 of 104       100.0     72 of 72         100.0
green      132 of 132       100.0     78 of 78         100.0
hdr        96 of 96         100.0     88 of 90         97.8
ingress    162 of 165       98.2      124 of 124       100.0
regs       507 of 508       99.8      244 of 248       98.4
safety     83 of 85         97.6      87 of 92         94.6
shading    132 of 132       100.0     106 of 106       100.0
stats      173 of 173       100.0     108 of 110       98.2
tone       532 of 532       100.0     280 of 284       98.6
total      3198 of 3205     99.8      1895 of 1918     98.8
=========  ===============  ========  ===============  ==========

``rtl/klt_isp.sv`` holds only instances and has no points of its own. The
eleven exclusions of `Exclusions`_ were applied. The four branches missed in
the tone unit are the clamp of a temporal blend (alpha) above 16, a builder
hand-off that waits, the saturation of the correction count and the clamp
of the interpolation fraction in the cache. ``build/cov/missed.txt`` lists
every missed point by file and line.

Every one of the 250 cover points was hit in the same run, among them
the tone unit's points in the table above, ``c_kept_flush``, and the
injection points of every target from 0 to 29, which the report lists by
name.

A point of the FIFO checker, which is bound to every FIFO, is also counted
per instance of the block, and each instance inside ``klt_isp`` was filled
by some test. A unit testbench that names its unit as the block does
(``tb_dma`` holds ``u_dma``, for example) counts for that instance of the
block, so the DMA's plane FIFOs, burst queues and W order queue are counted
full from ``dma_fill``. ``c_full`` of the elastic buffer's FIFO is
excluded, because that FIFO never fills (see `Cover points`_).
