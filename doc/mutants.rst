Mutation testing
================

We check the unit tests by planting one-line faults in the RTL and running
each against the test that should catch it. The faults are deliberate test
bugs. Each one is written into a copy of the tree under the build folder,
and the design never carries a switch for them.

The faults are kept in ``dv/mutants/table.csv``, one row each, and
``dv/mutants/mutate.py`` draws, applies and runs them. The table is
committed before its rows are first run. A row leaves the table only when
its line is gone from the RTL or the fault does not build, and a later draw
only adds rows.

Table
-----

=========  ================================================================
Column     Content
=========  ================================================================
id         Row number, never reused.
unit       Unit of the file (``core`` for ``btn_core_app.sv``).
file       RTL file, relative to the repository.
line       Line number when the row was drawn.
kind       ``control`` or ``data``, by the rule below.
operator   Name of the fault operator.
old        The line as drawn, without indentation.
new        The line with the fault.
test       The test that must fail, as ``suite:config:names``.
ci         ``yes`` once the unit's own tests pass, so CI runs the row.
waiver     Reason the row may survive, empty for every other row.
=========  ================================================================

A test is one of these:

- ``core:z16_s4:all`` (every set of the core testbench, built at Z = 16 with
  four slots) or ``core:z16_s2:limit+reset`` (named sets).
- ``top:trx_z16:rates`` (top-level tests, joined by ``+``).
- ``stat:trx_rx2:all`` (the statistics unit testbench of ``dv/stat``, built
  for the builds named in the middle field and run on its runner's own
  seeds). This suite takes ``all`` only.
- ``eqy:Z=4`` (an equivalence proof at the given parameters, see below).
- ``miter:COUNTERS=12,INC_W=12,DEPTH=16`` (a proof from reset at the given
  parameters, see below). Parameter sets joined by ``;`` are proved one
  after the other, and each must pass.

Drawing
-------

``mutate.py draw --seed S --count N --ci UNITS`` appends N rows, half of
them control logic. The candidate lines come from every ``rtl/btn_*.sv``
except the packages, the RAM wrappers and the build tops ``btn_trx`` and
``btn_rx2``. A candidate line holds logic: it is not blank, a comment, a
declaration, a loop header, the reset test ``if (!i_rst_n)``, a tie-off to a
constant or part of the assertion section at the end of the module, and it
reads at least one signal.

A statement is control logic when it is an ``if`` or ``case`` condition, or
when the signal or port that it assigns has one of the control words of
``mutate.py`` in its name (valid, ready, last, state, count, ptr, err and
others). Every other statement is datapath, and each line of a statement
takes its kind.

A row whose line is gone is replaced by a draw of one row of the same kind
(``--kind control`` or ``--kind data``). Row 10 left the table this way, when
a fix changed its line, and row 31 took its place. Row 8 left when the
dispatcher was rebuilt for the dispatch policy, and row 38 took its place.
Row 27 left when the ROB's unload starts were pipelined, and row 39 (seed 27)
took its place.

The control lines and the datapath lines are each put through ``shuf -n``
with a byte stream made from the seed, so a seed and an unchanged RTL give
the same draw. Lines already in the table are left out of a later draw.

Each drawn line gets the first operator of this list that matches it, on its
first match. Matches inside a range select or inside a group of constants
only are passed over, because they change elaboration rather than logic.

============  ==================
Operator      Fault
============  ==================
eq_to_ne      ``==`` to ``!=``
ne_to_eq      ``!=`` to ``==``
and_to_or     ``&&`` to ``||``
or_to_and     ``||`` to ``&&``
lt_to_le      ``<`` to ``<=``
gt_to_ge      ``>`` to ``>=``
ge_to_gt      ``>=`` to ``>``
add_to_sub    ``+`` to ``-``
sub_to_add    ``-`` to ``+``
drop_not      ``!x`` to ``x``
drop_invert   ``~x`` to ``x``
bitand_to_or  ``&`` to ``|``
bitor_to_and  ``|`` to ``&``
xor_to_xnor   ``^`` to ``~^``
one_to_zero   ``1'b1`` to ``1'b0``
zero_to_one   ``1'b0`` to ``1'b1``
============  ==================

``mutate.py lines`` lists every candidate with its kind and fault.

Running
-------

``make mutants`` runs the rows with ``ci`` set to ``yes``, four at a time,
and ``make mutants-all`` runs every row. The output goes under
``build/mutants``. Each row gets its own copy of the tree with the fault
written in, builds its test there through the suite's own makefile and runs
it with a wall-clock limit. Every suite and configuration that the rows use
is also built and run once on the unchanged tree. A failure counts as a kill
only where that baseline passes.

==========  ===========================================================
Verdict     Meaning
==========  ===========================================================
killed      The test failed, including by its cycle watchdog or an
            assertion.
