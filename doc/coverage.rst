Code coverage
=============

We measure coverage with Verilator's own line coverage on the simulators that
``make test`` builds anyway, so no simulator is built twice. The Z = 16
builds of the core and encoder testbenches, the statistics and register
benches and the two Z = 16 top-level configurations (``trx_z16`` and
``rx2_z16``) are built with ``--coverage-line --coverage-user``, and every run
writes its own data file. ``make coverage`` merges the files with
``verilator_coverage`` and counts the points that fall in ``rtl/``.

The other builds stay plain:

- The Z = 64 builds of the core, encoder and top-level testbenches. The
  Z = 64 core and encoder runs, measured once with coverage, reached no point
  that the Z = 16 runs missed.
- The encoder suite's duplex build, which is a second TRX build at Z = 16
  whose design the top-level runs already cover.
- The mutant builds, which call the suite makefiles without the coverage
  settings of the top ``Makefile``.

The target is 90% of the line points and 90% of the branch points, each
taken over every file of ``rtl/`` after the exclusions below.

Points
------

Verilator 5.052 places two kinds of points, and we report each as the tool
counts it.

- Line points (type ``line``) are placed on every block: the body of each
  ``always`` block, function and ``initial`` block (``block``), each arm of an
  ``if`` (``if``, ``elsif``, ``else``) and each case item (``case``). A line
  point is hit when its block runs, so the figure counts statements by the
  block they sit in rather than by source line.
- Branch points (type ``branch``) come in pairs. Every ``if`` statement has an
  ``if`` and an ``else`` point, which count the cycles its condition was true
  and false, whether or not an ``else`` is written. Every conditional
  operator has a ``cond_then`` and a ``cond_else`` point. A case item is a
  line point only.

Verilator already sums the instances of a module within one build (the eight
cores appear as ``g_core[*]``). The report also merges across builds and
testbenches, by file, line, column, type and comment, so a point is hit when
any build reached it. The annotated sources do not apply the exclusion list,
so they also mark the excluded points that were never reached.

Continuous assignments, port connections and instances carry no point, so
logic written as ``assign`` statements is outside the figure. Cover
properties (type ``user``) are not counted in the figure either. They feed
the cover points below.

Running
-------

``make coverage`` runs ``make test`` first when a data file is missing, and
``make ci`` runs it after ``make test``. ``COVERAGE=`` on the make command line
builds every simulator plain, and ``make coverage`` then fails. A build whose
coverage setting changes is rebuilt, because each build folder keeps its flags
in a file that the simulator depends on.

The data files sit beside each run's log:

==========================  ====================================================
Suite                       Data file
==========================  ====================================================
Core                        ``coretb/<config>/<set>.dat``
Encoder                     ``enctb/z<Z>/<set>.dat``
Statistics and registers    ``stat/runs/<run>/coverage.dat``
Top level                   ``toptb/<config>/tests/<test>/coverage.dat``
==========================  ====================================================

The statistics and top-level runners start every simulation in one working
folder, so ``dv/coverage/btn_cov_file.sv`` is bound into their benches and
sets the file name from the run's ``+test=`` or ``+log=`` folder. Each bench
takes its own bind file (``btn_cov_bind.sv``, ``btn_cov_stat_bind.sv``,
``btn_cov_csr_bind.sv``), because Verilator searches for the module of a
missing bind target and would read the other statistics bench's binary. The
``init_states`` test runs its simulator once per initial state, and only the
last run's file is kept.

``dv/coverage/report.py`` writes its results to ``BUILD_DIR/coverage``:

==================  ===========================================================
File                Contents
==================  ===========================================================
``report.txt``      Lines and branches per file and in total, the exclusions
                    used and every cover point, as printed
``missed.txt``      Every unhit point that counts, by file, line, type and
                    comment
``merged.dat``      The merged data, for ``verilator_coverage``
``merged.info``     The same in lcov format (``genhtml`` reads it)
``annotated/``      Sources annotated by ``verilator_coverage``
==================  ===========================================================

