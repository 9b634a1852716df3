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

Each testbench is compiled with ``--coverage-line`` and ``--coverage-user``.
Verilator then counts three kinds of point:

=========  ===========================================================================
kind       what Verilator counts
=========  ===========================================================================
line       each block of statements: the body of a process, of every ``if``,
           ``else if`` and ``else`` arm and of every ``case`` item. A source
           line is covered when every block that contains it ran at least once
branch     both arms of every ``if`` and of every ``?:`` operator
cover      every ``cover property`` in a testbench or a bound checker
=========  ===========================================================================

Note that Verilator gives ``case`` items line points only, so a ``case``
arm is counted under lines and not under branches. Toggle, expression and
FSM coverage are not collected.

Only the files of the shipped design list (``rtl/klt_isp.f``) are counted.
Testbenches, the bound checkers and their bind files, and the RAM macro
models in ``rtl/common/models`` are left out. A module that is built with
several parameter sets, or instantiated several times, counts each point
once, summed over every instance. The whole design with its checkers is
also built once and run for no time, and its points are added with a count
of zero, so that a unit that no test reaches still appears in the figures
with nothing covered.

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
as many jobs as ``nproc`` gives (set ``JOBS`` to change it). The models are
compiled without C++ optimization, because the builds take far longer than
the runs. Each run gets ``+verilator+seed+N`` with the test's seed. A test
that starts from ``x`` gets ``+verilator+rand+reset+0``, so every flop and
RAM starts at zero, because Verilator has no unknown value. A test that
starts from ``rand:MODULE`` gets ``+verilator+rand+reset+2`` and starts
with random values in every flop and RAM of the whole model, not only under
the named module. Each test has a time limit of 900 s (``COV_TIME_LIMIT``).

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
branches, if a testbench does not build, if a generator or a test fails, or
if an exclusion cannot be read, no longer holds its text or matches no
point. Every failure is printed by name at the end. A test that passes in
the simulator and fails in Verilator is a failure of the coverage run,
never a skip.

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
rtl/regs/klt_regs.sv             267       default arm of the commit state case
rtl/safety/klt_safety.sv         168       default arm of the run state case
rtl/common/klt_crc32.sv          31-66     functions that build the ``ABSORB`` and
                                           ``SHIFT`` parameters, which run only at
                                           elaboration
rtl/common/klt_ram_sp.sv         42-63     function that picks the RAM macro and its
                                           tiling, which runs only at elaboration
rtl/cdiff/klt_cdiff_window1.sv   111-114   ``if`` arms whose body is a ``return``
rtl/cdiff/klt_cdiff_pass2.sv     215-216   ``if`` arms whose body is a ``return``
rtl/regs/klt_regs_table.sv       118       ``if`` arm whose body is a ``return``
===============================  ========  ============================================

Each state register above is reset and is only ever loaded with a named
state, so its default arm cannot be taken. Verilator 5.052 never counts the
taken arm of an ``if`` whose body is a ``return``. A small function with
``if (x < 0) return -x;``, called with negative values, showed a count of
zero for that arm. Those arms are therefore not measured at all, and their
lines are left out rather than counted as missed.

Results
-------

These figures were measured by ``make coverage`` on the 168 listed tests
that are expected to pass and that run in Verilator, all of which passed
(the top-level, fault, campaign, review and record tests among them). The
run, inside a clean ``.ci/run``, took 903 seconds on 8 cores, 446 of them in
the builds.

=========  ===============  ========  ===============  ==========
unit       lines            line %    branches         branch %
=========  ===============  ========  ===============  ==========
cdiff      221 of 221       100.0     175 of 176       99.4
color      127 of 127       100.0     71 of 72         98.6
common     651 of 651       100.0     183 of 184       99.5
dma        248 of 249       99.6      207 of 210       98.6
frontend   97 of 97         100.0     72 of 72         100.0
green      132 of 132       100.0     78 of 78         100.0
ingress    116 of 119       97.5      68 of 68         100.0
regs       465 of 466       99.8      232 of 236       98.3
safety     61 of 65         93.8      71 of 76         93.4
shading    136 of 136       100.0     112 of 112       100.0
stats      139 of 139       100.0     91 of 92         98.9
total      2393 of 2402     99.6      1360 of 1376     98.8
=========  ===============  ========  ===============  ==========

``rtl/klt_isp.sv`` holds only instances and has no points of its own.
Among the points that were missed are the start request taken while the
block is stopping and two of the counter upset targets in the safety
manager, and the saturation arms of the 32-bit counters, which no test runs
long enough to reach. ``build/cov/missed.txt`` lists every missed point by
file and line.

All five cover points in the design's checkers were hit (the five cases of
green reconstruction in ``klt_green_chk``). The other testbenches keep
their cover tallies in the testbench itself and fail the test when one is
missed, so they show up as test results here, not as cover points.