survived    The test passed with the fault in place.
equivalent  eqy or the miter proved the faulty module equal to the
            original.
unproved    The proof failed or ended undecided.
gone        The old text is no longer in the file. A line that only
            moved is found by its text and still runs.
nobuild     The fault does not build.
timeout     The build or the run went past its wall-clock limit.
baseline    The test fails on the unchanged tree too.
==========  ===========================================================

The target passes only when every row selected is killed or equivalent,
except for waived rows, and it passes with nothing run while no unit has
joined CI. A row that is gone or does not build must leave the
table, and a time-out or a failing baseline fails the target, because the
row was not run. No more than two rows may carry a waiver.

Builds
------

Every row builds its simulator through its suite's own makefile, with
``mutate.py verilate`` in place of Verilator. That command verilates the
row's copy in full and then compiles only the C++ files that differ from its
baseline's, taking the baseline's objects for the rest. A row therefore waits
until the baseline of its configuration is built, and the baseline objects
are deleted only after the last row.

Every baseline is started before any row, the top-level ones first because
they take longest, then the others by their number of rows. The proof rows
need no baseline and queue next. The other rows queue in the opposite
order of their baselines, so the rows of the quick baselines run while the
top-level baselines still build. A waiting row holds one of the
``MUTANTS_JOBS`` workers.

Before the comparison, the row's own folder name is replaced by the
baseline's in every generated file, because Verilator writes absolute source
paths into its messages. A message printed by a reused object will therefore
name the baseline's copy of the file, which holds the same text. Matching
files are given the baseline's time stamps, so make's own dependency check
decides what is compiled again, and a changed header still rebuilds every
object that includes it. Verilator is run with ``--output-groups 0`` so that
each module keeps its own files.

``mutate.py run --full-builds`` compiles every row in full, as before.

We timed ``make mutants`` on the 33 CI rows before and after the change,
both with ``MUTANTS_JOBS=4`` and ``MUTANTS_ARGS=--build-jobs 1`` on the
shared eight-core machine.

======================================  =======  ======================
Run                                     Wall     CPU (user and system)
======================================  =======  ======================
Every row compiled in full              1,531 s  4,913 s
Baseline objects reused                 593 s    1,846 s
======================================  =======  ======================

Both runs gave the same verdict and the same failing tests for every row.
With reuse a top-level row builds in 19 s to 46 s instead of 140 s to 200 s,
and a core row in 18 s to 31 s instead of about 95 s. The four baselines
take 509 s of build time between them. Rows 2 and 4 were still compiled in
full (about 195 s each), because their faults change the temporaries that
Verilator declares in the class headers, and every file includes those.

The suite makefiles compile Verilator's hot code (``OPT_FAST``) at ``-O1``
instead of its default ``-Os``, and every row takes this from the makefile
of its suite. The C++ of the core testbench at Z = 16 with four slots took
118 s of CPU to compile at ``-Os`` and 82 s at ``-O1``, and its seven sets
ran in 7.8 s and 5.9 s. ``-O0`` does not pay. The same compile took 85 s,
and the sets ran in 38 s. Earlier, a full TRX build at Z = 16 with two cores
took 110 s of CPU at ``-O0`` instead of 158 s at ``-Os``, but ``rates``,
``regs`` and ``enc_rates`` ran in 18 s instead of 7 s.

Rows 11, 13, 18, 22 and 36 with their five baselines, run with
``MUTANTS_JOBS=2``, took 684 s of CPU at ``-O1`` and 702 s at ``-Os``, so
the mutant builds gain little. Both runs gave the same verdicts and the same
failing tests. The baselines built in 24 s to 99 s and the rows in 10 s to
26 s.

Survivors
---------

A surviving fault gets a new test, and its ``test`` column then names that
test. A fault that cannot change behaviour is proved equivalent instead, by
setting its test to ``eqy:`` or ``miter:`` and the parameters of the
proof. The eqy proof compares the mutated module with the original
through their matched registers. Either proof holds for the given
parameters only and must be repeated for every parameter value that a
shipped build uses. What remains, two rows at most, is waived with a reason
in the ``waiver`` column.

Only the ``sby`` strategy of eqy is used. The ``sat`` strategy reported
rows 1 and 6 as equivalent at Z = 16, although each sets a register's reset
value to 1 and the top-level tests catch both. With ``sby`` alone both rows
come out unproved, and a rewrite of row 6's line that keeps its value
(``1'b0 & 1'b1``) is still proved equivalent.

Proof from reset
----------------

eqy cannot prove a fault that only changes a reset value. It pairs the two
designs register by register, and inside a partition the registers it did
not pair start from separate arbitrary values in the two designs, so a
register that differs during reset is never equal there.