The target fails when a listed data file is missing, is older than its
simulator or cannot be parsed, when no RTL point is found, or when an
exclusion entry does not match its file. A total under 90% is printed with
the worst files and does not fail the target, and neither does a missed cover
point.

Exclusions
----------

``dv/coverage/exclusions.txt`` has one entry a line, with four fields
separated by ``|``: a file or a file pattern, the text of the first line, the
last line's text or a line count, and the reason. The lines are found by
their text, so an edit elsewhere in the file never moves an exclusion. A
single file must hold the first line exactly once. Every point whose line
falls in a range is dropped from the figure, and the report prints an entry
that matches no point.

Code that must not be instrumented at all is marked in the RTL with
``// verilator coverage_off`` and ``// verilator coverage_on``. Every such
pair needs its own entry, and the report fails on a pair without one.

==============================  ================================================
Excluded                        Reason
==============================  ================================================
``ifndef SYNTHESIS`` blocks     Assertions and the logic that feeds them, which
in ``rtl/*.sv``                 is not synthesized.
``add_saturate`` in             With coverage on, its line point stops
``btn_core_map`` (pragma)       Verilator from unrolling the scan loops. The
                                loops then form a false combinational cycle,
                                and ``a_select_onehot`` fails while it
                                settles. The function runs whenever the scan
                                runs.
``tiles`` and ``pick_shape``    Evaluated only at elaboration to pick the
in ``btn_ram_1r1w``             macro shape.
Load stages after the first     Every build has ``LOAD_STAGES`` of 1, so the
in ``btn_top``                  loops are empty.
``frame_index`` in              Called only with constant counters below
``btn_stat``                    ``STAT_BACKPRESSURE``, so its second arm is
                                never taken.
The clamp arms of ``saturate``  Reached, but never counted by the tool (see
in ``btn_core``                 below).
==============================  ================================================

An unhit point is never excluded only because no test reaches it.

Verilator 5.052 never counts a point of an ``if`` arm that ends in a
``return`` inside a function, and both clamp arms of ``saturate`` are written
that way. We compiled a small module holding the same function with
``--coverage-line`` and called it with -143, -128 and 143. It returned -127,
-127 and 127, and both arms read 0. Written with a result variable and one
``return``, the same function counted one call in the positive arm and two in
the negative one.

The clamps themselves are reached. At Z = 16 the model saturates an APP sum
below -127 in every core set, and the ``clamp`` set (all-ones information
words at LLR magnitude 15, eight iterations) does so 17,231 times. We also ran
a copy of the model in which such a sum keeps its low eight bits instead. It
changed the decoded bits and the status of 22 of the set's 40 frames, so the
set fails on a core whose negative clamp wraps. When ``saturate`` is rewritten with
a single ``return``, the exclusion entry goes with it.

Cover points
------------

``dv/coverage/cover_points.txt`` lists the cover points of the test plan, one
check a line. A cover point with several lines is hit when every check holds.

- ``pass CONFIG/TEST ...`` holds when each test's log shows it passed.
- ``figure CONFIG/TEST NAME OP VALUE`` holds when the test passed and printed
  ``FIGURE NAME`` with a value that is ``>``, ``>=`` or ``==`` to VALUE, or
  that matches the regular expression VALUE for ``~``.
- ``cover LABEL`` holds when the cover property of that label was hit.

The cover properties are in ``dv/coverage/btn_cov_top.sv``, which
``btn_cov_bind.sv`` binds into ``btn_top`` of the coverage builds:

=========================  =====================================================
Label                      Hit on
=========================  =====================================================
``cov_stop_early``         An egress frame with parity_ok, no gov_cut and
                           fewer than 8 iterations
``cov_run_to_cap``         An egress frame of 8 iterations without gov_cut
``cov_parity_failed``      An egress frame without parity_ok or gov_cut
``cov_egress_stall_150``   150 cycles in a row with the egress TVALID high and
                           TREADY low
``cov_partial_last_keep``  A last egress beat with TKEEP not all ones
``cov_llr_frame_gap``      A first LLR beat after 1 to 11 idle cycles since
                           the TLAST before it
=========================  =====================================================

Cost
----

We timed one configuration plain and with coverage at ``TOPTB_JOBS=2`` on the
shared machine, with a load average between 6 and 12. CPU time is the user
time of the whole build.

=======================================  ===========  ===========
Item (``trx_z16``)                        Plain        Coverage
=======================================  ===========  ===========
Build, CPU time                           455 s        756 s
Six tests at two at once, wall time       114 s        97 s
``init_states``, wall time                24 s         160 s
One simulator start and exit              0.13 s       0.76 s
=======================================  ===========  ===========

The six tests are ``rates``, ``rates_noet``, ``dispatch_stall``,
``park_toggle``, ``regs`` and ``enc_rates``, and their run times are equal
within the noise of the shared machine. ``init_states`` starts its simulator
200 times, and every start of a coverage build registers its points and
every exit writes them, which costs about 0.6 s a run. The ``rx2_z16``
coverage build took 676 s of CPU time. The report itself takes about 3 s.

Lower C++ optimisation does not pay for the unit builds. On the coverage
build of the core testbench at Z = 16 with four slots, ``OPT_FAST=-O0`` cut
the compile from 82 s to 44 s of CPU time but raised the seven sets from 5.5 s
to 36 s, and ``-O1`` compiled in 80 s. The simulators are now built at
``-O1``, which pays most in the top-level builds (see ``doc/mutants.rst``).

Added to CI, coverage costs about 300 s of CPU time for each of the two Z = 16
top-level builds, about 270 s for the two ``init_states`` runs, and a smaller
share for the Z = 16 unit builds, about 20 CPU minutes in all. CI is bound
by CPU time on eight cores, so we expect about three minutes more wall time.

Results
-------

The figures below are from ``make coverage`` within one run of ``.ci/run``
on a clean clone, over 144 data files (the Z = 16 core and encoder sets, the
statistics and register runs, and the ``trx_z16`` and ``rx2_z16`` lists of
``toptb-test`` and ``toptb-sched``), with 72 points excluded by 8 entries.
Every run passed.

======  ====================  ====================
Unit    Lines                 Branches
======  ====================  ====================
core    104 of 104 (100%)     114 of 114 (100%)
csr     53 of 53 (100%)       96 of 96 (100%)
ctab    82 of 82 (100%)       88 of 88 (100%)
disp    45 of 45 (100%)       74 of 74 (100%)
enc     66 of 66 (100%)       100 of 100 (100%)
gov     9 of 9 (100%)         6 of 6 (100%)
ing     58 of 58 (100%)       98 of 98 (100%)
lbuf    21 of 21 (100%)       38 of 38 (100%)
ram     5 of 5 (100%)         16 of 16 (100%)
rob     56 of 56 (100%)       82 of 82 (100%)
stat    35 of 35 (100%)       52 of 52 (100%)
top     4 of 4 (100%)         4 of 4 (100%)
Total   538 of 538 (100%)     768 of 768 (100%)
======  ====================  ====================

Every one of the 26 cover points was hit, and every line and branch point
was reached. The arm of the weighted round robin in ``btn_disp`` that keeps
the same stream for a second dispatch is reached by ``wrr_share``, the only
test with a weight above 1.

The two ingress points that earlier runs missed are reached by
``abort_tail`` and ``abort_held`` on both builds. Both need an ING_ABORT
while beats of the aborted frame still wait in the ingress. In ``abort`` the
beats have drained long before the write, so the new tests send a frame that
ends after one beat first, and the aborted frame's beats wait while the word
builder writes its four zero words. In ``abort_tail`` two or three beats were sent, and the last ones are
still in the port's FIFO (``close_tail`` in ``btn_ing``, four times a port).
In ``abort_held`` one beat was sent, and it sits in the word builder's input
register without being taken (the ``i_close`` arm of ``btn_ing_align`` that
keeps the beat, three times a port). The tests place the write right after
the last beat is accepted and cannot see the wait from the ports, so only
this report shows that the abort met it.