``dv/mutants/miter.py`` proves the module from reset instead. Yosys
flattens each design at the given parameters, maps its RAMs to flops and
replaces every flop by a state input and a next-state output. A generated
wrapper holds both state sets, names each state after the most readable
wire that carries it and pairs the designs by those names. SymbiYosys then
runs k-induction (``smtbmc bitwuzla``, depth 4) on the wrapper with these
rules:

- In the first cycle the reset is asserted and both designs hold the same
  arbitrary state.
- Every output is asserted equal in every cycle.
- Every pair of state is asserted equal in every cycle, which makes the
  induction close.
- A pair may differ under a guard listed in ``dv/mutants/proofs/ID.txt``
  (state label, then a condition over ``gold_`` and ``gate_`` signals). The
  guard is asserted like the rest, so a wrong guard fails the proof.

Row 25 (``>`` to ``>=`` at ``MAG_MAX`` in the saturation of ``p1_mag``)
is proved by eqy at ``Z=4,SLOTS=2``. The sby strategy is run at depth 2,
because a pass at any depth is a proof and the APP array partition did not
finish within 600 s at depth 8 with four slots.

The mutated module is read with its hierarchy kept, and every module below
it becomes a black box in both designs. These modules are the same text in
the two trees, so the proof only has to show that the pins of each box carry
the same values.

eqy then runs twice. The first run only partitions the two designs, and
``mutate.py`` compares the gold and gate netlists of each partition as
sets of wires, connections and cells, with cell names left out. A
partition whose two netlists are the same is equal by construction and is
given eqy's dummy strategy. Every other partition is pinned to the sby
strategy in the second run, and the row is equivalent when sby proves each
of them. The log of the row ends with the count of each kind.

For row 25 the first run finds 105 partitions, of which 8 differ. On this
machine the row takes 40 s, against 189 s when sby also proved the 97
partitions that are the same (up to 51 s for a slot's row table). That proof
ran past its 600 s limit on the slower CI machine. A copy of row 25 with the
bound moved to ``MAG_MAX - 2``, which is not equivalent, fails at partition
``p1_mag``.

In ``miter.py``, a design that fails to flatten, holds a latch or a flop on another clock
edge, or whose state does not pair up by name stops the proof with an
error, which counts as unproved.

A unit's rows join CI, in the landing where the unit's own tests first pass,
with ``mutate.py join UNIT``.

Statistics rows
---------------

Rows 34, 36 and 37 belong to the statistics unit, and all three run in CI.
Row 34 is proved by the miter of ``miter.py``, which is neither eqy nor mcy,
so it also carries a waiver, and rows 19 and 34 are the two waived rows.

===  ==========================  ==========  ==========================================
Row  Fault                       Verdict     Seen
===  ==========================  ==========  ==========================================
34   ``d_valid_r`` reset to 1    equivalent  miter proof passes at both parameter sets
36   ``rd_data_r`` reset to 1    killed      assertion ``a_rd_ack_has_req`` on every seed
37   ``!=`` to ``==`` in         killed      counter reads differ from the model on
     ``rd_addr`` bank select                 every seed
===  ==========================  ==========  ==========================================

Row 34 passed every seed of the statistics testbench on both builds. The
reset value of ``d_valid_r`` only feeds the forwarding select
``forward_d``, and while it is wrong the stages ahead of it are empty,
because ``b_valid_r`` and ``c_valid_r`` are cleared by the same reset. The
word that the fault forwards reaches ``c_word_r`` and ``d_word_r`` with their
valid flags clear, so it is neither written to the RAM nor forwarded again.
The guards in ``dv/mutants/proofs/34.txt`` state exactly this:

==============  =========================================
State           May differ while
==============  =========================================
``d_valid_r``   ``b_valid_r`` and ``c_valid_r`` are clear
``c_word_r``    ``c_valid_r`` is clear
``d_word_r``    ``d_valid_r`` of the original is clear
==============  =========================================

The row is proved at the two parameter sets that ``btn_stat`` instantiates
(``COUNTERS=12,INC_W=12,DEPTH=16`` for the frame counters and
``COUNTERS=1,INC_W=32,DEPTH=16`` for the backpressure counters). Both
proofs together took 64 s in ``mutate.py run --only 34``.

The proof fails, with the same guards, on faults that can be seen. At
``COUNTERS=1,INC_W=2,DEPTH=2`` these gave a counterexample in the base
case within 2 s:

========================================================  ====================
Fault                                                     Failing assertion
========================================================  ====================
Row 37                                                    RAM read register, step 2
``b_valid_r`` reset to 1 (line 88)                        ``b_valid_r``, step 1
``d_valid_r <= 1'b1`` outside reset (line 94)             ``d_word_r`` guard, step 2
========================================================  ====================
